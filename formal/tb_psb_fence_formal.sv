// Random legal stimulus for the fence property wrapper
module tb_psb_fence_formal;
  import psb_pkg::*;

  localparam int TAG_SPACE = 8;
  localparam int SPACE_W = $clog2(TAG_SPACE);
  localparam int ENTRY_BITS = ENTRY_W;
  localparam int HOST_BITS = 16;
  localparam int STALL_LIMIT = 2;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  fault = 1'b0;
  logic                  unfence = 1'b0;
  logic                  adm_valid = 1'b0;
  logic                  adm_ready;
  logic [   SPACE_W-1:0] adm_tag = '0;
  logic                  cmp_valid = 1'b0;
  logic                  cmp_ready;
  logic [   SPACE_W-1:0] cmp_tag = '0;
  logic [ENTRY_BITS-1:0] cmp_entry = '0;
  logic [   CLASS_W-1:0] cmp_class = '0;
  logic [ HOST_BITS-1:0] cmp_host_tag = '0;
  logic                  ack_valid;
  logic                  ack_ready = 1'b0;
  logic                  abn_valid = 1'b0;
  logic                  abn_ready;
  logic [   SPACE_W-1:0] abn_tag = '0;
  logic                  ins_valid;
  logic                  ins_ready = 1'b0;
  logic                  rsp_valid = 1'b0;
  logic                  rsp_ready;
  logic                  rsp_ok = 1'b0;
  logic                  watch = 1'b0;

  psb_fence_formal #(
      .TAG_SPACE  (TAG_SPACE),
      .ENTRY_BITS (ENTRY_BITS),
      .HOST_BITS  (HOST_BITS),
      .STALL_LIMIT(STALL_LIMIT),
      .QUIET_LIMIT(10)
  ) u_formal (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_fault        (fault),
      .i_unfence      (unfence),
      .i_adm_valid    (adm_valid),
      .o_adm_ready    (adm_ready),
      .i_adm_tag      (adm_tag),
      .i_cmp_valid    (cmp_valid),
      .o_cmp_ready    (cmp_ready),
      .i_cmp_tag      (cmp_tag),
      .i_cmp_entry    (cmp_entry),
      .i_cmp_class    (cmp_class),
      .i_cmp_host_tag (cmp_host_tag),
      .o_ack_valid    (ack_valid),
      .i_ack_ready    (ack_ready),
      .i_abn_valid    (abn_valid),
      .o_abn_ready    (abn_ready),
      .i_abn_tag      (abn_tag),
      .o_ins_valid    (ins_valid),
      .i_ins_ready    (ins_ready),
      .i_ins_rsp_valid(rsp_valid),
      .o_ins_rsp_ready(rsp_ready),
      .i_ins_rsp_ok   (rsp_ok),
      .i_watch        (watch)
  );

  always #5 clk = !clk;

  int unsigned seed;
  int unsigned cycles;
  bit          mid_resets;
  int unsigned cycle = 0;
  int unsigned rsp_due = 0;
  int unsigned ack_wait = 0;
  int unsigned ins_wait = 0;
  int unsigned rsp_wait = 0;
  int unsigned granted = 0;
  int unsigned refused = 0;
  int unsigned fenced = 0;
  int unsigned resets = 0;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Inputs change just after each edge, from what that edge saw.
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst_n) begin
      if (ack_valid && ack_ready) begin
        if (u_formal.ack_granted) granted <= granted + 1;
        else refused <= refused + 1;
      end
      if (u_formal.window) fenced <= fenced + 1;
    end

    // with +resets, one reset cycle every 4,000, under traffic
    rst_n <= cycle >= 4 && !(mid_resets && cycle % 4000 == 3999);
    if (mid_resets && cycle % 4000 == 3999) resets <= resets + 1;

    // sequencer and power monitor pulses
    unfence <= chance(2);
    fault   <= chance(1);

    // host requests hold until taken
    if (!adm_valid || adm_ready || !rst_n) begin
      adm_valid <= chance(40);
      adm_tag   <= SPACE_W'($urandom);
    end
    if (!cmp_valid || cmp_ready || !rst_n) begin
      cmp_valid    <= chance(40);
      cmp_tag      <= SPACE_W'($urandom);
      cmp_entry    <= ENTRY_BITS'($urandom);
      cmp_class    <= CLASS_W'($urandom);
      cmp_host_tag <= HOST_BITS'($urandom);
    end
    if (!abn_valid || abn_ready || !rst_n) begin
      abn_valid <= chance(10);
      abn_tag   <= SPACE_W'($urandom);
    end
    watch <= chance(30);

    // host and wcq readies, each within STALL_LIMIT stalled cycles
    ack_wait <= (rst_n && ack_valid && !ack_ready) ? ack_wait + 1 : 0;
    ins_wait <= (rst_n && ins_valid && !ins_ready) ? ins_wait + 1 : 0;
    ack_ready <= chance(60) || (ack_valid && !ack_ready && ack_wait + 1 >= STALL_LIMIT);
    ins_ready <= chance(60) || (ins_valid && !ins_ready && ins_wait + 1 >= STALL_LIMIT);

    // wcq answers each taken insert in order, after at least one cycle
    if (!rst_n) begin
      rsp_due   <= 0;
      rsp_wait  <= 0;
      rsp_valid <= 1'b0;
    end else begin
      automatic int unsigned due_next;
      automatic int unsigned wait_next;
      due_next  = rsp_due + 32'(ins_valid && ins_ready) - 32'(rsp_valid && rsp_ready);
      wait_next = (rsp_due != 0 && !rsp_valid) ? rsp_wait + 1 : 0;
      rsp_due  <= due_next;
      rsp_wait <= wait_next;
      if (!rsp_valid || rsp_ready) begin
        rsp_valid <= due_next != 0 && (chance(50) || wait_next >= STALL_LIMIT);
        rsp_ok    <= chance(80);
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    mid_resets = $test$plusargs("resets");
    void'($urandom(seed));
    wait (cycle == cycles);
    if (granted == 0 || refused == 0 || fenced == 0) begin
      $display("tb_psb_fence_formal seed %0d: FAIL (granted %0d, refused %0d, fenced cycles %0d)",
               seed, granted, refused, fenced);
      $fatal(1);
    end
    $display(
        "tb_psb_fence_formal seed %0d: PASS (%0d cycles, %0d granted, %0d refused, %0d resets)",
        seed, cycles, granted, refused, resets);
    $finish;
  end

  // cycle watchdog
  initial begin
    #(64'd10 * 64'd2_000_000);
    $display("tb_psb_fence_formal: FAIL (watchdog)");
    $fatal(1);
  end

endmodule
