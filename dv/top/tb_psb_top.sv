// Top-level testbench of Pasubio-PLP
`timescale 1ns / 1ps

`ifdef PSB_LARGE
`define PSB_DUT psb_top_large
`else
`define PSB_DUT psb_top_small
`endif

module tb_psb_top;

  import psb_pkg::*;
  import psb_model_pkg::*;
  import psb_tb_pkg::*;

`ifdef PSB_LARGE
  localparam int CHANNELS = 16;
  localparam int ENTRIES = 8192;
  localparam int AXI_DATA_W = 256;
  localparam int LANES = 2;
  localparam int BUILD_MAX_PAGES = 2304;
  localparam bit [31:0] BUILD_WORD = 32'h2000_A410;
`else
  localparam int CHANNELS = 8;
  localparam int ENTRIES = 2048;
  localparam int AXI_DATA_W = 128;
  localparam int LANES = 1;
  localparam int BUILD_MAX_PAGES = 768;
  localparam bit [31:0] BUILD_WORD = 32'h0800_5408;
`endif
  localparam realtime PERIOD = 4ns;

  // The clock starts low in its declaration, which takes effect before any
  // process runs. Set from an initial block, a random start value of one
  // made a falling edge at time zero and moved the cycle count by one.
  logic clk = 1'b0;
  logic rst_n;

  logic [PG_LINES-1:0] pwr_good;
  logic vs_valid;
  logic [11:0] vs_data;
  logic cap_load;
  logic [SHED_DOMAINS-1:0] shed_req;
  logic [SHED_DOMAINS-1:0] shed_ack;

  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [AXI_LEN_W-1:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  logic [CHANNELS-1:0] fc_cmd_valid;
  logic [CHANNELS-1:0] fc_cmd_ready;
  flash_cmd_t [CHANNELS-1:0] fc_cmd;
  logic [CHANNELS-1:0] fc_sts_valid;
  logic [CHANNELS-1:0] fc_sts_ready;
  flash_sts_t [CHANNELS-1:0] fc_sts;
  logic [CHANNELS-1:0] fw_tvalid;
  logic [CHANNELS-1:0] fw_tready;
  logic [CHANNELS-1:0][BEAT_W-1:0] fw_tdata;
  logic [CHANNELS-1:0] fw_tlast;
  logic [CHANNELS-1:0] fr_tvalid;
  logic [CHANNELS-1:0] fr_tready;
  logic [CHANNELS-1:0][BEAT_W-1:0] fr_tdata;
  logic [CHANNELS-1:0] fr_tlast;

  logic adm_valid;
  logic adm_ready;
  logic [TAG_W-1:0] adm_tag;
  logic cmp_valid;
  logic cmp_ready;
  logic [TAG_W-1:0] cmp_tag;
  logic [ENTRY_W-1:0] cmp_entry;
  logic [CLASS_W-1:0] cmp_class;
  logic [HOST_TAG_W-1:0] cmp_host_tag;
  logic ack_valid;
  logic ack_ready;
  logic [TAG_W-1:0] ack_tag;
  logic ack_granted;
  logic abn_valid;
  logic abn_ready;
  logic [TAG_W-1:0] abn_tag;
  logic fl_valid;
  logic fl_ready;
  flush_op_e fl_op;
  logic [ENTRY_W-1:0] fl_entry;
  logic quiesce_req;
  logic quiesce_ack;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Clock, reset and cycle count. The count moves on the falling edge so
  // that every model reads the same value at the rising edge.
  always #(PERIOD / 2) clk = ~clk;
  always @(negedge clk) cycle++;

  initial rst_n = 0;

  `PSB_DUT u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_pwr_good(pwr_good),
      .i_vs_valid(vs_valid),
      .i_vs_data(vs_data),
      .o_cap_load(cap_load),
      .o_shed_req(shed_req),
      .i_shed_ack(shed_ack),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid(axi_arid),
      .o_axi_araddr(axi_araddr),
      .o_axi_arlen(axi_arlen),
      .o_axi_arsize(axi_arsize),
      .o_axi_arburst(axi_arburst),
      .i_axi_rvalid(axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_axi_rid(axi_rid),
      .i_axi_rdata(axi_rdata),
      .i_axi_rresp(axi_rresp),
      .i_axi_rlast(axi_rlast),
      .o_fc_cmd_valid(fc_cmd_valid),
      .i_fc_cmd_ready(fc_cmd_ready),
      .o_fc_cmd(fc_cmd),
      .i_fc_sts_valid(fc_sts_valid),
      .o_fc_sts_ready(fc_sts_ready),
      .i_fc_sts(fc_sts),
      .o_fw_tvalid(fw_tvalid),
      .i_fw_tready(fw_tready),
      .o_fw_tdata(fw_tdata),
      .o_fw_tlast(fw_tlast),
      .i_fr_tvalid(fr_tvalid),
      .o_fr_tready(fr_tready),
      .i_fr_tdata(fr_tdata),
      .i_fr_tlast(fr_tlast),
      .i_adm_valid(adm_valid),
      .o_adm_ready(adm_ready),
      .i_adm_tag(adm_tag),
      .i_cmp_valid(cmp_valid),
      .o_cmp_ready(cmp_ready),
      .i_cmp_tag(cmp_tag),
      .i_cmp_entry(cmp_entry),
      .i_cmp_class(cmp_class),
      .i_cmp_host_tag(cmp_host_tag),
      .o_ack_valid(ack_valid),
      .i_ack_ready(ack_ready),
      .o_ack_tag(ack_tag),
      .o_ack_granted(ack_granted),
      .i_abn_valid(abn_valid),
      .o_abn_ready(abn_ready),
      .i_abn_tag(abn_tag),
      .i_fl_valid(fl_valid),
      .o_fl_ready(fl_ready),
      .i_fl_op(fl_op),
      .i_fl_entry(fl_entry),
      .o_quiesce_req(quiesce_req),
      .i_quiesce_ack(quiesce_ack),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq)
  );

  // Interface models
  psb_pmic_bfm #(
      .PERIOD(PERIOD)
  ) u_pmic (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cap_load(cap_load),
      .o_pwr_good(pwr_good),
      .o_vs_valid(vs_valid),
      .o_vs_data(vs_data)
  );

  psb_pm_bfm u_pm (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_shed_req(shed_req),
      .o_shed_ack(shed_ack)
  );

  psb_dram_bfm #(
      .DATA_W(AXI_DATA_W),
      .LANES (LANES)
  ) u_dram (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid(axi_arid),
      .i_araddr(axi_araddr),
      .i_arlen(axi_arlen),
      .i_arsize(axi_arsize),
      .i_arburst(axi_arburst),
      .o_rvalid(axi_rvalid),
      .i_rready(axi_rready),
      .o_rid(axi_rid),
      .o_rdata(axi_rdata),
      .o_rresp(axi_rresp),
      .o_rlast(axi_rlast)
  );

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_chan
    psb_flash_bfm #(
        .CHAN(chan)
    ) u_flash (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_cmd_valid(fc_cmd_valid[chan]),
        .o_cmd_ready(fc_cmd_ready[chan]),
        .i_cmd(fc_cmd[chan]),
        .o_sts_valid(fc_sts_valid[chan]),
        .i_sts_ready(fc_sts_ready[chan]),
        .o_sts(fc_sts[chan]),
        .i_fw_tvalid(fw_tvalid[chan]),
        .o_fw_tready(fw_tready[chan]),
        .i_fw_tdata(fw_tdata[chan]),
        .i_fw_tlast(fw_tlast[chan]),
        .o_fr_tvalid(fr_tvalid[chan]),
        .i_fr_tready(fr_tready[chan]),
        .o_fr_tdata(fr_tdata[chan]),
        .o_fr_tlast(fr_tlast[chan])
    );

    // handshakes of this channel
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_cmd_valid[chan] && !fc_cmd_ready[chan] |=> fc_cmd_valid[chan] && $stable(
        fc_cmd[chan]
    ))
    else tb_fail($sformatf("channel %0d command dropped or changed before it was taken", chan));
    a_fw_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fw_tvalid[chan] && !fw_tready[chan] |=> fw_tvalid[chan] && $stable(
        fw_tdata[chan]
    ) && $stable(
        fw_tlast[chan]
    ))
    else
      tb_fail($sformatf("channel %0d program beat dropped or changed before it was taken", chan));
    a_sts_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_sts_valid[chan] && !fc_sts_ready[chan] |=> fc_sts_valid[chan] && $stable(
        fc_sts[chan]
    ))
    else tb_fail($sformatf("channel %0d status model broke its handshake", chan));
    a_fr_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        fr_tvalid[chan] && !fr_tready[chan] |=> fr_tvalid[chan] && $stable(
        fr_tdata[chan]
    ))
    else tb_fail($sformatf("channel %0d read model broke its handshake", chan));
  end

  psb_host_bfm #(
      .ENTRIES(ENTRIES)
  ) u_host (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_adm_valid(adm_valid),
      .i_adm_ready(adm_ready),
      .o_adm_tag(adm_tag),
      .o_cmp_valid(cmp_valid),
      .i_cmp_ready(cmp_ready),
      .o_cmp_tag(cmp_tag),
      .o_cmp_entry(cmp_entry),
      .o_cmp_class(cmp_class),
      .o_cmp_host_tag(cmp_host_tag),
      .i_ack_valid(ack_valid),
      .o_ack_ready(ack_ready),
      .i_ack_tag(ack_tag),
      .i_ack_granted(ack_granted),
      .o_abn_valid(abn_valid),
      .i_abn_ready(abn_ready),
      .o_abn_tag(abn_tag),
      .o_fl_valid(fl_valid),
      .i_fl_ready(fl_ready),
      .o_fl_op(fl_op),
      .o_fl_entry(fl_entry),
      .i_quiesce_req(quiesce_req),
      .o_quiesce_ack(quiesce_ack)
  );

  psb_apb_bfm u_apb (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_psel(psel),
      .o_penable(penable),
      .o_pwrite(pwrite),
      .o_paddr(paddr),
      .o_pwdata(pwdata),
      .o_pstrb(pstrb),
      .o_pprot(pprot),
      .i_prdata(prdata),
      .i_pready(pready),
      .i_pslverr(pslverr)
  );

  // Internal probes. The synthesized netlist keeps the fault net under its
  // RTL name, because it joins units that stay separate modules, but it has
  // no mode or HEALTH_BUSY net, so a netlist build (PSB_NETLIST) leaves those
  // two probes and the checks on them out.
  logic  pwr_fault;
  logic  health_busy;
  mode_e top_mode;

  assign pwr_fault = u_dut.u_top.pwr_fault;
`ifndef PSB_NETLIST
  assign health_busy = u_dut.u_top.health_busy;
  assign top_mode = u_dut.u_top.mode;
`endif

  longint unsigned fault_count;
  always @(posedge clk) begin
    if (rst_n && pwr_fault) begin
      fault_cycle = cycle;
      fault_seen = 1;
      power_restored = 0;
      fault_count++;
    end
  end

  // Fence invariant: no admission from the third cycle after the fault
  // until the test sees admission reopen (ARM or an aborted sequence). The
  // ready level is checked too until the test raises the power lines again,
  // because an abort reopens admission at a time the ports do not show.
  logic fault_d1;
  logic fault_d2;
  logic fence_closed;
  logic flush_closed;
  bit   fence_reopen;
  bit   flush_reopen;
  bit   armed_at_fault;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_d1 <= 0;
      fault_d2 <= 0;
      fence_closed <= 0;
      flush_closed <= 0;
    end else begin
      if (pwr_fault) armed_at_fault = u_host.open;
      fault_d1 <= pwr_fault;
      fault_d2 <= fault_d1;
      fence_closed <= (fence_closed || fault_d2) && !fence_reopen;
      flush_closed <= (flush_closed || fault_d2 && armed_at_fault) && !flush_reopen;
    end
    fence_reopen = 0;
    flush_reopen = 0;
  end

  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_closed |-> !(adm_valid && adm_ready) && (power_restored || !adm_ready))
  else tb_fail("admission open after the fence closed");

  a_flush_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_closed |-> !(fl_valid && fl_ready) && (power_restored || !fl_ready))
  else tb_fail("flush event taken between the fault and RELEASE or an abort");

  // Seal invariants, checked when a seal page reaches a channel
  logic accounting_violation;
  logic seal_violation;
  initial begin
    accounting_violation = 0;
    seal_violation = 0;
  end

  a_accounting :
  assert property (@(posedge clk) !accounting_violation)
  else tb_fail("an acknowledged entry is not accounted for exactly once in the seal");

  a_seal_order :
  assert property (@(posedge clk) !seal_violation && !seal_gate_violation)
  else tb_fail("the seal was issued before every page it references completed");


  int seals_checked;

  // The seal page under check and the arrays its check fills. They sit here
  // rather than in the functions because the simulator inlines the check
  // into the clocked block and would construct every local array in every
  // cycle.
  beat_t seal_beats[];
  beat_t seal_page[];
  model_entry_t seal_entries[$];

  function automatic beat_t seal_word(int word);
    return seal_beats[(word/CHUNK_BEATS)*CODEWORD_BEATS+word%CHUNK_BEATS];
  endfunction

  // Generation that the links of a seal give for page seq, or the seal's
  // own generation when it lists no links
  function automatic bit [31:0] link_generation(int seq);
    bit [31:0] found;
    int count;
    found = seal_beats[2112][63:32];
    count = seal_word(1) [37:35];
    for (int link = 0; link < count && link < CHAIN_LINKS; link++) begin
      beat_t word;
      word = seal_word(SEAL_LINK_FIRST + link);
      if (word[31:0] <= seq) found = word[63:32];
    end
    return found;
  endfunction

  function automatic void check_seal(int prog);
    bit [31:0] generation;
    int n;
    int slot_count[int];
    bit listed[int];
    longint unsigned start;

    generation = seal_beats[2112][63:32];
    n = seal_beats[2113][11:0];
    seals_checked++;
    if (u_host.waiting_ack.size() != 0)
      tb_error($sformatf(
               "seal of generation %0d with %0d acknowledgments still pending",
               generation,
               u_host.waiting_ack.size()
               ));

    // pages referenced by the seal completed before it started
    start = progs[prog].cmd_cycle;
    foreach (progs[index]) begin
      if (index == prog || !progs[index].magic || progs[index].generation != generation) continue;
      if (progs[index].ptype == PT_SEAL) continue;
      if (progs[index].dropped) continue;
      if (!progs[index].done || progs[index].sts_cycle >= start) begin
        seal_violation = 1;
        tb_error($sformatf(
                 "page %0d of generation %0d at %s not complete when the seal was issued",
                 progs[index].seq,
                 generation,
                 addr_text(
                     progs[index].addr
                 )
                 ));
      end
    end
    for (int seq = 0; seq < n; seq++) begin
      bit placed;
      bit unplaced;
      bit [31:0] owner;
      unplaced = seal_word(SEAL_UNPLACED_FIRST + seq / 64) [seq%64];
      owner = link_generation(seq);
      placed = 0;
      foreach (progs[index]) begin
        if (progs[index].magic && progs[index].generation == owner && progs[index].seq == seq &&
            progs[index].done && !progs[index].fail)
          placed = 1;
      end
      if (!placed && !unplaced) begin
        seal_violation = 1;
        tb_error($sformatf(
                 "seal of generation %0d references page %0d, never programmed", generation, seq));
      end
    end

    // every acknowledged entry listed now has exactly one status and one home
    foreach (progs[index]) begin
      if (!progs[index].magic || progs[index].ptype != PT_DATA || progs[index].seq >= n ||
          progs[index].generation != link_generation(
              progs[index].seq
          ))
        continue;
      if (!progs[index].done || progs[index].fail || !store.pages.exists(progs[index].addr))
        continue;
      seal_page = store.pages[progs[index].addr];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (seal_page[2113][24+slot]) begin
          int entry;
          entry = seal_page[2116+2*slot][31:0];
          slot_count[entry] = slot_count.exists(entry) ? slot_count[entry] + 1 : 1;
        end
      end
    end
    u_host.listed(seal_entries);
    foreach (seal_entries[index]) listed[seal_entries[index].entry] = 1;
    for (int entry = 0; entry < MAX_ENTRIES; entry++) begin
      bit [1:0] status;
      int homes;
      status = seal_word(SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
      homes  = slot_count.exists(entry) ? slot_count[entry] : 0;
      if (listed.exists(entry) && status == ST_NOT_ACKED) begin
        accounting_violation = 1;
        tb_error($sformatf("acknowledged entry %0d has no status in the seal", entry));
      end
      if (!listed.exists(entry) && status != ST_NOT_ACKED) begin
        accounting_violation = 1;
        tb_error($sformatf("entry %0d, not listed, has status %0d in the seal", entry, status));
      end
      if ((status == ST_PERSISTED || status == ST_POISONED) && homes != 1) begin
        accounting_violation = 1;
        tb_error(
            $sformatf(
            "entry %0d has status %0d and sits in %0d completed data pages", entry, status, homes));
      end
      if (status == ST_SKIPPED && homes != 0) begin
        accounting_violation = 1;
        tb_error($sformatf("skipped entry %0d sits in %0d completed data pages", entry, homes));
      end
    end
  endfunction

  // Seal pages whose data is complete, queued by the flash models
  always @(posedge clk) begin
    while (seal_progs.size() != 0) begin
      int prog;
      prog = seal_progs.pop_front();
      seal_beats = seal_data[prog];
      check_seal(prog);
    end
  end

  // Handshakes at the ports
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ))
  else tb_fail("AXI read address dropped or changed before it was taken");

  a_rready :
  assert property (@(posedge clk) rst_n |-> axi_rready)
  else tb_fail("RREADY low outside reset");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ))
  else tb_fail("DRAM model broke its handshake");

  a_ack_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_ready |=> ack_valid && $stable(
      {ack_tag, ack_granted}
  ))
  else tb_fail("acknowledgment dropped or changed before it was taken");

  a_adm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid && !adm_ready |=> adm_valid && $stable(
      adm_tag
  ))
  else tb_fail("host model broke the admission handshake");

  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      {cmp_tag, cmp_entry, cmp_class, cmp_host_tag}
  ))
  else tb_fail("host model broke the completion handshake");

  a_abn_hold :
  assert property (@(posedge clk) disable iff (!rst_n) abn_valid && !abn_ready |=> abn_valid && $stable(
      abn_tag
  ))
  else tb_fail("host model broke the abandon handshake");

  a_fl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid && !fl_ready |=> fl_valid && $stable(
      {fl_op, fl_entry}
  ))
  else tb_fail("host model broke the flush handshake");

  a_apb_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(psel && penable) |-> !pready) and (!pready |-> !pslverr && prdata == 0))
  else tb_fail("PREADY, PSLVERR or PRDATA high outside the cycle that completes a transfer");

  // Outputs that must be low in every reset cycle, the first one included,
  // with PSLVERR and PRDATA low because no transfer completes in reset. The
  // check runs from time zero, so the power-up reset with random flop values
  // is covered as well.
  string reset_quiet_names[] = '{
      "o_axi_arvalid",
      "o_axi_rready",
      "o_fc_cmd_valid",
      "o_fc_sts_ready",
      "o_fw_tvalid",
      "o_fr_tready",
      "o_adm_ready",
      "o_cmp_ready",
      "o_ack_valid",
      "o_abn_ready",
      "o_fl_ready",
      "o_pready",
      "o_pslverr",
      "o_prdata",
      "o_shed_req",
      "o_quiesce_req",
      "o_cap_load",
      "o_irq"
  };
  logic [17:0] reset_quiet_high;
  assign reset_quiet_high = {
    axi_arvalid,
    axi_rready,
    |fc_cmd_valid,
    |fc_sts_ready,
    |fw_tvalid,
    |fr_tready,
    adm_ready,
    cmp_ready,
    ack_valid,
    abn_ready,
    fl_ready,
    pready,
    pslverr,
    |prdata,
    |shed_req,
    quiesce_req,
    cap_load,
    irq
  };

  function automatic string reset_quiet_text(logic [17:0] high);
    string text;
    text = "";
    foreach (reset_quiet_names[index]) begin
      if (high[17-index] !== 1'b0)
        text = {text, (text == "") ? "" : ", ", reset_quiet_names[index]};
    end
    return text;
  endfunction

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> reset_quiet_high == 0)
  else tb_fail($sformatf("%s high in a reset cycle", reset_quiet_text($sampled(reset_quiet_high))));

  // Watchdog
  longint unsigned timeout = 2_000_000;
  always @(posedge clk)
    if (cycle > timeout)
      tb_fail($sformatf("watchdog after %0d cycles", timeout));

  tb_random test_stream = new("test");

  `include "psb_top_tests.svh"
  `include "psb_resume_tests.svh"
  `include "psb_fault_tests.svh"
  `include "psb_repeat_tests.svh"
  `include "psb_large_tests.svh"
  `include "psb_health_tests.svh"
  `include "psb_irq_tests.svh"
  `include "psb_budget_tests.svh"
  `include "psb_full_chain_tests.svh"
  `include "psb_walk_tests.svh"
  `include "psb_measure_tests.svh"
  `include "psb_retry_tests.svh"
  `include "psb_command_tests.svh"
  `include "psb_port_tests.svh"

  // Each test runs from its own process, so the simulator builds one
  // routine per test rather than one routine holding every test
  string known_tests[] = '{
      "smoke_dump",
      "one_channel",
      "all_classes",
      "dram_error",
      "two_dumps",
      "fence_latency",
      "glitch",
      "fence_cases",
      "flush_at_fence",
      "reset_cases",
      "energy",
      "large_dump",
      "resume_basic",
      "resume_damage",
      "resume_fallback",
      "resume_no_dump",
      "resume_failed_copy",
      "resume_stop",
      "resume_unplaced",
      "regs_cases",
      "repeat_dump",
      "min_pool",
      "order_cases",
      "power_cut",
      "measure_dump",
      "repeat_chain",
      "repeat_recharged",
      "repeat_cases",
      "generation_wrap",
      "repeat_cut",
      "tag_pages",
      "large_tag_pages",
      "large_resume",
      "large_prog_fail",
      "large_energy_cut",
      "large_dram_errors",
      "large_reset_dump",
      "large_read_turns",
      "large_resume_copies",
      "large_resume_stop",
      "large_resume_reset",
      "large_resume_deep_blocks",
      "large_resume_decoder_edges",
      "large_resume_read_times",
      "large_resume_lapse_die",
      "health",
      "health_fault",
      "health_reset",
      "log_dump",
      "log_cases",
      "log_irq",
      "log_irq_more",
      "repeat_freeze_return",
      "repeat_idle_return",
      "budget_shed",
      "budget_quiesce",
      "budget_drain",
      "budget_journal",
      "budget_seal",
      "budget_edges",
      "budget_return",
      "large_budget_drain",
      "range_checks",
      "reset_stale_reads",
      "freeze_refusal",
      "freeze_journal_cut",
      "chain_write_fault",
      "large_first_tie",
      "resume_read_order",
      "budget_journal_early",
      "budget_repeat_drain",
      "full_chain",
      "large_fallback_bound",
      "large_slow_status",
      "budget_journal_read",
      "large_budget_journal_read",
      "budget_journal_issue",
      "measure_resume",
      "measure_resume_slc",
      "measure_resume_order",
      "measure_resume_small",
      "large_walk_parallel",
      "large_walk_order",
      "large_stop_at_take",
      "large_copy_orders",
      "large_copy_adjacent",
      "large_slots_throttled",
      "large_fallback_inflight",
      "large_listed_twice",
      "large_walk_bound",
      "small_walk_parallel",
      "retry_levels",
      "retry_trailer",
      "retry_seal",
      "retry_exhaust",
      "retry_off",
      "retry_stop",
      "retry_seal_stop",
      "retry_regs",
      "retry_disturbed_erased",
      "retry_failed_program",
      "retry_heavy",
      "retry_torn_pages",
      "retry_read_times",
      "retry_default_kept",
      "retry_seal_replaced",
      "retry_drifted_entries",
      "measure_resume_drift",
      "arm_fault_wait",
      "apb_reset_cross",
      "journal_tail",
      "arm_after_write",
      "large_arm_after_write",
      "reset_outputs"
  };

`ifdef PSB_NETLIST
  // tests that read neither the mode nor the HEALTH_BUSY probe
  string netlist_tests[] = '{"large_dump"};
`endif

  function automatic void finish_test();
    if (errors == 0) $display("%s: PASS", test_name);
    else begin
      $display("%s: FAIL %0d errors", test_name, errors);
      $fatal(1);
    end
    $finish;
  endfunction

  initial begin
    string name;
    longint unsigned plus_timeout;
    bit known;
    psb_model::model_init();
    if (!$value$plusargs("test=%s", name)) name = "smoke_dump";
    test_name = name;
    if ($value$plusargs("timeout=%d", plus_timeout)) timeout = plus_timeout;
    known = 0;
    foreach (known_tests[index]) if (known_tests[index] == name) known = 1;
    if (!known) tb_fail($sformatf("unknown test %s", name));
`ifdef PSB_NETLIST
    known = 0;
    foreach (netlist_tests[index]) if (netlist_tests[index] == name) known = 1;
    if (!known) tb_fail($sformatf("test %s reads probes that the netlist does not have", name));
`endif
  end

  `define PSB_TEST(NAME) \
  initial begin \
    #1; \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `PSB_TEST(smoke_dump)
  `PSB_TEST(one_channel)
  `PSB_TEST(all_classes)
  `PSB_TEST(dram_error)
  `PSB_TEST(two_dumps)
  `PSB_TEST(fence_latency)
  `PSB_TEST(glitch)
  `PSB_TEST(fence_cases)
  `PSB_TEST(flush_at_fence)
  `PSB_TEST(reset_cases)
  `PSB_TEST(energy)
  `PSB_TEST(large_dump)
  `PSB_TEST(resume_basic)
  `PSB_TEST(resume_damage)
  `PSB_TEST(resume_fallback)
  `PSB_TEST(resume_no_dump)
  `PSB_TEST(resume_failed_copy)
  `PSB_TEST(resume_stop)
  `PSB_TEST(resume_unplaced)
  `PSB_TEST(regs_cases)
  `PSB_TEST(repeat_dump)
  `PSB_TEST(min_pool)
  `PSB_TEST(order_cases)
  `PSB_TEST(power_cut)
  `PSB_TEST(measure_dump)
  `PSB_TEST(repeat_chain)
  `PSB_TEST(repeat_recharged)
  `PSB_TEST(repeat_cases)
  `PSB_TEST(generation_wrap)
  `PSB_TEST(repeat_cut)
  `PSB_TEST(tag_pages)
  `PSB_TEST(large_tag_pages)
  `PSB_TEST(large_resume)
  `PSB_TEST(large_prog_fail)
  `PSB_TEST(large_energy_cut)
  `PSB_TEST(large_dram_errors)
  `PSB_TEST(large_reset_dump)
  `PSB_TEST(large_read_turns)
  `PSB_TEST(large_resume_copies)
  `PSB_TEST(large_resume_stop)
  `PSB_TEST(large_resume_reset)
  `PSB_TEST(large_resume_deep_blocks)
  `PSB_TEST(large_resume_decoder_edges)
  `PSB_TEST(large_resume_read_times)
  `PSB_TEST(large_resume_lapse_die)
  `PSB_TEST(health)
  `PSB_TEST(health_fault)
  `PSB_TEST(health_reset)
  `PSB_TEST(log_dump)
  `PSB_TEST(log_cases)
  `PSB_TEST(log_irq)
  `PSB_TEST(log_irq_more)
  `PSB_TEST(repeat_freeze_return)
  `PSB_TEST(repeat_idle_return)
  `PSB_TEST(budget_shed)
  `PSB_TEST(budget_quiesce)
  `PSB_TEST(budget_drain)
  `PSB_TEST(budget_journal)
  `PSB_TEST(budget_seal)
  `PSB_TEST(budget_edges)
  `PSB_TEST(budget_return)
  `PSB_TEST(large_budget_drain)
  `PSB_TEST(range_checks)
  `PSB_TEST(reset_stale_reads)
  `PSB_TEST(freeze_refusal)
  `PSB_TEST(freeze_journal_cut)
  `PSB_TEST(chain_write_fault)
  `PSB_TEST(large_first_tie)
  `PSB_TEST(resume_read_order)
  `PSB_TEST(budget_journal_early)
  `PSB_TEST(budget_repeat_drain)
  `PSB_TEST(full_chain)
  `PSB_TEST(large_fallback_bound)
  `PSB_TEST(large_slow_status)
  `PSB_TEST(budget_journal_read)
  `PSB_TEST(large_budget_journal_read)
  `PSB_TEST(budget_journal_issue)
  `PSB_TEST(measure_resume)
  `PSB_TEST(measure_resume_slc)
  `PSB_TEST(measure_resume_order)
  `PSB_TEST(measure_resume_small)
  `PSB_TEST(large_walk_parallel)
  `PSB_TEST(large_walk_order)
  `PSB_TEST(large_stop_at_take)
  `PSB_TEST(large_copy_orders)
  `PSB_TEST(large_copy_adjacent)
  `PSB_TEST(large_slots_throttled)
  `PSB_TEST(large_fallback_inflight)
  `PSB_TEST(large_listed_twice)
  `PSB_TEST(large_walk_bound)
  `PSB_TEST(small_walk_parallel)
  `PSB_TEST(retry_levels)
  `PSB_TEST(retry_trailer)
  `PSB_TEST(retry_seal)
  `PSB_TEST(retry_exhaust)
  `PSB_TEST(retry_off)
  `PSB_TEST(retry_stop)
  `PSB_TEST(retry_seal_stop)
  `PSB_TEST(retry_regs)
  `PSB_TEST(retry_disturbed_erased)
  `PSB_TEST(retry_failed_program)
  `PSB_TEST(retry_heavy)
  `PSB_TEST(retry_torn_pages)
  `PSB_TEST(retry_read_times)
  `PSB_TEST(retry_default_kept)
  `PSB_TEST(retry_seal_replaced)
  `PSB_TEST(retry_drifted_entries)
  `PSB_TEST(measure_resume_drift)
  `PSB_TEST(arm_fault_wait)
  `PSB_TEST(apb_reset_cross)
  `PSB_TEST(journal_tail)
  `PSB_TEST(arm_after_write)
  `PSB_TEST(large_arm_after_write)
  `PSB_TEST(reset_outputs)

endmodule
