// Register checks, repeat dump, small pools, power cuts and the dump time

// Two writes queued together, so the second setup cycle follows the first
// transfer at once
task automatic back_to_back(bit [15:0] first_addr, bit [31:0] first_data, bit [15:0] second_addr,
                            bit [31:0] second_data, output bit first_error,
                            output bit second_error);
  bit [31:0] rdata;
  fork
    u_apb.access(1, first_addr, first_data, 4'hF, rdata, first_error);
    begin
      #0;
      u_apb.access(1, second_addr, second_data, 4'hF, rdata, second_error);
    end
  join
endtask

task automatic window_range(bit [15:0] addr);
  u_apb.expect_read(addr, 32);
  u_apb.expect_error(1, addr, 0);
  u_apb.expect_read(addr, 32);
  u_apb.expect_error(1, addr, 32'h0001_0000);
  u_apb.expect_read(addr, 32);
  u_apb.write(addr, 32'hFFFF);
  u_apb.expect_read(addr, 32'hFFFF);
  u_apb.write(addr, 1);
  u_apb.expect_read(addr, 1);
  u_apb.write(addr, 32);
endtask

task automatic test_regs_cases();
  bit first_error;
  bit second_error;
  bit [31:0] value;

  default_config();
  bring_up();
  wait_sweep();

  // PAGES_PER_BLOCK range
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 0);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 513);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 1023);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 32'h400);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.write(REG_PAGES_PER_BLOCK, 512);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 512);
  u_apb.write(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 0);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_read(REG_STATUS, STATUS_CFG_OK, STATUS_CFG_OK);

  // qualification windows
  window_range(REG_FAULT_WINDOW);
  window_range(REG_DEBOUNCE_WINDOW);

  // other range checks
  u_apb.expect_error(1, REG_DIES, 0);
  u_apb.expect_error(1, REG_DIES, 5);
  u_apb.expect_read(REG_DIES, 4);
  u_apb.expect_error(1, REG_CHAN_ENABLE, 32'h1 << CHANNELS);
  u_apb.expect_read(REG_CHAN_ENABLE, (32'h1 << CHANNELS) - 1);
  u_apb.expect_error(1, REG_JOURNAL_SIZE, 32'h0001_0100);
  u_apb.expect_read(REG_JOURNAL_SIZE, 32'h0010_0000);
  u_apb.expect_error(1, REG_BITMAP_LEN, 65536 + 1024);
  u_apb.expect_error(1, REG_BITMAP_LEN, 1000);
  u_apb.expect_read(REG_BITMAP_LEN, 0);
  u_apb.write(REG_BITMAP_LEN, 65536);
  u_apb.expect_read(REG_BITMAP_LEN, 65536);
  u_apb.expect_error(1, REG_SHED_MASK, 32'h100);
  u_apb.expect_read(REG_SHED_MASK, 32'hFF);
  u_apb.expect_error(1, REG_CACHE_BASE_HI, 32'h100);

  // access errors
  u_apb.expect_error(1, REG_ID, 0);
  u_apb.expect_error(0, REG_FAULT_WINDOW + 16'h1);
  u_apb.expect_error(1, REG_FAULT_WINDOW, 7, 4'h3);
  u_apb.expect_read(REG_FAULT_WINDOW, 32);
  u_apb.expect_error(0, 16'h1000);
  u_apb.expect_error(0, 16'h0CC);
  u_apb.expect_error(1, REG_CMD, 3);
  u_apb.expect_read(REG_CMD_STATUS, 0);

  // W1C and WC on the event registers, CMD_REFUSED from RELEASE in IDLE
  release_block(CMD_BAD_MODE);
  u_apb.expect_read(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED, 32'hFFFF_FFFF);
  u_apb.write(REG_EVENT_STATUS, 0);
  u_apb.write(REG_EVENT_STATUS, ~(32'h1 << EV_CMD_REFUSED));
  u_apb.expect_read(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED, 32'h1 << EV_CMD_REFUSED);
  u_apb.write(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_EVENT_STATUS, 0, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 1);
  u_apb.write(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 32'h1234);
  u_apb.expect_read(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 0);
  if (irq) tb_error("interrupt raised with IRQ_ENABLE zero");
  u_apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'h0FFF_FFFF);
  wait_cycles(3);
  if (!irq) tb_error("interrupt low with CMD_REFUSED pending and enabled");
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF & ~(32'h1 << EV_CMD_REFUSED));
  u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED, 32'hFFFF_FFFF);
  u_apb.write(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_IRQ_STATUS, 0);
  wait_cycles(3);
  if (irq) tb_error("interrupt still high after its IRQ_STATUS bit was cleared");
  u_apb.write(REG_IRQ_ENABLE, 0);

  // A command answer is registered in the sequencer and BUSY clears a cycle
  // later, so the setup cycle two cycles after the CMD write still sees BUSY.
  write_config();
  load_pool();
  back_to_back(REG_CMD, CMD_RELEASE, REG_CMD, CMD_ARM, first_error, second_error);
  if (first_error) tb_error("RELEASE write to CMD refused");
  if (!second_error) tb_error("CMD write while the previous command is busy not refused");
  do u_apb.read(REG_CMD_STATUS, value); while (value[31]);
  if (value[5:4] != CMD_RELEASE || value[2:0] != CMD_BAD_MODE)
    tb_error($sformatf(
             "CMD_STATUS %h after a refused second command, expected RELEASE answered %0d",
             value,
             CMD_BAD_MODE
             ));
  u_apb.expect_read(REG_CMD, CMD_RELEASE);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  back_to_back(REG_CMD, CMD_RELEASE, REG_GENERATION, 77, first_error, second_error);
  if (!second_error) tb_error("configuration write while a command is busy not refused");
  u_apb.expect_read(REG_GENERATION, cfg.generation);
  back_to_back(REG_CMD, CMD_RELEASE, pool_block_addr(0, 0, 0), 5, first_error, second_error);
  if (!second_error) tb_error("pool window write while a command is busy not refused");
  u_apb.expect_read(pool_block_addr(0, 0, 0), pool_first_block);

  // configuration writes outside IDLE
  arm();
  u_apb.expect_error(1, REG_GENERATION, 99);
  u_apb.expect_read(REG_GENERATION, cfg.generation);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 32);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, pages_per_block);
  u_apb.expect_error(1, REG_FAULT_WINDOW, 40);
  u_apb.expect_read(REG_FAULT_WINDOW, 32);
  u_apb.expect_error(1, pool_count_addr(0, 0), 1);
  u_apb.expect_read(pool_count_addr(0, 0), pool_blocks);
  u_apb.write(REG_JOURNAL_START, 32'h0000_2800);
  u_apb.expect_read(REG_JOURNAL_START, 32'h0000_2800);
  u_apb.write(REG_JOURNAL_END, 32'h0000_7000);
  u_apb.expect_read(REG_JOURNAL_END, 32'h0000_7000);
  arm(CMD_BAD_MODE);
  u_apb.expect_read(REG_STATUS, MODE_ARMED, 32'hF);
endtask

// Energy-limited dump with a power return, then a second fault in SEALED
task automatic test_repeat_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  model_cfg_t first_cfg;
  longint unsigned cycles;
  bit [31:0] filtered;
  bit [31:0] previous;
  int count;
  int polls;

  default_config();
  cfg.energy_per_entry = 100000;
  cfg.energy_reserve = 4000000;
  cfg.energy = psb_model::energy_of(3000, 1024, 256);
  cfg.energy_valid = 1;
  u_pmic.voltage(3000);
  start_armed();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  u_apb.expect_read(REG_ENERGY, cfg.energy);
  write_entries(100, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  // first dump, power back during DRAIN
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_DRAIN, 100000);
  u_pmic.power_up();
  wait_irq(600000);
  u_apb.expect_read(REG_STATUS, 32'h19 | STATUS_INCOMPLETE, 32'h1F | STATUS_INCOMPLETE);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  check_against_model(entries, first);
  if (first.skipped == 0) tb_error("first dump skipped nothing, the repeat has nothing to add");
  $display("[%0d] first dump: %0d of %0d entries, %0d pages", cycle, first.dumped, entries.size(),
           first.n + 1);

  // recharged capacitors, then a second fault
  first_cfg = cfg;
  cfg.generation = first_cfg.generation + 1;
  cfg.repeat_dump = 1;
  cfg.pool_pages = first_cfg.pool_pages - (first.n + 1);
  u_pmic.voltage(3600);

  // The filter truncates, so it settles a few codes under the input. The
  // model takes the estimate from the settled VFILT.
  polls = 0;
  filtered = 0;
  do begin
    previous = filtered;
    wait_cycles(100);
    u_apb.read(REG_VFILT, filtered);
    if (++polls > 200) tb_fail($sformatf("VFILT reads %0d, never settles near 3600", filtered));
  end while (filtered != previous || filtered < 3590 || filtered > 3600);
  wait_cycles(20);
  cfg.energy = psb_model::energy_of(12'(filtered), 1024, 256);
  u_apb.expect_read(REG_ENERGY, cfg.energy);
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  fault_until_sealed(600000, cycles);
  read_event_count(EV_REPEAT_DUMP, count);
  if (count != 1) tb_error($sformatf("REPEAT_DUMP count %0d, expected 1", count));
  check_against_model(entries, second);
  $display(
      "[%0d] repeat dump of generation %0d: %0d of %0d entries, sealed %0d cycles after the line dropped",
      cycle, cfg.generation, second.dumped, entries.size(), cycles);
  if (second.dumped <= first.dumped) tb_error("the repeat dump holds no more than the first");
  if (seals_checked != 2) tb_error($sformatf("%0d seals seen, expected 2", seals_checked));

  // resume takes the repeat dump
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, cfg.generation);
endtask

// Pool of one block on each of two dies, four pages a block, and the two
// reserve blocks
task automatic load_min_pool();
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      int count;
      count = (chan < 2 && die == 0) ? 1 : 0;
      if (count != 0) begin
        u_apb.write(pool_block_addr(chan, die, 0), pool_first_block);
        pool_allowed[{4'(chan), 2'(die), 12'(pool_first_block)}] = 1;
      end
      u_apb.write(pool_count_addr(chan, die), count);
    end
  end
  u_apb.write(pool_reserve_addr(0), 32'h8000_0000 | (0 << 16) | (1 << 12) | 900);
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (1 << 16) | (2 << 12) | 901);
  pool_allowed[{4'd0, 2'd1, 12'd900}] = 1;
  pool_allowed[{4'd1, 2'd2, 12'd901}] = 1;
  cfg.pool_pages = 2 * pages_per_block;
endtask

// One minimal-pool run, 20 entries: 16 fit next to 2 journal pages, a
// bitmap page and the seal
task automatic min_pool_run(string label, int journal_fails, int seal_fails, int expect_failed);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  bit [31:0] value;
  bit [31:0] irq_status;
  int count;
  longint unsigned start;

  default_config();
  cfg.generation  = 30 + journal_fails * 5 + seal_fails;
  pages_per_block = 4;
  fail_rules.delete();
  if (journal_fails != 0)
    fail_rules.push_back('{cfg.generation, -1, PT_JOURNAL, journal_fails, FAIL_DAMAGED});
  if (seal_fails != 0)
    fail_rules.push_back('{cfg.generation, -1, PT_SEAL, seal_fails, FAIL_DAMAGED});
  bring_up();
  write_config();
  load_min_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  start = cycle;
  u_pmic.power_fail(2'b01);
  wait_irq(1500000);
  u_apb.read(REG_STATUS, value);
  u_apb.read(REG_IRQ_STATUS, irq_status);
  read_event_count(EV_PROG_FAIL, count);
  $display(
      "[%0d] %s: ended %0d cycles after the fault, STATUS %h, IRQ_STATUS %h, %0d program failures",
      cycle, label, cycle - start, value, irq_status, count);
  if (value[3:0] != MODE_SEALED)
    tb_error($sformatf("%s: mode %0d at the interrupt", label, value[3:0]));
  if (irq_status[11:10] == 2'b11 || irq_status[11:10] == 2'b00)
    tb_error($sformatf(
             "%s: IRQ_STATUS %h, expected exactly one of SEALED and SEAL_FAIL", label, irq_status));
  if (value[9] != irq_status[11])
    tb_error($sformatf(
             "%s: STATUS.SEAL_FAILED %0d disagrees with IRQ_STATUS %h", label, value[9], irq_status
             ));
  if (expect_failed >= 0 && value[9] != expect_failed[0])
    tb_error($sformatf("%s: SEAL_FAILED %0d, expected %0d", label, value[9], expect_failed));
  if ((journal_fails != 0 || seal_fails != 0) && count == 0)
    tb_error($sformatf("%s: no PROG_FAIL event", label));
  if (seal_fails >= 4 && !value[10])
    tb_error($sformatf("%s: failed seal not reported incomplete", label));
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);

  // a journal page that lands on its first retarget changes nothing the
  // model sees
  if (expect_failed == 0 && journal_fails <= 1) begin
    check_against_model(entries, dump);
    if (dump.skipped != 4)
      tb_error($sformatf("%s: the model skips %0d entries, the test meant 4", label, dump.skipped));
  end
  fail_rules.delete();
endtask

task automatic test_min_pool();
  min_pool_run("no failure", 0, 0, 0);
  min_pool_run("journal fails once, seal once", 1, 1, 0);
  min_pool_run("seal fails every time", 0, 8, 1);
  min_pool_run("journal fails every time", 8, 0, -1);
  min_pool_run("journal and seal fail every time", 8, 8, 1);
endtask

// Directed cases of the dump ordering model, each with the generation
// before it on flash as the fallback
task automatic order_run(string label, bit [31:0] generation, int seal_fails, int data_seq,
                         int data_fails, fail_mode_e data_mode, bit expect_failed);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  bit [26:0] previous[int];
  bit [31:0] value;
  int count;

  default_config();
  cfg.generation = generation;
  fail_rules.delete();
  if (seal_fails != 0) fail_rules.push_back('{generation, -1, PT_SEAL, seal_fails, FAIL_DAMAGED});
  if (data_fails != 0)
    fail_rules.push_back('{generation, data_seq, PT_DATA, data_fails, data_mode});
  start_armed();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_irq(600000);
  u_apb.read(REG_STATUS, value);
  if (value[3:0] != MODE_SEALED || value[9] != expect_failed)
    tb_error($sformatf(
             "%s: STATUS %h, expected SEALED with SEAL_FAILED %0d", label, value, expect_failed));
  u_apb.expect_read(REG_IRQ_STATUS, expect_failed ? 32'h800 : 32'h400, 32'hC00);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  read_event_count(EV_PROG_FAIL, count);
  if (count != (seal_fails < 4 ? seal_fails : 4) + data_fails)
    tb_error($sformatf(
             "%s: PROG_FAIL count %0d, expected %0d",
             label,
             count,
             (seal_fails < 4 ? seal_fails : 4) + data_fails
             ));
  if (!expect_failed) begin
    dump = psb_model::predict_dump(cfg, entries, dram_errors);
    if (data_fails >= 4) psb_model::mark_unplaced(dump, data_seq);
    tb_check::check_dump(dump);
    check_dump_registers(dump);
  end
  fail_rules.delete();

  scan.delete();
  preload_previous(generation - 1, scan, previous);
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, expect_failed ? generation - 1 : generation);
  u_apb.read(REG_RESUME_STATUS, value);
  $display("[%0d] %s: RESUME_STATUS %h", cycle, label, value);
endtask

task automatic test_order_cases();
  order_run("seal fails once", 5, 1, 0, 0, FAIL_ERASED, 0);
  order_run("seal fails three times", 15, 3, 0, 0, FAIL_ERASED, 0);
  order_run("seal fails four times", 25, 4, 0, 0, FAIL_ERASED, 1);
  order_run("data page 0 fails and reads erased", 35, 0, 0, 1, FAIL_ERASED, 0);
  order_run("data page 1 fails four times", 45, 0, 1, 4, FAIL_DAMAGED, 0);
endtask

// Power cuts: a small dump of generation 5 over generation 4 on flash, the
// store torn at a random cycle, then RESUME against the model's answer for
// the torn store
task automatic compare_resume(model_resume expected, int trial, longint unsigned offset,
                              output int misses);
  bit [31:0] value;
  bit [31:0] word;
  string seen;
  misses = 0;
  seen   = "";
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'(expected.result) || value[2] != expected.fell_back ||
      (expected.result == 1 && value[7:4] != 4'(expected.seal_copies))) begin
    misses++;
    seen = $sformatf(
        "%s status %h (model result %0d, fell back %0d, %0d copies)",
        seen,
        value,
        expected.result,
        expected.fell_back,
        expected.seal_copies
    );
  end
  if (expected.result == 1) begin
    u_apb.read(REG_RESUME_GENERATION, value);
    if (value != expected.generation) begin
      misses++;
      seen = $sformatf("%s generation %0d (model %0d)", seen, value, expected.generation);
    end
  end
  u_apb.read(REG_RESUME_PAGES, value);
  if (value != (expected.result == 1 ? expected.pages : 0)) begin
    misses++;
    seen = $sformatf("%s pages %0d (model %0d)", seen, value, expected.pages);
  end
  for (int counter = 0; counter < 8; counter++) begin
    u_apb.read(REG_RESUME_COUNTER0 + 16'(4 * counter), value);
    if (value != expected.counter[counter]) begin
      misses++;
      seen = $sformatf("%s counter %0d %0d (model %0d)", seen, counter, value,
                       expected.counter[counter]);
    end
  end
  for (int page = 0; page < expected.pages + 2; page++) begin
    word = 0;
    if (expected.result == 1 && page < expected.pages && expected.valid[page])
      word = {1'b1, 3'(expected.ptype[page]), 1'b0, expected.addr[page]};
    u_apb.read(SCAN_BASE + 16'(4 * (4096 + page)), value);
    if (value != word) begin
      misses++;
      seen = $sformatf("%s manifest %0d %h (model %h)", seen, page, value, word);
    end
  end
  if (misses != 0)
    $display("[%0d] miss: trial %0d cut at fault + %0d:%s", cycle, trial, offset, seen);
endtask

// Generation 4, encoded once and written back before every trial
beat_t cut_previous[bit [26:0]][];

task automatic preload_cut_previous();
  if (cut_previous.num() == 0) begin
    model_cfg_t previous;
    model_entry_t entries[$];
    model_dump dump;
    previous = cfg;
    previous.generation = cfg.generation - 1;
    for (int index = 0; index < 4; index++)
    entries.push_back('{index * 7 + 1, index, 64'(index), index});
    dump = psb_model::predict_dump(previous, entries, dram_errors);
    foreach (dump.pages[seq]) begin
      beat_t beats[];
      dump.pages[seq].encode(beats);
      cut_previous[flash_addr(2, 3, 700, seq)] = beats;
    end
  end
  foreach (cut_previous[addr]) begin
    store.pages[addr] = cut_previous[addr];
    store_state[addr] = PS_PRELOADED;
  end
endtask

// Returns the cycles from the fault to the seal when cut is zero
task automatic power_cut_trial(int trial, longint unsigned cut, output int misses,
                               output longint unsigned sealed_after);
  int used[$];
  model_resume expected;
  longint unsigned start;

  // the records of the last trial name the same generation
  progs.delete();
  seal_data.delete();
  programs_outstanding = 0;

  default_config();
  cfg.journal_start = 32'h0000_2400;
  cfg.journal_end = 32'h0000_2400;
  cfg.bitmap_len = 1024;
  pages_per_block = 8;
  bring_up();
  write_config();
  load_min_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  preload_cut_previous();
  scan = '{
      '{2, 3, 700},
      '{0, 0, pool_first_block},
      '{1, 0, pool_first_block},
      '{0, 1, 900},
      '{1, 2, 901}
  };
  write_entries(4 + $urandom_range(8, 0), -1, used);
  u_host.wait_idle();

  start = cycle;
  u_pmic.power_fail(2'b01);
  sealed_after = 0;
  if (cut == 0) begin
    wait_irq(400000);
    sealed_after = cycle - start;
    wait_cycles(100);
  end else begin
    while (cycle < start + cut) @(posedge clk);
  end

  // tear and reset at one edge
  u_host.drop_queues();
  tear_request = 1;
  rst_n <= 0;
  wait_cycles(3);
  tear_request = 0;
  foreach (tear_done[chan]) tear_done[chan] = 0;

  restart_for_resume(scan);
  expected = psb_model::predict_resume(store, scan, resume_config());
  start_resume();
  wait_resume_end(400000);
  compare_resume(expected, trial, cut, misses);
endtask

task automatic test_power_cut();
  int first;
  int trials;
  int agreed;
  int misses;
  longint unsigned span;
  longint unsigned sealed_after;
  longint unsigned cut;

  if (!$value$plusargs("first_trial=%d", first)) first = 0;
  if (!$value$plusargs("trials=%d", trials)) trials = 20;
  flash_prog_time   = 400;
  flash_prog_jitter = 100;

  // an uncut dump sets the range of the cut points
  power_cut_trial(first + trials, 0, misses, span);
  if (misses != 0) tb_error("resume of the uncut calibration dump differs from the model");
  $display("[%0d] calibration dump sealed %0d cycles after the line dropped", cycle, span);

  agreed = 0;
  for (int trial = first; trial < first + trials; trial++) begin
    cut = 1 + $urandom_range(int'(span) + 200, 0);
    power_cut_trial(trial, cut, misses, sealed_after);
    if (misses == 0) agreed++;
  end
  $display("power_cut: trials %0d to %0d, %0d of %0d agree with the model", first,
           first + trials - 1, agreed, trials);
endtask

// Dump time of the large build: full cache and a 2 MiB journal tail
task automatic test_measure_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  longint unsigned start;

  default_config();
  cfg.journal_size = 32'h0040_0000;
  cfg.journal_start = 32'h0010_0000;
  cfg.journal_end = 32'h0030_0000;
  cfg.bitmap_len = 65536;
  pages_per_block = 64;
  pool_blocks = 1;
  flash_prog_time = 66000;
  flash_prog_jitter = 200;
  flash_read_time = 40;
  dram_latency_min = 600;
  dram_latency_max = 600;
  backpressure(0);
  start_armed();

  for (int batch = 0; batch < ENTRIES / 256; batch++) begin
    write_entries(256, batch % CLASSES, used);
    u_host.wait_idle();
  end
  u_host.listed(entries);
  if (entries.size() != ENTRIES)
    tb_error($sformatf("%0d of %0d entries listed", entries.size(), ENTRIES));

  start = cycle;
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  start = fault_cycle;
  wait_irq(4000000);
  cycles = cycle - start;
  $display(
      "measure_dump: %0d entries and a %0d KiB journal tail sealed %0d cycles after the qualified fault (target 2600000)",
      entries.size(), (cfg.journal_end - cfg.journal_start) / 1024, cycles);
  if (cycles > 2_600_000) tb_error($sformatf("dump took %0d cycles, above 2,600,000", cycles));
  u_apb.expect_read(REG_STATUS, 32'h9, 32'hF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'hC00);
  check_against_model(entries, dump);
endtask
