// Interrupts of the dump, chain and resume events, and power returns
// before the freeze of a repeat dump, included in tb_psb_top

// Interrupt line history

typedef struct {
  longint unsigned at;
  bit level;
} irq_change_t;

irq_change_t irq_changes[$];
logic irq_level_seen;

always @(posedge clk) begin
  if (irq !== irq_level_seen) begin
    irq_changes.push_back('{cycle, irq === 1'b1});
    irq_level_seen = irq;
  end
end

function automatic bit irq_at(longint unsigned at);
  bit level;
  level = 0;
  foreach (irq_changes[index]) begin
    if (irq_changes[index].at > at) break;
    level = irq_changes[index].level;
  end
  return level;
endfunction

// DUMP_PAGES as polled during a run: the value a read returned, and the
// cycles between which its setup cycle fell
typedef struct {
  longint unsigned from;
  longint unsigned till;
  bit [31:0] value;
} page_sample_t;

page_sample_t page_samples[$];
bit page_poll_on;
bit irq_clear_on;
bit [31:0] irq_status_seen;
bit irq_helpers_started;
log_record_t irq_seen_last[$];

task automatic page_poller();
  forever begin
    longint unsigned from;
    bit [31:0] value;
    @(posedge clk);
    if (!page_poll_on) continue;
    from = cycle;
    u_apb.read(REG_DUMP_PAGES, value);
    if (page_poll_on) page_samples.push_back('{from, cycle, value});
  end
endtask

// With the interrupt enabled, IRQ_STATUS is read and cleared whenever the
// line is high, so that every later event can raise it again
task automatic irq_clearer();
  forever begin
    bit [31:0] value;
    @(posedge clk);
    if (!irq_clear_on || !irq) continue;
    u_apb.read(REG_IRQ_STATUS, value);
    irq_status_seen |= value;
    if (value != 0) u_apb.write(REG_IRQ_STATUS, value);
  end
endtask

// What the log entries of one event must show
typedef enum int {
  ARG_VALUE,
  ARG_PAGES,
  ARG_RESUME
} arg_kind_e;

typedef struct {
  int        code;
  bit [15:0] modes;
  bit [31:0] field;
  arg_kind_e kind;
  bit [31:0] first;
  bit [31:0] second;
  int        count;
} irq_target_t;

function automatic bit [15:0] mode_set(int first, int last = -1);
  bit [15:0] set;
  set = 0;
  if (last < 0) last = first;
  for (int mode = first; mode <= last; mode++) set[mode] = 1;
  return set;
endfunction

function automatic irq_target_t target(int code, bit [15:0] modes, bit [31:0] field,
                                       arg_kind_e kind, bit [31:0] first = 0,
                                       bit [31:0] second = 0, int count = -1);
  return '{code, modes, field, kind, first, (kind == ARG_VALUE && second == 0) ? first : second,
           count};
endfunction

// Clean log, line history and helpers before the events of a run
task automatic irq_prepare(bit enabled, irq_target_t targets[$]);
  bit [31:0] mask;
  mask = 0;
  foreach (targets[index]) mask[targets[index].code] = 1;
  if (!irq_helpers_started) begin
    irq_helpers_started = 1;
    fork
      page_poller();
      irq_clearer();
    join_none
  end
  u_apb.write(REG_IRQ_ENABLE, enabled ? mask : 0);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  wait_cycles(4);
  irq_changes.delete();
  irq_level_seen = irq;
  irq_changes.push_back('{cycle, irq === 1'b1});
  page_samples.delete();
  irq_status_seen = 0;
  irq_clear_on = enabled;
  page_poll_on = 1;
endtask

// DUMP_PAGES bounds at a pulse cycle from the polled reads. The register
// only grows from reset to the seal, so every read set up before the pulse
// gives a lower bound and every read set up after it an upper bound.
function automatic void pages_at(longint unsigned pulse, output bit [31:0] low,
                                 output bit [31:0] high, output bit bounded);
  low = 0;
  high = 32'hFFFF_FFFF;
  bounded = 0;
  foreach (page_samples[index]) begin
    if (page_samples[index].till <= pulse && page_samples[index].value > low)
      low = page_samples[index].value;
    if (page_samples[index].from >= pulse && page_samples[index].value < high) begin
      high = page_samples[index].value;
      bounded = 1;
    end
  end
endfunction

// The log, the status bits and the line against the targets of a run
task automatic irq_check(string label, bit enabled, irq_target_t targets[$]);
  log_record_t seen[$];
  bit [31:0] mask;
  bit [31:0] status;
  bit [31:0] events;
  bit [31:0] recorded;
  longint unsigned pulses[$];
  longint unsigned first_pulse;
  int rises;

  irq_clear_on = 0;
  page_poll_on = 0;
  wait_cycles(80);
  mask = 0;
  foreach (targets[index]) mask[targets[index].code] = 1;
  u_apb.read(REG_IRQ_STATUS, status);
  u_apb.read(REG_EVENT_STATUS, events);
  recorded = status | irq_status_seen;
  drain_log(seen);
  irq_seen_last = seen;
  u_apb.expect_read(REG_LOG_DROPPED, 0);
  foreach (seen[index]) $display("%s: log %0d: %s", label, index, entry_text(seen[index]));

  foreach (targets[index]) begin
    irq_target_t want;
    int found;
    int count;
    want  = targets[index];
    found = 0;
    foreach (seen[entry]) begin
      bit [31:0] arg;
      bit arg_ok;
      longint unsigned pulse;
      if (seen[entry].code != want.code) continue;
      found++;
      arg = seen[entry].arg;
      pulse = reset_end_cycle + seen[entry].stamp;
      pulses.push_back(pulse);
      if (!want.modes[seen[entry].mode])
        tb_error($sformatf("%s: event %0d logged in mode %0d, expected one of %b", label,
                           want.code, seen[entry].mode, want.modes));
      arg_ok = (arg & ~want.field) == 0;
      case (want.kind)
        ARG_VALUE: arg_ok &= arg == want.first || arg == want.second;
        ARG_PAGES: begin
          bit [31:0] low;
          bit [31:0] high;
          bit bounded;
          pages_at(pulse, low, high, bounded);
          if (!bounded)
            tb_error($sformatf("%s: event %0d, no DUMP_PAGES read after its pulse", label,
                               want.code));
          arg_ok &= arg >= low && arg <= high;
          $display("%s: event %0d argument %0d, DUMP_PAGES between %0d and %0d at the pulse",
                   label, want.code, arg, low, high);
        end
        ARG_RESUME: arg_ok &= (arg[1:0] == 0 || arg[1:0] == 3) && arg[2] == 0 && arg[7:4] == 0;
        default: ;
      endcase
      if (!arg_ok)
        tb_error($sformatf("%s: event %0d logged with argument %h, expected %h or %h under %h",
                           label, want.code, arg, want.first, want.second, want.field));
    end
    if (found == 0) tb_error($sformatf("%s: event %0d not logged", label, want.code));
    if (want.count >= 0 && found != want.count)
      tb_error($sformatf("%s: event %0d logged %0d times, expected %0d", label, want.code, found,
                         want.count));
    read_event_count(want.code, count);
    if (count != found)
      tb_error($sformatf("%s: EVENT_COUNT%0d reads %0d, %0d logged", label, want.code, count,
                         found));
    if (!events[want.code])
      tb_error($sformatf("%s: EVENT_STATUS %h misses event %0d", label, events, want.code));
    if (!recorded[want.code])
      tb_error($sformatf("%s: IRQ_STATUS never showed event %0d", label, want.code));
  end

  // enabled: high two cycles after every pulse, and no rise without one.
  // Disabled: never high.
  rises = 0;
  if (enabled) begin
    first_pulse = '1;
    foreach (pulses[index]) begin
      if (pulses[index] < first_pulse) first_pulse = pulses[index];
      if (!irq_at(pulses[index] + 2))
        tb_error($sformatf("%s: o_irq low two cycles after a pulse in cycle %0d", label,
                           pulses[index]));
    end
    if (pulses.size() != 0 && irq_at(first_pulse + 1))
      tb_error($sformatf("%s: o_irq high before the first enabled event", label));
    foreach (irq_changes[index]) begin
      bit explained;
      if (index == 0 || !irq_changes[index].level) continue;
      rises++;
      explained = 0;
      foreach (pulses[pulse]) if (pulses[pulse] + 2 == irq_changes[index].at) explained = 1;
      if (!explained)
        tb_error($sformatf("%s: o_irq rose in cycle %0d with no enabled event two cycles before",
                           label, irq_changes[index].at));
    end
  end else begin
    foreach (irq_changes[index]) begin
      if (irq_changes[index].level) begin
        tb_error($sformatf("%s: o_irq high in cycle %0d with IRQ_ENABLE zero", label,
                           irq_changes[index].at));
        break;
      end
    end
    if ((status & mask) != mask)
      tb_error($sformatf("%s: IRQ_STATUS %h, expected bits %h set", label, status, mask));
  end
  $display("[%0d] %s: %0d target pulses, interrupt %s, %0d rises", cycle, label, pulses.size(),
           enabled ? "enabled" : "disabled", rises);
  u_apb.write(REG_IRQ_ENABLE, 0);
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

// Scenarios, each from a fresh reset

typedef enum int {
  RUN_CLASS_CUT,
  RUN_BUDGETS,
  RUN_NO_ROOM,
  RUN_PROGRAM_FAILS,
  RUN_REPEAT,
  RUN_RESUME_STOP
} irq_run_e;

// Programs of the run before are forgotten, so that the seal checks count
// the pages of this run only
task automatic dump_knobs();
  u_pm.set_all(10);
  u_host.quiesce_delay = 30;
  fail_rules.delete();
  progs.delete();
  seal_data.delete();
  programs_outstanding = 0;
endtask

// Class cut: energy for 12 of 40 entries
task automatic irq_class_cut(bit enabled, string label);
  irq_target_t targets[$];
  int used[$];
  model_entry_t entries[$];
  model_entry_t by_class[CLASSES][$];
  model_dump dump;
  bit [31:0] energy;
  bit [31:0] cut_arg;
  bit found;

  default_config();
  cfg.generation = 300;
  u_pmic.voltage(1800);
  bring_up();
  settle_energy(1800, energy);
  reserve_for(12, energy, 20000);
  write_config();
  load_pool();
  targets.push_back(target(EV_CLASS_CUT, mode_set(MODE_DRAIN), 32'h0003_1FFF, ARG_VALUE, 0, 0, 1));
  irq_prepare(enabled, targets);
  wait_sweep();
  arm();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_SEALED, 600000);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(dump);
  if (!dump.class_cut) tb_error($sformatf("%s: the model does not cut this dump", label));

  // the first entry in drain order that the energy rule skipped
  foreach (entries[index]) by_class[entries[index].class_id].push_back(entries[index]);
  found = 0;
  for (int class_id = 0; class_id < CLASSES && !found; class_id++) begin
    by_class[class_id].sort() with (item.stamp);
    foreach (by_class[class_id][index]) begin
      if (dump.status[by_class[class_id][index].entry] == ST_SKIPPED) begin
        cut_arg = (32'(class_id) << 16) | 32'(by_class[class_id][index].entry);
        found = 1;
        break;
      end
    end
  end
  targets[0].first  = cut_arg;
  targets[0].second = cut_arg;
  irq_check(label, enabled, targets);
endtask

// DRAIN, JOURNAL and SEAL budgets too short for 200 entries and a journal
// tail of two pages
task automatic irq_budgets(bit enabled, string label);
  irq_target_t targets[$];
  int used[$];

  default_config();
  cfg.generation = 310;
  bring_up();
  write_config();
  u_apb.write(REG_DRAIN_BUDGET, 100);
  u_apb.write(REG_JOURNAL_BUDGET, 1);
  u_apb.write(REG_SEAL_BUDGET, 1);
  load_pool();
  targets.push_back(target(EV_DRAIN_TIMEOUT, mode_set(MODE_DRAIN), 32'h1FFF, ARG_PAGES, 0, 0, 1));
  targets.push_back(target(EV_JOURNAL_TIMEOUT, mode_set(MODE_JOURNAL), 32'h1FFF, ARG_PAGES, 0, 0,
                           1));
  targets.push_back(target(EV_SEAL_TIMEOUT, mode_set(MODE_SEAL), 32'h1FFF, ARG_PAGES, 0, 0, 1));
  irq_prepare(enabled, targets);
  wait_sweep();
  arm();
  write_entries(200, -1, used);
  u_host.wait_idle();
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_SEALED, 1000000);
  irq_check(label, enabled, targets);
endtask

// Pool of two blocks of two pages: every data page and the journal are
// cut for space
task automatic irq_no_room(bit enabled, string label);
  irq_target_t targets[$];
  int used[$];
  model_entry_t entries[$];
  model_dump dump;

  default_config();
  cfg.generation = 320;
  pages_per_block = 2;
  bring_up();
  write_config();
  load_min_pool();
  targets.push_back(target(EV_POOL_EXHAUSTED, mode_set(MODE_DRAIN), 32'h1FFF, ARG_PAGES, 0, 0, 1));
  targets.push_back(target(EV_JOURNAL_TRUNC, mode_set(MODE_DRAIN, MODE_JOURNAL), 32'h1FFF,
                           ARG_PAGES, 0, 0, 1));
  irq_prepare(enabled, targets);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_SEALED, 1000000);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (!dump.pool_exhausted || !dump.journal_truncated)
    tb_error($sformatf("%s: the model does not cut both the data pages and the journal", label));
  irq_check(label, enabled, targets);
endtask

// One block per die: data page 1 fails on four dies and is not placed, and
// the seal fails on four more. Every failed block retires its die.
task automatic irq_program_fails(bit enabled, string label);
  irq_target_t targets[$];
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  bit [31:0] pages;

  default_config();
  cfg.generation = 330;
  pool_blocks = 1;
  bring_up();
  write_config();
  load_pool();
  wait_sweep();
  arm();
  write_entries(24, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  targets.push_back(target(EV_SEAL_FAIL, mode_set(MODE_SEAL, MODE_SEALED), 32'h1FFF, ARG_VALUE,
                           dump.n, dump.n, 1));
  targets.push_back(target(EV_PROG_FAIL, mode_set(MODE_DRAIN, MODE_SEALED), 0, ARG_VALUE, 0, 0, 8));
  targets.push_back(target(EV_DIE_RETIRED, mode_set(MODE_DRAIN, MODE_SEALED), 0, ARG_VALUE));
  targets.push_back(target(EV_PAGE_UNPLACED, mode_set(MODE_DRAIN, MODE_SEALED), 32'hFFF, ARG_VALUE,
                           1, dump.n));
  irq_prepare(enabled, targets);
  fail_rules.push_back('{cfg.generation, 1, PT_DATA, 4, FAIL_DAMAGED});
  fail_rules.push_back('{cfg.generation, -1, PT_SEAL, 8, FAIL_DAMAGED});
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_SEALED, 1000000);
  fail_rules.delete();
  u_apb.read(REG_DUMP_PAGES, pages);
  if (pages != dump.n) tb_error($sformatf("%s: DUMP_PAGES %0d, the model has N = %0d", label, pages,
                                          dump.n));
  u_apb.expect_read(REG_STATUS, STATUS_SEAL_FAILED, STATUS_SEAL_FAILED);
  irq_check(label, enabled, targets);
endtask

// Repeat dump from SEALED, then one refused at its freeze because the
// minimal pool is used up
task automatic irq_repeat(bit enabled, string label);
  irq_target_t targets[$];
  int used[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;

  default_config();
  cfg.generation = 340;
  pages_per_block = 4;
  bring_up();
  write_config();
  load_min_pool();
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_SEALED, 1000000);
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(first, label);
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  if (!second.refused) tb_error($sformatf("%s: the model lets the repeat dump go on", label));
  power_return();

  targets.push_back(target(EV_REPEAT_DUMP, mode_set(MODE_SHED) | mode_set(MODE_SEALED), 32'h1FFF,
                           ARG_VALUE, first.n, first.n, 1));
  targets.push_back(target(EV_REPEAT_REFUSED, mode_set(MODE_QUIESCE) | mode_set(MODE_SEALED), 0,
                           ARG_VALUE, 0, 0, 1));
  irq_prepare(enabled, targets);
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 200000, label);
  wait_mode(MODE_SEALED, 200000);
  expect_no_pages(first.generation + 1, label);
  irq_check(label, enabled, targets);
endtask

// A fault stops RESUME in pass 1
task automatic irq_resume_stop(bit enabled, string label);
  irq_target_t targets[$];
  model_dump dump;

  default_config();
  cfg.generation = 350;
  dump_for_resume(dump);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  targets.push_back(target(EV_RESUME_STOPPED, mode_set(MODE_IDLE, MODE_RESUME), 32'hFF, ARG_RESUME,
                           0, 0, 1));
  irq_prepare(enabled, targets);
  reads_issued = 0;
  start_resume();
  while (reads_issued < 12) @(posedge clk);
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  wait_resume_end(200000);
  u_apb.expect_read(REG_RESUME_STATUS, 3, 32'h7);
  irq_check(label, enabled, targets);
endtask

task automatic test_log_irq_more();
  irq_run_e runs[] = '{RUN_CLASS_CUT, RUN_BUDGETS, RUN_NO_ROOM, RUN_PROGRAM_FAILS, RUN_REPEAT,
                       RUN_RESUME_STOP};
  foreach (runs[index]) begin
    for (int enabled = 0; enabled < 2; enabled++) begin
      string label;
      label = $sformatf("%s %s", runs[index].name(), enabled ? "enabled" : "disabled");
      dump_knobs();
      case (runs[index])
        RUN_CLASS_CUT: irq_class_cut(enabled, label);
        RUN_BUDGETS: irq_budgets(enabled, label);
        RUN_NO_ROOM: irq_no_room(enabled, label);
        RUN_PROGRAM_FAILS: irq_program_fails(enabled, label);
        RUN_REPEAT: irq_repeat(enabled, label);
        RUN_RESUME_STOP: irq_resume_stop(enabled, label);
        default: ;
      endcase
    end
  end
endtask

// Power returns before the freeze of a repeat dump

// Mode changes and the quiesce handshake, by cycle
longint unsigned drain_entered;
longint unsigned quiesce_ack_rise;
longint unsigned quiesce_ack_fall;
bit fence_watch;
bit flush_watch;
mode_e mode_last;
logic quiesce_ack_last;

always @(posedge clk) begin
  if (top_mode == MODE_DRAIN && mode_last != MODE_DRAIN) drain_entered = cycle;
  if (quiesce_ack && !quiesce_ack_last) quiesce_ack_rise = cycle;
  if (!quiesce_ack && quiesce_ack_last) quiesce_ack_fall = cycle;
  if (rst_n && fence_watch && top_mode == MODE_FENCE)
    tb_error("a repeat dump entered FENCE");
  if (rst_n && flush_watch && fl_ready && top_mode != MODE_IDLE)
    tb_error($sformatf("flush ready high in mode %0d of a repeat dump from IDLE", top_mode));
  mode_last = top_mode;
  quiesce_ack_last = quiesce_ack;
end

function automatic bit ack_high_at(longint unsigned at);
  return quiesce_ack_rise <= at && !(quiesce_ack_fall > quiesce_ack_rise && quiesce_ack_fall <= at);
endfunction

typedef enum int {
  HIT_FENCE,
  HIT_SHED,
  HIT_QUIESCE,
  HIT_FREEZE,
  HIT_DRAIN
} return_hit_e;

// After an aborted dump the registers still show the chain up to the last
// sealed dump
task automatic expect_chain_registers(model_dump chain, string label);
  bit [31:0] value;
  u_apb.read(REG_DUMP_PERSISTED, value);
  if (value != chain.persisted)
    tb_error($sformatf("%s: DUMP_PERSISTED %0d, the chain has %0d", label, value, chain.persisted));
  u_apb.read(REG_DUMP_SKIPPED, value);
  if (value != chain.skipped)
    tb_error($sformatf("%s: DUMP_SKIPPED %0d, the chain has %0d", label, value, chain.skipped));
  u_apb.read(REG_DUMP_POISONED, value);
  if (value != chain.poisoned)
    tb_error($sformatf("%s: DUMP_POISONED %0d, the chain has %0d", label, value, chain.poisoned));
  u_apb.read(REG_DUMP_PAGES, value);
  if (value != chain.n)
    tb_error($sformatf("%s: DUMP_PAGES %0d, the chain has N = %0d", label, value, chain.n));
  u_apb.read(REG_DUMP_LINKS, value);
  if (value != chain.dump_links_word())
    tb_error($sformatf("%s: DUMP_LINKS %h, the chain gives %h", label, value,
                       chain.dump_links_word()));

  u_apb.read(REG_DUMP_GENERATION, value);
  if (value != chain.generation)
    tb_error($sformatf("%s: DUMP_GENERATION %0d, the chain has %0d", label, value,
                       chain.generation));
  expect_incomplete(chain.incomplete(), label);
endtask

function automatic void return_summary(string label, int hits[5]);
  string names[5] = '{"FENCE", "SHED", "QUIESCE before the acknowledgment", "the freeze",
                      "DRAIN or later"};
  foreach (hits[index]) $display("%s: %0d returns in %s", label, hits[index], names[index]);
endfunction

// Faults after the chain's last dump, each with the power back a little
// later than the one before, until a return falls in DRAIN and the dump
// goes on to its seal. Returns before DRAIN abort to the start mode: SEALED
// or IDLE for a repeat dump, ARMED for the first dump after an ARM.
task automatic return_sweep(model_dump chain, mode_e origin, bit [31:0] generation, string label,
                            ref int hits[5]);
  longint unsigned delay;
  int attempt;
  bit sealed;
  int dumps_before;
  bit from_idle;
  bit repeat_dump;

  from_idle = (origin == MODE_IDLE);
  repeat_dump = (origin != MODE_ARMED);

  read_event_count(EV_REPEAT_DUMP, dumps_before);
  delay = 0;
  attempt = 0;
  sealed = 0;
  while (!sealed) begin
    log_record_t seen[$];
    log_record_t returned;
    int returns;
    longint unsigned pulse;
    longint unsigned start;
    return_hit_e hit;
    mode_e after;
    string step;

    step = $sformatf("%s, power back %0d cycles after the fault", label, delay);
    drain_log(seen);
    fault_qualified();
    fence_watch = repeat_dump;
    flush_watch = from_idle;
    wait_cycles(int'(delay));
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);
    start = cycle;
    while (top_mode inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE}) begin
      @(posedge clk);
      if (cycle - start > 200000) tb_fail($sformatf("%s: the dump stays in mode %0d", step,
                                                    top_mode));
    end
    after = top_mode;
    fence_watch = 0;
    flush_watch = 0;

    // where the return was qualified, from its log entry
    wait_cycles(60);
    drain_log(seen);
    returns = 0;
    foreach (seen[index]) begin
      if (seen[index].code == EV_RETURN) begin
        returned = seen[index];
        returns++;
      end
    end
    if (returns != 1) begin
      tb_error($sformatf("%s: %0d RETURN entries logged", step, returns));
      break;
    end
    pulse = reset_end_cycle + returned.stamp;
    case (returned.mode)
      MODE_FENCE: hit = HIT_FENCE;
      MODE_SHED: hit = HIT_SHED;
      MODE_QUIESCE: hit = ack_high_at(pulse) ? HIT_FREEZE : HIT_QUIESCE;
      MODE_DRAIN, MODE_JOURNAL, MODE_SEAL: hit = HIT_DRAIN;
      default: begin
        tb_error($sformatf("%s: RETURN logged in mode %0d", step, returned.mode));
        break;
      end
    endcase
    hits[hit]++;
    $display("[%0d] %s: return in %s (cycle %0d, DRAIN entered in %0d), then mode %0d", cycle,
             step, hit.name(), pulse, drain_entered, after);

    if (hit == HIT_DRAIN) begin
      // from DRAIN on only logged, and the dump is sealed
      if (after == origin) tb_error($sformatf("%s: a return in DRAIN aborted the dump", step));
      sealed = 1;
    end else begin
      // the abort: back to the start mode, nothing written
      if (after != origin) begin
        // a return in the last cycle before DRAIN still aborts
        if (drain_entered == pulse + 1)
          tb_error($sformatf("%s: DRAIN entered in the cycle after the return", step));
        else tb_error($sformatf("%s: mode %0d after a return before DRAIN", step, after));
        sealed = 1;
      end else begin
        int dumps;
        wait_cycles(20);
        u_apb.expect_read(REG_STATUS, origin, 32'hF);
        if (!repeat_dump) begin
          // a first dump reopens admission and drops both requests
          if (!adm_ready) tb_error($sformatf("%s: admission closed after the abort", step));
          if (shed_req != 0 || quiesce_req)
            tb_error($sformatf("%s: shed %h or quiesce %0d still requested in ARMED", step,
                               shed_req, quiesce_req));
        end else begin
          if (adm_ready) tb_error($sformatf("%s: admission open after the abort", step));
          if (from_idle) begin
            if (shed_req != 0 || quiesce_req)
              tb_error($sformatf("%s: shed %h or quiesce %0d still requested in IDLE", step,
                                 shed_req, quiesce_req));
            if (!fl_ready) tb_error($sformatf("%s: flush events not taken after the abort", step));
          end else if (shed_req != shed_mask || !quiesce_req) begin
            tb_error($sformatf("%s: shed %h or quiesce %0d dropped in SEALED", step, shed_req,
                               quiesce_req));
          end
        end
        expect_no_pages(generation, step);
        expect_chain_registers(chain, step);
        read_event_count(EV_REPEAT_DUMP, dumps);
        if (dumps != dumps_before + (repeat_dump ? attempt + 1 : 0))
          tb_error($sformatf("%s: REPEAT_DUMP counted %0d times, expected %0d", step, dumps,
                             dumps_before + (repeat_dump ? attempt + 1 : 0)));
        if (!repeat_dump) reopen_checks();
      end
    end
    attempt++;
    delay += (delay < 256) ? 1 : delay / 16;
    if (delay > 40000) tb_fail($sformatf("%s: no return reached DRAIN", label));
  end
endtask

// From SEALED, where the shed and quiesce acknowledgments are still high,
// so the repeat dump goes through SHED at once and waits in QUIESCE for the
// freeze only. G keeps 12 of 40 entries, and a debounce window of one
// cycle lets a return qualify a few cycles after the line rises. After G + 1
// the block is armed again and the first dump of the new chain gets the
// same sweep from ARMED, with the registers still showing G + 1.
task automatic test_repeat_freeze_return();
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  model_dump third;
  int hits[5];

  // every abort can add the same few errors, and all of them are shown
  error_limit = 2000;
  small_chain_start(400, 12, first, entries, 1);
  power_return();
  foreach (hits[index]) hits[index] = 0;
  return_sweep(first, MODE_SEALED, first.generation + 1, "from SEALED", hits);
  return_summary("from SEALED", hits);
  if (hits[HIT_FREEZE] == 0) tb_error("from SEALED: no return fell in the freeze");
  wait_sealed(600000, 0, "G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "G + 1 after the aborts");
  expect_event_count(EV_REPEAT_REFUSED, 0, "from SEALED");

  power_return();
  release_block();
  reopen_checks();
  cfg.generation = 420;
  u_apb.write(REG_GENERATION, cfg.generation);
  pool_first_block = 200;
  load_pool();
  arm();
  u_host.listed(entries);
  foreach (hits[index]) hits[index] = 0;
  return_sweep(second, MODE_ARMED, cfg.generation, "from ARMED", hits);
  return_summary("from ARMED", hits);
  if (hits[HIT_FREEZE] == 0) tb_error("from ARMED: no return fell in the freeze");
  wait_sealed(600000, 0, "next chain");
  third = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(third, "first dump of the next chain after the aborts");
endtask

// From IDLE after RELEASE, where SHED and QUIESCE wait for their
// acknowledgments
task automatic test_repeat_idle_return();
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  int hits[5];

  // every abort can add the same few errors, and all of them are shown
  error_limit = 2000;
  small_chain_start(410, 12, first, entries, 1);
  power_return();
  release_block();
  reopen_checks();
  u_host.open = 0;
  foreach (hits[index]) hits[index] = 0;
  return_sweep(first, MODE_IDLE, first.generation + 1, "from IDLE", hits);
  return_summary("from IDLE", hits);
  if (hits[HIT_SHED] == 0 || hits[HIT_QUIESCE] == 0 || hits[HIT_FREEZE] == 0)
    tb_error("from IDLE: the returns missed SHED, QUIESCE or the freeze");
  wait_sealed(600000, 0, "G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "G + 1 after the aborts");
  expect_event_count(EV_REPEAT_REFUSED, 0, "from IDLE");
endtask

// Reads still out at a reset

// Reset in DRAIN with reads out, long enough that some bursts fall due
// during it. Every beat of those reads comes back after the reset with an
// error response, and the block must drop them all without poisoning or
// logging anything. The dump after that and its log go against the model.
// The reset is held on after its 300 cycles until a beat is waiting,
// because the bursts of one ID come back in order and the oldest one may
// still be due after 300 cycles.
task automatic test_reset_stale_reads();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  log_expect_t expect_list;
  log_record_t seen[$];
  longint unsigned start;
  longint unsigned reset_start;
  bit held;
  int stale_reads;
  int count;

  default_config();
  dram_latency_min = 150;
  dram_latency_max = 400;
  u_pmic.voltage(3000);
  start_armed();
  write_entries(48, -1, used);
  u_host.wait_idle();

  u_pmic.power_fail(2'b01);
  wait_mode(MODE_DRAIN, 100000);
  start = cycle;
  while (u_dram.outstanding < 6) begin
    @(posedge clk);
    if (cycle - start > 200000) tb_fail("never 6 reads out in DRAIN");
  end
  u_dram.stale_error = 1;
  u_host.drop_queues();
  reset_start = cycle;
  reset_block(300, 1);
  held = axi_rvalid;
  stale_reads = u_dram.stale_bursts;
  $display("[%0d] reset for %0d cycles with %0d reads out, a beat %s at its end", cycle,
           reset_end_cycle - reset_start - 2, stale_reads, either(held, "waiting", "not waiting"));
  if (stale_reads == 0) tb_error("no read was out at the reset");
  if (!held) tb_error("no beat was waiting when the reset ended");
  u_dram.start_ar_records();

  // every beat of the old reads taken and dropped
  start = cycle;
  while (u_dram.stale_bursts != 0) begin
    @(posedge clk);
    if (cycle - start > 20000) tb_fail("the beats of the reads before the reset never drained");
  end
  $display("[%0d] %0d beats of %0d reads from before the reset taken, the first in cycle %0d",
           cycle, u_dram.stale_beats_taken, stale_reads, u_dram.stale_first_taken);
  if (held && u_dram.stale_first_taken != reset_end_cycle)
    tb_error($sformatf(
             "the beat waiting at the end of the reset was taken in cycle %0d, not %0d",
             u_dram.stale_first_taken,
             reset_end_cycle
             ));
  wait_cycles(80);
  u_apb.expect_read(REG_EVENT_STATUS, 0);
  u_apb.expect_read(REG_EVENT_COUNT0 + 16'(4 * EV_DRAM_ERROR), 0);
  u_apb.expect_read(REG_LOG_STATUS, 0);
  u_apb.expect_read(REG_DUMP_POISONED, 0);
  u_dram.stale_error = 0;

  // the next dump in fresh blocks
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK | STATUS_ENERGY_VALID, STATUS_PWR_OK | STATUS_ENERGY_VALID, 2000);
  dump_energy = psb_model::energy_of(12'd3000, 12'd1024, 16'd256);
  u_apb.expect_read(REG_ENERGY, dump_energy);
  cfg.generation = 6;
  pool_first_block = 300;
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  used.delete();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_irq(600000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  wait_cycles(80);
  check_against_model(entries, dump);
  if (dump.poisoned != 0) tb_error("the model poisons an entry, the test meant none");

  // the first read after the reset, which the DRAM model only accepts once
  // the old beats on its ID are gone, comes after the sweep
  u_dram.ar_record_on = 0;
  if (u_dram.ar_records.size() == 0) tb_error("no read recorded after the reset");
  else begin
    $display("[%0d] first read after the reset in cycle %0d, %0d cycles after it ended", cycle,
             u_dram.ar_records[0].cycle, u_dram.ar_records[0].cycle - reset_end_cycle);
    if (u_dram.ar_records[0].cycle <= reset_end_cycle + ENTRIES)
      tb_error($sformatf("read issued %0d cycles after the reset, within the sweep of %0d",
                         u_dram.ar_records[0].cycle - reset_end_cycle, ENTRIES));
  end

  // FAULT and SEALED only
  expect_event(expect_list, EV_FAULT, MODE_ARMED, 4'hF, dump_energy);
  expect_event(expect_list, EV_SEALED, MODE_SEAL, MODE_SEALED, 32'(dump.n));
  read_event_count(EV_DRAM_ERROR, count);
  if (count != 0) tb_error($sformatf("DRAM_ERROR counted %0d times", count));
  drain_log(seen);
  if (seen.size() != expect_list.expected.size())
    tb_error($sformatf("%0d entries logged, expected %0d", seen.size(),
                       expect_list.expected.size()));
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
  end
  if (seen.size() != 0 && seen[0].stamp != 32'(fault_cycle - reset_end_cycle))
    tb_error($sformatf("FAULT timestamp %0d, fault pulse at %0d", seen[0].stamp,
                       fault_cycle - reset_end_cycle));
endtask

// A power return against a decision of the freeze cycle

// Setup cycle of each APB transfer, with the mode of that cycle, and the
// first cycle of the mode after a sequence before DRAIN
longint unsigned apb_setup_cycle;
mode_e apb_setup_mode;
longint unsigned sequence_left;
longint unsigned idle_left;
mode_e sequence_mode_last;
bit mode_trace = $test$plusargs("mode_trace");

function automatic string either(bit condition, string when_set, string when_clear);
  return condition ? when_set : when_clear;
endfunction

always @(posedge clk) begin
  if (rst_n && psel && !penable) begin
    apb_setup_cycle = cycle;
    apb_setup_mode  = top_mode;
  end
  if (sequence_mode_last inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE} &&
      !(top_mode inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE}))
    sequence_left = cycle;
  if (sequence_mode_last == MODE_IDLE && top_mode != MODE_IDLE) idle_left = cycle;
  if (rst_n && top_mode != sequence_mode_last && mode_trace)
    $display("- [%0d] mode %0d", cycle, top_mode);
  sequence_mode_last = top_mode;
end

typedef struct {
  longint returned;
  longint decided;
  longint left;
  mode_e  after;
} meet_run_t;

// Faults each with the power back one cycle later than the one before,
// until a return falls after the freeze cycle F, counted in cycles after
// the fault pulse. A dump that goes on enters DRAIN at F + 1, and a
// refused repeat dump is back in its start mode at F + 1 when its return
// comes later. A return before F aborts with nothing decided, so the
// event of the freeze (REPEAT_REFUSED or JOURNAL_TRUNC) is not logged. A
// return at F aborts and may or may not log it, and a refusal before a
// later return must log it.
task automatic meet_sweep(model_dump chain, mode_e origin, int decision, bit [31:0] generation,
                          string label, output int hits, output int logged);
  meet_run_t runs[$];
  longint freeze;
  int delay;
  bit repeat_dump;
  bit done;

  repeat_dump = (origin != MODE_ARMED);
  freeze = -1;
  delay = 0;
  done = 0;
  hits = 0;
  while (!done) begin
    log_record_t seen[$];
    meet_run_t run;
    longint unsigned fault_at;
    longint unsigned start;
    longint fault_stamp;
    int dumps_before;
    int dumps;
    string step;

    step = $sformatf("%s, power back %0d cycles after the fault", label, delay);
    drain_log(seen);
    read_event_count(EV_REPEAT_DUMP, dumps_before);
    fault_qualified();
    fault_at = fault_cycle;
    wait_cycles(delay);
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);
    start = cycle;
    while (top_mode inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE}) begin
      @(posedge clk);
      if (cycle - start > 200000) tb_fail($sformatf("%s: stuck in mode %0d", step, top_mode));
    end
    run.after = top_mode;
    run.left  = longint'(sequence_left) - longint'(fault_at);
    wait_cycles(80);

    drain_log(seen);
    run.returned = -1;
    run.decided = -1;
    fault_stamp = -1;
    foreach (seen[index]) begin
      if (seen[index].code == EV_FAULT) fault_stamp = seen[index].stamp;
      if (seen[index].code == EV_RETURN) run.returned = seen[index].stamp;
      if (seen[index].code == decision) run.decided = seen[index].stamp;
    end
    if (fault_stamp < 0 || run.returned < 0 || fault_stamp != longint'(fault_at - reset_end_cycle))
      tb_fail($sformatf("%s: FAULT or RETURN missing from the log", step));
    run.returned -= fault_stamp;
    if (run.decided >= 0) run.decided -= fault_stamp;
    runs.push_back(run);
    $display("[%0d] %s: return %0d cycles after the fault pulse, event %0d %s, mode %0d from %0d",
             cycle, step, run.returned, decision,
             either(run.decided >= 0, $sformatf("logged at %0d", run.decided), "not logged"),
             run.after, run.left);

    if (run.after inside {MODE_DRAIN, MODE_JOURNAL, MODE_SEAL, MODE_SEALED} && !repeat_dump) begin
      // the dump went on, so the freeze was the cycle before DRAIN
      freeze = longint'(drain_entered) - 1 - longint'(fault_at);
      if (run.returned <= freeze)
        tb_error($sformatf("%s: DRAIN entered although the return came %0d cycles before it",
                           step, longint'(drain_entered) - longint'(fault_at) - run.returned));
      done = 1;
    end else begin
      if (run.after != origin) tb_error($sformatf("%s: mode %0d after the return", step, run.after));
      u_apb.expect_read(REG_STATUS, origin, 32'hF);
      expect_no_pages(generation, step);
      expect_chain_registers(chain, step);
      read_event_count(EV_REPEAT_DUMP, dumps);
      if (dumps != dumps_before + int'(repeat_dump))
        tb_error($sformatf("%s: REPEAT_DUMP counted %0d times, expected %0d", step, dumps,
                           dumps_before + int'(repeat_dump)));
      if (!repeat_dump) begin
        if (!adm_ready) tb_error($sformatf("%s: admission closed after the abort", step));
        if (shed_req != 0 || quiesce_req)
          tb_error($sformatf("%s: shed %h or quiesce %0d still requested in ARMED", step,
                             shed_req, quiesce_req));
        reopen_checks();
      end else if (shed_req != shed_mask || !quiesce_req) begin
        tb_error($sformatf("%s: shed %h or quiesce %0d dropped in SEALED", step, shed_req,
                           quiesce_req));
      end
      if (repeat_dump && run.decided >= 0 && run.left <= run.returned) begin
        freeze = run.left - 1;
        done = 1;
      end
    end
    delay++;
    if (delay > 400) tb_fail($sformatf("%s: no return came after the freeze", label));
  end

  // every aborted attempt against the freeze cycle, and the event, when
  // logged, at the same cycle in every attempt
  logged = 0;
  foreach (runs[index]) begin
    string step;
    step = $sformatf("%s, attempt %0d", label, index);
    if (runs[index].decided >= 0 && runs[index].decided != runs[$].decided && runs[$].decided >= 0)
      tb_error($sformatf("%s: event %0d logged %0d cycles after the fault, %0d in the last attempt",
                         step, decision, runs[index].decided, runs[$].decided));
    if (runs[index].after != origin) continue;
    if (runs[index].decided >= 0) logged++;
    if (runs[index].returned < freeze && runs[index].decided >= 0)
      tb_error($sformatf("%s: event %0d logged after a return before the freeze", step,
                         decision));
    if (runs[index].returned > freeze && repeat_dump && runs[index].decided < 0)
      tb_error($sformatf("%s: event %0d not logged although the return came after the freeze",
                         step, decision));
    if (runs[index].returned == freeze) begin
      hits++;
      $display("%s: return in the freeze cycle %0d, the abort won, event %0d %s", label, freeze,
               decision, either(runs[index].decided >= 0, "logged", "not logged"));
    end
  end
  $display("%s: %0d attempts, freeze %0d cycles after the fault pulse, %0d returns in it", label,
           runs.size(), freeze, hits);
  if (hits == 0) tb_error($sformatf("%s: no return fell in the freeze cycle", label));
endtask

// A repeat dump refused for room at its freeze (minimal pool used up by
// G), against returns around the freeze cycle
task automatic test_freeze_refusal();
  int used[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  int hits;
  int logged;

  error_limit = 2000;
  default_config();
  cfg.generation = 500;
  pages_per_block = 4;
  bring_up();
  write_config();
  u_apb.write(REG_DEBOUNCE_WINDOW, 1);
  load_min_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "G");
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(first, "G");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  if (psb_model::repeat_on_fault(first) != RP_REPEAT || !second.refused)
    tb_fail("the model does not refuse G + 1 for room");
  power_return();
  meet_sweep(first, MODE_SEALED, EV_REPEAT_REFUSED, 501, "room refusal", hits, logged);
  expect_event_count(EV_REPEAT_REFUSED, logged, "room refusal");
endtask

// A first dump whose journal tail of 3 MiB is cut to 2 MiB at its freeze,
// against returns around the freeze cycle
task automatic test_freeze_journal_cut();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  model_dump none;
  int hits;
  int logged;

  error_limit = 2000;
  default_config();
  cfg.generation = 520;
  cfg.journal_size = 32'h0040_0000;
  cfg.journal_start = 32'h0000_1000;
  cfg.journal_end = 32'h0031_0400;
  bring_up();
  write_config();
  u_apb.write(REG_DEBOUNCE_WINDOW, 1);
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  used.delete();
  write_entries(8, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  none = new();
  meet_sweep(none, MODE_ARMED, EV_JOURNAL_TRUNC, 520, "journal cut", hits, logged);
  wait_sealed(3000000, 0, "journal cut");
  check_against_model(entries, dump);
  if (!dump.journal_truncated) tb_error("the model does not cut the journal");
  expect_event_count(EV_JOURNAL_TRUNC, logged + 1, "journal cut");
endtask

// A write that ends the chain, with its setup cycle at offsets around the
// cycle in which a fault is qualified in IDLE. Before it the write ends the
// chain and the fault starts nothing. After it the mode of the setup cycle
// decides the write, and a repeat dump that started is aborted by a return
// at once. In the same cycle the write is accepted and the fault may start
// the repeat dump or not. Each case after an accepted write needs a new
// chain.
task automatic test_chain_write_fault();
  model_entry_t entries[$];
  model_dump first;
  longint latency;
  int offsets[$];
  int hits;
  int next_generation;
  bit [31:0] alarm;
  bit chain_up;

  error_limit = 2000;
  offsets = '{12, 3, 2, 1, 0, -1, 0};
  latency = -1;
  hits = 0;
  chain_up = 0;
  next_generation = 600;
  alarm = 0;
  foreach (offsets[index]) begin
    longint unsigned target;
    longint unsigned start;
    longint offset;
    bit [31:0] value;
    bit [31:0] rdata;
    bit error;
    bit started;
    mode_e setup_mode;
    int dumps_before;
    int dumps;
    string step;

    if (!chain_up) begin
      small_chain_start(next_generation, 12, first, entries, 1);
      next_generation += 10;
      alarm = 0;
      power_return();
      release_block();
      reopen_checks();
      u_host.open = 0;
      chain_up = 1;
    end
    read_event_count(EV_REPEAT_DUMP, dumps_before);
    value = 32'(100 + index);

    // The fault pulse comes a fixed number of cycles after the line drops,
    // which the first attempt measures
    idle_left = 0;
    fault_seen = 0;
    u_pmic.power_fail(2'b01);
    if (latency < 0) begin
      while (!fault_seen) @(posedge clk);
      latency = longint'(fault_cycle) - longint'(u_pmic.last_t0);
      wait_cycles(offsets[index]);
      u_apb.access(1, REG_CAP_ALARM, value, 4'hF, rdata, error);
    end else begin
      target = u_pmic.last_t0 + longint'(latency + offsets[index]);
      u_apb.access(1, REG_CAP_ALARM, value, 4'hF, rdata, error, target - 1);
    end
    while (!fault_seen) @(posedge clk);
    offset = longint'(apb_setup_cycle) - longint'(fault_cycle);
    setup_mode = apb_setup_mode;
    step = $sformatf("write %0d cycles after the fault", offset);

    // power back at once, so that a repeat dump aborts before DRAIN
    u_pmic.power_up();
    start = cycle;
    started = idle_left != 0;
    while (cycle - start < 400) begin
      @(posedge clk);
      if (top_mode != MODE_IDLE) started = 1;
    end
    wait_mode(MODE_IDLE, 20000);
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);

    // the mode of the setup cycle decides the write
    if (error != (setup_mode != MODE_IDLE))
      tb_error($sformatf("%s: write %s in mode %0d", step, either(error, "refused", "accepted"),
                         setup_mode));
    if (!error) alarm = value;
    u_apb.expect_read(REG_CAP_ALARM, alarm);
    read_event_count(EV_REPEAT_DUMP, dumps);
    if (dumps != dumps_before + int'(started))
      tb_error($sformatf("%s: REPEAT_DUMP counted %0d more times, %0d repeat dumps started", step,
                         dumps - dumps_before, started));
    expect_no_pages(first.generation + 1, step);
    expect_chain_registers(first, step);
    $display("[%0d] %s: %s in mode %0d, repeat dump %s", cycle, step,
             either(error, "refused", "accepted"), setup_mode,
             either(started, $sformatf("started (IDLE left %0d cycles after the fault) and aborted",
                                       longint'(idle_left) - longint'(fault_cycle)), "not started"));
    if (offset < 0 && started) tb_error($sformatf("%s: the fault started a repeat dump", step));
    if (offset > 0 && !started) tb_error($sformatf("%s: the fault started nothing", step));
    if (offset == 0) begin
      hits++;
      $display("%s: write and fault in one cycle, the write %s and the repeat dump %s", step,
               either(error, "refused", "accepted"), either(started, "started", "not started"));
    end
    if (!error) chain_up = 0;
  end
  $display("chain_write_fault: %0d writes in the cycle of the fault", hits);
  if (hits == 0) tb_error("no write fell in the cycle of the fault");
endtask
