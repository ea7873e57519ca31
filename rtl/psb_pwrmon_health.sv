// Capacitor health test. After HEALTH_INTERVAL allowed idle cycles we take
// the median voltage, drive the test load for HEALTH_PULSE cycles, take the
// median again HEALTH_SETTLE cycles after the load drops, and divide
// current * pulse by the droop. Any cycle that is not allowed (mode, power,
// fault, stale samples) ends the test at once and drops the load.
module psb_pwrmon_health
  import psb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // configuration
    input logic [31:0] i_interval,
    input logic [15:0] i_pulse,
    input logic [15:0] i_settle,
    input logic [15:0] i_current,
    input logic [15:0] i_cap_min,
    input logic [15:0] i_cap_max,
    input logic [15:0] i_cap_alarm,

    // permission and voltage
    input logic        i_enable,
    input logic        i_pwr_good,
    input logic        i_fault_next,
    input logic        i_loaded,
    input logic        i_stale,
    input logic [11:0] i_median,

    output logic              o_cap_load,
    output logic              o_busy,
    output logic              o_done,
    output logic [      15:0] o_cap,
    output logic [EVENTS-1:0] o_events
);

  localparam int VOLT_W = 12;
  localparam int CYCLE_W = 16;
  localparam int SPAN_W = CYCLE_W + 1;
  localparam int INTERVAL_W = 32;
  localparam int PRODUCT_W = 2 * CYCLE_W;
  localparam int CAP_W = 16;

  typedef enum logic [1:0] {
    HEALTH_IDLE,
    HEALTH_RUN,
    HEALTH_DIFF,
    HEALTH_DIVIDE
  } health_state_e;

  health_state_e                  state_r;
  health_state_e                  state_nxt;
  logic          [INTERVAL_W-1:0] count_r;
  logic          [INTERVAL_W-1:0] count_nxt;
  logic          [    SPAN_W-1:0] elapsed_r;
  logic          [    SPAN_W-1:0] elapsed_nxt;
  logic          [   CYCLE_W-1:0] pulse_r;
  logic          [    SPAN_W-1:0] span_r;
  logic          [ PRODUCT_W-1:0] product_r;
  logic          [     CAP_W-1:0] cap_min_r;
  logic          [     CAP_W-1:0] cap_max_r;
  logic          [     CAP_W-1:0] cap_alarm_r;
  logic          [    VOLT_W-1:0] first_r;
  logic          [    VOLT_W-1:0] second_r;
  logic                           cap_load_r;
  logic                           cap_load_nxt;
  logic                           done_r;
  logic                           done_nxt;
  logic                           discard_r;
  logic                           discard_nxt;
  logic                           alarm_r;
  logic                           alarm_nxt;
  logic          [     CAP_W-1:0] cap_r;
  logic          [     CAP_W-1:0] cap_nxt;

  logic                           allowed;
  logic                           start;
  logic                           abort;
  logic                           second_take;
  logic          [    VOLT_W-1:0] droop;
  logic                           droop_positive;
  logic                           div_valid;
  logic                           div_ready;
  logic                           div_done;
  logic          [     CAP_W-1:0] quotient;
  logic                           overflow;
  logic                           kept;

  // -------------------------------------------------------------------------
  // Permission and start
  // -------------------------------------------------------------------------

  assign allowed = i_enable && i_pwr_good && !i_fault_next && i_loaded && !i_stale;
  assign abort = (state_r != HEALTH_IDLE) && !allowed;
  assign start = (state_r == HEALTH_IDLE) && allowed && (i_interval != '0) &&
      (count_r >= i_interval);

  // The count includes the current cycle, so it restarts at one.
  assign count_nxt = ((state_r == HEALTH_IDLE) && allowed && (i_interval != '0) && !start) ?
      count_r + 1'b1 : INTERVAL_W'(1);

  // -------------------------------------------------------------------------
  // Test sequence
  // -------------------------------------------------------------------------

  // elapsed counts from one in the first cycle, so the load stays on while
  // it is below the pulse and the second reading closes the span.
  assign second_take = (elapsed_r >= span_r);

  assign droop = first_r - second_r;
  assign droop_positive = (first_r > second_r);
  assign div_valid = (state_r == HEALTH_DIFF) && droop_positive && allowed;

  assign kept = !overflow && (quotient >= cap_min_r) && (quotient <= cap_max_r);

  always_comb begin
    state_nxt    = state_r;
    elapsed_nxt  = elapsed_r + 1'b1;
    cap_load_nxt = 1'b0;
    done_nxt     = 1'b0;
    discard_nxt  = 1'b0;
    alarm_nxt    = 1'b0;
    cap_nxt      = cap_r;

    unique case (state_r)
      HEALTH_IDLE: begin
        if (start) begin
          state_nxt    = HEALTH_RUN;
          elapsed_nxt  = SPAN_W'(1);
          cap_load_nxt = (i_pulse != '0);
        end
      end

      HEALTH_RUN: begin
        cap_load_nxt = (elapsed_r < SPAN_W'(pulse_r));
        if (second_take) begin
          state_nxt = HEALTH_DIFF;
        end
      end

      HEALTH_DIFF: begin
        if (!droop_positive) begin
          state_nxt   = HEALTH_IDLE;
          discard_nxt = 1'b1;
        end else if (div_ready) begin
          state_nxt = HEALTH_DIVIDE;
        end
      end

      HEALTH_DIVIDE: begin
        if (div_done) begin
          state_nxt   = HEALTH_IDLE;
          done_nxt    = kept;
          discard_nxt = !kept;
          alarm_nxt   = kept && (quotient < cap_alarm_r);
          if (kept) begin
            cap_nxt = quotient;
          end
        end
      end

      default: state_nxt = HEALTH_IDLE;
    endcase

    // an abort overrides every step, including a result due this cycle
    if (abort) begin
      state_nxt    = HEALTH_IDLE;
      cap_load_nxt = 1'b0;
      done_nxt     = 1'b0;
      discard_nxt  = 1'b0;
      alarm_nxt    = 1'b0;
      cap_nxt      = cap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= HEALTH_IDLE;
      count_r    <= INTERVAL_W'(1);
      elapsed_r  <= '0;
      cap_load_r <= 1'b0;
      done_r     <= 1'b0;
      discard_r  <= 1'b0;
      alarm_r    <= 1'b0;
      cap_r      <= '0;
    end else begin
      state_r    <= state_nxt;
      count_r    <= count_nxt;
      elapsed_r  <= elapsed_nxt;
      cap_load_r <= cap_load_nxt;
      done_r     <= done_nxt;
      discard_r  <= discard_nxt;
      alarm_r    <= alarm_nxt;
      cap_r      <= cap_nxt;
    end
  end

  // settings and readings, taken at the start and at the end of the span
  always_ff @(posedge i_clk) begin
    if (start) begin
      pulse_r     <= i_pulse;
      span_r      <= SPAN_W'(i_pulse) + SPAN_W'(i_settle);
      product_r   <= PRODUCT_W'(i_current) * PRODUCT_W'(i_pulse);
      cap_min_r   <= i_cap_min;
      cap_max_r   <= i_cap_max;
      cap_alarm_r <= i_cap_alarm;
      first_r     <= i_median;
    end
    if ((state_r == HEALTH_RUN) && second_take) begin
      second_r <= i_median;
    end
  end

  // -------------------------------------------------------------------------
  // Divider
  // -------------------------------------------------------------------------

  psb_pwrmon_div #(
      .DIVIDEND_W(PRODUCT_W),
      .DIVISOR_W (VOLT_W),
      .QUOTIENT_W(CAP_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cancel  (abort),
      .i_valid   (div_valid),
      .o_ready   (div_ready),
      .i_dividend(product_r),
      .i_divisor (droop),
      .o_valid   (div_done),
      .o_quotient(quotient),
      .o_overflow(overflow)
  );

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------

  // The load is gated by reset so that it is low from the first reset cycle.
  assign o_cap_load = i_rst_n && cap_load_r;
  assign o_busy     = (state_r != HEALTH_IDLE);
  assign o_done     = done_r;
  assign o_cap      = cap_r;

  always_comb begin
    o_events                    = '0;
    o_events[EV_HEALTH_DONE]    = done_r;
    o_events[EV_HEALTH_DISCARD] = discard_r;
    o_events[EV_HEALTH_ALARM]   = alarm_r;
  end

`ifndef SYNTHESIS
  // load cycles of the current test
  logic [CYCLE_W:0] sva_load_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      sva_load_cycles_r <= '0;
    end else if (o_cap_load) begin
      sva_load_cycles_r <= sva_load_cycles_r + 1'b1;
    end
  end

  property p_load_drops_after_fault;
    @(posedge i_clk) disable iff (!i_rst_n) i_fault_next |=> !o_cap_load && !o_busy;
  endproperty
  a_load_drops_after_fault :
  assert property (p_load_drops_after_fault)
  else $error("psb_pwrmon_health load still on with the fault pulse");

  property p_load_drops_after_disallow;
    @(posedge i_clk) disable iff (!i_rst_n) !allowed |=> !o_cap_load && !o_busy;
  endproperty
  a_load_drops_after_disallow :
  assert property (p_load_drops_after_disallow)
  else $error("psb_pwrmon_health test running after the test stopped being allowed");

  property p_load_inside_test;
    @(posedge i_clk) disable iff (!i_rst_n) o_cap_load |-> (state_r == HEALTH_RUN) && $past(
        allowed
    );
  endproperty
  a_load_inside_test :
  assert property (p_load_inside_test)
  else $error("psb_pwrmon_health load on outside an allowed test");

  property p_load_length;
    @(posedge i_clk) disable iff (!i_rst_n) o_cap_load |-> sva_load_cycles_r < (CYCLE_W + 1)'(pulse_r);
  endproperty
  a_load_length :
  assert property (p_load_length)
  else $error("psb_pwrmon_health load on for more than the pulse");

  property p_load_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_cap_load;
  endproperty
  a_load_low_in_reset :
  assert property (p_load_low_in_reset)
  else $error("psb_pwrmon_health load on during reset");

  property p_divider_ready;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == HEALTH_DIFF) |-> div_ready;
  endproperty
  a_divider_ready :
  assert property (p_divider_ready)
  else $error("psb_pwrmon_health divider busy when a droop is ready");

  property p_divider_result_in_divide;
    @(posedge i_clk) disable iff (!i_rst_n) div_done |-> (state_r == HEALTH_DIVIDE);
  endproperty
  a_divider_result_in_divide :
  assert property (p_divider_result_in_divide)
  else $error("psb_pwrmon_health divider result outside a test");

  property p_one_result;
    @(posedge i_clk) disable iff (!i_rst_n) !(done_r && discard_r) && (alarm_r -> done_r);
  endproperty
  a_one_result :
  assert property (p_one_result)
  else $error("psb_pwrmon_health result pulses disagree");
`endif

endmodule
