// DRAM model: AXI4 read slave with random latency, ID interleaving and error injection
module psb_dram_bfm
  import psb_pkg::*;
  import psb_model_pkg::*;
  import psb_tb_pkg::*;
#(
    parameter int DATA_W = 128,
    parameter int LANES  = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [    DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam int BYTES = DATA_W / 8;
  localparam int BEATS = BURST_BYTES / BYTES;
  localparam int LANE_READS = 8;

  typedef struct {
    bit [39:0] addr;
    longint    ready_at;
    int        beat;
    bit        stale;
    int        record;
  } burst_t;

  burst_t bursts[1<<AXI_ID_W][$];
  int outstanding;
  tb_random stream = new("dram");

  // Reads accepted before a reset still return their beats shortly after
  // it, which the block drops while no read of its own is out on their ID.
  // A new read on an ID that still owes old beats means the SoC did not
  // clear the read path with the reset, and is reported as an error.
  int stale_bursts;
  int stale_beats_taken;
  longint unsigned stale_first_taken;
  bit stale_error;
  int current_id;
  int presented_id;

  // Test hooks: an ARREADY stall and a record of the accepted addresses,
  // with the cycle of each burst's last beat taken
  typedef struct {
    int              id;
    bit [39:0]       addr;
    longint unsigned cycle;
    longint unsigned done;
  } ar_record_t;

  bit ar_record_on;
  ar_record_t ar_records[$];
  int ar_hold_request;
  longint unsigned ar_hold_first = 1;
  longint unsigned ar_hold_last = 0;

  // ARREADY is low at the AR edges of cycles ar_hold_first to ar_hold_last
  task automatic hold_ar(int cycles);
    ar_hold_request = cycles;
    while (ar_hold_request != 0 || cycle <= ar_hold_last) @(posedge i_clk);
  endtask

  // A new record leaves the bursts still out unrecorded
  function automatic void start_ar_records();
    foreach (bursts[id]) foreach (bursts[id][index]) bursts[id][index].record = -1;
    ar_records.delete();
    ar_record_on = 1;
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(bit [39:0] addr);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < BYTES / 8; word++) begin
      data[64*word+:64] = psb_model::dram_word(dram_seed, addr + 40'(8 * word));
    end
    return data;
  endfunction

  // The list of ready IDs sits outside the function, so that the clocked
  // block it is inlined into does not construct a queue in every cycle
  int ready_ids[$];

  function automatic int pick_id();
    if (!dram_interleave && current_id >= 0) return current_id;
    ready_ids.delete();
    for (int id = 0; id < (1 << AXI_ID_W); id++) begin
      if (bursts[id].size() != 0 && cycle >= bursts[id][0].ready_at) ready_ids.push_back(id);
    end
    if (ready_ids.size() == 0) return -1;
    return ready_ids[stream.range(ready_ids.size()-1, 0)];
  endfunction

  initial begin
    o_arready = 0;
    o_rvalid = 0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 0;
    current_id = -1;
    presented_id = -1;
  end

  function automatic int lane_reads(int id);
    int count;
    count = 0;
    foreach (bursts[id][index]) if (!bursts[id][index].stale) count++;
    return count;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (bursts[id]) begin
        foreach (bursts[id][index]) begin
          if (!bursts[id][index].stale) stale_bursts++;
          bursts[id][index].stale = 1;
        end
      end
      outstanding  = 0;
      ar_hold_last = 0;
      o_arready <= 0;
    end

    // read data
    if (o_rvalid && i_rready) begin
      bursts[presented_id][0].beat++;
      current_id = presented_id;
      if (bursts[presented_id][0].stale) begin
        if (stale_beats_taken == 0) stale_first_taken = cycle;
        stale_beats_taken++;
      end
      if (bursts[presented_id][0].beat == BEATS) begin
        if (bursts[presented_id][0].stale) begin
          stale_bursts--;
        end else begin
          outstanding--;
          dram_bursts++;
          if (bursts[presented_id][0].record >= 0)
            ar_records[bursts[presented_id][0].record].done = cycle;
        end
        void'(bursts[presented_id].pop_front());
        current_id = -1;
      end
      presented_id = -1;
    end

    if (i_rst_n) begin
      // read addresses
      if (i_arvalid && o_arready) begin
        if (i_arlen != AXI_LEN_W'(BEATS - 1) || i_arsize != 3'($clog2(
                BYTES
            )) || i_arburst != 2'b01 || i_araddr[9:0] != 0 || i_arid >= LANES)
          tb_error($sformatf(
                   "bad read burst: id %0d addr %h len %0d size %0d burst %0d",
                   i_arid,
                   i_araddr,
                   i_arlen,
                   i_arsize,
                   i_arburst
                   ));
        foreach (bursts[i_arid][index])
        if (bursts[i_arid][index].stale) begin
          tb_error($sformatf(
                   "read on ID %0d accepted while bursts from before the reset still owe beats on it",
                   i_arid));
          break;
        end
        bursts[i_arid].push_back('{i_araddr,
                                  longint'(cycle) + stream.range(dram_latency_max, dram_latency_min),
                                  0, 0, ar_record_on ? ar_records.size() : -1});
        if (ar_record_on) ar_records.push_back('{int'(i_arid), i_araddr, cycle, 0});
        outstanding++;
        if (outstanding > dram_max_outstanding) dram_max_outstanding = outstanding;
        if (outstanding > MAX_READS) tb_error($sformatf("%0d reads outstanding", outstanding));
        if (lane_reads(i_arid) > LANE_READS)
          tb_error($sformatf("%0d reads outstanding on lane %0d", lane_reads(i_arid), i_arid));
      end

      if (ar_hold_request > 0) begin
        ar_hold_first   = cycle + 1;
        ar_hold_last    = cycle + longint'(ar_hold_request);
        ar_hold_request = 0;
      end
      if (cycle + 1 >= ar_hold_first && cycle + 1 <= ar_hold_last) o_arready <= 0;
      else o_arready <= stream.percent() >= dram_ar_idle_pct;
    end

    // The beat presented holds while RREADY is low, which it is in reset
    if (!o_rvalid || i_rready) begin
      int id;
      id = (stream.percent() >= dram_r_idle_pct) ? pick_id() : -1;
      if (id >= 0 && cycle < bursts[id][0].ready_at) id = -1;
      if (id >= 0) begin
        bit [39:0] addr;
        addr = bursts[id][0].addr + 40'(bursts[id][0].beat * BYTES);
        presented_id = id;
        o_rvalid <= 1;
        o_rid <= AXI_ID_W'(id);
        o_rdata <= beat_data(addr);
        if (bursts[id][0].stale && stale_error) o_rresp <= 2'b10;
        else o_rresp <= psb_model::dram_error(dram_errors, addr, addr + BYTES - 1) ? 2'b10 : 2'b00;
        o_rlast <= bursts[id][0].beat == BEATS - 1;
      end else begin
        o_rvalid <= 0;
        o_rlast  <= 0;
      end
    end
  end

endmodule
