// Random choices for the checkpoint property wrapper
module tb_psb_ckpt_formal;
  import psb_pkg::*;

  localparam int ENTRIES = 64;
  /* verilator lint_off VARHIDDEN */
  localparam int MAX_PAGES = 128;
  /* verilator lint_on VARHIDDEN */
  localparam int JOBS = 2;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int PICK_W = $clog2(JOBS);

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [          5:0] journal_kib = 6'd4;
  logic [         14:0] journal_start = '0;
  logic [         14:0] journal_end = '0;
  logic                 journal_full = 1'b0;
  logic [          4:0] bitmap_kib = 5'd1;
  logic                 cmd_go = 1'b0;
  logic                 repeat_dump = 1'b0;
  logic                 cut = 1'b0;
  logic                 rec_go = 1'b0;
  logic [  INDEX_W-1:0] rec_entry = '0;
  logic                 rec_dump = 1'b0;
  logic                 job_ready = 1'b0;
  logic [SEQ_CNT_W-1:0] free_pages = '0;
  logic                 fq_idle = 1'b0;
  logic                 done_go = 1'b0;
  logic [   PICK_W-1:0] done_pick = '0;
  logic                 done_placed = 1'b0;
  logic [    SLOTS-1:0] done_poison = '0;
  logic                 seal_start = 1'b0;
  logic                 seal_ready = 1'b0;
  logic                 sealed;
  logic                 seal_failed;

  psb_ckpt_formal #(
      .ENTRIES  (ENTRIES),
      .MAX_PAGES(MAX_PAGES),
      .JOBS     (JOBS)
  ) u_formal (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_journal_kib  (journal_kib),
      .i_journal_start(journal_start),
      .i_journal_end  (journal_end),
      .i_journal_full (journal_full),
      .i_bitmap_kib   (bitmap_kib),
      .i_cmd_go       (cmd_go),
      .i_repeat       (repeat_dump),
      .i_cut          (cut),
      .i_rec_go       (rec_go),
      .i_rec_entry    (rec_entry),
      .i_rec_dump     (rec_dump),
      .i_job_ready    (job_ready),
      .i_free_pages   (free_pages),
      .i_fq_idle      (fq_idle),
      .i_done_go      (done_go),
      .i_done_pick    (done_pick),
      .i_done_placed  (done_placed),
      .i_done_poison  (done_poison),
      .i_seal_start   (seal_start),
      .i_seal_ready   (seal_ready),
      .o_sealed       (sealed),
      .o_seal_failed  (seal_failed)
  );

  always #5 clk = !clk;

  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle = 0;
  int unsigned dumps = 0;
  int unsigned seals = 0;
  int unsigned pages = 0;
  int unsigned idle_cycles = 0;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= cycle >= 4;

    // a fresh legal configuration at reset
    if (!rst_n) begin
      automatic logic [5:0] kib = 6'd1 + 6'($urandom % 32);
      journal_kib   <= kib;
      journal_start <= 15'($urandom % (32'(kib) * 1024));
      journal_end   <= 15'($urandom % (32'(kib) * 1024));
      journal_full  <= chance(20);
      bitmap_kib    <= 5'($urandom % 17);
    end

    // long drains, so that several data pages go out per dump
    cmd_go      <= u_formal.step_r == 3'd1 ? chance(1) : chance(10);
    repeat_dump <= chance(30);
    cut         <= chance(2);
    rec_go      <= chance(60);
    rec_entry   <= INDEX_W'($urandom);
    rec_dump    <= chance(85);
    job_ready   <= chance(50);
    free_pages  <= chance(95) ? SEQ_CNT_W'(4000) : SEQ_CNT_W'($urandom % 24);
    fq_idle     <= chance(50);
    done_go     <= chance(40);
    done_pick   <= PICK_W'($urandom);
    done_placed <= chance(90);
    done_poison <= chance(10) ? SLOTS'($urandom) : '0;
    seal_start  <= chance(50);
    seal_ready  <= chance(80);

    if (rst_n) begin
      if (u_formal.start_issue) dumps <= dumps + 1;
      if (sealed || seal_failed) seals <= seals + 1;
      if (u_formal.job_take) pages <= pages + 1;
    end

    // a dump that does not seal within a few thousand cycles has hung
    idle_cycles <= (sealed || seal_failed || u_formal.step_r == 3'd0) ? 0 : idle_cycles + 1;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    void'($urandom(seed));
    wait (cycle == cycles);
    if (seals < 3 || pages < 20) begin
      $display("tb_psb_ckpt_formal seed %0d: FAIL (%0d dumps, %0d sealed, %0d pages)", seed, dumps,
               seals, pages);
      $fatal(1);
    end
    $display("tb_psb_ckpt_formal seed %0d: PASS (%0d cycles, %0d dumps, %0d sealed, %0d pages)",
             seed, cycles, dumps, seals, pages);
    $finish;
  end

  always @(posedge clk) begin
    if (idle_cycles > 8000) begin
      $display("tb_psb_ckpt_formal seed %0d: FAIL (dump not sealed after 8000 cycles)", seed);
      $fatal(1);
    end
  end

endmodule
