// Random legal stimulus for the write-cache queue property wrapper
module tb_psb_wcq_formal;
  import psb_pkg::*;

  localparam int ENTRIES = 8;
  localparam int INDEX_W = $clog2(ENTRIES);

  typedef enum int {
    RUN_OPEN,
    RUN_HOLD,
    RUN_WALK
  } run_e;

  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     ins_valid = 1'b0;
  logic                                     ins_ready;
  logic      [  INDEX_W:0]                  ins_entry = '0;
  logic      [CLASS_W-1:0]                  ins_class = '0;
  logic                                     ins_host_tag = 1'b0;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     rsp_valid;
  logic                                     rsp_ready = 1'b0;
  logic                                     fl_valid = 1'b0;
  logic                                     fl_ready;
  flush_op_e                                fl_op = FLUSH_START;
  logic      [  INDEX_W:0]                  fl_entry = '0;
  logic                                     flush_hold = 1'b0;
  logic                                     walk_valid = 1'b0;
  logic                                     walk_ready;
  logic      [CLASS_W-1:0]                  walk_class = '0;
  logic                                     rec_valid;
  logic                                     rec_ready = 1'b0;
  logic      [CLASSES-1:0][ENTRY_CNT_W-1:0] class_count;
  logic                                     busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     freeze = 1'b0;
  logic                                     release_lists = 1'b0;

  psb_wcq_formal #(
      .ENTRIES(ENTRIES)
  ) u_formal (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ins_valid    (ins_valid),
      .o_ins_ready    (ins_ready),
      .i_ins_entry    (ins_entry),
      .i_ins_class    (ins_class),
      .i_ins_host_tag (ins_host_tag),
      .o_ins_rsp_valid(rsp_valid),
      .i_ins_rsp_ready(rsp_ready),
      .i_fl_valid     (fl_valid),
      .o_fl_ready     (fl_ready),
      .i_fl_op        (fl_op),
      .i_fl_entry     (fl_entry),
      .i_flush_hold   (flush_hold),
      .i_walk_valid   (walk_valid),
      .o_walk_ready   (walk_ready),
      .i_walk_class   (walk_class),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_class_count  (class_count),
      .o_busy         (busy),
      .i_freeze       (freeze),
      .i_release      (release_lists)
  );

  always #5 clk = !clk;

  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle = 0;
  int unsigned run_cycles = 0;
  int unsigned records = 0;
  int unsigned walks = 0;
  int unsigned freezes = 0;
  int unsigned refused = 0;
  run_e        run = RUN_OPEN;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // An entry a new request may name: never one that the other port will
  // hold, and for a flush event never one with an unanswered insert.
  function automatic logic [INDEX_W:0] pick_entry(bit flush, bit other_valid,
                                                  logic [INDEX_W:0] other_entry);
    logic [INDEX_W:0] entry;
    for (int attempt = 0; attempt < 8; attempt++) begin
      entry = (INDEX_W + 1)'($urandom % (ENTRIES + 2));
      if (entry[INDEX_W]) return entry;
      if (other_valid && other_entry == entry) continue;
      if (flush && (u_formal.owed_entry[entry[INDEX_W-1:0]] || (ins_valid && ins_entry == entry)))
        continue;
      return entry;
    end
    return {1'b1, INDEX_W'(0)};
  endfunction

  always @(posedge clk) begin
    automatic logic ins_next_valid;
    automatic logic [INDEX_W:0] ins_next_entry;

    cycle <= cycle + 1;
    rst_n <= cycle >= 4;
    freeze <= 1'b0;
    release_lists <= 1'b0;
    rsp_ready <= chance(70);
    rec_ready <= chance(70);

    if (rst_n && rec_valid && rec_ready) records <= records + 1;
    if (rst_n && u_formal.o_ins_rsp_valid && rsp_ready && !u_formal.ins_rsp_ok) begin
      refused <= refused + 1;
    end

    // inserts and flush events while open, requests hold until taken
    ins_next_valid = ins_valid;
    ins_next_entry = ins_entry;
    if (!ins_valid || ins_ready) begin
      ins_next_valid = run == RUN_OPEN && chance(40);
      ins_next_entry = pick_entry(1'b0, fl_valid && !fl_ready, fl_entry);
      ins_class <= CLASS_W'($urandom);
      ins_host_tag <= 1'($urandom);
    end
    ins_valid <= ins_next_valid;
    ins_entry <= ins_next_entry;
    if (!fl_valid || fl_ready) begin
      fl_valid <= chance(40);
      fl_op    <= flush_op_e'($urandom % 4);
      fl_entry <= pick_entry(1'b1, ins_next_valid, ins_next_entry);
    end

    // Every so often we hold flush events, let the pipelines drain, freeze
    // and walk each class with entries, then release.
    run_cycles <= run_cycles + 1;
    case (run)
      RUN_OPEN: begin
        flush_hold <= chance(5);
        if (run_cycles > 300 && chance(5)) begin
          run        <= RUN_HOLD;
          run_cycles <= 0;
          flush_hold <= 1'b1;
        end
      end
      RUN_HOLD: begin
        flush_hold <= 1'b1;
        if (u_formal.freeze) begin
          run        <= RUN_WALK;
          run_cycles <= 0;
          walk_class <= '0;
          freezes    <= freezes + 1;
        end else if (!ins_valid) begin
          freeze <= chance(50);
        end
      end
      default: begin
        flush_hold <= 1'b1;
        if (walk_valid && walk_ready) begin
          walk_valid <= 1'b0;
          walks      <= walks + 1;
        end else if (!walk_valid && !u_formal.walking_r && !u_formal.walk_take) begin
          if (u_formal.walked_r[walk_class] || u_formal.latched_r[walk_class] == '0) begin
            if (walk_class == CLASS_W'(CLASSES - 1)) begin
              release_lists <= 1'b1;
              if (u_formal.release_lists) begin
                run        <= RUN_OPEN;
                run_cycles <= 0;
              end
            end else begin
              walk_class <= walk_class + 1'b1;
            end
          end else begin
            walk_valid <= 1'b1;
          end
        end
      end
    endcase
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    void'($urandom(seed));
    wait (cycle == cycles);
    if (records == 0 || walks == 0 || freezes < 2 || refused == 0) begin
      $display("tb_psb_wcq_formal seed %0d: FAIL (%0d freezes, %0d walks, %0d records)", seed,
               freezes, walks, records);
      $fatal(1);
    end
    $display("tb_psb_wcq_formal seed %0d: PASS (%0d cycles, %0d freezes, %0d walks, %0d records)",
             seed, cycles, freezes, walks, records);
    $finish;
  end

  // A freeze or a walk that never ends fails the run.
  always @(posedge clk) begin
    if (run != RUN_OPEN && run_cycles > 2000) begin
      $display("tb_psb_wcq_formal seed %0d: FAIL (stuck in step %0d)", seed, run);
      $fatal(1);
    end
  end

endmodule
