// Phase budgets that run out, and the range checks of the configuration
// registers, included in tb_psb_top

// Mode changes, open shed requests and busy lanes, by cycle

typedef struct {
  longint unsigned at;
  int value;
} budget_change_t;

budget_change_t budget_modes[$];
budget_change_t budget_shed_open[$];
budget_change_t budget_lanes[$];
int budget_mode_last = -1;
int budget_shed_last = -1;
int budget_lanes_last = -1;

always @(posedge clk) begin
  int lanes;
  lanes = ((lane_outstanding[0] > 0) ? 1 : 0) | ((lane_outstanding[1] > 0) ? 2 : 0);
  if (int'(top_mode) != budget_mode_last) begin
    budget_modes.push_back('{cycle, int'(top_mode)});
    budget_mode_last = int'(top_mode);
  end
  if (int'(shed_req & ~shed_ack) != budget_shed_last) begin
    budget_shed_open.push_back('{cycle, int'(shed_req & ~shed_ack)});
    budget_shed_last = int'(shed_req & ~shed_ack);
  end
  if (lanes != budget_lanes_last) begin
    budget_lanes.push_back('{cycle, lanes});
    budget_lanes_last = lanes;
  end
end

function automatic void budget_history_reset();
  budget_modes.delete();
  budget_shed_open.delete();
  budget_lanes.delete();
  budget_modes.push_back('{cycle, int'(top_mode)});
  budget_shed_open.push_back('{cycle, int'(shed_req & ~shed_ack)});
  budget_lanes.push_back('{cycle, budget_lanes_last});
  journal_reads_reset();
endfunction

function automatic int budget_value_at(ref budget_change_t list[$], input longint unsigned at);
  int value;
  value = -1;
  foreach (list[index]) begin
    if (list[index].at > at) break;
    value = list[index].value;
  end
  return value;
endfunction

// First cycle of the first visit to mode since the history was reset, or 0
function automatic longint unsigned budget_entered(int mode);
  foreach (budget_modes[index]) if (budget_modes[index].value == mode) return budget_modes[index].at;
  return 0;
endfunction

// Cycle of the one logged entry of code, from the log of the last check
function automatic bit budget_pulse(int code, output longint unsigned pulse,
                                    output log_record_t entry);
  int found;
  found = 0;
  foreach (irq_seen_last[index]) begin
    if (irq_seen_last[index].code != code) continue;
    entry = irq_seen_last[index];
    pulse = reset_end_cycle + irq_seen_last[index].stamp;
    found++;
  end
  return found == 1;
endfunction

// Steps of a run

// Fresh flash, reset, configuration and pool. The caller has set cfg and
// the knobs. A nonzero per-entry energy turns the energy rule on with
// room for every entry, so that only a budget can cut the dump.
task automatic budget_bring_up(int per_entry);
  bit [31:0] energy;
  u_pmic.voltage(3000);
  bring_up();
  if (per_entry != 0) begin
    settle_energy(3000, energy);
    cfg.energy_per_entry = per_entry;
    cfg.energy_reserve = 0;
    cfg.energy = energy;
    cfg.energy_valid = 1;
  end
  write_config();
  load_pool();
endtask

// Stream name for the entries of every run, empty for the test's stream
string budget_entry_source = "";

// ARM, count entries over all classes, and the fault. With a source named,
// each run draws from a fresh stream of that name and so writes the same
// entries as every other run.
task automatic budget_fault(int count, irq_target_t targets[$], ref model_entry_t entries[$]);
  int used[$];
  tb_random same_entries;
  irq_prepare(1, targets);
  wait_sweep();
  arm();
  if (budget_entry_source != "") same_entries = new(budget_entry_source);
  write_entries(count, -1, used, same_entries);
  u_host.wait_idle();
  u_host.listed(entries);
  budget_history_reset();
  u_pmic.power_fail(2'b01);
endtask

// Entries in drain order: class by class, oldest acknowledgment first
function automatic void budget_order(model_entry_t entries[$], ref model_entry_t order[$]);
  model_entry_t by_class[CLASSES][$];
  order.delete();
  foreach (entries[index]) by_class[entries[index].class_id].push_back(entries[index]);
  for (int class_id = 0; class_id < CLASSES; class_id++) begin
    by_class[class_id].sort() with (item.stamp);
    foreach (by_class[class_id][index]) order.push_back(by_class[class_id][index]);
  end
endfunction

// The seal of a generation as programmed
function automatic bit budget_seal(bit [31:0] generation, ref beat_t seal[]);
  bit [26:0] by_seq[int][$];
  find_pages(generation, by_seq);
  foreach (by_seq[seq]) begin
    beat_t page[];
    page = store.pages[by_seq[seq][0]];
    if (page[2113][23:16] == PT_SEAL) begin
      seal = page;
      return 1;
    end
  end
  return 0;
endfunction

// Dumped entries before the first skipped one in drain order. Every later
// entry must be skipped too.
function automatic int budget_cut(string label, model_entry_t entries[$], beat_t seal[]);
  model_entry_t order[$];
  int cut;
  budget_order(entries, order);
  cut = -1;
  foreach (order[index]) begin
    bit [1:0] status;
    status = payload_word(seal, SEAL_STATUS_FIRST + order[index].entry / 32) [
        2*(order[index].entry%32)+:2];
    if (status == ST_SKIPPED && cut < 0) cut = index;
    if (cut >= 0 && status != ST_SKIPPED)
      tb_error($sformatf("%s: entry %0d at drain position %0d has status %0d after the cut at %0d",
                         label, order[index].entry, index, status, cut));
  end
  return (cut < 0) ? order.size() : cut;
endfunction

// Every logged code is a target or one the run allows, and FAULT came in
// ARMED
function automatic void budget_log_codes(string label, irq_target_t targets[$], int allowed[$]);
  foreach (irq_seen_last[index]) begin
    bit known;
    known = irq_seen_last[index].code == EV_FAULT;
    foreach (targets[target_index]) if (targets[target_index].code == irq_seen_last[index].code)
      known = 1;
    foreach (allowed[code]) if (allowed[code] == irq_seen_last[index].code) known = 1;
    if (!known)
      tb_error($sformatf("%s: unexpected log entry %s", label, entry_text(irq_seen_last[index])));
    if (irq_seen_last[index].code == EV_FAULT && irq_seen_last[index].mode != MODE_ARMED)
      tb_error($sformatf("%s: FAULT logged in mode %0d", label, irq_seen_last[index].mode));
  end
endfunction

// A time-out pulses in cycle B + 1 of its phase, counted from 0
function automatic void budget_length(string label, string what, longint unsigned from,
                                      longint unsigned till, int budget);
  longint offset;
  offset = longint'(till) - longint'(from);
  $display("[%0d] %s: %s in cycle %0d of the phase, budget %0d", cycle, label, what, offset,
           budget);
  if (offset != psb_model::budget_pulse(budget))
    tb_error($sformatf("%s: %s in cycle %0d of the phase, expected %0d for a budget of %0d", label,
                       what, offset, psb_model::budget_pulse(budget), budget));
endfunction

// Seal, registers, log and interrupt of a sealed run against the model
task automatic budget_finish(string label, model_dump dump, ref irq_target_t targets[$],
                             input int allowed[$]);
  foreach (targets[index]) begin
    if (targets[index].code == EV_SEALED) begin
      targets[index].first  = dump.n;
      targets[index].second = dump.n;
    end
  end
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  expect_incomplete(dump.incomplete(), label);

  // FENCE has no budget of its own. Admission closes within 3 cycles of the
  // fault (a_fence), and the cycle SHED begins is printed only.
  $display("[%0d] %s: FENCE from the fault in cycle %0d to SHED in %0d", cycle, label,
           fault_cycle, budget_entered(MODE_SHED));
  if (budget_entered(MODE_FENCE) == 0 || budget_entered(MODE_SHED) <= fault_cycle)
    tb_error($sformatf("%s: the dump did not pass through FENCE into SHED", label));
  irq_check(label, 1, targets);
  budget_log_codes(label, targets, allowed);
endtask

// Resume from a fresh reset agrees with the model, firmware finds every
// entry and tag through the manifest, and RESUME_DONE logs RESUME
task automatic budget_resume(model_dump dump, string label);
  model_resume outcome;
  log_record_t seen[$];
  int done;
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(dump, outcome, label);
  check_tag_table(dump, outcome, label);
  wait_cycles(80);
  drain_log(seen);
  done = 0;
  foreach (seen[index]) begin
    if (seen[index].code != EV_RESUME_DONE) continue;
    done++;
    if (seen[index].mode != MODE_RESUME || seen[index].arg[1:0] != 2'(outcome.result))
      tb_error($sformatf("%s: resume logged %s, expected mode %0d and result %0d", label,
                         entry_text(seen[index]), MODE_RESUME, outcome.result));
  end
  if (done != 1) tb_error($sformatf("%s: RESUME_DONE logged %0d times", label, done));
endtask

// Shed and quiesce

// SHED_MASK 0x0F, domains 0 and 1 acknowledging after delay_low cycles
// and 2 and 3 after delay_high (negative for never). When the budget ends
// SHED, SHED_TIMEOUT logs QUIESCE with the domains still open, and the
// dump is complete. want says whether the time-out must be logged.
task automatic shed_budget_run(string label, bit [31:0] generation, int budget, int delay_low,
                               int delay_high, int want, bit resume,
                               output longint unsigned length, output bit expired);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned shed_at;
  longint unsigned quiesce_at;
  longint unsigned pulse;
  log_record_t entry;
  int allowed[$];

  dump_knobs();
  default_config();
  cfg.generation = generation;
  u_pm.set_delay(0, delay_low);
  u_pm.set_delay(1, delay_low);
  u_pm.set_delay(2, delay_high);
  u_pm.set_delay(3, delay_high);
  budget_bring_up(0);
  u_apb.write(REG_SHED_BUDGET, budget);
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  if (want == 1)
    targets.push_back(target(EV_SHED_TIMEOUT, mode_set(MODE_QUIESCE), 32'hFF, ARG_VALUE, 0, 0, 1));
  allowed.push_back(EV_SHED_TIMEOUT);
  budget_fault(12, targets, entries);
  wait_mode(MODE_SEALED, 1000000);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  shed_at = budget_entered(MODE_SHED);
  quiesce_at = budget_entered(MODE_QUIESCE);
  length = quiesce_at - shed_at;
  if (shed_req != shed_mask || !quiesce_req)
    tb_error($sformatf("%s: shed %h or quiesce %0d dropped in SEALED", label, shed_req,
                       quiesce_req));

  // the time-out pulses in the first cycle of QUIESCE and names the
  // domains open at the ports in that cycle
  foreach (targets[index]) begin
    if (targets[index].code == EV_SHED_TIMEOUT) begin
      targets[index].first  = 32'(budget_value_at(budget_shed_open, quiesce_at));
      targets[index].second = targets[index].first;
    end
  end
  budget_finish(label, dump, targets, allowed);

  expired = budget_pulse(EV_SHED_TIMEOUT, pulse, entry);
  $display("[%0d] %s: SHED lasted %0d cycles, budget %0d, time-out %s", cycle, label, length,
           budget, expired ? "logged" : "not logged");
  if (want == 0 && expired) tb_error($sformatf("%s: SHED_TIMEOUT logged", label));
  if (want == 1 && !expired) tb_error($sformatf("%s: no SHED_TIMEOUT", label));
  if (expired) begin
    if (pulse != quiesce_at)
      tb_error($sformatf("%s: SHED_TIMEOUT in cycle %0d, QUIESCE entered in %0d", label, pulse,
                         quiesce_at));
    if (entry.mode != MODE_QUIESCE)
      tb_error($sformatf("%s: SHED_TIMEOUT logged in mode %0d", label, entry.mode));
    if (entry.arg != 32'(budget_value_at(budget_shed_open, pulse)))
      tb_error($sformatf("%s: SHED_TIMEOUT argument %h, requested and open domains %h", label,
                         entry.arg, budget_value_at(budget_shed_open, pulse)));
    budget_length(label, "SHED ended", shed_at, quiesce_at, budget);
  end
  if (resume) budget_resume(dump, label);
endtask

task automatic test_budget_shed();
  longint unsigned length;
  bit expired;
  shed_budget_run("SHED budget", 500, 300, 10, -1, 1, 1, length, expired);
  if (!expired) tb_error("SHED budget: no SHED_TIMEOUT with two domains never acknowledging");
endtask

// The front end acknowledges QUIESCE delay cycles after the request, or
// never. A budget that runs out ends the wait, and the freeze follows.
task automatic quiesce_budget_run(string label, bit [31:0] generation, int budget, int delay,
                                  int want, bit resume, output longint unsigned ack_offset,
                                  output bit expired);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned quiesce_at;
  longint unsigned drain_at;
  longint unsigned pulse;
  log_record_t entry;
  int allowed[$];

  dump_knobs();
  default_config();
  cfg.generation = generation;
  u_host.quiesce_delay = delay;
  budget_bring_up(0);
  u_apb.write(REG_QUIESCE_BUDGET, budget);
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  if (want == 1)
    targets.push_back(target(EV_QUIESCE_TIMEOUT, mode_set(MODE_QUIESCE), 0, ARG_VALUE, 0, 0, 1));
  allowed.push_back(EV_QUIESCE_TIMEOUT);
  budget_fault(12, targets, entries);
  wait_mode(MODE_SEALED, 1000000);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  quiesce_at = budget_entered(MODE_QUIESCE);
  drain_at = budget_entered(MODE_DRAIN);
  ack_offset = (quiesce_ack_rise > quiesce_at) ? quiesce_ack_rise - quiesce_at : 0;
  if (!quiesce_req) tb_error($sformatf("%s: quiesce request dropped in SEALED", label));
  budget_finish(label, dump, targets, allowed);

  expired = budget_pulse(EV_QUIESCE_TIMEOUT, pulse, entry);
  $display("[%0d] %s: acknowledgment %0d cycles into QUIESCE, budget %0d, time-out %s", cycle,
           label, ack_offset, budget, expired ? "logged" : "not logged");
  if (want == 0 && expired) tb_error($sformatf("%s: QUIESCE_TIMEOUT logged", label));
  if (want == 1 && !expired) tb_error($sformatf("%s: no QUIESCE_TIMEOUT", label));
  if (expired) begin
    if (entry.mode != MODE_QUIESCE || entry.arg != 0)
      tb_error($sformatf("%s: QUIESCE_TIMEOUT logged as %s", label, entry_text(entry)));
    if (drain_at <= pulse)
      tb_error($sformatf("%s: DRAIN entered in cycle %0d, before the time-out in %0d", label,
                         drain_at, pulse));
    budget_length(label, "QUIESCE_TIMEOUT", quiesce_at, pulse, budget);
  end
  if (resume) budget_resume(dump, label);
endtask

task automatic test_budget_quiesce();
  longint unsigned offset;
  bit expired;
  quiesce_budget_run("QUIESCE budget", 510, 400, -1, 1, 1, offset, expired);
  if (!expired) tb_error("QUIESCE budget: no QUIESCE_TIMEOUT without an acknowledgment");
endtask

// Drain

// A dump of count entries over all classes with the energy rule on and
// room for all of them. A budget of zero keeps the reset value. The cut
// is read from the seal and handed to the model. Whenever an entry was
// skipped, DRAIN_TIMEOUT and a class cut at the first skipped entry must
// be logged. With want 2 the caller checks the outcome from expiry. With
// return_at nonzero the power comes back that many cycles after DRAIN
// began, which only logs.
task automatic drain_budget_run(string label, bit [31:0] generation, int count, int budget,
                                int want, bit resume, longint unsigned return_at,
                                output longint unsigned length, output int cut,
                                output longint unsigned expiry, output longint unsigned returned);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump dump;
  beat_t seal[];
  longint unsigned drain_at;
  longint unsigned pulse;
  log_record_t entry;
  int allowed[$];
  bit expired;
  bit cut_logged;
  int data_pages;

  dump_knobs();
  if (CHANNELS == 16) large_setup(generation);
  else default_config();
  cfg.generation = generation;
  budget_bring_up(1000);
  if (return_at != 0) u_apb.write(REG_DEBOUNCE_WINDOW, 1);
  if (budget != 0) u_apb.write(REG_DRAIN_BUDGET, budget);
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  if (want == 1) begin
    targets.push_back(target(EV_DRAIN_TIMEOUT, mode_set(MODE_DRAIN), 32'h1FFF, ARG_PAGES, 0, 0, 1));
    targets.push_back(target(EV_CLASS_CUT, mode_set(MODE_DRAIN), 32'h0003_1FFF, ARG_VALUE, 0, 0, 1));
  end
  allowed = '{EV_DRAIN_TIMEOUT, EV_CLASS_CUT, EV_RETURN, EV_BOUNCE};
  budget_fault(count, targets, entries);
  if (psb_model::energy_count(cfg) < count)
    tb_error($sformatf("%s: the energy rule alone would cut at %0d", label,
                       psb_model::energy_count(cfg)));

  returned = 0;
  if (return_at != 0) begin
    while (top_mode != MODE_DRAIN) @(posedge clk);
    drain_at = cycle;
    while (cycle < drain_at + return_at) @(posedge clk);
    u_pmic.power_up();
  end
  wait_mode(MODE_SEALED, 4000000);
  drain_at = budget_entered(MODE_DRAIN);
  length = budget_entered(MODE_JOURNAL) - drain_at;
  if (!budget_seal(cfg.generation, seal)) tb_fail($sformatf("%s: no seal on flash", label));
  cut = budget_cut(label, entries, seal);
  cfg.force_count = 1;
  cfg.forced_count = cut;
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  data_pages = (cut + SLOTS - 1) / SLOTS;
  foreach (targets[index]) begin
    if (targets[index].code == EV_CLASS_CUT) begin
      targets[index].first  = 32'(psb_model::class_cut_arg(dump));
      targets[index].second = targets[index].first;
    end
  end
  budget_finish(label, dump, targets, allowed);

  expired = budget_pulse(EV_DRAIN_TIMEOUT, pulse, entry);
  expiry = expired ? pulse : 0;
  $display("[%0d] %s: DRAIN lasted %0d cycles, budget %0d, %0d of %0d entries dumped, time-out %s",
           cycle, label, length, budget, cut, count, expired ? "logged" : "not logged");
  if (want == 0 && (expired || cut < count))
    tb_error($sformatf("%s: %0d of %0d entries dumped without an expiry", label, cut, count));
  if (cut < count && !expired)
    tb_error($sformatf("%s: entries skipped with no DRAIN_TIMEOUT", label));
  if (expired) begin
    budget_length(label, "DRAIN_TIMEOUT", drain_at, pulse, budget);
    // a DRAIN that ends in the expiry cycle logs nothing, so the pulse
    // always falls inside DRAIN
    if (entry.mode != MODE_DRAIN || pulse >= drain_at + length)
      tb_error($sformatf("%s: DRAIN_TIMEOUT logged in mode %0d in cycle %0d of a %0d-cycle DRAIN",
                         label, entry.mode, pulse - drain_at, length));
    if (entry.arg > data_pages)
      tb_error($sformatf("%s: DRAIN_TIMEOUT with %0d pages issued, the dump has %0d data pages",
                         label, entry.arg, data_pages));
    if (CHANNELS == 16 && budget_value_at(budget_lanes, pulse) != 3)
      tb_error($sformatf("%s: lanes with reads outstanding at the time-out: %b", label,
                         budget_value_at(budget_lanes, pulse)));
  end
  cut_logged = budget_pulse(EV_CLASS_CUT, pulse, entry);
  if (cut < count && (!cut_logged || entry.arg != 32'(psb_model::class_cut_arg(dump))))
    tb_error($sformatf("%s: class cut %s, the first skipped entry gives %h", label,
                       cut_logged ? entry_text(entry) : "not logged",
                       psb_model::class_cut_arg(dump)));
  if (cut == count && cut_logged) tb_error($sformatf("%s: class cut with nothing skipped", label));
  if (budget != 0 && length > budget + 1 && !expired)
    tb_error($sformatf("%s: DRAIN lasted %0d cycles past a budget of %0d without a time-out",
                       label, length, budget));
  if (return_at != 0) begin
    if (!budget_pulse(EV_RETURN, returned, entry))
      tb_error($sformatf("%s: no single RETURN logged", label));
    else if (entry.mode != MODE_DRAIN)
      tb_error($sformatf("%s: RETURN logged in mode %0d", label, entry.mode));
  end
  if (resume) budget_resume(dump, label);
endtask

// A first dump measures DRAIN, and a budget of half that cuts the second
task automatic test_budget_drain();
  longint unsigned length;
  longint unsigned expiry;
  longint unsigned returned;
  int cut;
  drain_budget_run("DRAIN without expiry", 520, 200, 0, 0, 0, 0, length, cut, expiry, returned);
  drain_budget_run("DRAIN budget", 521, 200, int'(length / 2), 1, 1, 0, length, cut, expiry,
                   returned);
  if (cut == 0 || cut >= 200)
    tb_error($sformatf("DRAIN budget: %0d of 200 entries dumped, not cut in the middle", cut));
endtask

task automatic test_large_budget_drain();
  longint unsigned length;
  longint unsigned expiry;
  longint unsigned returned;
  int cut;
  drain_budget_run("large DRAIN without expiry", 530, 400, 0, 0, 0, 0, length, cut, expiry,
                   returned);
  drain_budget_run("large DRAIN budget", 531, 400, int'(length / 2), 1, 1, 0, length, cut, expiry,
                   returned);
  if (cut == 0 || cut >= 400)
    tb_error($sformatf("large DRAIN budget: %0d of 400 entries dumped, not cut in the middle", cut));
endtask

// DRAIN budget in a repeat dump

// Own entries of a repeat dump dumped before the first of them that its
// seal skips. Every later own entry must be skipped too, and every entry
// that the dump inherits must keep the code of the previous dump wherever
// it falls. after counts the inherited entries behind the cut in drain
// order.
function automatic int repeat_budget_cut(string label, model_dump previous,
                                         model_entry_t entries[$], beat_t seal[],
                                         output int after);
  model_entry_t order[$];
  int dumped;
  bit cut;
  budget_order(entries, order);
  dumped = 0;
  cut = 0;
  after = 0;
  foreach (order[index]) begin
    bit [1:0] status;
    bit [1:0] earlier;
    int entry;
    entry = order[index].entry;
    status = payload_word(seal, SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
    earlier = previous.status[entry];
    if (earlier == ST_PERSISTED || earlier == ST_POISONED) begin
      if (status != earlier)
        tb_error($sformatf("%s: inherited entry %0d at drain position %0d has status %0d, was %0d",
                           label, entry, index, status, earlier));
      if (cut) after++;
      continue;
    end
    if (status == ST_SKIPPED) cut = 1;
    else if (cut)
      tb_error($sformatf("%s: own entry %0d at drain position %0d has status %0d after the cut",
                         label, entry, index, status));
    else dumped++;
  end
  return dumped;
endfunction

// A chain of G and G + 1 under one DRAIN budget, which only an IDLE write
// can change and which would then end the chain. Data pages of G listed in
// unplaced fail on every try, so their entries come back to G + 1 between
// inherited ones. From the fault that starts G + 1 until cycle hold of its
// DRAIN, the DRAM model keeps ARREADY low. Once the record pipeline is
// full, that stalls the walk at one of G + 1's own entries, while inherited
// ones need no read. The flash command queues hold their ready low over
// the same cycles, so that no program can be placed ahead of its data.
task automatic repeat_budget_run(string label, bit [31:0] generation, int count, int budget,
                                 int unplaced[$], int hold, output int dumped, output int after);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  beat_t seal[];
  longint unsigned drain_at;
  longint unsigned pulse;
  log_record_t entry;
  int timeouts;
  int own;
  int idle;

  // G, with nothing skipped for the budget unless no page fails
  dump_knobs();
  default_config();
  cfg.generation = generation;
  budget_bring_up(0);
  u_apb.write(REG_DRAIN_BUDGET, budget);
  foreach (unplaced[index]) fail_rules.push_back('{generation, unplaced[index], PT_DATA, 4,
                                                   FAIL_ERASED});
  budget_fault(count, targets, entries);
  wait_mode(MODE_SEALED, 2000000);
  fail_rules.delete();
  if (!budget_seal(generation, seal)) tb_fail($sformatf("%s: no seal of G on flash", label));
  read_event_count(EV_DRAIN_TIMEOUT, timeouts);
  if (unplaced.size() == 0) begin
    cfg.force_count = 1;
    cfg.forced_count = budget_cut($sformatf("%s G", label), entries, seal);
  end else if (timeouts != 0) begin
    tb_error($sformatf("%s: G timed out in DRAIN, the budget of %0d is too short for it", label,
                       budget));
  end
  $display("[%0d] %s: DRAIN of G lasted %0d cycles, budget %0d", cycle, label,
           budget_entered(MODE_JOURNAL) - budget_entered(MODE_DRAIN), budget);
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  foreach (unplaced[index]) psb_model::mark_unplaced(first, unplaced[index]);
  check_chain_dump(first, $sformatf("%s G", label));
  if (psb_model::repeat_on_fault(first) != RP_REPEAT)
    tb_fail($sformatf("%s: the model starts no repeat dump after G", label));

  // G + 1 from SEALED
  power_return();
  drain_log_quiet();
  targets.push_back(target(EV_REPEAT_DUMP, mode_set(MODE_SHED), 32'h1FFF, ARG_VALUE, first.n,
                           first.n, 1));
  targets.push_back(target(EV_DRAIN_TIMEOUT, mode_set(MODE_DRAIN), 32'h1FFF, ARG_PAGES, 0, 0, 1));
  targets.push_back(target(EV_CLASS_CUT, mode_set(MODE_DRAIN), 32'h0003_1FFF, ARG_VALUE, 0, 0, 1));
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));

  // G counted some of these events too
  foreach (targets[index]) u_apb.write(REG_EVENT_COUNT0 + 16'(4 * targets[index].code), 0);
  u_apb.write(REG_EVENT_STATUS, 32'hFFFF_FFFF);
  irq_prepare(1, targets);
  budget_history_reset();
  u_dram.ar_hold_first = cycle + 1;
  u_dram.ar_hold_last = '1;
  idle = flash_cmd_idle_pct;
  flash_cmd_idle_pct = 100;
  u_pmic.power_fail(2'b01);
  while (top_mode != MODE_DRAIN) begin
    @(posedge clk);
    if (cycle > fault_cycle + 200000) tb_fail($sformatf("%s: G + 1 never reached DRAIN", label));
  end
  drain_at = cycle;
  u_dram.ar_hold_last = drain_at + longint'(hold);
  while (top_mode != MODE_SEALED) begin
    @(posedge clk);
    if (cycle == drain_at + longint'(hold)) flash_cmd_idle_pct = idle;
    if (cycle > drain_at + 2000000) tb_fail($sformatf("%s: G + 1 never sealed", label));
  end
  flash_cmd_idle_pct = idle;
  if (!budget_seal(generation + 1, seal)) tb_fail($sformatf("%s: no seal of G + 1", label));
  dumped = repeat_budget_cut(label, first, entries, seal, after);
  own = count - first.persisted - first.poisoned;
  cfg.force_count = 1;
  cfg.forced_count = dumped;
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  foreach (targets[index]) begin
    if (targets[index].code == EV_CLASS_CUT)
      targets[index].first = 32'(psb_model::class_cut_arg(second));
    if (targets[index].code == EV_SEALED) targets[index].first = second.n;
    targets[index].second = targets[index].first;
  end
  check_chain_dump(second, $sformatf("%s G + 1", label));
  irq_check(label, 1, targets);
  foreach (irq_seen_last[index]) begin
    bit known;
    known = 0;
    foreach (targets[target_index]) if (targets[target_index].code == irq_seen_last[index].code)
      known = 1;
    if (irq_seen_last[index].code == EV_FAULT) known = irq_seen_last[index].mode == MODE_SEALED;
    if (!known)
      tb_error($sformatf("%s: unexpected log entry %s", label, entry_text(irq_seen_last[index])));
  end

  // the time-out in cycle B + 1 of DRAIN, with G + 1 cut between its own
  // entries
  if (budget_pulse(EV_DRAIN_TIMEOUT, pulse, entry))
    budget_length(label, "DRAIN_TIMEOUT", budget_entered(MODE_DRAIN), pulse, budget);
  $display("[%0d] %s: G + 1 inherits %0d entries and dumps %0d of its %0d own, %0d inherited entries walked after the cut, DRAIN %0d cycles",
           cycle, label, second.inherited, dumped, own, after,
           budget_entered(MODE_JOURNAL) - budget_entered(MODE_DRAIN));
  if (second.inherited != first.persisted + first.poisoned)
    tb_error($sformatf("%s: the model inherits %0d entries, G kept %0d", label, second.inherited,
                       first.persisted + first.poisoned));
  if (dumped >= own) tb_error($sformatf("%s: G + 1 skipped none of its own entries", label));
  budget_resume(second, label);
endtask

// The budget runs out in G + 1 while the walk is still among inherited
// entries. G loses data pages 2 to 9, so G + 1 owns the 32 entries at drain
// positions 8 to 39 and inherits the 32 after them. The held reads stop
// the walk inside the own entries once the record pipeline is full, past
// cycle B. In the second chain G is cut by the budget, and G + 1 runs out
// after its inherited entries, among its own.
task automatic test_budget_repeat_drain();
  int dumped;
  int after;
  repeat_budget_run("DRAIN budget among inherited entries", 620, 72, 200000,
                    '{2, 3, 4, 5, 6, 7, 8, 9}, 204000, dumped, after);
  if (after == 0)
    tb_error("DRAIN budget among inherited entries: no inherited entry after the cut");
  repeat_budget_run("DRAIN budget after inherited entries", 630, 80, 4000, '{}, 6000, dumped,
                    after);
  if (after != 0 || dumped == 0)
    tb_error($sformatf(
             "DRAIN budget after inherited entries: %0d own entries dumped, %0d inherited after the cut",
             dumped, after));
endtask

// Journal

// Reads of the journal tail at the DRAM port, by journal page, from the
// DRAM model's record: the cycles of their AR transfers and of their last
// R beats. A read is outstanding from the cycle after its AR transfer
// through the cycle of its last beat.
longint unsigned journal_asked_at[int][$];
longint unsigned journal_done_at[int][$];

function automatic void journal_reads_reset();
  journal_asked_at.delete();
  journal_done_at.delete();
  u_dram.start_ar_records();
endfunction

// Journal page of a DRAM address, or -1 outside the dumped tail
function automatic int journal_page_at(bit [39:0] addr);
  bit [31:0] start;
  bit [31:0] length;
  bit truncated;
  longint unsigned offset;
  if (cfg.journal_size == 0 || addr < cfg.journal_base ||
      addr >= cfg.journal_base + 40'(cfg.journal_size))
    return -1;
  psb_model::journal_tail(cfg, start, length, truncated);
  offset = (longint'(addr - cfg.journal_base) + cfg.journal_size - start) % cfg.journal_size;
  if (offset >= length) return -1;
  return int'(offset / PAYLOAD_BYTES);
endfunction

// Sort the recorded reads of the run just ended by journal page
function automatic void journal_reads_collect();
  foreach (u_dram.ar_records[index]) begin
    int page;
    page = journal_page_at(u_dram.ar_records[index].addr);
    if (page < 0) continue;
    journal_asked_at[page].push_back(u_dram.ar_records[index].cycle);
    if (u_dram.ar_records[index].done != 0)
      journal_done_at[page].push_back(u_dram.ar_records[index].done);
  end
endfunction

// Reads of a journal page outstanding in cycle at
function automatic int journal_open_reads(int page, longint unsigned at);
  int open;
  open = 0;
  if (journal_asked_at.exists(page))
    foreach (journal_asked_at[page][index]) if (journal_asked_at[page][index] < at) open++;
  if (journal_done_at.exists(page))
    foreach (journal_done_at[page][index]) if (journal_done_at[page][index] < at) open--;
  return open;
endfunction

// Bursts of a journal page requested up to and including cycle at
function automatic int journal_asked_by(int page, longint unsigned at);
  int asked;
  asked = 0;
  if (journal_asked_at.exists(page))
    foreach (journal_asked_at[page][index]) if (journal_asked_at[page][index] <= at) asked++;
  return asked;
endfunction

// Eight journal pages unless the caller moves the tail, then the bitmap
// and tag pages. The journal pages issued before the expiry come from the
// seal, and the bitmap and tag pages must follow them.
task automatic journal_budget_run(string label, bit [31:0] generation, int budget, int want,
                                  bit resume, output longint unsigned length, output int issued,
                                  input bit [31:0] journal_start = 32'h0000_1000,
                                  input bit [31:0] journal_end = 32'h0002_1000,
                                  input bit [31:0] journal_size = 32'h0004_0000);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump dump;
  beat_t seal[];
  longint unsigned journal_at;
  longint unsigned pulse;
  log_record_t entry;
  int allowed[$];
  int pages;
  int truncs;
  bit expired;

  dump_knobs();
  default_config();
  cfg.generation = generation;
  cfg.journal_size = journal_size;
  cfg.journal_start = journal_start;
  cfg.journal_end = journal_end;
  pages = psb_model::journal_pages_of(cfg);
  budget_bring_up(0);
  if (budget != 0) u_apb.write(REG_JOURNAL_BUDGET, budget);
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  if (want == 1)
    targets.push_back(target(EV_JOURNAL_TIMEOUT, mode_set(MODE_JOURNAL), 32'h1FFF, ARG_PAGES, 0, 0,
                             1));
  allowed = '{EV_JOURNAL_TIMEOUT, EV_JOURNAL_TRUNC};
  budget_fault(20, targets, entries);
  wait_mode(MODE_SEALED, 2000000);
  journal_reads_collect();
  journal_at = budget_entered(MODE_JOURNAL);
  length = budget_entered(MODE_SEAL) - journal_at;
  if (!budget_seal(cfg.generation, seal)) tb_fail($sformatf("%s: no seal on flash", label));
  issued = payload_word(seal, 5) [31:0];
  if (issued > pages)
    tb_error($sformatf("%s: %0d journal pages in the seal, the tail has %0d", label, issued, pages));
  cfg.force_journal = 1;
  cfg.forced_journal = issued;
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  budget_finish(label, dump, targets, allowed);

  expired = budget_pulse(EV_JOURNAL_TIMEOUT, pulse, entry);
  $display("[%0d] %s: JOURNAL lasted %0d cycles, budget %0d, %0d of %0d journal pages, time-out %s",
           cycle, label, length, budget, issued, pages, expired ? "logged" : "not logged");
  if (want == 0 && (expired || issued < pages))
    tb_error($sformatf("%s: %0d of %0d journal pages without an expiry", label, issued, pages));
  if (want == 1 && !expired) tb_error($sformatf("%s: no JOURNAL_TIMEOUT", label));
  if (issued < pages && !expired)
    tb_error($sformatf("%s: journal cut with no JOURNAL_TIMEOUT", label));
  if (expired) begin
    budget_length(label, "JOURNAL_TIMEOUT", journal_at, pulse, budget);
    if (entry.mode != MODE_JOURNAL)
      tb_error($sformatf("%s: JOURNAL_TIMEOUT logged in mode %0d", label, entry.mode));

    // A cut in the journal pages carries the first bitmap or tag page.
    // After the last journal page only the range of the pages is known.
    if (issued < pages && entry.arg != psb_model::journal_cut_arg(dump))
      tb_error($sformatf("%s: JOURNAL_TIMEOUT argument %0d, the first bitmap or tag page is %0d",
                         label, entry.arg, psb_model::journal_cut_arg(dump)));
    if (issued == pages && (entry.arg < psb_model::journal_cut_arg(dump) || entry.arg > dump.n))
      tb_error($sformatf("%s: JOURNAL_TIMEOUT argument %0d outside %0d to %0d", label, entry.arg,
                         psb_model::journal_cut_arg(dump), dump.n));
  end

  // JOURNAL_TRUNC only when the expiry left out a journal page
  truncs = 0;
  foreach (irq_seen_last[index]) begin
    if (irq_seen_last[index].code != EV_JOURNAL_TRUNC) continue;
    truncs++;
    if (irq_seen_last[index].mode != MODE_JOURNAL ||
        irq_seen_last[index].arg != psb_model::journal_cut_arg(dump) || !expired ||
        irq_seen_last[index].stamp != entry.stamp)
      tb_error($sformatf("%s: %s, expected in JOURNAL with argument %0d and the time-out's stamp",
                         label, entry_text(irq_seen_last[index]),
                         psb_model::journal_cut_arg(dump)));
  end
  $display("[%0d] %s: journal %s, JOURNAL_TRUNC logged %0d times", cycle, label,
           dump.journal_truncated ? "truncated" : "complete", truncs);
  if (truncs != (psb_model::journal_trunc_from_budget(cfg, dump) ? 1 : 0))
    tb_error($sformatf("%s: JOURNAL_TRUNC logged %0d times, %0d of %0d journal pages", label,
                       truncs, issued, pages));
  if (resume) budget_resume(dump, label);
endtask

// The second run cuts the journal pages in the middle, and the third lets
// the budget run out during the tag pages, after the last journal page.
task automatic test_budget_journal();
  longint unsigned length;
  longint unsigned natural;
  int issued;
  journal_budget_run("JOURNAL without expiry", 540, 0, 0, 0, natural, issued);
  journal_budget_run("JOURNAL budget", 541, int'(natural / 2), 1, 1, length, issued);
  if (issued == 0 || issued >= 8)
    tb_error($sformatf("JOURNAL budget: %0d of 8 journal pages, not cut in the middle", issued));
  journal_budget_run("JOURNAL budget in the tag pages", 542, int'(natural - natural / 8), 1, 1,
                     length, issued);
  if (issued != 8)
    tb_error($sformatf("JOURNAL budget in the tag pages: %0d of 8 journal pages", issued));
endtask

// A JOURNAL budget of one or two cycles runs out before the first journal
// page. The log must hold exactly the fault, JOURNAL_TIMEOUT and
// JOURNAL_TRUNC with one stamp, and SEALED, in that order. A zero budget
// is refused at the register.
task automatic test_budget_journal_early();
  int expected[] = '{EV_FAULT, EV_JOURNAL_TIMEOUT, EV_JOURNAL_TRUNC, EV_SEALED};
  longint unsigned length;
  int issued;

  default_config();
  bring_up();
  u_apb.expect_error(1, REG_JOURNAL_BUDGET, 0);
  u_apb.expect_read(REG_JOURNAL_BUDGET, 1048576);

  for (int budget = 1; budget <= 2; budget++) begin
    string label;
    beat_t seal[];
    bit in_order;
    label = $sformatf("JOURNAL budget %0d", budget);
    journal_budget_run(label, 640 + budget, budget, 1, 1, length, issued);
    if (issued != 0) tb_error($sformatf("%s: %0d journal pages issued", label, issued));
    if (!budget_seal(640 + budget, seal)) tb_fail($sformatf("%s: no seal on flash", label));
    if (!payload_word(seal, 1) [32])
      tb_error($sformatf("%s: the seal does not mark the journal truncated", label));

    in_order = irq_seen_last.size() == expected.size();
    foreach (irq_seen_last[index]) begin
      if (index < expected.size() && irq_seen_last[index].code != expected[index]) in_order = 0;
    end
    if (in_order && irq_seen_last[1].stamp != irq_seen_last[2].stamp) in_order = 0;
    if (!in_order)
      tb_error($sformatf(
               "%s: the log is not FAULT, JOURNAL_TIMEOUT and JOURNAL_TRUNC with one stamp, SEALED",
               label));
  end
endtask

// The JOURNAL budget runs out while a journal page is being read from
// DRAM. A run without expiry gives the cycles of the reads, and the budget
// of the second run expires halfway through the requests of target_page.
// The pages issued before the expiry are dumped whole and no later one is
// read, the seal marks the journal truncated, and the log holds FAULT,
// JOURNAL_TIMEOUT and JOURNAL_TRUNC with one stamp, and SEALED.
task automatic journal_read_cut_run(string label, bit [31:0] generation, int target_page,
                                    bit [31:0] journal_start, bit [31:0] journal_end);
  localparam bit [31:0] RING = 32'h0008_0000;
  int expected[] = '{EV_FAULT, EV_JOURNAL_TIMEOUT, EV_JOURNAL_TRUNC, EV_SEALED};
  longint unsigned natural;
  longint unsigned length;
  longint unsigned journal_at;
  longint unsigned first_ask;
  longint unsigned last_ask;
  longint unsigned cut;
  bit [31:0] start;
  bit [31:0] tail;
  bit by_size;
  beat_t seal[];
  int budget;
  int issued;
  int pages;
  int reading;
  int advancing;
  bit in_order;

  // Long DRAM latency keeps reads outstanding between the requests of a page
  dram_latency_min = 200;
  dram_latency_max = 300;

  // Reference run
  journal_budget_run({label, " without expiry"}, generation, 0, 0, 0, natural, issued,
                     journal_start, journal_end, RING);
  pages = psb_model::journal_pages_of(cfg);
  journal_at = budget_entered(MODE_JOURNAL);
  if (target_page >= pages - 2 || !journal_asked_at.exists(target_page) ||
      journal_asked_at[target_page].size() != PAYLOAD_BYTES / BURST_BYTES)
    tb_fail($sformatf("%s: journal page %0d of %0d was not read whole without expiry", label,
                      target_page, pages));
  first_ask = journal_asked_at[target_page][0];
  last_ask = journal_asked_at[target_page][$];
  budget = int'((first_ask + last_ask) / 2 - journal_at);
  $display("[%0d] %s: journal page %0d requested in cycles %0d to %0d of a %0d-cycle JOURNAL",
           cycle, label, target_page, first_ask - journal_at, last_ask - journal_at, natural);

  // Expiry in the middle of that page
  journal_budget_run(label, generation + 1, budget, 1, 1, length, issued, journal_start,
                     journal_end, RING);
  cut = budget_entered(MODE_JOURNAL) + longint'(budget);
  psb_model::journal_tail(cfg, start, tail, by_size);

  // The cut must land while a page still has bursts to request and reads
  // outstanding, with journal pages left to issue
  reading = 0;
  advancing = 0;
  for (int page = 0; page < pages; page++) begin
    int open;
    int asked;
    int bursts;
    open = journal_open_reads(page, cut);
    asked = journal_asked_by(page, cut);
    bursts = (int'(tail) - page * PAYLOAD_BYTES + BURST_BYTES - 1) / BURST_BYTES;
    if (bursts > PAYLOAD_BYTES / BURST_BYTES) bursts = PAYLOAD_BYTES / BURST_BYTES;
    if (open > 0) begin
      $display("[%0d] %s: in cycle %0d of JOURNAL page %0d has %0d reads outstanding, %0d of %0d %s",
               cycle, label, budget, page, open, asked, bursts, "bursts requested");
      reading++;
      if (asked < bursts) advancing++;
      if (page >= issued)
        tb_error($sformatf("%s: page %0d was being read at the expiry, the seal has %0d journal pages",
                           label, page, issued));
    end

    // Every issued page is read whole and no other is read
    if (page < issued && (!journal_asked_at.exists(page) || !journal_done_at.exists(page) ||
                          journal_asked_at[page].size() != bursts ||
                          journal_done_at[page].size() != bursts))
      tb_error($sformatf("%s: journal page %0d is in the seal but was not read whole", label,
                         page));
    if (page >= issued && journal_asked_at.exists(page))
      tb_error($sformatf("%s: journal page %0d was read but is not in the seal", label, page));
  end
  if (reading == 0 || advancing == 0)
    tb_error($sformatf("%s: no journal page was being read in cycle %0d of JOURNAL", label,
                       budget));
  if (issued >= pages)
    tb_error($sformatf("%s: the expiry left no journal page out (%0d of %0d)", label, issued,
                       pages));

  // Seal and log
  if (!budget_seal(generation + 1, seal)) tb_fail($sformatf("%s: no seal on flash", label));
  if (!payload_word(seal, 1) [32] || payload_word(seal, 2) [31:0] != 32'(issued * PAYLOAD_BYTES))
    tb_error($sformatf("%s: seal words 1 and 2 %h %h, expected the journal truncated at %0d bytes",
                       label, payload_word(seal, 1), payload_word(seal, 2),
                       issued * PAYLOAD_BYTES));
  in_order = irq_seen_last.size() == expected.size();
  foreach (irq_seen_last[index]) begin
    if (index < expected.size() && irq_seen_last[index].code != expected[index]) in_order = 0;
  end
  if (in_order && irq_seen_last[1].stamp != irq_seen_last[2].stamp) in_order = 0;
  if (!in_order)
    tb_error($sformatf(
             "%s: the log is not FAULT, JOURNAL_TIMEOUT and JOURNAL_TRUNC with one stamp, SEALED",
             label));
endtask

// A journal page can be issued well before its first read, so the tail is
// long enough for the cut to leave pages out. Sixteen pages on one lane,
// cut in the fifth.
task automatic test_budget_journal_read();
  journal_read_cut_run("JOURNAL cut in a page read", 550, 4, 32'h0000_1000, 32'h0004_1000);
endtask

// Twenty-four pages over both lanes, the tail wrapping after the fifth,
// cut in the seventh
task automatic test_large_budget_journal_read();
  journal_read_cut_run("large JOURNAL cut in a page read", 560, 6, 32'h0006_C000, 32'h0004_C000);
endtask

// The JOURNAL budget runs out in the cycles around the issue of one journal
// page. With fixed DRAM latency, no backpressure and the same entries, the
// runs are the same cycle for cycle up to the expiry, so a search over the
// budget finds the first one whose dump holds that page. The budget one
// below it expires in the cycle the page would have been issued.
task automatic test_budget_journal_issue();
  localparam int PAGE = 10;
  localparam bit [31:0] RING = 32'h0008_0000;
  longint unsigned natural;
  longint unsigned length;
  bit [31:0] generation;
  int low;
  int high;
  int first;
  int issued;

  backpressure(0);
  flash_prog_jitter = 0;
  dram_latency_min = 200;
  dram_latency_max = 200;
  budget_entry_source = "journal issue";
  generation = 700;
  journal_budget_run("JOURNAL issue without expiry", generation, 0, 0, 0, natural, issued,
                     32'h0000_1000, 32'h0004_1000, RING);

  // Smallest budget that leaves the page in
  low  = 1;
  high = int'(natural);
  while (low < high) begin
    int middle;
    middle = (low + high) / 2;
    generation++;
    journal_budget_run($sformatf("JOURNAL issue search, budget %0d", middle), generation, middle,
                       1, 0, length, issued, 32'h0000_1000, 32'h0004_1000, RING);
    if (issued > PAGE) high = middle;
    else low = middle + 1;
  end
  first = low;
  $display("[%0d] JOURNAL issue: journal page %0d is in the dump from a budget of %0d on", cycle,
           PAGE, first);

  // Budgets around the issue, the one below it checked through resume too
  for (int budget = first - 2; budget <= first + 2; budget++) begin
    generation++;
    journal_budget_run($sformatf("JOURNAL issue, budget %0d", budget), generation, budget, 1,
                       budget == first - 1, length, issued, 32'h0000_1000, 32'h0004_1000, RING);
    if ((budget == first - 1 && issued > PAGE) || (budget == first && issued <= PAGE))
      tb_error($sformatf("JOURNAL issue: a budget of %0d leaves %0d journal pages, the runs differ",
                         budget, issued));
  end
endtask

// Seal

// The budget runs out while SEAL waits for the pages before the seal, or
// while the seal page itself programs. The seal is still written, the dump
// is complete, and a later fault in SEALED starts nothing.
task automatic seal_budget_run(string label, bit [31:0] generation, int budget,
                               bit during_program, output longint unsigned seal_wait);
  irq_target_t targets[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned seal_at;
  longint unsigned pulse;
  longint unsigned seal_cmd;
  longint unsigned seal_done;
  log_record_t entry;
  int allowed[$];
  int count;

  dump_knobs();
  default_config();
  cfg.generation = generation;
  budget_bring_up(0);
  u_apb.write(REG_SEAL_BUDGET, budget);
  targets.push_back(target(EV_SEALED, mode_set(MODE_SEALED), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  targets.push_back(target(EV_SEAL_TIMEOUT, mode_set(MODE_SEAL), 32'h1FFF, ARG_VALUE, 0, 0, 1));
  budget_fault(12, targets, entries);
  wait_mode(MODE_SEALED, 1000000);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  targets[1].first  = dump.n;
  targets[1].second = dump.n;
  seal_at = budget_entered(MODE_SEAL);
  seal_cmd = 0;
  seal_done = 0;
  foreach (progs[index]) begin
    if (progs[index].magic && progs[index].generation == generation &&
        progs[index].ptype == PT_SEAL) begin
      seal_cmd  = progs[index].cmd_cycle;
      seal_done = progs[index].sts_cycle;
    end
  end
  seal_wait = seal_cmd - seal_at;
  budget_finish(label, dump, targets, allowed);
  $display("[%0d] %s: seal issued %0d and completed %0d cycles into SEAL, budget %0d", cycle,
           label, seal_cmd - seal_at, seal_done - seal_at, budget);
  if (budget_pulse(EV_SEAL_TIMEOUT, pulse, entry)) begin
    budget_length(label, "SEAL_TIMEOUT", seal_at, pulse, budget);
    if (during_program && (pulse <= seal_cmd || pulse >= seal_done))
      tb_error($sformatf("%s: SEAL_TIMEOUT in cycle %0d, the seal programs from %0d to %0d", label,
                         pulse, seal_cmd, seal_done));
  end

  // a complete dump: a fault after a power return starts nothing
  if (psb_model::repeat_on_fault(dump) != RP_NOTHING)
    tb_error($sformatf("%s: the model starts a repeat dump", label));
  power_return();
  fault_qualified();
  wait_cycles(20000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  read_event_count(EV_REPEAT_DUMP, count);
  if (count != 0) tb_error($sformatf("%s: a fault after a complete dump started a repeat", label));
  expect_no_pages(generation + 1, label);
  budget_resume(dump, label);
endtask

task automatic test_budget_seal();
  longint unsigned seal_wait;
  seal_budget_run("SEAL budget while waiting", 550, 60, 0, seal_wait);
  seal_budget_run("SEAL budget while the seal programs", 551,
                  int'(seal_wait) + flash_prog_time / 2, 1, seal_wait);
endtask

// Edges

// Budgets around the cycle in which SHED, QUIESCE, DRAIN and JOURNAL end on
// their own. The model gives the outcome: a time-out only when the phase's
// own end falls after cycle B, and then in cycle B + 1.
task automatic test_budget_edges();
  longint unsigned length;
  longint unsigned offset;
  longint unsigned expiry;
  longint unsigned returned;
  bit expired;
  bit want;
  int cut;
  int issued;
  int natural;

  // Every run writes the same entries. How long JOURNAL takes depends by a
  // few cycles on the classes of the dumped entries, so a run with other
  // entries would not end in the cycle that the measured run gives.
  budget_entry_source = "budget edges";

  // SHED: every domain acknowledges 40 cycles after its request, and the
  // last cycle of SHED is the one with the acknowledgments
  shed_budget_run("SHED on its own", 560, 65536, 40, 40, 0, 0, length, expired);
  natural = int'(length);
  for (int delta = -2; delta <= 2; delta++) begin
    string label;
    label = $sformatf("SHED budget %0d, natural end plus %0d", natural + delta, delta);
    want = psb_model::budget_times_out(natural + delta, natural - 1);
    shed_budget_run(label, 561 + delta + 2, natural + delta, 40, 40, want, 0, length, expired);
    if (length > natural) tb_error($sformatf("%s: SHED lasted %0d cycles", label, length));
  end

  // QUIESCE: the acknowledgment comes 50 cycles after the request, and the
  // wait ends in the cycle it is first high
  quiesce_budget_run("QUIESCE on its own", 570, 65536, 50, 0, 0, offset, expired);
  natural = int'(offset);
  for (int delta = -2; delta <= 2; delta++) begin
    want = psb_model::budget_times_out(natural + delta, natural);
    quiesce_budget_run($sformatf("QUIESCE budget %0d, acknowledgment plus %0d", natural + delta, delta),
                       571 + delta + 2, natural + delta, 50, want, 0, offset, expired);
  end

  // DRAIN: fixed DRAM latency and no idle cycles in the models, so that
  // the runs come close to the measured end. Two cycles short the walk has
  // passed every entry, so the time-out is logged with nothing skipped.
  backpressure(0);
  dram_latency_min = 60;
  dram_latency_max = 60;
  flash_prog_jitter = 0;
  drain_budget_run("DRAIN on its own", 580, 40, 0, 0, 0, 0, length, cut, expiry, returned);
  natural = int'(length);
  for (int delta = -2; delta <= 1; delta++) begin
    string label;
    label = $sformatf("DRAIN budget %0d, natural end plus %0d", natural + delta, delta);
    want = psb_model::budget_times_out(natural + delta, natural - 1);
    drain_budget_run(label, 581 + delta + 2, 40, natural + delta, 2, 0, 0, length, cut, expiry,
                     returned);
    if ((expiry != 0) != want)
      tb_error($sformatf("%s: DRAIN_TIMEOUT %s", label, want ? "not logged" : "logged"));
    if (cut != 40) tb_error($sformatf("%s: %0d of 40 entries dumped", label, cut));
  end

  // JOURNAL: the same models. Two cycles short every page has been issued,
  // so the time-out leaves the journal complete.
  journal_budget_run("JOURNAL on its own", 590, 0, 0, 0, length, issued);
  natural = int'(length);
  for (int delta = -2; delta <= 0; delta++) begin
    want = psb_model::budget_times_out(natural + delta, natural - 1);
    journal_budget_run($sformatf("JOURNAL budget %0d, natural end plus %0d", natural + delta, delta),
                       591 + delta + 2, natural + delta, want, 0, length, issued);
    if (issued != 8)
      tb_error($sformatf("JOURNAL budget, natural end plus %0d: %0d of 8 journal pages", delta,
                         issued));
  end
  budget_entry_source = "";
endtask

// Power returns in the cycle of an expiry. In SHED the return aborts the
// dump back to ARMED, and a SHED_TIMEOUT decided in that cycle logs ARMED.
// In DRAIN the return is only logged and the cut stands.
task automatic test_budget_return();
  longint unsigned delay;
  longint unsigned length;
  longint unsigned expiry;
  longint unsigned returned;
  longint unsigned return_at;
  longint unsigned aim;
  int offset;
  int cut;
  int hits;
  int budget;

  // SHED with no acknowledgment, and QUIESCE held so that no return
  // reaches DRAIN. The first try comes back well after the expiry and
  // gives its cycle, and the later ones walk the return up to it.
  dump_knobs();
  default_config();
  cfg.generation = 590;
  u_pm.set_all(-1);
  u_host.quiesce_delay = -1;
  budget = 200;
  budget_bring_up(0);
  u_apb.write(REG_DEBOUNCE_WINDOW, 1);
  u_apb.write(REG_SHED_BUDGET, budget);
  wait_sweep();
  arm();
  offset = -1;
  hits = 0;
  delay = budget + 40;
  aim = 0;
  for (int attempt = 0; attempt < 12; attempt++) begin
    log_record_t seen[$];
    longint unsigned shed_at;
    longint unsigned pulse;
    longint unsigned back;
    int timeouts;
    mode_e after;
    string step;
    step = $sformatf("SHED return %0d cycles after the fault", delay);
    drain_log(seen);
    budget_history_reset();
    fault_qualified();
    wait_cycles(int'(delay));
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);
    while (top_mode inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE}) @(posedge clk);
    after = top_mode;
    wait_cycles(80);
    drain_log(seen);
    shed_at = budget_entered(MODE_SHED);
    back = 0;
    pulse = 0;
    timeouts = 0;
    foreach (seen[index]) begin
      if (seen[index].code == EV_RETURN) back = reset_end_cycle + seen[index].stamp;
      if (seen[index].code == EV_SHED_TIMEOUT) begin
        pulse = reset_end_cycle + seen[index].stamp;
        timeouts++;
      end
    end
    $display("[%0d] %s: SHED from %0d, return in %0d, time-out in %0d, then mode %0d", cycle, step,
             shed_at, back, pulse, after);
    if (back == 0) tb_fail($sformatf("%s: no RETURN logged", step));
    if (after != MODE_ARMED) tb_fail($sformatf("%s: mode %0d after a return before DRAIN", step,
                                               after));
    expect_no_pages(cfg.generation, step);
    if (attempt == 0) begin
      if (timeouts != 1) tb_fail($sformatf("%s: SHED_TIMEOUT logged %0d times", step, timeouts));
      offset = int'(pulse - shed_at);
      aim = delay - (back - pulse) - 3;
      delay = aim;
      reopen_checks();
      continue;
    end
    foreach (seen[index]) $display("%s: log %s", step, entry_text(seen[index]));
    if (back < shed_at + offset - 1 && timeouts != 0)
      tb_error($sformatf("%s: SHED_TIMEOUT logged after a return before the expiry", step));

    // the return in the last cycle of SHED, which decides the time-out:
    // the abort wins and the time-out logs ARMED
    if (back == shed_at + offset - 1) begin
      hits++;
      if (timeouts != 1) tb_error($sformatf("%s: SHED_TIMEOUT logged %0d times", step, timeouts));
      foreach (seen[index]) begin
        if (seen[index].code == EV_SHED_TIMEOUT && seen[index].mode != MODE_ARMED)
          tb_error($sformatf("%s: SHED_TIMEOUT decided in the abort cycle logged mode %0d", step,
                             seen[index].mode));
      end
    end

    // the return in the first cycle of QUIESCE, where the time-out pulses
    if (back == shed_at + offset) begin
      hits++;
      if (timeouts != 1) tb_error($sformatf("%s: SHED_TIMEOUT logged %0d times", step, timeouts));
      foreach (seen[index]) begin
        if (seen[index].code inside {EV_SHED_TIMEOUT, EV_RETURN} &&
            seen[index].mode != MODE_QUIESCE)
          tb_error($sformatf("%s: %s, expected in QUIESCE", step, entry_text(seen[index])));
      end
    end
    foreach (seen[index]) begin
      if (seen[index].code == EV_SHED_TIMEOUT &&
          seen[index].arg != 32'(budget_value_at(budget_shed_open, pulse)))
        tb_error($sformatf("%s: SHED_TIMEOUT argument %h, requested and open domains %h", step,
                           seen[index].arg, budget_value_at(budget_shed_open, pulse)));
    end
    if (!adm_ready) tb_error($sformatf("%s: admission closed after the abort", step));
    if (shed_req != 0 || quiesce_req)
      tb_error($sformatf("%s: shed %h or quiesce %0d still requested in ARMED", step, shed_req,
                         quiesce_req));
    reopen_checks();
    if (back >= shed_at + offset) break;
    delay++;
  end
  if (hits != 2) tb_error($sformatf("SHED return: %0d of the two cycles around the expiry met", hits));

  // DRAIN: the return is aimed at the expiry from the miss of the try
  // before, three tries at most
  hits = 0;
  drain_budget_run("DRAIN for the return", 600, 120, 0, 0, 0, 0, length, cut, expiry, returned);
  budget = int'(length / 2);
  return_at = budget - 6;
  for (int attempt = 0; attempt < 3 && hits == 0; attempt++) begin
    drain_budget_run($sformatf("DRAIN return %0d cycles into DRAIN", return_at), 601 + attempt, 120,
                     budget, 1, attempt == 2, return_at, length, cut, expiry, returned);
    $display("[%0d] DRAIN return: expiry in %0d, return in %0d", cycle, expiry, returned);
    if (expiry == 0 || returned == 0) break;
    if (expiry == returned) hits++;
    else return_at = return_at + expiry - returned;
  end
  if (hits == 0) tb_error("DRAIN return: no return met the expiry");
endtask

// Range checks

// Last accepted and first refused value of a field: the refused write
// gets PSLVERR and leaves the accepted value in place
task automatic range_pair(string name, bit [15:0] addr, bit [31:0] accepted, bit [31:0] refused);
  u_apb.write(addr, accepted);
  u_apb.expect_read(addr, accepted);
  u_apb.expect_error(1, addr, refused);
  u_apb.expect_read(addr, accepted);
endtask

task automatic range_accept(bit [15:0] addr, bit [31:0] value);
  u_apb.write(addr, value);
  u_apb.expect_read(addr, value);
endtask

task automatic test_range_checks();
  bit [31:0] value;
  bit [31:0] status;
  bit [15:0] budgets[5] = '{REG_SHED_BUDGET, REG_QUIESCE_BUDGET, REG_DRAIN_BUDGET,
                            REG_JOURNAL_BUDGET, REG_SEAL_BUDGET};
  bit [15:0] bases[3] = '{REG_CACHE_BASE_LO, REG_JOURNAL_BASE_LO, REG_BITMAP_BASE_LO};
  bit [15:0] anywhere[8] = '{REG_PG_ENABLE, REG_V_DROPOUT, REG_CAP_COEFF, REG_STALE_TIMEOUT,
                             REG_ENERGY_PER_ENTRY, REG_ENERGY_RESERVE, REG_GEN_MIN, REG_GEN_MAX};
  bit [31:0] widest[8] = '{32'h3, 32'hFFF, 32'hFFFF, 32'hFFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                           32'hFFFF_FFFF, 32'hFFFF_FFFF};

  default_config();
  bring_up();
  wait_sweep();

  // windows
  range_pair("FAULT_WINDOW low", REG_FAULT_WINDOW, 1, 0);
  range_pair("FAULT_WINDOW high", REG_FAULT_WINDOW, 16'hFFFF, 32'h1_0000);
  range_pair("DEBOUNCE_WINDOW low", REG_DEBOUNCE_WINDOW, 1, 0);
  range_pair("DEBOUNCE_WINDOW high", REG_DEBOUNCE_WINDOW, 16'hFFFF, 32'h1_0000);
  u_apb.write(REG_FAULT_WINDOW, 32);
  u_apb.write(REG_DEBOUNCE_WINDOW, 32);

  // filter shift
  range_accept(REG_IIR_SHIFT, 0);
  range_pair("IIR_SHIFT high", REG_IIR_SHIFT, 11, 12);
  u_apb.expect_error(1, REG_IIR_SHIFT, 16);
  u_apb.write(REG_IIR_SHIFT, 2);

  // budgets and generation
  foreach (budgets[index]) begin
    range_pair("budget low", budgets[index], 1, 0);
    range_accept(budgets[index], 32'hFFFF_FFFF);
  end
  range_pair("GENERATION low", REG_GENERATION, 1, 0);
  range_accept(REG_GENERATION, 32'hFFFF_FFFF);

  // channels, dies, pages per block
  range_accept(REG_CHAN_ENABLE, 0);
  range_pair("CHAN_ENABLE high", REG_CHAN_ENABLE, (32'h1 << CHANNELS) - 1, 32'h1 << CHANNELS);
  u_apb.expect_error(1, REG_CHAN_ENABLE, 32'h1_0000);
  range_pair("DIES low", REG_DIES, 1, 0);
  range_pair("DIES high", REG_DIES, 4, 5);
  u_apb.expect_error(1, REG_DIES, 8);
  range_pair("PAGES_PER_BLOCK low", REG_PAGES_PER_BLOCK, 1, 0);
  range_pair("PAGES_PER_BLOCK high", REG_PAGES_PER_BLOCK, 512, 513);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 32'h400);

  // base addresses, 1 KiB aligned
  foreach (bases[index]) begin
    range_pair("base low", bases[index], 32'h400, 32'h3FF);
    u_apb.expect_error(1, bases[index], 32'h401);
    range_pair("base high", bases[index], 32'hFFFF_FC00, 32'hFFFF_FFFF);
  end

  // journal ring: the pointers stay inside it
  range_pair("JOURNAL_SIZE low", REG_JOURNAL_SIZE, 1024, 0);
  u_apb.expect_error(1, REG_JOURNAL_SIZE, 1023);
  u_apb.expect_error(1, REG_JOURNAL_SIZE, 1025);
  range_pair("JOURNAL_SIZE high", REG_JOURNAL_SIZE, 32'hFFFF_FC00, 32'hFFFF_FFFF);
  range_pair("JOURNAL_SIZE multiple", REG_JOURNAL_SIZE, 32'h1_0000, 32'h1_0000 + 512);
  range_accept(REG_JOURNAL_START, 0);
  range_pair("JOURNAL_START high", REG_JOURNAL_START, 32'hFFFF, 32'h1_0000);
  range_accept(REG_JOURNAL_END, 0);
  range_pair("JOURNAL_END high", REG_JOURNAL_END, 32'hFFFF, 32'h1_0000);
  u_apb.write(REG_JOURNAL_START, 32'h2400);
  u_apb.write(REG_JOURNAL_END, 32'h5000);
  range_pair("JOURNAL_SIZE above JOURNAL_END", REG_JOURNAL_SIZE, 32'h5400, 32'h5000);
  u_apb.write(REG_JOURNAL_END, 32'h1000);
  range_pair("JOURNAL_SIZE above JOURNAL_START", REG_JOURNAL_SIZE, 32'h2800, 32'h2400);
  u_apb.write(REG_JOURNAL_SIZE, 32'h1_0000);
  range_accept(REG_JOURNAL_FULL, 1);
  u_apb.expect_error(1, REG_JOURNAL_FULL, 2);
  u_apb.write(REG_JOURNAL_FULL, 0);

  // bitmap length
  range_pair("BITMAP_LEN low", REG_BITMAP_LEN, 0, 1);
  range_pair("BITMAP_LEN high", REG_BITMAP_LEN, 65536, 65537);
  u_apb.expect_error(1, REG_BITMAP_LEN, 65536 + 1024);

  // scan count: the list holds 256 entries
  range_accept(REG_SCAN_COUNT, 0);
  range_pair("SCAN_COUNT high", REG_SCAN_COUNT, 256, 257);
  u_apb.expect_error(1, REG_SCAN_COUNT, 511);
  u_apb.expect_error(1, REG_SCAN_COUNT, 512);

  // fields without a range take every value of their bits
  foreach (anywhere[index]) begin
    range_accept(anywhere[index], 0);
    if (widest[index] == 32'hFFFF_FFFF) range_accept(anywhere[index], widest[index]);
    else range_pair("widest value", anywhere[index], widest[index], widest[index] + 1);
  end

  // only CHAN_ENABLE and PG_ENABLE feed CFG_OK
  u_apb.write(REG_PG_ENABLE, 0);
  u_apb.write(REG_CHAN_ENABLE, 0);
  u_apb.expect_read(REG_STATUS, 0, STATUS_CFG_OK);
  u_apb.write(REG_PG_ENABLE, 3);
  u_apb.expect_read(REG_STATUS, 0, STATUS_CFG_OK);
  u_apb.write(REG_CHAN_ENABLE, (32'h1 << CHANNELS) - 1);
  u_apb.expect_read(REG_STATUS, STATUS_CFG_OK, STATUS_CFG_OK);

  // pool window words
  range_pair("POOL_BLOCK", pool_block_addr(CHANNELS - 1, 3, 15), 32'hFFF, 32'h1000);
  range_accept(pool_count_addr(0, 0), 0);
  range_pair("POOL_COUNT", pool_count_addr(0, 0), 16, 17);
  u_apb.expect_error(1, pool_count_addr(0, 0), 32);
  range_pair("POOL_RESERVE channel", pool_reserve_addr(3),
             32'h8000_0000 | (32'(CHANNELS - 1) << 16) | (3 << 12) | 32'hFFF,
             32'h8000_0000 | (32'(CHANNELS) << 16));
  u_apb.expect_error(1, pool_reserve_addr(3), 32'(CHANNELS) << 16);
  u_apb.expect_error(1, pool_reserve_addr(3), 32'h0000_4000);
  u_apb.expect_error(1, pool_reserve_addr(3), 32'h4000_0000);
  u_apb.write(pool_reserve_addr(3), 0);

  // scan list words
  range_pair("scan list channel", SCAN_BASE + 16'(4 * 255),
             (32'(CHANNELS - 1) << 16) | (3 << 12) | 32'hFFF, 32'(CHANNELS) << 16);
  u_apb.expect_error(1, SCAN_BASE, 32'h0010_0000);
  u_apb.expect_error(1, SCAN_BASE, 32'h0000_4000);

  // the journal pointers are checked in every mode, here in ARMED
  write_config();
  load_pool();
  arm();
  u_apb.read(REG_STATUS, status);
  if (status[3:0] != MODE_ARMED) tb_error($sformatf("STATUS %h after ARM", status));
  range_pair("JOURNAL_END in ARMED", REG_JOURNAL_END, cfg.journal_size - 1, cfg.journal_size);
  range_pair("JOURNAL_START in ARMED", REG_JOURNAL_START, cfg.journal_size - 1,
             cfg.journal_size);
  u_apb.expect_error(1, REG_JOURNAL_SIZE, 32'h2_0000);
  u_apb.expect_read(REG_JOURNAL_SIZE, cfg.journal_size);
  u_apb.read(REG_CMD_STATUS, value);
  $display("[%0d] range checks done, CMD_STATUS %h", cycle, value);
endtask
