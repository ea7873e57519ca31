// Power monitor. We synchronize the power-good lines and qualify a fault or a
// return on run lengths of W+1 equal samples, so a glitch shorter than the
// window never counts. Voltage samples go through a median of five and an IIR
// filter, and the filtered voltage feeds a pipelined energy estimate
// C * (y^2 - Vdrop^2) >> 8. The capacitor health test runs beside them on
// the median output.
module psb_pwrmon
  import psb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // only the power monitor fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [PG_LINES-1:0] i_pwr_good,
    input logic                i_vs_valid,
    input logic [        11:0] i_vs_data,

    input  logic i_health_enable,
    output logic o_cap_load,

    output logic              o_fault,
    output logic              o_return,
    output logic              o_pwr_ok,
    output logic [      11:0] o_vfilt,
    output logic [      31:0] o_energy,
    output logic              o_energy_valid,
    output logic              o_stale,
    output logic              o_health_busy,
    output logic              o_health_done,
    output logic [      15:0] o_health_cap,
    output logic [EVENTS-1:0] o_events
);

  localparam int RUN_W = 17;
  localparam int VOLT_W = 12;
  localparam int SQUARE_W = 2 * VOLT_W;
  localparam int COEFF_W = 16;
  localparam int HALF_W = SQUARE_W / 2;
  localparam int PARTIAL_W = COEFF_W + HALF_W;
  localparam int PRODUCT_W = COEFF_W + SQUARE_W;
  localparam int MEDIAN_N = 5;
  localparam int MEDIAN_RANK = 2;
  localparam int FILL_W = 3;
  localparam int IDLE_W = 17;
  localparam int ENERGY_LAG = 4;
  localparam int ENERGY_SHIFT = 8;

  typedef enum logic [1:0] {
    PWR_INIT,
    PWR_GOOD,
    PWR_FAULT
  } pwr_state_e;

  // -------------------------------------------------------------------------
  // Power-good qualification
  // -------------------------------------------------------------------------

  logic [PG_LINES-1:0] line_good;

  psb_sync #(
      .WIDTH (PG_LINES),
      .STAGES(2)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_pwr_good),
      .o_sync (line_good)
  );

  logic       [PG_LINES-1:0][RUN_W-1:0] low_run_r;
  logic       [PG_LINES-1:0][RUN_W-1:0] low_run_nxt;
  logic       [PG_LINES-1:0][RUN_W-1:0] high_run_r;
  logic       [PG_LINES-1:0][RUN_W-1:0] high_run_nxt;
  logic       [PG_LINES-1:0]            low_held;
  logic       [PG_LINES-1:0]            high_held;
  logic                                 any_low;
  logic                                 all_high;
  pwr_state_e                           pwr_state_r;
  pwr_state_e                           pwr_state_nxt;
  logic                                 fault_r;
  logic                                 fault_nxt;
  logic                                 return_r;
  logic                                 return_nxt;

  function automatic logic [RUN_W-1:0] run_inc(logic [RUN_W-1:0] run);
    return (&run) ? run : run + 1'b1;
  endfunction

  // A line qualifies when the current sample completes W+1 equal samples,
  // that is when the count before it has already reached W.
  always_comb begin
    for (int line = 0; line < PG_LINES; line++) begin
      low_run_nxt[line] = line_good[line] ? '0 : run_inc(low_run_r[line]);
      high_run_nxt[line] = line_good[line] ? run_inc(high_run_r[line]) : '0;
      low_held[line] = !line_good[line] && (low_run_r[line] >= RUN_W'(i_cfg.fault_window));
      high_held[line] = line_good[line] && (high_run_r[line] >= RUN_W'(i_cfg.debounce_window));
    end
    any_low  = |(low_held & i_cfg.pg_enable);
    all_high = &(high_held | ~i_cfg.pg_enable);
  end

  always_comb begin
    pwr_state_nxt = pwr_state_r;
    fault_nxt     = 1'b0;
    return_nxt    = 1'b0;
    unique case (pwr_state_r)
      PWR_INIT: begin
        if (all_high) begin
          pwr_state_nxt = PWR_GOOD;
        end
      end
      PWR_GOOD: begin
        if (any_low) begin
          pwr_state_nxt = PWR_FAULT;
          fault_nxt     = 1'b1;
        end
      end
      PWR_FAULT: begin
        if (all_high) begin
          pwr_state_nxt = PWR_GOOD;
          return_nxt    = 1'b1;
        end
      end
      default: pwr_state_nxt = PWR_INIT;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_run_r   <= '0;
      high_run_r  <= '0;
      pwr_state_r <= PWR_INIT;
      fault_r     <= 1'b0;
      return_r    <= 1'b0;
    end else begin
      low_run_r   <= low_run_nxt;
      high_run_r  <= high_run_nxt;
      pwr_state_r <= pwr_state_nxt;
      fault_r     <= fault_nxt;
      return_r    <= return_nxt;
    end
  end

  assign o_fault  = fault_r;
  assign o_return = return_r;
  assign o_pwr_ok = (pwr_state_r == PWR_GOOD);

  // -------------------------------------------------------------------------
  // Median of five
  // -------------------------------------------------------------------------

  logic [MEDIAN_N-1:0][  VOLT_W-1:0] window_r;
  logic [  FILL_W-1:0]               fill_r;
  logic                              window_new_r;
  logic [MEDIAN_N-1:0][  VOLT_W-1:0] sort_r;
  logic [MEDIAN_N-1:0][MEDIAN_N-1:0] before_r;
  logic [MEDIAN_N-1:0][MEDIAN_N-1:0] before_nxt;
  logic                              sort_valid_r;
  logic [  VOLT_W-1:0]               median_r;
  logic [  VOLT_W-1:0]               median_nxt;
  logic                              median_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r       <= '0;
      window_new_r <= 1'b0;
    end else begin
      window_new_r <= 1'b0;
      if (i_vs_valid) begin
        if (fill_r != FILL_W'(MEDIAN_N)) begin
          fill_r <= fill_r + 1'b1;
        end
        window_new_r <= (fill_r >= FILL_W'(MEDIAN_N - 1));
      end
    end
  end

  // sample storage, guarded by the fill count
  always_ff @(posedge i_clk) begin
    if (i_vs_valid) begin
      window_r <= {window_r[MEDIAN_N-2:0], i_vs_data};
    end
  end

  // before[i][j]: sample j sorts ahead of sample i, ties broken by position
  always_comb begin
    before_nxt = '0;
    for (int i = 0; i < MEDIAN_N; i++) begin
      for (int j = 0; j < MEDIAN_N; j++) begin
        if (j < i) begin
          before_nxt[i][j] = (window_r[j] <= window_r[i]);
        end else if (j > i) begin
          before_nxt[i][j] = (window_r[j] < window_r[i]);
        end
      end
    end
  end

  // The sample with exactly two others ahead of it is the median.
  always_comb begin
    median_nxt = '0;
    for (int i = 0; i < MEDIAN_N; i++) begin
      if ($countones(before_r[i]) == MEDIAN_RANK) begin
        median_nxt = sort_r[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sort_valid_r   <= 1'b0;
      median_valid_r <= 1'b0;
    end else begin
      sort_valid_r   <= window_new_r;
      median_valid_r <= sort_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (window_new_r) begin
      sort_r   <= window_r;
      before_r <= before_nxt;
    end
    if (sort_valid_r) begin
      median_r <= median_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // IIR filter
  // -------------------------------------------------------------------------

  logic                     loaded_r;
  logic        [VOLT_W-1:0] vfilt_r;
  logic signed [  VOLT_W:0] filter_diff;
  logic        [VOLT_W-1:0] filter_sum;

  always_comb begin
    filter_diff = $signed({1'b0, median_r}) - $signed({1'b0, vfilt_r});
    filter_sum  = vfilt_r + VOLT_W'(filter_diff >>> i_cfg.iir_shift);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
      vfilt_r  <= '0;
    end else if (median_valid_r) begin
      loaded_r <= 1'b1;
      vfilt_r  <= loaded_r ? filter_sum : median_r;
    end
  end

  assign o_vfilt = vfilt_r;

  // -------------------------------------------------------------------------
  // Energy estimate
  // -------------------------------------------------------------------------

  // The pipeline runs every cycle from the held filter output, so the estimate
  // also follows a new coefficient or dropout voltage. The 16x24 product is
  // split in two 16x12 halves to keep each stage near one multiply.
  logic [  SQUARE_W-1:0] vsquare_r;
  logic [  SQUARE_W-1:0] dropout_square_r;
  logic                  above_r;
  logic [  SQUARE_W-1:0] headroom_r;
  logic [ PARTIAL_W-1:0] partial_low_r;
  logic [ PARTIAL_W-1:0] partial_high_r;
  logic [          31:0] product_scaled;
  logic [          31:0] energy_r;
  logic [ENERGY_LAG-1:0] loaded_pipe_r;

  assign product_scaled = 32'(
      (PRODUCT_W'(partial_low_r) + (PRODUCT_W'(partial_high_r) << HALF_W)) >> ENERGY_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vsquare_r        <= '0;
      dropout_square_r <= '0;
      above_r          <= 1'b0;
      headroom_r       <= '0;
      partial_low_r    <= '0;
      partial_high_r   <= '0;
      energy_r         <= '0;
      loaded_pipe_r    <= '0;
    end else begin
      vsquare_r        <= SQUARE_W'(vfilt_r) * SQUARE_W'(vfilt_r);
      dropout_square_r <= SQUARE_W'(i_cfg.v_dropout) * SQUARE_W'(i_cfg.v_dropout);
      above_r          <= (vfilt_r > i_cfg.v_dropout);
      headroom_r       <= above_r ? vsquare_r - dropout_square_r : '0;
      partial_low_r    <= PARTIAL_W'(i_cfg.cap_coeff) * PARTIAL_W'(headroom_r[HALF_W-1:0]);
      partial_high_r   <= PARTIAL_W'(i_cfg.cap_coeff) * PARTIAL_W'(headroom_r[SQUARE_W-1:HALF_W]);
      energy_r         <= product_scaled;
      loaded_pipe_r    <= {loaded_pipe_r[ENERGY_LAG-2:0], loaded_r};
    end
  end

  assign o_energy       = energy_r;
  assign o_energy_valid = loaded_pipe_r[ENERGY_LAG-1];

  // -------------------------------------------------------------------------
  // Stale samples
  // -------------------------------------------------------------------------

  // A zero timeout turns the check off.
  logic [IDLE_W-1:0] idle_r;
  logic              stale_r;
  logic              stale_hit;

  assign stale_hit = !i_vs_valid && !stale_r && (i_cfg.stale_timeout != '0) &&
      (idle_r >= IDLE_W'(i_cfg.stale_timeout) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r  <= '0;
      stale_r <= 1'b0;
    end else if (i_vs_valid) begin
      idle_r  <= '0;
      stale_r <= 1'b0;
    end else begin
      if (!(&idle_r)) begin
        idle_r <= idle_r + 1'b1;
      end
      if (stale_hit) begin
        stale_r <= 1'b1;
      end
    end
  end

  assign o_stale = stale_r;

  // -------------------------------------------------------------------------
  // Capacitor health test
  // -------------------------------------------------------------------------

  logic [EVENTS-1:0] health_events;

  psb_pwrmon_health u_health (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_interval  (i_cfg.health_interval),
      .i_pulse     (i_cfg.health_pulse),
      .i_settle    (i_cfg.health_settle),
      .i_current   (i_cfg.health_current),
      .i_cap_min   (i_cfg.cap_min),
      .i_cap_max   (i_cfg.cap_max),
      .i_cap_alarm (i_cfg.cap_alarm),
      .i_enable    (i_health_enable),
      .i_pwr_good  (pwr_state_r == PWR_GOOD),
      .i_fault_next(fault_nxt),
      .i_loaded    (loaded_r),
      .i_stale     (stale_r),
      .i_median    (median_r),
      .o_cap_load  (o_cap_load),
      .o_busy      (o_health_busy),
      .o_done      (o_health_done),
      .o_cap       (o_health_cap),
      .o_events    (health_events)
  );

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------

  logic [EVENTS-1:0] events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r            <= '0;
      events_r[EV_FAULT]  <= fault_nxt;
      events_r[EV_RETURN] <= return_nxt;
      events_r[EV_BOUNCE] <= return_nxt;
      events_r[EV_STALE]  <= stale_hit;
    end
  end

  assign o_events = events_r | health_events;

`ifndef SYNTHESIS
  property p_fault_needs_good;
    @(posedge i_clk) disable iff (!i_rst_n) o_fault |-> $past(
        o_pwr_ok
    ) && !o_pwr_ok;
  endproperty
  a_fault_needs_good :
  assert property (p_fault_needs_good)
  else $error("psb_pwrmon fault qualified while power was not good");

  property p_return_after_fault;
    @(posedge i_clk) disable iff (!i_rst_n) o_return |-> $past(
        pwr_state_r == PWR_FAULT
    ) && o_pwr_ok;
  endproperty
  a_return_after_fault :
  assert property (p_return_after_fault)
  else $error("psb_pwrmon return without a fault before it");

  property p_one_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_fault && o_return);
  endproperty
  a_one_pulse :
  assert property (p_one_pulse)
  else $error("psb_pwrmon fault and return together");

  property p_energy_valid_loaded;
    @(posedge i_clk) disable iff (!i_rst_n) o_energy_valid |-> loaded_r;
  endproperty
  a_vfilt_tracks_sample_range :
  assert property (p_energy_valid_loaded)
  else $error("psb_pwrmon energy valid before the filter was loaded");

  property p_zero_below_dropout;
    @(posedge i_clk) disable iff (!i_rst_n) !above_r |=> headroom_r == '0;
  endproperty
  a_zero_below_dropout :
  assert property (p_zero_below_dropout)
  else $error("psb_pwrmon headroom nonzero at or below dropout");

  property p_load_needs_good;
    @(posedge i_clk) disable iff (!i_rst_n) o_cap_load |-> o_pwr_ok && !o_fault;
  endproperty
  a_load_needs_good :
  assert property (p_load_needs_good)
  else $error("psb_pwrmon test load on without power good");

  property p_load_needs_enable;
    @(posedge i_clk) disable iff (!i_rst_n) o_cap_load |-> $past(
        i_health_enable
    );
  endproperty
  a_load_needs_enable :
  assert property (p_load_needs_enable)
  else $error("psb_pwrmon test load on in a mode that does not allow the test");

  property p_load_drops_after_disable;
    @(posedge i_clk) disable iff (!i_rst_n) !i_health_enable |=> !o_cap_load && !o_health_busy;
  endproperty
  a_load_drops_after_disable :
  assert property (p_load_drops_after_disable)
  else $error("psb_pwrmon test still running the cycle after the mode left IDLE and ARMED");
`endif

endmodule
