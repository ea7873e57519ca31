// Restoring divider for the capacitor health test. A division is taken when
// i_valid meets o_ready, and the quotient is built one bit per cycle and
// comes out with o_valid QUOTIENT_W + 1 cycles after the request. A quotient
// that does not fit QUOTIENT_W bits is flagged as overflow, and i_cancel
// drops a division in flight.
module psb_pwrmon_div #(
    parameter int DIVIDEND_W = 32,
    parameter int DIVISOR_W  = 12,
    parameter int QUOTIENT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_cancel,
    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,

    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient,
    output logic                  o_overflow
);

  localparam int HIGH_W = DIVIDEND_W - QUOTIENT_W;
  localparam int TRIAL_W = DIVISOR_W + 1;
  localparam int STEP_W = $clog2(QUOTIENT_W + 1);

  logic                  busy_r;
  logic                  busy_nxt;
  logic [    STEP_W-1:0] steps_r;
  logic [    STEP_W-1:0] steps_nxt;
  logic [ DIVISOR_W-1:0] divisor_r;
  logic [ DIVISOR_W-1:0] divisor_nxt;
  logic [ DIVISOR_W-1:0] remainder_r;
  logic [ DIVISOR_W-1:0] remainder_nxt;
  logic [QUOTIENT_W-1:0] work_r;
  logic [QUOTIENT_W-1:0] work_nxt;
  logic                  overflow_r;
  logic                  overflow_nxt;
  logic                  valid_r;
  logic                  valid_nxt;
  logic                  take;
  logic [    HIGH_W-1:0] dividend_high;
  logic [   TRIAL_W-1:0] trial;
  logic [ DIVISOR_W-1:0] trial_less;
  logic                  trial_fits;

  assign take          = i_valid && o_ready && !i_cancel;
  assign dividend_high = i_dividend[DIVIDEND_W-1:QUOTIENT_W];

  // One step: bring down the next dividend bit and subtract if it fits. The
  // work register holds the dividend bits still to come at its top and
  // takes the quotient bits in at its bottom. The difference is only used
  // when the trial fits, and then it is below the divisor, so its low bits
  // are enough.
  always_comb begin
    trial      = {remainder_r, work_r[QUOTIENT_W-1]};
    trial_less = trial[DIVISOR_W-1:0] - divisor_r;
    trial_fits = (trial >= TRIAL_W'(divisor_r));
  end

  always_comb begin
    busy_nxt      = busy_r;
    steps_nxt     = steps_r;
    divisor_nxt   = divisor_r;
    remainder_nxt = remainder_r;
    work_nxt      = work_r;
    overflow_nxt  = overflow_r;
    valid_nxt     = 1'b0;

    if (i_cancel) begin
      busy_nxt = 1'b0;
    end else if (take) begin
      busy_nxt      = 1'b1;
      steps_nxt     = STEP_W'(QUOTIENT_W);
      divisor_nxt   = i_divisor;
      remainder_nxt = dividend_high[DIVISOR_W-1:0];
      work_nxt      = i_dividend[QUOTIENT_W-1:0];
      overflow_nxt  = (dividend_high >= HIGH_W'(i_divisor));
    end else if (busy_r) begin
      remainder_nxt = trial_fits ? trial_less : trial[DIVISOR_W-1:0];
      work_nxt      = {work_r[QUOTIENT_W-2:0], trial_fits};
      steps_nxt     = steps_r - 1'b1;
      if (steps_r == STEP_W'(1)) begin
        busy_nxt  = 1'b0;
        valid_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      steps_r <= '0;
      valid_r <= 1'b0;
    end else begin
      busy_r  <= busy_nxt;
      steps_r <= steps_nxt;
      valid_r <= valid_nxt;
    end
  end

  // datapath, qualified by busy and valid
  always_ff @(posedge i_clk) begin
    divisor_r   <= divisor_nxt;
    remainder_r <= remainder_nxt;
    work_r      <= work_nxt;
    overflow_r  <= overflow_nxt;
  end

  assign o_ready    = !busy_r;
  assign o_valid    = valid_r;
  assign o_quotient = work_r;
  assign o_overflow = overflow_r;

`ifndef SYNTHESIS
  // Keep the operands so the quotient can be checked by multiplication.
  logic [DIVIDEND_W-1:0] sva_dividend_r;
  logic [ DIVISOR_W-1:0] sva_divisor_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      sva_dividend_r <= i_dividend;
      sva_divisor_r  <= i_divisor;
    end
  end

  property p_valid_needs_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_cancel |-> o_ready;
  endproperty
  a_valid_needs_ready :
  assert property (p_valid_needs_ready)
  else $error("psb_pwrmon_div request while a division is in flight");

  property p_divisor_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> i_divisor != '0;
  endproperty
  a_divisor_nonzero :
  assert property (p_divisor_nonzero)
  else $error("psb_pwrmon_div division by zero");

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) take ##1 !i_cancel [* QUOTIENT_W] |=> o_valid;
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("psb_pwrmon_div quotient not ready after %0d cycles", QUOTIENT_W);

  property p_valid_after_busy;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
        busy_r
    ) && !busy_r;
  endproperty
  a_valid_after_busy :
  assert property (p_valid_after_busy)
  else $error("psb_pwrmon_div result without a division");

  property p_quotient_exact;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_overflow |->
        (DIVIDEND_W + 1)'(o_quotient) * (DIVIDEND_W + 1)'(sva_divisor_r) <=
        (DIVIDEND_W + 1)'(sva_dividend_r) &&
        ((DIVIDEND_W + 1)'(o_quotient) + 1'b1) * (DIVIDEND_W + 1)'(sva_divisor_r) >
        (DIVIDEND_W + 1)'(sva_dividend_r);
  endproperty
  a_quotient_exact :
  assert property (p_quotient_exact)
  else
    $error(
        "psb_pwrmon_div quotient %0d wrong for %0d / %0d", o_quotient, sva_dividend_r, sva_divisor_r
    );
`endif

endmodule
