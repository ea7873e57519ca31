// Capacitor health test and event log tests, included in tb_psb_top

localparam bit [15:0] REG_HEALTH_CAP = 16'h030;
localparam bit [15:0] REG_LOG_STATUS = 16'h0C0;
localparam bit [15:0] REG_LOG_DROPPED = 16'h0C4;
localparam bit [15:0] REG_LOG_CYCLE = 16'h0C8;
localparam bit [15:0] REG_LOG_POP = 16'h0D0;
localparam bit [15:0] REG_LOG_TIME = 16'h0D4;
localparam bit [15:0] REG_LOG_ARG = 16'h0D8;
localparam bit [15:0] REG_HEALTH_INTERVAL = 16'h21C;
localparam bit [15:0] REG_HEALTH_PULSE = 16'h220;
localparam bit [15:0] REG_HEALTH_SETTLE = 16'h224;
localparam bit [15:0] REG_HEALTH_CURRENT = 16'h228;
localparam bit [15:0] REG_CAP_MIN = 16'h22C;
localparam bit [15:0] REG_CAP_MAX = 16'h230;
localparam bit [15:0] REG_CAP_ALARM = 16'h234;
localparam bit [31:0] STATUS_HEALTH_BUSY = 32'h100;

// Health test monitor

health_cfg_t health_cfg;
vs_sample_t vs_seen[$];
logic cap_load_d;
logic health_busy_d;
logic irq_d;
longint unsigned load_rise;
longint unsigned load_last;
longint unsigned load_starts;
longint unsigned busy_last;
longint unsigned irq_rise;

always @(posedge clk) begin
  if (!rst_n) begin
    vs_seen.delete();
  end else if (vs_valid) begin
    vs_seen.push_back('{cycle, int'(vs_data)});
  end
  if (cap_load && !cap_load_d) begin
    load_rise = cycle;
    load_starts++;
  end
  if (cap_load) load_last = cycle;
  if (health_busy) busy_last = cycle;
  if (irq && !irq_d) irq_rise = cycle;
  cap_load_d <= cap_load;
  health_busy_d <= health_busy;
  irq_d <= irq;
end

// The load is low through reset, in the cycle of a qualified fault, and
// from the cycle after the mode leaves IDLE and ARMED
a_cap_load_reset :
assert property (@(posedge clk) !rst_n |-> !cap_load)
else tb_fail("o_cap_load high during reset");

`ifndef PSB_NETLIST
a_cap_load_fault :
assert property (@(posedge clk) disable iff (!rst_n) pwr_fault |-> !cap_load && !health_busy)
else tb_fail("o_cap_load or HEALTH_BUSY high in the cycle of the fault pulse");

a_cap_load_mode :
assert property (@(posedge clk) disable iff (!rst_n)
    cap_load |-> $past(top_mode == MODE_IDLE || top_mode == MODE_ARMED))
else tb_fail("o_cap_load high after the mode left IDLE and ARMED");

a_cap_load_busy :
assert property (@(posedge clk) disable iff (!rst_n) cap_load |-> health_busy)
else tb_fail("o_cap_load high without HEALTH_BUSY");
`endif

// Health steps

task automatic health_config(int pulse, int settle, int current, int cap_min = 0,
                             int cap_max = 'hFFFF, int cap_alarm = 0);
  health_cfg = '{16'(pulse), 16'(settle), 16'(current), 16'(cap_min), 16'(cap_max), 16'(cap_alarm)};
  u_apb.write(REG_HEALTH_PULSE, pulse);
  u_apb.write(REG_HEALTH_SETTLE, settle);
  u_apb.write(REG_HEALTH_CURRENT, current);
  u_apb.write(REG_CAP_MIN, cap_min);
  u_apb.write(REG_CAP_MAX, cap_max);
  u_apb.write(REG_CAP_ALARM, cap_alarm);
endtask

// Power and a flat bank, reset, and the filter loaded
task automatic health_bring_up(real capacitance, int current, int settle);
  u_pmic.voltage(3000);
  u_pmic.bank(capacitance, current, settle);
  u_pmic.disturb(0);
  bring_up();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
endtask

task automatic wait_load_rise(longint unsigned starts, int limit);
  longint unsigned start;
  start = cycle;
  while (load_starts == starts) begin
    @(posedge clk);
    if (cycle - start > limit) tb_fail($sformatf("no health test started in %0d cycles", limit));
  end
endtask

// One test from its first cycle to its result, checked against the model
// for a bank of the given capacitance
task automatic health_check_one(string label, real capacitance, int noise, int expect_kind,
                                ref int kept, ref int discarded, input bit check_irq = 0);
  longint unsigned start;
  health_result_t result;
  bit [31:0] previous;
  bit [31:0] value;
  int count;
  real tolerance;

  u_apb.read(REG_HEALTH_CAP, previous);
  wait_load_rise(load_starts, 200000);
  start = load_rise;
  while (cycle < start + health_cfg.pulse + health_cfg.settle + 40) @(posedge clk);
  result = model_health::predict(health_cfg, vs_seen, start);
  if (!result.valid) tb_error($sformatf("%s: fewer than five samples before a reading", label));

  if (load_last != start + health_cfg.pulse - 1)
    tb_error($sformatf(
             "%s: o_cap_load high from %0d to %0d, expected %0d cycles",
             label,
             start,
             load_last,
             health_cfg.pulse
             ));
  if (busy_last != result.result_cycle - 1)
    tb_error($sformatf(
             "%s: HEALTH_BUSY fell after cycle S + %0d, expected the result in S + %0d",
             label,
             busy_last - start,
             result.result_cycle - start
             ));
  if (check_irq && irq_rise != result.result_cycle + 2)
    tb_error($sformatf(
             "%s: interrupt rose in S + %0d, expected S + %0d",
             label,
             irq_rise - start,
             result.result_cycle + 2 - start
             ));

  if (result.kept) kept++;
  else discarded++;
  $display("%s: V1 %0d V2 %0d Q %0d (bank C %0.1f) %s%s", label, result.v1, result.v2, result.q,
           capacitance, result.kept ? "kept" : "discarded", result.alarm ? " with alarm" : "");
  if (expect_kind == 1 && !result.kept || expect_kind == 0 && result.kept)
    tb_error($sformatf("%s: the bank model did not give the outcome the test set up", label));

  u_apb.read(REG_HEALTH_CAP, value);
  if (result.kept) begin
    if (value != {1'b1, 15'h0, 16'(result.q)})
      tb_error($sformatf("%s: HEALTH_CAP %h, expected %0d valid", label, value, result.q));
    tolerance = model_health::tolerance(capacitance, health_cfg.current, health_cfg.pulse, noise);
    if (real'(result.q) > capacitance + tolerance || real'(result.q) < capacitance - tolerance)
      tb_error($sformatf(
               "%s: estimate %0d outside %0.1f +- %0.1f", label, result.q, capacitance, tolerance));
  end else if (value != previous) begin
    tb_error($sformatf("%s: HEALTH_CAP changed to %h by a discarded test", label, value));
  end
  read_event_count(EV_HEALTH_DONE, count);
  if (count != kept) tb_error($sformatf("%s: EVENT_COUNT21 %0d, expected %0d", label, count, kept));
  read_event_count(EV_HEALTH_DISCARD, count);
  if (count != discarded)
    tb_error($sformatf("%s: EVENT_COUNT22 %0d, expected %0d", label, count, discarded));
endtask

// Three banks within tolerance, an aged bank with the alarm, discarded
// readings, the interval and an interval of zero
task automatic test_health();
  real caps[] = '{1024.0, 700.0, 2000.0};
  int kept;
  int discarded;
  longint unsigned starts;
  longint unsigned result_at;
  int count;

  default_config();
  health_bring_up(1024.0, 256, 64);

  // interval zero: nothing starts
  u_apb.expect_read(REG_HEALTH_INTERVAL, 0);
  starts = load_starts;
  wait_cycles(20000);
  if (load_starts != starts) tb_error("a health test started with HEALTH_INTERVAL zero");
  u_apb.expect_read(REG_HEALTH_CAP, 0);
  u_apb.expect_read(REG_STATUS, 0, STATUS_HEALTH_BUSY);

  health_config(256, 64, 256);
  foreach (caps[index]) begin
    u_apb.write(REG_HEALTH_INTERVAL, 0);
    wait_cycles(500);
    u_pmic.bank(caps[index], 256, 64);
    u_apb.write(REG_HEALTH_INTERVAL, 1500);
    health_check_one($sformatf("bank %0.0f", caps[index]), caps[index], 0, 1, kept, discarded);
  end

  // the next test starts HEALTH_INTERVAL cycles after the result cycle
  result_at = busy_last + 1;
  wait_load_rise(load_starts, 5000);
  if (load_rise != result_at + 1500)
    tb_error($sformatf(
             "next test started %0d cycles after the result cycle, expected 1500",
             load_rise - result_at
             ));

  // a test already running finishes when the interval goes to zero, and
  // keeps its result
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  kept++;
  starts = load_starts;
  wait_cycles(400);
  if (busy_last != load_rise + 256 + 64 + 17)
    tb_error($sformatf(
             "a test running when the interval went to zero ended in S + %0d, expected S + 337",
             busy_last - load_rise
             ));
  wait_cycles(6000);
  if (load_starts != starts) tb_error("a health test started after the interval went to zero");

  // aged bank: alarm and its interrupt, with noise and glitches that the
  // medians take out. The settle time of 96 cycles puts five samples after
  // the load into the second median. With the three that 64 cycles
  // guarantee, one glitch among them can make a sample taken under the load
  // the median.
  u_pmic.bank(400.0, 256, 96);
  u_pmic.disturb(0, 10, 300);
  health_config(256, 96, 256, 100, 'hFFFF, 500);
  u_apb.write(REG_IRQ_ENABLE, 32'h0080_0000);
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  health_check_one("aged bank", 400.0, 0, 1, kept, discarded, 1);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h00A0_0000, 32'h00E0_0000);
  if (!irq) tb_error("no interrupt after HEALTH_ALARM");
  u_apb.write(REG_IRQ_STATUS, 32'h00E0_0000);
  wait_cycles(4);
  if (irq) tb_error("interrupt still high after IRQ_STATUS was cleared");

  // noisy bank: an estimate within the widened tolerance
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(600);
  u_pmic.bank(900.0, 256, 64);
  u_pmic.disturb(1);
  health_config(256, 64, 256);
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  health_check_one("noisy bank", 900.0, 1, -1, kept, discarded);

  // implausible: above CAP_MAX, discarded after the divider
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(600);
  u_pmic.bank(1024.0, 256, 64);
  u_pmic.disturb(0);
  health_config(256, 64, 256, 0, 900);
  u_apb.write(REG_IRQ_ENABLE, 32'h0040_0000);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  health_check_one("above CAP_MAX", 1024.0, 0, 0, kept, discarded, 1);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // a droop of under one code: Q above 0xFFFF or dV zero
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(600);
  u_pmic.bank(200000.0, 256, 64);
  health_config(256, 64, 256);
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  health_check_one("tiny droop", 200000.0, 0, 0, kept, discarded, 1);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // charger back on during the settle time: the bank recovers and dV <= 0
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(600);
  u_pmic.bank(1024.0, 256, 0, 100.0);
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  health_check_one("early recharge", 1024.0, 0, 0, kept, discarded, 1);

  // no load: P = 0 leaves dV at zero
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(600);
  u_pmic.bank(1024.0, 256, 64);
  health_config(0, 64, 256);
  starts = u_pmic.load_cycles;
  u_apb.write(REG_HEALTH_INTERVAL, 1200);
  wait_status(STATUS_HEALTH_BUSY, STATUS_HEALTH_BUSY, 4000);
  wait_cycles(200);
  if (u_pmic.load_cycles != starts) tb_error("o_cap_load rose with HEALTH_PULSE zero");
  read_event_count(EV_HEALTH_DISCARD, count);
  if (count != discarded + 1)
    tb_error($sformatf("pulse zero: EVENT_COUNT22 %0d, expected %0d", count, discarded + 1));
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  $display("health: %0d kept, %0d discarded", kept, discarded + 1);
endtask

// A fault in the middle of the load pulse: the load drops with the fault
// pulse, the dump seals, and qualification and the fence keep their bounds
task automatic test_health_fault();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned t0;
  longint unsigned ready_low;
  int count;
  int latency;
  longint unsigned starts;
  bit [31:0] cap_before;
  int done_before;
  int discard_before;

  default_config();
  u_pmic.voltage(3000);
  u_pmic.bank(1024.0, 256, 64);
  u_pmic.disturb(0);
  bring_up();
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  health_config(256, 64, 256);
  u_apb.write(REG_HEALTH_INTERVAL, 500);
  wait_sweep();
  arm();
  write_entries(30, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  for (int tag = 0; tag < 200; tag++) u_host.admit(TAGS - 1 - tag, 2 * tag);
  wait_load_rise(load_starts, 20000);
  u_apb.read(REG_HEALTH_CAP, cap_before);
  read_event_count(EV_HEALTH_DONE, done_before);
  read_event_count(EV_HEALTH_DISCARD, discard_before);
  wait_cycles(100);
  u_pmic.power_fail(2'b01, 0.4);
  t0 = u_pmic.last_t0;
  while (!fault_seen) begin
    @(posedge clk);
    if (cycle > t0 + 32 + 40) tb_fail("fault never qualified");
  end
  latency = int'(fault_cycle - 1 - t0);
  ready_low = fault_cycle;
  while (adm_ready) begin
    @(posedge clk);
    ready_low = cycle;
  end
  $display("fault at S + %0d: qualified at t0 + %0d, load low after S + %0d, fence %0d cycles",
           fault_cycle - load_rise, latency, load_last - load_rise, ready_low - fault_cycle);
  if (latency > 32 + 3) tb_error($sformatf("qualified at t0 + %0d, more than W + 3", latency));
  if (ready_low - fault_cycle > 3) tb_error("admission still open 3 cycles after the pulse");
  if (load_last >= fault_cycle) tb_error("o_cap_load high in or after the fault pulse cycle");
  if (busy_last >= fault_cycle) tb_error("HEALTH_BUSY high in or after the fault pulse cycle");

  starts = load_starts;
  wait_irq(400000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  u_apb.expect_read(REG_HEALTH_CAP, cap_before);
  read_event_count(EV_HEALTH_DONE, count);
  if (count != done_before) tb_error("an aborted test counted as HEALTH_DONE");
  read_event_count(EV_HEALTH_DISCARD, count);
  if (count != discard_before) tb_error("an aborted test counted as HEALTH_DISCARD");
  if (load_starts != starts) tb_error("o_cap_load rose again during the dump");
  u_host.drop_queues();
  check_against_model(entries, dump);
  if (seals_checked != 1) tb_error($sformatf("%0d seals seen on the channels", seals_checked));
endtask

// Reset in the middle of the pulse, an access in the first cycle after it,
// and a kept test afterwards
task automatic test_health_reset();
  int kept;
  int discarded;
  bit [31:0] value;
  bit error;
  longint unsigned starts;

  default_config();
  health_bring_up(1024.0, 256, 64);
  health_config(256, 64, 256);
  u_apb.write(REG_HEALTH_INTERVAL, 300);
  health_check_one("before reset", 1024.0, 0, 1, kept, discarded);

  wait_load_rise(load_starts, 5000);
  wait_cycles(50);
  @(posedge clk);
  rst_n <= 0;
  repeat (6) @(posedge clk);
  if (cap_load) tb_error("o_cap_load high during reset");
  fork
    begin
      @(posedge clk);
      rst_n <= 1;
      reset_end_cycle = cycle + 1;
      fault_seen = 0;
    end
    u_apb.access(0, REG_HEALTH_CAP, 0, 0, value, error, cycle + 1);
  join
  if (error || value != 0 || u_apb.wait_states != 0)
    tb_error($sformatf(
             "HEALTH_CAP read in the first cycle after reset: %h, error %0d, %0d wait states",
             value,
             error,
             u_apb.wait_states
             ));
  u_apb.expect_read(REG_HEALTH_INTERVAL, 0);
  u_apb.expect_read(REG_STATUS, 0, STATUS_HEALTH_BUSY);
  starts = load_starts;
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 4000);
  wait_cycles(2000);
  if (load_starts != starts) tb_error("a health test started after reset with the reset interval");

  // the bank recovers during the idle time, then a test runs normally
  kept = 0;
  discarded = 0;
  health_config(256, 64, 256);
  u_apb.write(REG_HEALTH_INTERVAL, 300);
  health_check_one("after reset", 1024.0, 0, 1, kept, discarded);
  u_apb.write(REG_HEALTH_INTERVAL, 0);
endtask

// Event log steps

bit [31:0] dump_energy;

task automatic pop_entry(output bit valid, output log_record_t entry);
  bit [31:0] value;
  u_apb.read(REG_LOG_POP, value);
  valid = value[31];
  entry = '{value[4:0], value[11:8], 0, 0};
  if (value[30:12] != 0 || value[7:5] != 0) tb_error($sformatf("LOG_POP %h has bits set outside its fields", value));
  if (!valid) begin
    if (value != 0) tb_error($sformatf("empty LOG_POP reads %h", value));
    return;
  end
  u_apb.read(REG_LOG_TIME, entry.stamp);
  u_apb.read(REG_LOG_ARG, entry.arg);
endtask

task automatic drain_log(ref log_record_t seen[$], input int limit = 200);
  bit valid;
  log_record_t entry;
  seen.delete();
  for (int index = 0; index < limit; index++) begin
    pop_entry(valid, entry);
    if (!valid) return;
    seen.push_back(entry);
  end
  tb_error($sformatf("log still not empty after %0d pops", limit));
endtask

function automatic string entry_text(log_record_t entry);
  return $sformatf("event %0d mode %0d time %0d arg %h", entry.code, entry.mode, entry.stamp,
                   entry.arg);
endfunction

// Setup cycle of a read posted at setup_edge, on the LOG_CYCLE scale
task automatic read_log_cycle(output bit [31:0] value, output longint unsigned setup);
  bit error;
  longint unsigned edge_at;
  edge_at = cycle + 2;
  u_apb.access(0, REG_LOG_CYCLE, 0, 0, value, error, edge_at);
  setup = edge_at + 1;
  if (error) tb_error("LOG_CYCLE read refused");
endtask

// A whole dump and resume, logged as the model lists it
task automatic test_log_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  model_resume expected_resume;
  log_expect_t expect_list;
  log_record_t seen[$];
  bit [31:0] value;
  bit [2:0] status;
  longint unsigned setup;
  longint unsigned sealed_at;
  longint unsigned last_stamp;
  bit [31:0] now;

  default_config();
  u_pmic.voltage(3000);
  u_pmic.bank(0, 256, 64);
  bring_up();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  dump_energy = psb_model::energy_of(12'd3000, 12'd1024, 16'd256);
  u_apb.expect_read(REG_ENERGY, dump_energy);
  u_apb.expect_read(REG_LOG_STATUS, 0);
  u_apb.expect_read(REG_LOG_POP, 0);
  read_log_cycle(value, setup);
  if (value != 32'(setup - reset_end_cycle))
    tb_error($sformatf(
             "LOG_CYCLE %0d in cycle %0d after reset, expected %0d",
             value,
             setup - reset_end_cycle,
             setup - reset_end_cycle
             ));

  // dump
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(24, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_irq(400000);
  sealed_at = cycle;
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(dump);

  // power return in SEALED, RELEASE, a refused RELEASE in IDLE, then resume
  u_pmic.power_up();
  wait_cycles(200);
  release_block();
  command(CMD_RELEASE, status);
  if (status != 1) tb_error($sformatf("RELEASE in IDLE answered %0d, expected BAD_MODE", status));
  scan.delete();
  pool_scan(scan);
  load_scan(scan);
  expected_resume = psb_model::predict_resume(store, scan, resume_config());
  start_resume();
  wait_resume_end(400000);
  u_apb.expect_read(REG_RESUME_STATUS, 32'(expected_resume.result), 32'h3);

  // the log against the model
  expect_list = dump_resume_events(dump_energy, dump.n, expected_resume.result,
                                   expected_resume.seal_copies);
  read_log_cycle(now, setup);
  u_apb.expect_read(REG_LOG_STATUS, expect_list.expected.size());
  drain_log(seen);
  u_apb.expect_read(REG_LOG_DROPPED, 0);
  if (seen.size() != expect_list.expected.size())
    tb_error($sformatf("%0d entries logged, expected %0d", seen.size(), expect_list.expected.size()));
  last_stamp = 0;
  foreach (seen[index]) begin
    log_record_t want;
    $display("log %0d: %s", index, entry_text(seen[index]));
    if (index >= expect_list.expected.size()) continue;
    want = expect_list.expected[index];
    if (seen[index].code != want.code ||
        seen[index].mode != want.mode && seen[index].mode != expect_list.alternate[index] ||
        (seen[index].arg & expect_list.arg_mask[index]) != (want.arg & expect_list.arg_mask[index]))
      tb_error($sformatf("log entry %0d: %s, expected %s", index, entry_text(seen[index]),
                         entry_text(want)));
    if (seen[index].stamp < last_stamp || seen[index].stamp > now)
      tb_error($sformatf("log entry %0d: timestamp %0d out of order", index, seen[index].stamp));
    last_stamp = seen[index].stamp;
  end
  if (seen.size() >= 4) begin
    if (seen[0].stamp != 32'(fault_cycle - reset_end_cycle))
      tb_error($sformatf("FAULT timestamp %0d, fault pulse at %0d", seen[0].stamp,
                         fault_cycle - reset_end_cycle));
    if (seen[1].stamp > 32'(sealed_at - reset_end_cycle))
      tb_error("SEALED timestamp after the interrupt");
    if (seen[2].stamp != seen[3].stamp) tb_error("RETURN and BOUNCE carry different timestamps");
  end
  u_apb.expect_read(REG_LOG_STATUS, 0);
endtask

// Runs the log model over the cycles from first to last, with the pulses
// and pop setup cycles given, and returns what each pop found
function automatic void log_model_run(model_event_log log, longint unsigned first,
                                      longint unsigned last, ref log_record_t pulses[longint][$],
                                      ref bit pops[longint], ref log_record_t popped[longint]);
  for (longint unsigned at = first; at <= last; at++) begin
    log_record_t now[$];
    log_record_t found;
    bit pop;
    pop = pops.exists(at);
    if (pulses.exists(at)) now = pulses[at];
    if (log.step(pop, now, found)) popped[at] = found;
  end
endfunction

// Health result at a cycle the test knows: both events of one cycle in
// order, a pop meeting each entry, the overflow and its drop count
task automatic test_log_cases();
  model_event_log log;
  log_record_t pulses[longint][$];
  bit pops[longint];
  log_record_t popped[longint];
  log_record_t seen[$];
  health_result_t result;
  longint unsigned start;
  longint unsigned result_at;
  longint unsigned base;
  bit [31:0] value;
  bit error;
  bit [2:0] status;
  int refused;
  int count;

  log = new();
  log.reset();
  default_config();
  health_bring_up(400.0, 256, 64);
  base = reset_end_cycle;
  health_config(256, 64, 256, 0, 'hFFFF, 500);

  // DONE and ALARM in one cycle, an empty-log pop in the cycle DONE enters
  u_apb.write(REG_HEALTH_INTERVAL, 400);
  wait_load_rise(load_starts, 20000);
  start = load_rise;
  result_at = start + 256 + 64 + 18;
  fork
    u_apb.access(0, REG_LOG_POP, 0, 0, value, error, result_at);
    begin
      bit [31:0] later;
      bit later_error;
      #1;
      u_apb.access(0, REG_LOG_STATUS, 0, 0, later, later_error, result_at + 2);
      if (later != 2) tb_error($sformatf("LOG_STATUS %0d in the third cycle after the result", later));
    end
  join
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  result = model_health::predict(health_cfg, vs_seen, start);
  if (!result.kept || !result.alarm || result.result_cycle != result_at)
    tb_fail("the aged bank did not give a kept test with an alarm");
  pulses[result_at] = '{'{EV_HEALTH_DONE, MODE_IDLE, 32'(result_at - base), 32'(result.q)},
                        '{EV_HEALTH_ALARM, MODE_IDLE, 32'(result_at - base), 32'(result.q)}};
  pops[result_at + 1] = 1;
  log_model_run(log, result_at, result_at + 4, pulses, pops, popped);
  if (value != 0 || popped.exists(result_at + 1))
    tb_error($sformatf("LOG_POP meeting the first entry of an empty log read %h", value));
  drain_log(seen);
  if (seen.size() != 2 || log.entries.size() != 2) begin
    tb_error($sformatf("%0d entries after the health result, model %0d", seen.size(),
                       log.entries.size()));
  end else begin
    foreach (seen[index])
      if (seen[index] != log.entries[index])
        tb_error($sformatf("entry %0d: %s, model %s", index, entry_text(seen[index]),
                           entry_text(log.entries[index])));
  end
  log.entries.delete();

  // overflow: refused commands past the 64 entries
  for (refused = 0; refused < 70; refused++) begin
    command(CMD_RELEASE, status);
    pulses.delete();
    pulses[0] = '{'{EV_CMD_REFUSED, MODE_IDLE, 0, 32'h11}};
    log_model_run(log, 0, 0, pulses, pops, popped);
    pops.delete();
    log_model_run(log, 1, 30, pulses, pops, popped);
  end
  u_apb.expect_read(REG_LOG_STATUS, 64);
  u_apb.expect_read(REG_LOG_DROPPED, log.dropped);
  read_event_count(EV_CMD_REFUSED, count);
  if (count != 70) tb_error($sformatf("EVENT_COUNT18 %0d after 70 refused commands", count));

  // a pop of the full log in the cycle DONE enters: DONE is taken and
  // ALARM, a cycle later, is dropped
  u_apb.write(REG_HEALTH_INTERVAL, 400);
  wait_load_rise(load_starts, 20000);
  start = load_rise;
  result_at = start + 256 + 64 + 18;
  u_apb.access(0, REG_LOG_POP, 0, 0, value, error, result_at);
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  result = model_health::predict(health_cfg, vs_seen, start);
  pulses.delete();
  pops.delete();
  popped.delete();
  pulses[result_at] = '{'{EV_HEALTH_DONE, MODE_IDLE, 32'(result_at - base), 32'(result.q)},
                        '{EV_HEALTH_ALARM, MODE_IDLE, 32'(result_at - base), 32'(result.q)}};
  pops[result_at + 1] = 1;
  log_model_run(log, result_at, result_at + 4, pulses, pops, popped);
  if (!value[31] || value[4:0] != EV_CMD_REFUSED)
    tb_error($sformatf("pop of the full log read %h", value));
  u_apb.expect_read(REG_LOG_STATUS, log.entries.size());
  u_apb.expect_read(REG_LOG_DROPPED, log.dropped);
  $display("log model: %0d entries, %0d dropped", log.entries.size(), log.dropped);
  drain_log(seen);
  if (seen.size() != log.entries.size())
    tb_error($sformatf("%0d entries drained, model %0d", seen.size(), log.entries.size()));
  foreach (seen[index]) begin
    if (index >= log.entries.size()) break;
    if (seen[index].code != log.entries[index].code || seen[index].mode != log.entries[index].mode ||
        seen[index].arg != log.entries[index].arg ||
        log.entries[index].code != EV_CMD_REFUSED && seen[index].stamp != log.entries[index].stamp)
      tb_error($sformatf("entry %0d: %s, model %s", index, entry_text(seen[index]),
                         entry_text(log.entries[index])));
    if (index > 0 && seen[index].stamp <= seen[index-1].stamp)
      tb_error($sformatf("entry %0d: timestamp not after the one before", index));
  end

  // LOG_DROPPED clears on any write, then reads zero
  u_apb.write(REG_LOG_DROPPED, 0);
  u_apb.expect_read(REG_LOG_DROPPED, 0);
  u_apb.expect_read(REG_LOG_POP, 0);
endtask

// Every event the testbench can provoke raises the interrupt through its
// own enable bit and no other
task automatic irq_step(int event_id, int limit);
  longint unsigned start;
  bit [31:0] value;
  start = cycle;
  while (!irq) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      tb_error($sformatf("event %0d: no interrupt in %0d cycles", event_id, limit));
      break;
    end
  end
  u_apb.read(REG_IRQ_STATUS, value);
  if (!value[event_id]) tb_error($sformatf("event %0d: IRQ_STATUS %h", event_id, value));
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  wait_cycles(3);
  if (irq) tb_error($sformatf("event %0d: interrupt high after IRQ_STATUS was cleared", event_id));
  $display("event %0d raised the interrupt after %0d cycles", event_id, cycle - start);
endtask

task automatic enable_only(int event_id);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << event_id);
  wait_cycles(3);
  if (irq) tb_error($sformatf("interrupt high with only event %0d enabled and nothing pending", event_id));
endtask

task automatic test_log_irq();
  int used[$];
  bit [2:0] status;
  bit [31:0] value;
  bit [39:0] base;

  default_config();
  health_bring_up(400.0, 256, 64);
  u_apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'h1FFF_FFFF);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_apb.write(REG_IRQ_ENABLE, 0);

  // an event with its enable off sets IRQ_STATUS and raises nothing
  command(CMD_RELEASE, status);
  wait_cycles(4);
  if (irq) tb_error("interrupt with every enable off");
  u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED);

  enable_only(EV_CMD_REFUSED);
  command(CMD_RELEASE, status);
  irq_step(EV_CMD_REFUSED, 100);

  // health results
  health_config(256, 64, 256, 0, 'hFFFF, 500);
  enable_only(EV_HEALTH_DONE);
  u_apb.write(REG_HEALTH_INTERVAL, 300);
  irq_step(EV_HEALTH_DONE, 20000);
  enable_only(EV_HEALTH_ALARM);
  irq_step(EV_HEALTH_ALARM, 20000);
  health_config(256, 64, 256, 0, 100, 0);
  enable_only(EV_HEALTH_DISCARD);
  irq_step(EV_HEALTH_DISCARD, 20000);
  u_apb.write(REG_HEALTH_INTERVAL, 0);
  wait_cycles(500);

  // stale voltage
  u_apb.write(REG_STALE_TIMEOUT, 200);
  enable_only(EV_STALE);
  u_pmic.voltage_gap(400);
  irq_step(EV_STALE, 2000);
  wait_cycles(300);

  // host and flush protocol errors
  write_config();
  u_apb.write(REG_SHED_BUDGET, 400);
  u_apb.write(REG_QUIESCE_BUDGET, 400);
  load_pool();
  wait_sweep();
  arm();
  enable_only(EV_HOST_PROTOCOL);
  u_host.abandon(77);
  irq_step(EV_HOST_PROTOCOL, 200);
  enable_only(EV_FLUSH_PROTOCOL);
  u_host.flush(FLUSH_DONE, 5);
  irq_step(EV_FLUSH_PROTOCOL, 200);

  // fault, shed and quiesce time-outs, a DRAM error, seal, return and
  // bounce, each enabled before it can happen
  write_entries(10, -1, used);
  u_host.wait_idle();
  base = cfg.cache_base + 40'(used[3]) * SLOT_BYTES + 40'h100;
  dram_errors.push_back('{base, base});
  u_pm.set_all(-1);
  u_host.quiesce_delay = 100000;
  enable_only(EV_FAULT);
  u_pmic.power_fail(2'b01);
  irq_step(EV_FAULT, 200);
  enable_only(EV_SHED_TIMEOUT);
  irq_step(EV_SHED_TIMEOUT, 1000);
  enable_only(EV_QUIESCE_TIMEOUT);
  irq_step(EV_QUIESCE_TIMEOUT, 1000);
  enable_only(EV_DRAM_ERROR);
  irq_step(EV_DRAM_ERROR, 100000);
  enable_only(EV_SEALED);
  irq_step(EV_SEALED, 400000);
  enable_only(EV_RETURN);
  u_pmic.power_up();
  irq_step(EV_RETURN, 200);
  u_apb.read(REG_IRQ_STATUS, value);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);

  // the bounce pulses with the return, so a second return provokes it
  u_pm.set_all(10);
  u_host.quiesce_delay = 30;
  release_block();
  u_host.open = 0;
  u_pmic.power_fail(2'b01);
  wait_cycles(200);
  enable_only(EV_BOUNCE);
  u_pmic.power_up();
  irq_step(EV_BOUNCE, 200);

  // resume
  scan.delete();
  pool_scan(scan);
  load_scan(scan);
  enable_only(EV_RESUME_DONE);
  start_resume();
  irq_step(EV_RESUME_DONE, 400000);
  u_apb.write(REG_IRQ_ENABLE, 0);
endtask
