// PMIC model: asynchronous power-good lines, the hold-up bank and its voltage sample stream
module psb_pmic_bfm
  import psb_pkg::*;
  import psb_tb_pkg::*;
#(
    parameter realtime PERIOD = 4ns
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_cap_load,
    output logic [PG_LINES-1:0] o_pwr_good,
    output logic                o_vs_valid,
    output logic [        11:0] o_vs_data
);

  // Voltage stream: one sample every vs_period cycles, a level plus a slope
  // per sample, and an optional gap
  bit vs_enable;
  int vs_period = 16;
  int vs_level = 3000;
  int vs_slope;
  int vs_floor;
  int vs_gap;
  int vs_count;
  longint unsigned vs_samples;

  // Hold-up bank under the test load. Each cycle with i_cap_load high takes
  // bank_current / bank_cap codes off the bank, and the charger stays off
  // until bank_hold cycles after the load drops, then restores bank_charge
  // codes a cycle. A capacitance of zero leaves the stream a plain level.
  real bank_cap;
  int bank_current = 256;
  int bank_hold = 64;
  real bank_charge = 1.0;
  real bank_drop;
  int bank_idle;
  longint unsigned load_cycles;

  // Sample disturbances: uniform noise of +-bank_noise codes, and single
  // samples pushed glitch_size codes off in glitch_pct percent of samples.
  // No more than two of any five samples in a row are pushed off, because
  // that is all a median of five can take out.
  int bank_noise;
  int glitch_pct;
  int glitch_size = 400;
  bit [3:0] glitch_history;

  // First rising edge at which the synchronizer sees the last line change
  longint unsigned last_t0;

  // The glitch trains run in the calling test process, so they keep a
  // stream apart from the one the sample process draws from
  tb_random stream = new("pmic samples");
  tb_random glitch_stream = new("pmic glitches");

  initial begin
    o_pwr_good = '0;
    o_vs_valid = 0;
    o_vs_data  = '0;
  end

  // Change the lines at a point inside a cycle, away from the clock edge
  task automatic set_lines(logic [PG_LINES-1:0] value, real phase = 0.37);
    @(posedge i_clk);
    last_t0 = cycle + 1;
    #(PERIOD * phase);
    o_pwr_good = value;
    if (&value) power_restored = 1;
  endtask

  task automatic power_up(real phase = 0.37);
    set_lines('1, phase);
  endtask

  task automatic power_fail(logic [PG_LINES-1:0] lines = 2'b01, real phase = 0.37);
    set_lines(o_pwr_good & ~lines, phase);
  endtask

  // One low pulse of a real number of cycles
  task automatic glitch(logic [PG_LINES-1:0] lines, real low_cycles, real phase = 0.37);
    logic [PG_LINES-1:0] held;
    @(posedge i_clk);
    #(PERIOD * phase);
    held = o_pwr_good;
    o_pwr_good = held & ~lines;
    #(PERIOD * low_cycles);
    o_pwr_good = held;
    if (&held) power_restored = 1;
  endtask

  // Random low pulses, each shorter than max_low cycles, with high gaps
  task automatic glitch_train(int pulses, real max_low, real min_gap, real max_gap);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      real low;
      real gap;
      logic [PG_LINES-1:0] lines;
      low   = max_low * (glitch_stream.range(1000, 1) / 1001.0);
      gap   = min_gap + (max_gap - min_gap) * (glitch_stream.range(1000, 0) / 1000.0);
      lines = PG_LINES'(glitch_stream.range(3, 1));
      #(PERIOD * (glitch_stream.range(997, 3) / 1000.0));
      o_pwr_good = o_pwr_good & ~lines;
      #(PERIOD * low);
      o_pwr_good = '1;
      power_restored = 1;
      #(PERIOD * gap);
    end
  endtask

  task automatic voltage(int level, int slope = 0, int floor = 0, int period = 16);
    vs_level  = level;
    vs_slope  = slope;
    vs_floor  = floor;
    vs_period = period;
    vs_enable = 1;
  endtask

  task automatic voltage_gap(int cycles);
    vs_gap = cycles;
  endtask

  task automatic bank(real capacitance, int current, int hold, real charge = 1.0);
    bank_cap     = capacitance;
    bank_current = current;
    bank_hold    = hold;
    bank_charge  = charge;
    bank_drop    = 0;
    bank_idle    = 0;
  endtask

  task automatic disturb(int noise, int pct = 0, int size = 400);
    bank_noise  = noise;
    glitch_pct  = pct;
    glitch_size = size;
  endtask

  // Bank droop of the cycle that this edge ends, ahead of the sample taken
  // at the same edge
  function automatic void bank_step();
    if (i_cap_load) load_cycles++;
    if (bank_cap <= 0) return;
    if (i_cap_load) begin
      bank_drop = bank_drop + bank_current / bank_cap;
      bank_idle = 0;
    end else if (bank_drop > 0) begin
      if (bank_idle >= bank_hold) begin
        bank_drop = bank_drop - bank_charge;
        if (bank_drop < 0) bank_drop = 0;
      end else begin
        bank_idle++;
      end
    end
  endfunction

  function automatic int sample_code();
    int code;
    bit glitch;
    code = $floor(real'(vs_level) - bank_drop);
    if (bank_noise > 0) code += int'(stream.range(2 * bank_noise, 0)) - bank_noise;
    glitch = 0;
    if (glitch_pct > 0 && stream.range(99, 0) < glitch_pct && $countones(glitch_history) < 2) begin
      glitch = 1;
      code += stream.range(1, 0) ? glitch_size : -glitch_size;
    end
    glitch_history = {glitch_history[2:0], glitch};
    if (code < 0) code = 0;
    if (code > 4095) code = 4095;
    return code;
  endfunction

  always @(posedge i_clk) begin
    bank_step();
    o_vs_valid <= 0;
    if (vs_enable) begin
      if (vs_gap > 0) begin
        vs_gap--;
      end else if (++vs_count >= vs_period) begin
        vs_count = 0;
        o_vs_valid <= 1;
        o_vs_data  <= 12'(sample_code());
        vs_samples++;
        vs_level = vs_level + vs_slope;
        if (vs_level < vs_floor) vs_level = vs_floor;
        if (vs_level > 4095) vs_level = 4095;
      end
    end
  end

endmodule
