// Random legal stimulus and an in-order DRAM for the read port property wrapper
module tb_psb_rdma_formal;
  import psb_pkg::*;

  localparam int LANES = 2;
  localparam int AXI_DATA_W = 256;
  localparam int UNIT_WORDS = BURST_BYTES / (AXI_DATA_W / 8);
  localparam int JOURNAL_KIB = 64;
  localparam int BITMAP_KIB = 48;
  localparam int RESET_PERIOD = 2000;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  cfg_t                       cfg = '0;
  logic      [     LANES-1:0] job_valid = '0;
  logic      [     LANES-1:0] job_ready;
  read_job_t [     LANES-1:0] job = '0;
  logic                       arvalid;
  logic                       arready = 1'b0;
  logic      [  AXI_ID_W-1:0] arid;
  logic                       rvalid = 1'b0;
  logic                       rready;
  logic      [  AXI_ID_W-1:0] rid = '0;
  logic      [AXI_DATA_W-1:0] rdata = '0;
  logic      [           1:0] rresp = '0;
  logic                       rlast = 1'b0;
  // the payload streams are drained blind
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [     LANES-1:0] pl_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     LANES-1:0] pl_ready = '0;

  psb_rdma_formal #(
      .AXI_DATA_W(AXI_DATA_W),
      .ENTRIES   (2048)
  ) u_formal (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .o_axi_arvalid     (arvalid),
      .i_axi_arready     (arready),
      .o_axi_arid        (arid),
      .i_axi_rvalid      (rvalid),
      .o_axi_rready      (rready),
      .i_axi_rid         (rid),
      .i_axi_rdata       (rdata),
      .i_axi_rresp       (rresp),
      .i_axi_rlast       (rlast),
      .o_pl_valid        (pl_valid),
      .i_pl_ready        (pl_ready),
      .i_seal_start_ready(1'b0),
      .i_seal_valid      (1'b0),
      .i_seal_data       ('0),
      .i_seal_last       (1'b0),
      .i_tag_listed      (1'b0),
      .i_tag_host_tag    ('0),
      .i_tag_stamp       ('0)
  );

  always #5 clk = !clk;

  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle = 0;
  int unsigned reads = 0;
  int unsigned resets = 0;
  int unsigned first_ties = 0;
  int unsigned ties_after_lane0 = 0;
  int unsigned ties_after_lane1 = 0;

  // DRAM: reads answered in issue order, one burst at a time
  logic [AXI_ID_W-1:0] pending[$];
  int unsigned beat = 0;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Cache pages, journal pages that may wrap the ring and bitmap pages, with
  // a valid length that may end inside a burst
  function automatic read_job_t random_job();
    read_job_t value;
    value = '0;
    case ($urandom % 3)
      0: begin
        value.src = SRC_ENTRIES;
        value.slot_valid = SLOTS'(1 + $urandom % ((1 << SLOTS) - 1));
        for (int slot = 0; slot < SLOTS; slot++) value.entry[slot] = ENTRY_W'($urandom % 2048);
        value.valid_len = 32'(PAYLOAD_BYTES);
      end
      1: begin
        value.src = SRC_JOURNAL;
        value.src_offset = 32'(BURST_BYTES) * ($urandom % JOURNAL_KIB);
        value.valid_len = 1 + $urandom % PAYLOAD_BYTES;
      end
      default: begin
        value.src = SRC_BITMAP;
        value.src_offset = 32'(BURST_BYTES) * ($urandom % (BITMAP_KIB - 16));
        value.valid_len = 1 + $urandom % PAYLOAD_BYTES;
      end
    endcase
    return value;
  endfunction

  initial begin
    cfg.cache_base   = 40'h01_0000_0000;
    cfg.journal_base = 40'h02_0000_0000;
    cfg.journal_size = 32'(JOURNAL_KIB * BURST_BYTES);
    cfg.bitmap_base  = 40'h03_0000_0000;
  end

  // Inputs change just after each edge, from what that edge saw.
  always @(posedge clk) begin
    automatic bit reset_next;

    cycle <= cycle + 1;

    if (rst_n) begin
      if (arvalid && arready) reads <= reads + 1;
      if (u_formal.tie && !u_formal.read_before) first_ties <= first_ties + 1;
      if (u_formal.tie && u_formal.read_before && u_formal.turn)
        ties_after_lane0 <= ties_after_lane0 + 1;
      if (u_formal.tie && u_formal.read_before && !u_formal.turn)
        ties_after_lane1 <= ties_after_lane1 + 1;
    end

    // one reset cycle every RESET_PERIOD, under traffic
    reset_next = cycle < 4 || cycle % RESET_PERIOD == RESET_PERIOD - 1;
    rst_n <= !reset_next;
    if (reset_next && cycle >= 4) resets <= resets + 1;

    // After half the resets both lanes are offered a job at once, which
    // makes both ask in the same cycle.
    if (!rst_n) begin
      automatic bit together = chance(50);
      for (int lane = 0; lane < LANES; lane++) begin
        job_valid[lane] <= together;
        job[lane]       <= random_job();
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!job_valid[lane] || job_ready[lane]) begin
          job_valid[lane] <= chance(5);
          job[lane]       <= random_job();
        end
      end
    end

    arready  <= chance(50);
    pl_ready <= {chance(80), chance(80)};

    if (!rst_n || reset_next) begin
      pending.delete();
      beat   <= 0;
      rvalid <= 1'b0;
      rlast  <= 1'b0;
    end else begin
      automatic int unsigned beat_next = beat;
      if (arvalid && arready) pending.push_back(arid);
      if (rvalid && rready) begin
        beat_next = rlast ? 0 : beat + 1;
        if (rlast) void'(pending.pop_front());
      end
      beat <= beat_next;
      if ((!rvalid || rready) && pending.size() != 0 && chance(70)) begin
        rvalid <= 1'b1;
        rid    <= pending[0];
        rdata  <= {8{$urandom}};
        rresp  <= chance(2) ? 2'b10 : 2'b00;
        rlast  <= beat_next == UNIT_WORDS - 1;
      end else if (!rvalid || rready) begin
        rvalid <= 1'b0;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    wait (cycle == cycles);
    if (first_ties == 0 || ties_after_lane0 == 0 || ties_after_lane1 == 0) begin
      $display(
          "tb_psb_rdma_formal seed %0d: FAIL (ties: %0d first, %0d after lane 0, %0d after lane 1)",
          seed, first_ties, ties_after_lane0, ties_after_lane1);
      $fatal(1);
    end
    $display(
        "tb_psb_rdma_formal seed %0d: PASS (%0d cycles, %0d reads, %0d resets, ties: %0d first, %0d after lane 0, %0d after lane 1)",
        seed, cycles, reads, resets, first_ties, ties_after_lane0, ties_after_lane1);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd10 * 64'd2_000_000);
    $display("tb_psb_rdma_formal: FAIL (watchdog)");
    $fatal(1);
  end

endmodule
