// Top-level tests, included in tb_psb_top

model_cfg_t cfg;
int pages_per_block;
int pool_blocks;
int pool_first_block;
int next_tag;
bit [7:0] shed_mask;

// Bring-up and configuration

// With until_beat the reset is held past its cycles until the DRAM model
// presents a beat, for at most the model's longest latency
task automatic reset_block(int cycles = 8, bit until_beat = 0);
  @(posedge clk);
  rst_n <= 0;
  repeat (cycles) @(posedge clk);
  for (int extra = 0; until_beat && !axi_rvalid && extra < dram_latency_max; extra++)
    @(posedge clk);
  rst_n <= 1;
  reset_end_cycle = cycle + 1;
  fault_seen = 0;
  fence_reopen = 1;
  u_host.host_protocol_expected = 0;
  u_host.flush_protocol_expected = 0;
endtask

task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

task automatic default_config();
  cfg = '{default: 0};
  cfg.entries = ENTRIES;
  cfg.generation = 5;
  cfg.cache_base = 40'h00_1000_0000;
  cfg.journal_base = 40'h01_0000_0000;
  cfg.journal_size = 32'h0001_0000;
  cfg.journal_start = 32'h0000_2400;
  cfg.journal_end = 32'h0000_7400;
  cfg.bitmap_base = 40'h01_0010_0000;
  cfg.bitmap_len = 2048;
  cfg.gen_max = 32'hFFFF_FFFF;
  cfg.dram_seed = dram_seed;
  pages_per_block = 16;
  pool_blocks = 2;
  pool_first_block = 100;
  shed_mask = 8'h0F;
  next_tag = 0;
  retry_count = 0;
  retry_offset = '0;
endtask

task automatic write_config();
  bit [15:0] addrs [$];
  bit [31:0] values[$];
  addrs = '{
      REG_GENERATION,
      REG_CACHE_BASE_LO,
      REG_CACHE_BASE_HI,
      REG_JOURNAL_BASE_LO,
      REG_JOURNAL_BASE_HI,
      REG_JOURNAL_SIZE,
      REG_JOURNAL_START,
      REG_JOURNAL_END,
      REG_JOURNAL_FULL,
      REG_BITMAP_BASE_LO,
      REG_BITMAP_BASE_HI,
      REG_BITMAP_LEN,
      REG_ENERGY_PER_ENTRY,
      REG_ENERGY_RESERVE,
      REG_PAGES_PER_BLOCK,
      REG_SHED_MASK
  };
  values = '{
      cfg.generation,
      cfg.cache_base[31:0],
      {24'h0, cfg.cache_base[39:32]},
      cfg.journal_base[31:0],
      {24'h0, cfg.journal_base[39:32]},
      cfg.journal_size,
      cfg.journal_start,
      cfg.journal_end,
      {31'h0, cfg.journal_full},
      cfg.bitmap_base[31:0],
      {24'h0, cfg.bitmap_base[39:32]},
      cfg.bitmap_len,
      cfg.energy_per_entry,
      cfg.energy_reserve,
      pages_per_block,
      {24'h0, shed_mask}
  };
  foreach (addrs[index]) u_apb.write(addrs[index], values[index]);
  u_pm.allowed = shed_mask;
endtask

// Every enabled die gets pool_blocks blocks, and two reserve blocks sit on
// different dies outside the pool
task automatic load_pool();
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      for (int k = 0; k < pool_blocks; k++) begin
        int block;
        block = pool_first_block + k;
        u_apb.write(pool_block_addr(chan, die, k), block);
        pool_allowed[{4'(chan), 2'(die), 12'(block)}] = 1;
      end
      u_apb.write(pool_count_addr(chan, die), pool_blocks);
    end
  end
  u_apb.write(pool_reserve_addr(0), 32'h8000_0000 | (0 << 16) | (1 << 12) | 900);
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (1 << 16) | (2 << 12) | 901);
  pool_allowed[{4'd0, 2'd1, 12'd900}] = 1;
  pool_allowed[{4'd1, 2'd2, 12'd901}] = 1;
  cfg.pool_pages = longint'(CHANNELS) * MAX_DIES * pool_blocks * pages_per_block;
endtask

task automatic bring_up(bit erase = 1);
  if (erase) erase_all();
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
endtask

task automatic wait_status(bit [31:0] mask, bit [31:0] value, int limit);
  bit [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    u_apb.read(REG_STATUS, status);
    if ((status & mask) == value) break;
    if (cycle - start > limit)
      tb_fail($sformatf("STATUS %h never matched %h under mask %h", status, value, mask));
    wait_cycles(20);
  end
endtask

task automatic wait_mode(int mode, int limit);
  wait_status(32'hF, mode, limit);
endtask

task automatic wait_sweep();
  while (cycle < reset_end_cycle + ENTRIES + 16) @(posedge clk);
endtask

task automatic command(int code, output bit [2:0] status);
  bit [31:0] value;
  int polls;
  u_apb.write(REG_CMD, code);
  polls = 0;
  do begin
    u_apb.read(REG_CMD_STATUS, value);
    if (++polls > 10000) tb_fail($sformatf("command %0d stays busy", code));
  end while (value[31]);
  if (value[5:4] != 2'(code))
    tb_error($sformatf("CMD_STATUS names command %0d, expected %0d", value[5:4], code));
  status = value[2:0];
endtask

task automatic arm(int expected = 0);
  bit [2:0] status;
  command(CMD_ARM, status);
  if (status != 3'(expected))
    tb_error($sformatf("ARM answered %0d, expected %0d", status, expected));
  if (status == 0) begin
    u_host.open  = 1;
    fault_seen   = 0;
    fence_reopen = 1;
  end
endtask

// Flush events may be taken again as soon as RELEASE takes effect, which
// is before the command status can be read back
task automatic release_block(int expected = 0);
  bit [2:0] status;
  flush_reopen = 1;
  command(CMD_RELEASE, status);
  if (status != 3'(expected))
    tb_error($sformatf("RELEASE answered %0d, expected %0d", status, expected));
endtask

task automatic wait_irq(int limit);
  longint unsigned start;
  start = cycle;
  while (!irq) begin
    @(posedge clk);
    if (cycle - start > limit) tb_fail($sformatf("no interrupt position %0d cycles", limit));
  end
endtask

// Traffic

function automatic int take_tag();
  for (int tries = 0; tries < TAGS; tries++) begin
    int tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % TAGS;
    if (!u_host.tag_in_flight[tag]) return tag;
  end
  tb_fail("no free write tag");
  return 0;
endfunction

// Random entries that the host sees free and that no queued write uses,
// drawn from the test's stream unless the caller names another
task automatic write_entries(int count, int class_id, ref int used[$],
                             input tb_random stream = null);
  bit taken[int];
  tb_random draw;
  draw = (stream == null) ? test_stream : stream;
  foreach (used[index]) taken[used[index]] = 1;
  for (int index = 0; index < count; index++) begin
    int entry;
    int tries;
    tries = 0;
    do begin
      entry = draw.range(ENTRIES - 1, 0);
      if (++tries > 100000) tb_fail("no free cache entry");
    end while (taken.exists(
        entry
    ) || !u_host.entry_free(
        entry
    ));
    taken[entry] = 1;
    used.push_back(entry);
    u_host.write(take_tag(), entry, (class_id < 0) ? draw.range(CLASSES - 1, 0) : class_id, {
                 draw.word(), draw.word()});
  end
endtask

// Dump checks

task automatic check_dump_registers(model_dump dump);
  u_apb.expect_read(REG_DUMP_PERSISTED, dump.persisted);
  u_apb.expect_read(REG_DUMP_SKIPPED, dump.skipped);
  u_apb.expect_read(REG_DUMP_POISONED, dump.poisoned);
  u_apb.expect_read(REG_DUMP_PAGES, dump.n);
  u_apb.expect_read(REG_DUMP_GENERATION, dump.generation);
  u_apb.expect_read(REG_DUMP_LINKS, dump.dump_links_word());
endtask

// Common steps

task automatic start_armed();
  bring_up();
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
endtask

function automatic void reopen_checks();
  fault_seen   = 0;
  fence_reopen = 1;
  flush_reopen = 1;
endfunction

task automatic fault_until_sealed(int limit, output longint unsigned cycles);
  longint unsigned start;
  start = cycle;
  u_pmic.power_fail(2'b01);
  wait_irq(limit);
  cycles = cycle - start;
  u_apb.expect_read(REG_STATUS, 32'h9, 32'hF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'hC00);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
endtask

task automatic check_against_model(model_entry_t entries[$], output model_dump dump);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(dump);
  check_dump_registers(dump);
endtask

task automatic check_class_counts();
  for (int class_id = 0; class_id < CLASSES; class_id++)
    u_apb.expect_read(REG_CLASS_COUNT0 + 16'(4 * class_id), u_host.listed_in_class(class_id));
endtask

task automatic read_event_count(int event_id, output int count);
  bit [31:0] value;
  u_apb.read(REG_EVENT_COUNT0 + 16'(4 * event_id), value);
  count = value[15:0];
endtask

task automatic backpressure(int level);
  flash_cmd_idle_pct = level;
  flash_fw_idle_pct = level / 2;
  flash_fr_idle_pct = level / 2;
  flash_sts_idle_pct = level;
  dram_ar_idle_pct = level;
  dram_r_idle_pct = level / 2;
  host_ack_idle_pct = level;
  host_valid_idle_pct = level / 2;
endtask

// Start some flushes, finish most of them and abort a few, leaving some
// entries in flush at the fault
task automatic flush_some(ref int used[$], input int starts, input int dones, input int aborts);
  int picked[$];
  foreach (used[index])
    if (u_host.entry_state[used[index]] == EN_LISTED) picked.push_back(used[index]);
  test_stream.shuffle(picked);
  if (picked.size() > starts) picked = picked[0:starts-1];
  foreach (picked[index]) u_host.flush(FLUSH_START, picked[index]);
  for (int index = 0; index < picked.size(); index++) begin
    if (index < dones) u_host.flush(FLUSH_DONE, picked[index]);
    else if (index < dones + aborts) u_host.flush(FLUSH_ABORT, picked[index]);
  end
  u_host.wait_idle();
endtask

// Tests

// One class over one channel: only channel 0 and its dies 0 and 1 are
// enabled, and both reserve blocks sit there
task automatic test_one_channel();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned fault_at;

  default_config();
  bring_up();
  write_config();
  flash_chan_enable = 16'h0001;
  flash_dies = 2;
  u_apb.write(REG_CHAN_ENABLE, 32'h1);
  u_apb.write(REG_DIES, 2);
  load_pool();
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (0 << 16) | (0 << 12) | 901);
  pool_allowed[{4'd0, 2'd0, 12'd901}] = 1;
  cfg.pool_pages = 2 * pool_blocks * pages_per_block;
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0400);
  wait_sweep();
  arm();

  write_entries(24, 0, used);
  u_host.wait_idle();
  u_host.listed(entries);

  fault_at = cycle;
  u_pmic.power_fail(2'b01);
  wait_irq(1500000);
  $display("[%0d] one channel: sealed %0d cycles after the line dropped", cycle, cycle - fault_at);

  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  if (seals_checked != 1) tb_error($sformatf("%0d seals seen on the channels", seals_checked));
endtask

task automatic test_smoke_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  bit [31:0] value;
  longint unsigned fault_at;

  default_config();
  bring_up();
  u_apb.expect_read(REG_ID, 32'h5053_4C01);
  u_apb.expect_read(REG_BUILD, BUILD_WORD);
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0400);
  wait_sweep();
  arm();

  write_entries(40, 0, used);
  u_host.wait_idle();
  u_apb.expect_read(REG_CLASS_COUNT0, 40);
  u_apb.expect_read(REG_TAGS_IN_FLIGHT, 0);
  if (u_host.granted != 40) tb_error($sformatf("%0d of 40 writes granted", u_host.granted));
  u_host.listed(entries);

  fault_at = cycle;
  u_pmic.power_fail(2'b01);
  wait_irq(400000);
  $display("[%0d] sealed %0d cycles after the line dropped", cycle, cycle - fault_at);
  u_apb.expect_read(REG_STATUS, 32'h9, 32'hF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'h400);
  u_apb.expect_read(REG_EVENT_STATUS, 32'h401, 32'h401);
  if (shed_req != {4'h0, shed_mask[3:0]})
    tb_error($sformatf("shed requests %h in SEALED", shed_req));
  if (!quiesce_req) tb_error("quiesce request low in SEALED");

  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  if (seals_checked != 1) tb_error($sformatf("%0d seals seen on the channels", seals_checked));
  u_apb.read(REG_STATUS, value);
  if (value & STATUS_INCOMPLETE) tb_error("complete dump reported incomplete");
endtask

// Shared by all_classes and large_dump
task automatic classes_dump(int first_writes, int second_writes);
  int used[$];
  int more[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;

  default_config();
  cfg.journal_start = 32'h0000_C000;
  cfg.journal_end = 32'h0000_1A00;
  cfg.bitmap_len = 20 * 1024;
  dram_latency_min = 10;
  dram_latency_max = 400;
  backpressure(30);
  start_armed();

  write_entries(first_writes, -1, used);
  u_host.wait_idle();
  flush_some(used, 40, 25, 6);
  write_entries(second_writes, -1, more);
  u_host.wait_idle();
  check_class_counts();
  u_host.listed(entries);

  fault_until_sealed(4000000, cycles);
  $display("[%0d] %0d entries sealed %0d cycles after the line dropped", cycle, entries.size(),
           cycles);
  check_against_model(entries, dump);
endtask

task automatic test_all_classes();
  classes_dump(160, 160);
endtask

task automatic test_large_dump();
  classes_dump(200, 200);
endtask

// DRAM errors on a cache slot, a journal page and a bitmap page
task automatic test_dram_error();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  int count;
  bit [39:0] base;

  default_config();
  start_armed();
  write_entries(30, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  for (int index = 0; index < 3; index++) begin
    base = cfg.cache_base + 40'(used[5*index]) * SLOT_BYTES + 40'(test_stream.range(4095, 0));
    dram_errors.push_back('{base, base});
  end
  base = cfg.journal_base + 40'(cfg.journal_start) + 40'h1230;
  dram_errors.push_back('{base, base + 3});
  base = cfg.bitmap_base + 40'h400;
  dram_errors.push_back('{base, base});

  fault_until_sealed(400000, cycles);
  check_against_model(entries, dump);
  if (dump.poisoned != 3)
    tb_error($sformatf("model poisons %0d entries, the test meant 3", dump.poisoned));
  read_event_count(EV_DRAM_ERROR, count);
  if (count == 0) tb_error("no DRAM_ERROR event");
endtask

// A dump sealed with power back, RELEASE, flushes, a second ARM and dump
task automatic test_two_dumps();
  int used[$];
  int more[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  int count;

  default_config();
  start_armed();
  write_entries(60, -1, used);
  u_host.wait_idle();
  flush_some(used, 12, 0, 0);
  u_host.listed(entries);

  u_pmic.power_fail(2'b10);
  wait_mode(MODE_DRAIN, 100000);
  u_pmic.power_up();
  wait_irq(600000);
  u_apb.expect_read(REG_STATUS, 32'h19, 32'h1F);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  check_against_model(entries, dump);
  read_event_count(EV_RETURN, count);
  if (count == 0) tb_error("power return during DRAIN not logged");

  release_block();
  reopen_checks();
  u_apb.expect_read(REG_STATUS, 32'h0, 32'hF);
  if (shed_req != 0 || quiesce_req) tb_error("shed or quiesce request still high after RELEASE");

  // finish the flushes in progress, then flush a few more
  foreach (used[index])
    if (u_host.entry_state[used[index]] == EN_FLUSH) u_host.flush(FLUSH_DONE, used[index]);
  u_host.wait_idle();
  flush_some(used, 20, 20, 0);

  cfg.generation   = 9;
  pool_first_block = 200;
  write_config();
  load_pool();
  arm();
  write_entries(30, -1, more);
  u_host.wait_idle();
  check_class_counts();
  u_host.listed(entries);

  fault_until_sealed(600000, cycles);
  check_against_model(entries, dump);
  if (seals_checked != 2) tb_error($sformatf("%0d seals seen, expected 2", seals_checked));
endtask

// Qualification latency and fence latency over several windows
task automatic test_fence_latency();
  int windows[] = '{1, 2, 5, 32, 200};
  foreach (windows[index]) begin
    for (int trial = 0; trial < 2; trial++) begin
      longint unsigned t0;
      longint unsigned ready_low;
      int latency;
      default_config();
      bring_up();
      u_apb.write(REG_FAULT_WINDOW, windows[index]);
      write_config();
      load_pool();
      wait_sweep();
      arm();
      for (int tag = 0; tag < 400; tag++) u_host.admit(tag, 2 * tag);
      wait_cycles(200);
      u_pmic.power_fail(2'b11 >> trial, 0.05 + 0.9 * (test_stream.range(100, 0) / 100.0));
      t0 = u_pmic.last_t0;
      while (!fault_seen) begin
        @(posedge clk);
        if (cycle > t0 + windows[index] + 40) tb_fail("fault never qualified");
      end
      latency   = int'(fault_cycle - 1 - t0);
      ready_low = fault_cycle;
      while (adm_ready) begin
        @(posedge clk);
        ready_low = cycle;
      end
      $display("window %0d: qualified at t0 + %0d, admission closed %0d cycles after the pulse",
               windows[index], latency, ready_low - fault_cycle);
      if (latency > windows[index] + 3)
        tb_error($sformatf(
                 "window %0d: qualified at t0 + %0d, more than W + 3", windows[index], latency));
      if (latency + 1 < windows[index])
        tb_error($sformatf(
                 "window %0d: qualified at t0 + %0d, before W low samples", windows[index], latency
                 ));
      if (ready_low - fault_cycle > 3) tb_error("admission still open 3 cycles after the pulse");
      wait_cycles(50);
      u_host.drop_queues();
    end
  end
endtask

// Glitch trains shorter than the window never qualify
task automatic test_glitch();
  int windows[] = '{2, 8, 32};
  foreach (windows[index]) begin
    longint unsigned faults;
    default_config();
    bring_up();
    u_apb.write(REG_FAULT_WINDOW, windows[index]);
    write_config();
    load_pool();
    wait_sweep();
    arm();
    faults = fault_count;
    u_pmic.glitch_train(300, windows[index] - 0.02, 1.2, 3.0 * windows[index] + 2);
    wait_cycles(windows[index] + 10);
    if (fault_count != faults)
      tb_error(
          $sformatf(
          "window %0d: a glitch train shorter than the window qualified a fault", windows[index]));
    u_apb.expect_read(REG_STATUS, MODE_ARMED, 32'hF);
    u_pmic.glitch(2'b01, windows[index] + 4.5);
    wait_cycles(windows[index] + 10);
    if (fault_count != faults + 1)
      tb_error($sformatf("window %0d: a low pulse of W + 4.5 cycles did not qualify", windows[index]
               ));
    $display("window %0d: 300 glitches ignored, W + 4.5 qualified", windows[index]);
  end
endtask

// Events are counted a few cycles after the transfer that causes them
task automatic protocol_step(string step, int expected);
  int count;
  wait_cycles(20);
  read_event_count(EV_HOST_PROTOCOL, count);
  if (count != u_host.host_protocol_expected || count != expected)
    tb_error($sformatf(
             "after %s: HOST_PROTOCOL count %0d, host model %0d, test %0d",
             step,
             count,
             u_host.host_protocol_expected,
             expected
             ));
endtask

// Completions in the cycles around the fence, protocol refusals, tags
// after fault-and-return loops, ARM refusals
task automatic test_fence_cases();
  int hits[int];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  int count;
  bit [31:0] value;
  int used[$];

  // completion stream over the fault, shifted by one cycle per trial
  for (int trial = 0; trial < 8; trial++) begin
    default_config();
    cfg.generation   = 20 + trial;
    u_host.keep_acks = 1;
    u_host.acks.delete();
    bring_up();
    write_config();
    load_pool();
    u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
    wait_sweep();
    arm();
    for (int tag = 0; tag < 64; tag++) u_host.admit(tag);
    u_host.wait_idle();
    for (int tag = 0; tag < 64; tag++) begin
      u_host.complete(tag, 3 * tag + trial, tag % CLASSES, {32'h0, tag}, 18 + trial);
    end
    u_pmic.power_fail(2'b01, 0.4);
    wait_irq(400000);
    u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
    foreach (u_host.acks[index]) begin
      int offset;
      offset = int'(u_host.acks[index].accept_cycle) - int'(fault_cycle);
      hits[offset] = hits.exists(offset) ? hits[offset] + 1 : 1;
    end
    u_host.listed(entries);
    check_against_model(entries, dump);
  end
  for (int offset = -1; offset <= 3; offset++)
    if (!hits.exists(offset))
      tb_error($sformatf("no completion taken %0d cycles from the fault", offset));
  u_host.keep_acks = 0;

  // protocol refusals: unknown tag, duplicate admission, entry not free,
  // abandon of a tag not in flight, and admission with completion of one tag
  // in one cycle
  default_config();
  cfg.generation = 40;
  start_armed();
  u_host.write(1, 10, 0, 64'h1111);
  u_host.wait_idle();
  protocol_step("a completion of a tag not in flight", 0);
  u_host.complete(1, 11, 0, 64'h2222);
  u_host.wait_idle();
  protocol_step("a completion of a tag not in flight", 1);
  u_host.admit(2);
  u_host.admit(2);
  u_host.wait_idle();
  protocol_step("a duplicate admission", 2);
  u_host.complete(2, 10, 1, 64'h3333);
  u_host.wait_idle();
  protocol_step("a completion naming a listed entry", 3);
  u_host.abandon(3);
  u_host.wait_idle();
  protocol_step("an abandon of a tag not in flight", 4);
  u_host.admit(4);
  u_host.wait_idle();
  u_host.abandon(4);
  u_host.wait_idle();
  protocol_step("an admission and an abandon", 4);

  // admission and completion of one tag in one cycle: the completion is
  // refused and the tag ends in flight
  u_host.keep_acks = 1;
  for (int tries = 0; tries < 8; tries++) begin
    int tag;
    tag = 500 + tries;
    u_host.acks.delete();
    u_host.admit(tag, 20 + tries);
    u_host.complete(tag, 12 + tries, 0, 64'h5555, 20 + tries, 0);
    u_host.wait_idle();
    if (u_host.acks[0].accept_cycle == u_host.last_admit_cycle) begin
      if (!u_host.tag_in_flight[tag] || u_host.acks[0].expected != EXPECT_REFUSE)
        tb_error("admission and completion of one tag in one cycle: tag not left in flight");
      protocol_step("an admission and a completion of one tag in one cycle", 5);
      break;
    end
    if (tries == 7) tb_error("admission and completion never met in one cycle");
    u_host.abandon(tag);
    u_host.wait_idle();
  end

  // two tag errors in one cycle give one event: a duplicate admission of
  // 600, an abandon of 601 and a completion of 602, taken two at a time
  u_host.admit(600);
  u_host.wait_idle();
  count = 5;
  for (int pair = 0; pair < 3; pair++) begin
    string name;
    name = pair == 0 ? "a duplicate admission and a stray abandon in one cycle" :
        pair == 1 ? "a duplicate admission and a stray completion in one cycle" :
        "a stray abandon and a stray completion in one cycle";
    for (int tries = 0; tries < 8; tries++) begin
      longint unsigned taken[$];
      u_host.acks.delete();
      if (pair != 2) u_host.admit(600, 20 + tries);
      if (pair != 1) u_host.abandon(601, 20 + tries);
      if (pair != 0) u_host.complete(602, 40 + tries, 0, 64'h6666, 20 + tries, 0);
      u_host.wait_idle();
      if (pair != 2) taken.push_back(u_host.last_admit_cycle);
      if (pair != 1) taken.push_back(u_host.last_abandon_cycle);
      if (pair != 0) taken.push_back(u_host.acks[0].accept_cycle);
      if (taken[0] == taken[1]) begin
        count++;
        protocol_step(name, count);
        break;
      end
      count += 2;
      protocol_step({name, " (taken apart)"}, count);
      if (tries == 7) tb_error($sformatf("%s: the pair never met in one cycle", name));
    end
  end
  u_host.keep_acks = 0;
  u_apb.expect_read(REG_TAGS_IN_FLIGHT, u_host.tags_in_flight());
  foreach (u_host.tag_in_flight[tag]) if (u_host.tag_in_flight[tag]) u_host.abandon(tag);
  u_host.wait_idle();

  // fault-and-return loops with writes in flight, shed held so the
  // sequence waits in SHED
  u_pm.set_all(-1);
  for (int loop = 0; loop < 5; loop++) begin
    for (int tag = 100; tag < 160; tag++) u_host.admit(tag);
    for (int tag = 100; tag < 130; tag++) begin
      u_host.complete(tag, 200 + 60 * loop + tag - 100, loop % 4, tag);
    end
    u_host.wait_idle();
    u_pmic.power_fail(2'b01);
    wait_mode(MODE_SHED, 2000);

    // tag 130 names listed entry 200, which is not looked up with the fence
    // closed
    for (int tag = 130; tag < 160; tag++) begin
      u_host.complete(tag, tag == 130 ? 200 : 1000 + tag, 0, tag);
    end
    u_host.wait_acks();
    u_pmic.power_up();
    wait_mode(MODE_ARMED, 2000);
    reopen_checks();
    u_apb.expect_read(REG_TAGS_IN_FLIGHT, 0);
    if (u_host.tags_in_flight() != 0) tb_error("host model still sees tags in flight");
    if (shed_req != 0) tb_error("shed requests still high after the abort");
  end
  protocol_step("completions of a listed entry after the fence closed", count);
  u_pm.set_all(5);
  for (int tag = 0; tag < 8; tag++) u_host.admit(tag + 300);
  u_host.wait_idle();
  if (u_host.tags_in_flight() != 8) tb_error("admission stalled after the aborted sequences");

  // ARM refusals around power: a fault qualified in IDLE, then reset with
  // the lines low, and ARM before the sweep
  default_config();
  bring_up();
  write_config();
  load_pool();
  wait_sweep();
  u_pmic.power_fail(2'b01);
  wait_cycles(80);
  arm(CMD_POWER_NOT_OK);
  reset_block();
  arm(CMD_NOT_READY);
  wait_sweep();
  write_config();
  load_pool();
  arm(CMD_POWER_NOT_OK);
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  arm();
  u_apb.expect_read(REG_STATUS, MODE_ARMED, 32'hF);
  arm(CMD_BAD_MODE);
endtask

// Flush done for mid-flush entries in FENCE, SHED and QUIESCE, and one host
// tag acknowledged in two classes
task automatic test_flush_at_fence();
  int used[$];
  int flushing[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  bit [26:0] by_seq[int][$];
  bit [31:0] stamp_old;
  bit [31:0] stamp_new;
  int found;

  default_config();
  start_armed();
  used = '{1500, 1501};
  write_entries(24, -1, used);
  used = used[2:$];
  u_host.write(take_tag(), 1500, 3, 64'hABCD_0000_1234_5678);
  u_host.wait_idle();
  u_host.flush(FLUSH_START, 1500);
  for (int index = 0; index < 3; index++) begin
    flushing.push_back(used[index]);
    u_host.flush(FLUSH_START, used[index]);
  end
  u_host.wait_idle();
  u_host.write(take_tag(), 1501, 0, 64'hABCD_0000_1234_5678);
  u_host.wait_idle();
  u_host.listed(entries);

  u_pm.set_all(400);
  u_host.quiesce_delay = 400;
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  u_host.flush(FLUSH_DONE, flushing[0]);
  wait_mode(MODE_SHED, 200);
  u_host.flush(FLUSH_DONE, flushing[1]);
  wait_mode(MODE_QUIESCE, 2000);
  u_host.flush(FLUSH_DONE, flushing[2]);
  wait_irq(400000);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  if (u_host.flush_queue.size() != 3) tb_error("flush done taken between the fault and RELEASE");
  check_against_model(entries, dump);

  // stamps of the two copies of one host tag
  find_pages(cfg.generation, by_seq);
  found = 0;
  foreach (by_seq[seq]) begin
    beat_t page[];
    page = store.pages[by_seq[seq][0]];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!page[2113][24+slot] || page[2115+2*slot] != 64'hABCD_0000_1234_5678) continue;
      if (page[2116+2*slot][31:0] == 1500) stamp_old = page[2116+2*slot][63:32];
      if (page[2116+2*slot][31:0] == 1501) stamp_new = page[2116+2*slot][63:32];
      found++;
    end
  end
  if (found != 2) tb_error($sformatf("host tag dumped %0d times, expected 2", found));
  if (stamp_old >= stamp_new)
    tb_error($sformatf("stamps %0d and %0d out of order", stamp_old, stamp_new));
  if (stamp_old != u_host.entry_stamp[1500] || stamp_new != u_host.entry_stamp[1501])
    tb_error("stamps differ from the acknowledgment order");

  release_block();
  reopen_checks();
  u_host.wait_idle();
  foreach (flushing[index])
    if (u_host.entry_state[flushing[index]] != EN_FREE)
      tb_error("flush done not applied after RELEASE");
endtask

// Reset in mid-traffic and in mid-dump, then every port in the first cycle
task automatic first_cycle_access();
  bit [31:0] value;
  bit error;
  u_host.drop_queues();
  @(posedge clk);
  rst_n <= 0;
  u_host.admit(1000);
  u_host.complete(1001, 5, 0, 64'h8, 0, 0);
  u_host.abandon(1002);
  u_host.flush(FLUSH_DONE, 6);
  repeat (6) @(posedge clk);

  // the reset ends at the next edge, and the APB setup cycle starts there
  fork
    begin
      @(posedge clk);
      rst_n <= 1;
      reset_end_cycle = cycle + 1;
      fault_seen = 0;
    end
    u_apb.access(0, REG_ID, 0, 0, value, error, cycle + 1);
  join
  if (error || value != 32'h5053_4C01 || u_apb.wait_states != 0)
    tb_error($sformatf(
             "ID read in the first cycle after reset: %h, error %0d, %0d wait states",
             value,
             error,
             u_apb.wait_states
             ));

  // The requests stay presented. Nothing may be taken during the sweep, and
  // what IDLE does with them afterwards is left to the later steps.
  while (cycle < reset_end_cycle + ENTRIES - 1) begin
    @(posedge clk);
    if (adm_valid && adm_ready || cmp_valid && cmp_ready || abn_valid && abn_ready ||
        fl_valid && fl_ready)
      tb_error($sformatf(
               "host port took a transfer %0d cycles after reset, inside the sweep",
               cycle - reset_end_cycle
               ));
  end
endtask

task automatic test_reset_cases();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  bit [31:0] value;

  // mid-traffic
  default_config();
  start_armed();
  write_entries(50, -1, used);
  wait_cycles(test_stream.range(300, 100));
  first_cycle_access();

  // mid-dump
  default_config();
  cfg.generation   = 7;
  pool_first_block = 300;
  write_config();
  load_pool();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  arm();
  used.delete();
  write_entries(60, -1, used);
  u_host.wait_idle();
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_DRAIN, 100000);
  wait_cycles(20000);
  first_cycle_access();
  u_apb.expect_read(REG_STATUS, 32'h0, 32'h1F);

  // the block dumps normally afterwards
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  cfg.generation   = 8;
  pool_first_block = 400;
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  arm();
  used.delete();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(400000, cycles);
  check_against_model(entries, dump);
endtask

// Energy rule: a constant estimate cuts at the predicted count, and a
// falling ramp with full classes still seals and skips the youngest of
// the lowest classes
task automatic test_energy();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  bit [31:0] value;
  int count;
  bit [26:0] seal_addr[int][$];
  beat_t seal[];
  int cut;

  default_config();
  cfg.energy_per_entry = 100000;
  cfg.energy_reserve = 4000000;
  cfg.energy = psb_model::energy_of(3000, 1024, 256);
  cfg.energy_valid = 1;
  u_pmic.voltage(3000);
  start_armed();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  u_apb.expect_read(REG_ENERGY, cfg.energy);
  u_apb.expect_read(REG_VFILT, 3000);
  write_entries(100, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(400000, cycles);
  check_against_model(entries, dump);
  $display("constant estimate %0d: %0d of %0d entries dumped", cfg.energy, dump.dumped,
           entries.size());
  read_event_count(EV_CLASS_CUT, count);
  if (count == 0) tb_error("no CLASS_CUT event");
  u_apb.read(REG_STATUS, value);
  if (!(value & STATUS_INCOMPLETE)) tb_error("dump with skipped entries not reported incomplete");

  // falling ramp
  default_config();
  cfg.generation = 12;
  pool_first_block = 200;
  cfg.energy_per_entry = 25000;
  cfg.energy_reserve = 500000;
  pool_blocks = 3;
  u_pmic.voltage(3000);
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  arm();
  used.delete();
  for (int class_id = 0; class_id < CLASSES; class_id++) write_entries(60, class_id, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.voltage(3000, -1, 900, 64);
  fault_until_sealed(1500000, cycles);
  u_apb.read(REG_STATUS, value);
  if (value & STATUS_SEAL_FAILED) tb_error("seal failed under the falling ramp");

  // skipped entries form the tail of the drain order
  find_pages(cfg.generation, seal_addr);
  cut = -1;
  foreach (seal_addr[seq]) begin
    beat_t page[];
    page = store.pages[seal_addr[seq][0]];
    if (page[2113][23:16] == PT_SEAL) seal = page;
  end
  if (seal.size() == 0) tb_fail("no seal under the falling ramp");
  begin
    model_entry_t order[$];
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      foreach (entries[index]) begin
        if (entries[index].class_id == class_id) order.push_back(entries[index]);
      end
    end
    foreach (order[index]) begin
      bit [1:0] status;
      status = payload_word(seal, SEAL_STATUS_FIRST + order[index].entry / 32) [
          2*(order[index].entry%32)+:2];
      if (status == ST_SKIPPED && cut < 0) cut = index;
      if (cut >= 0 && status != ST_SKIPPED)
        tb_error($sformatf(
                 "entry %0d (drain position %0d) has status %0d after the cut at %0d",
                 order[index].entry,
                 index,
                 status,
                 cut
                 ));
    end
  end
  $display("falling ramp: %0d of %0d entries dumped", cut < 0 ? entries.size() : cut,
           entries.size());
  if (cut < 0) tb_error("the ramp cut nothing");
  cfg.force_count  = 1;
  cfg.forced_count = (cut < 0) ? entries.size() : cut;
  check_against_model(entries, dump);
endtask

