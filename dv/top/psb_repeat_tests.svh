// Repeat-dump chains, tag pages and power cuts inside repeat dumps

localparam int TAG_PAGES = ENTRIES / 1024;

// Energy

// Smallest voltage code whose estimate reaches energy, at the reset
// dropout and coefficient
function automatic int level_for(longint energy);
  int level;
  level = 1025;
  while (longint'(level) * level - 1024 * 1024 < energy) level++;
  return level;
endfunction

// The filter truncates, so it can settle a few codes under a level that it
// approaches from below. The model takes the estimate the block shows once
// VFILT stops moving.
task automatic settle_energy(int level, output bit [31:0] energy);
  bit [31:0] filtered;
  bit [31:0] previous;
  int polls;
  u_pmic.voltage(level);
  polls = 0;
  filtered = 0;
  do begin
    previous = filtered;
    wait_cycles(200);
    u_apb.read(REG_VFILT, filtered);
    if (++polls > 400) tb_fail($sformatf("VFILT reads %0d, never settles near %0d", filtered, level));
  end while (filtered != previous || filtered + 8 < level || filtered > level);
  wait_cycles(20);
  u_apb.read(REG_ENERGY, energy);
  wait_cycles(200);
  u_apb.expect_read(REG_ENERGY, energy);
endtask

// Per-entry energy e and a reserve that let exactly count entries through
// a first dump at the energy given
function automatic void reserve_for(int count, bit [31:0] energy, int per_entry);
  cfg.energy_per_entry = per_entry;
  cfg.energy_reserve = energy - longint'(count + 4 * TAG_PAGES) * per_entry - per_entry / 2;
  cfg.energy = energy;
  cfg.energy_valid = 1;
endfunction

// Voltage code that lets about count more entries through a dump, with
// the reserve already set
function automatic int level_for_count(int count);
  return level_for(psb_model::reserve_of(cfg) + longint'(count) * cfg.energy_per_entry +
                   cfg.energy_per_entry / 2);
endfunction

// Events and modes

task automatic expect_event_count(int event_id, int expected, string label);
  int count;
  read_event_count(event_id, count);
  if (count != expected)
    tb_error($sformatf("%s: event %0d counted %0d times, expected %0d", label, event_id, count,
                       expected));
endtask

task automatic wait_event_count(int event_id, int expected, int limit, string label);
  int count;
  longint unsigned start;
  start = cycle;
  do begin
    read_event_count(event_id, count);
    if (cycle - start > limit)
      tb_fail($sformatf("%s: event %0d counted %0d times after %0d cycles, expected %0d", label,
                        event_id, count, limit, expected));
    if (count < expected) wait_cycles(50);
  end while (count < expected);
endtask

// A power return, qualified and seen in STATUS
task automatic power_return();
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);
endtask

// The interrupt of the next seal, SEALED or SEAL_FAIL, cleared after it
task automatic wait_sealed(int limit, bit expect_failed, string label);
  bit [31:0] value;
  wait_irq(limit);
  u_apb.read(REG_IRQ_STATUS, value);
  if (value[11:10] != (expect_failed ? 2'b10 : 2'b01))
    tb_error($sformatf("%s: IRQ_STATUS %h, expected %s", label, value,
                       expect_failed ? "SEAL_FAIL" : "SEALED"));
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  wait_cycles(4);
endtask

// A fault, waited for until it is qualified
task automatic fault_qualified(logic [PG_LINES-1:0] lines = 2'b01);
  fault_seen = 0;
  u_pmic.power_fail(lines);
  while (!fault_seen) @(posedge clk);
endtask

task automatic expect_incomplete(bit expected, string label);
  bit [31:0] value;
  u_apb.read(REG_STATUS, value);
  if (value[10] != expected)
    tb_error($sformatf("%s: STATUS %h, INCOMPLETE expected %0d", label, value, expected));
endtask

// No page of this generation was programmed
function automatic void expect_no_pages(bit [31:0] generation, string label);
  foreach (progs[index])
  if (progs[index].magic && progs[index].generation == generation) begin
    tb_error($sformatf("%s: page %0d of generation %0d programmed at %s", label, progs[index].seq,
                       generation, addr_text(progs[index].addr)));
    break;
  end
endfunction

// Dump checks

task automatic check_chain_dump(model_dump dump, string label);
  if (dump.refused) tb_fail($sformatf("%s: the model refuses this repeat dump", label));
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  expect_incomplete(dump.incomplete(), label);
  $display("[%0d] %s: generation %0d, pages %0d to %0d, %0d links, %0d persisted, %0d skipped, %0d poisoned",
           cycle, label, dump.generation, dump.first_seq, dump.n, dump.link_first.size(),
           dump.persisted, dump.skipped, dump.poisoned);
endtask

// Resume against the model, and the outcome for further checks
task automatic resume_model(scan_block_t list[$], int expected_result, output model_resume expected);
  expected = psb_model::predict_resume(store, list, resume_config());
  if (expected_result >= 0 && expected.result != expected_result)
    tb_error($sformatf("the model gives result %0d where the test set up %0d", expected.result,
                       expected_result));
  start_resume();
  wait_resume_end(6000000);
  check_resume(expected);
  u_apb.expect_read(REG_RESUME_STATUS, {expected.fell_back, 2'(expected.result)}, 32'h7);
endtask

// What firmware sees after resume: the seal through manifest entry N, every
// data page through its entry, and each persisted or poisoned entry in
// exactly one slot. Persisted entries must hold the cache data, and every
// code must be the one the chain's model gives.
task automatic check_resumed_entries(model_dump chain, model_resume outcome, string label);
  bit [31:0] word;
  beat_t seal[];
  int homes[int];
  int checked;
  int bad;
  if (outcome.result != 1 || outcome.generation != chain.generation) begin
    tb_error($sformatf("%s: resume chose generation %0d (result %0d), the chain ends at %0d", label,
                       outcome.generation, outcome.result, chain.generation));
    return;
  end
  u_apb.read(SCAN_BASE + 16'(4 * (4096 + chain.n)), word);
  if (!word[31] || word[30:28] != PT_SEAL) begin
    tb_error($sformatf("%s: manifest entry N reads %h", label, word));
    return;
  end
  if (!store.pages.exists(word[26:0])) begin
    tb_error($sformatf("%s: manifest entry N points to %s, which holds nothing", label,
                       addr_text(word[26:0])));
    return;
  end
  seal = store.pages[word[26:0]];
  for (int seq = 0; seq < chain.n; seq++) begin
    beat_t page[];
    u_apb.read(SCAN_BASE + 16'(4 * (4096 + seq)), word);
    if (!word[31] || word[30:28] != PT_DATA) continue;
    if (!store.pages.exists(word[26:0])) begin
      tb_error($sformatf("%s: manifest entry %0d points to %s, which holds nothing", label, seq,
                         addr_text(word[26:0])));
      continue;
    end
    if (word[27] != (chain.generation_of(seq) != chain.generation))
      tb_error($sformatf("%s: manifest entry %0d has earlier-link bit %0d", label, seq, word[27]));
    page = store.pages[word[26:0]];
    for (int slot = 0; slot < SLOTS; slot++) begin
      int entry;
      bit [1:0] code;
      if (!page[2113][24+slot]) continue;
      entry = page[2116+2*slot][31:0];
      homes[entry] = homes.exists(entry) ? homes[entry] + 1 : 1;
      code = payload_word(seal, SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
      if (code != ST_PERSISTED) continue;
      for (int beat = 0; beat < SLOT_BEATS; beat += 37) begin
        beat_t expected;
        expected = psb_model::dram_word(cfg.dram_seed,
                                        cfg.cache_base + 40'(entry) * SLOT_BYTES + 40'(8 * beat));
        if (payload_word(page, slot * SLOT_BEATS + beat) != expected) begin
          bad++;
          if (bad <= 8)
            tb_error($sformatf("%s: entry %0d in page %0d slot %0d, beat %0d differs", label, entry,
                               seq, slot, beat));
        end
      end
    end
  end
  for (int entry = 0; entry < ENTRIES; entry++) begin
    bit [1:0] code;
    code = payload_word(seal, SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
    if (code != chain.status[entry]) begin
      bad++;
      if (bad <= 8)
        tb_error($sformatf("%s: resumed seal gives entry %0d code %0d, the model %0d", label, entry,
                           code, chain.status[entry]));
    end
    if ((code == ST_PERSISTED || code == ST_POISONED) &&
        (!homes.exists(entry) || homes[entry] != 1)) begin
      bad++;
      if (bad <= 8)
        tb_error($sformatf("%s: entry %0d with code %0d found in %0d data pages", label, entry, code,
                           homes.exists(entry) ? homes[entry] : 0));
    end
    if (code == ST_PERSISTED) checked++;
  end
  $display("[%0d] %s: %0d persisted entries read back through the manifest", cycle, label, checked);
endtask

// Entries that an earlier dump persisted stay persisted in the chain
function automatic void expect_kept(model_dump earlier, model_dump chain, string label);
  int kept;
  kept = 0;
  foreach (earlier.status[entry]) begin
    if (earlier.status[entry] != ST_PERSISTED) continue;
    if (chain.status[entry] != ST_PERSISTED)
      tb_error($sformatf("%s: entry %0d persisted by generation %0d has code %0d", label, entry,
                         earlier.generation, chain.status[entry]));
    else kept++;
  end
  $display("%s: %0d entries of generation %0d kept", label, kept, earlier.generation);
endfunction

// Host tags of skipped and poisoned entries through the manifest's tag
// pages, against the host model and the model's tag pages
task automatic check_tag_table(model_dump dump, model_resume outcome, string label);
  bit [31:0] word;
  beat_t seal[];
  beat_t tags[int][];
  int skipped;
  int poisoned;
  if (outcome.result != 1) begin
    tb_error($sformatf("%s: no valid dump to read the tag pages from", label));
    return;
  end
  u_apb.read(SCAN_BASE + 16'(4 * (4096 + dump.n)), word);
  if (!word[31] || !store.pages.exists(word[26:0])) begin
    tb_error($sformatf("%s: manifest entry N reads %h", label, word));
    return;
  end
  seal = store.pages[word[26:0]];
  for (int seq = 0; seq < dump.n; seq++) begin
    beat_t page[];
    int index;
    u_apb.read(SCAN_BASE + 16'(4 * (4096 + seq)), word);
    if (!word[31] || word[30:28] != PT_TAG) continue;
    if (!store.pages.exists(word[26:0])) begin
      tb_error($sformatf("%s: manifest entry %0d points to %s, which holds nothing", label, seq,
                         addr_text(word[26:0])));
      continue;
    end
    page = store.pages[word[26:0]];
    index = page[2114][31:0] / PAYLOAD_BYTES;
    if (tags.exists(index)) tb_error($sformatf("%s: tag page %0d found twice", label, index));
    tags[index] = page;
    if (psb_model::corrected_payload_crc(page) != dump.pages[seq].payload_crc())
      tb_error($sformatf("%s: tag page %0d (sequence number %0d) differs from the model", label,
                         index, seq));
  end
  if (tags.num() != TAG_PAGES)
    tb_error($sformatf("%s: %0d tag pages in the manifest, expected %0d", label, tags.num(),
                       TAG_PAGES));
  skipped  = 0;
  poisoned = 0;
  for (int entry = 0; entry < ENTRIES; entry++) begin
    bit [1:0] code;
    beat_t host_tag;
    beat_t stamp;
    code = payload_word(seal, SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
    if (code != ST_SKIPPED && code != ST_POISONED) continue;
    if (!tags.exists(entry / 1024)) continue;
    host_tag = payload_word(tags[entry/1024], 2 * (entry % 1024));
    stamp = payload_word(tags[entry/1024], 2 * (entry % 1024) + 1);
    if (host_tag != u_host.entry_host_tag[entry] || stamp != {31'h0, 1'b1, u_host.entry_stamp[entry]})
      tb_error($sformatf("%s: entry %0d (code %0d) has host tag %h stamp %h, the host gave %h and %0d",
                         label, entry, code, host_tag, stamp, u_host.entry_host_tag[entry],
                         u_host.entry_stamp[entry]));
    if (code == ST_SKIPPED) skipped++;
    else poisoned++;
  end
  if (skipped != dump.skipped || poisoned != dump.poisoned)
    tb_error($sformatf("%s: %0d skipped and %0d poisoned tags found, the model has %0d and %0d",
                       label, skipped, poisoned, dump.skipped, dump.poisoned));
  $display("[%0d] %s: host tags of %0d skipped and %0d poisoned entries read through the manifest",
           cycle, label, skipped, poisoned);
endtask

// Full cache over the four classes
task automatic fill_cache(ref int used[$]);
  for (int batch = 0; batch < ENTRIES / 256; batch++) begin
    write_entries(256, batch % CLASSES, used);
    u_host.wait_idle();
  end
endtask

// Tests

// G persists most of a full cache, and after a return a second fault finds
// room for four data pages only
task automatic test_repeat_chain();
  int used[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  model_resume outcome;
  longint unsigned cycles;
  bit [31:0] energy;

  default_config();
  pages_per_block = 16;
  pool_blocks = 1;
  u_pmic.voltage(1800);
  bring_up();
  settle_energy(1800, energy);

  // 1,984 entries fit 496 data pages, and G with its 6 other pages leaves
  // 10 pool pages, room for 4 data pages of G + 1
  reserve_for(1984, energy, 1000);
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  fill_cache(used);
  u_host.listed(entries);
  if (entries.size() != ENTRIES) tb_error($sformatf("%0d entries listed", entries.size()));

  fault_until_sealed(3000000, cycles);
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(first, "G");
  if (first.dumped != 1984 || first.pool_left != 10)
    tb_error($sformatf("G dumps %0d entries and leaves %0d pool pages, the test meant 1,984 and 10",
                       first.dumped, first.pool_left));
  expect_event_count(EV_CLASS_CUT, 1, "G");

  // capacitors at a level for about 40 more entries
  power_return();
  settle_energy(level_for_count(40), energy);
  cfg.energy = energy;
  u_pmic.power_fail(2'b01);
  wait_sealed(1000000, 0, "G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "G + 1");
  expect_event_count(EV_REPEAT_DUMP, 1, "G + 1");
  expect_event_count(EV_POOL_EXHAUSTED, 1, "G + 1");
  if (second.data_pages != 4 || !second.pool_exhausted)
    tb_error($sformatf("G + 1 writes %0d data pages, the test meant 4 cut for space",
                       second.data_pages));
  expect_kept(first, second, "G + 1");

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(second, outcome, "resume of G + 1");
endtask

// A large pool, capacitors recharged part of the way twice, RELEASE and
// flushes before the third fault, and a journal tail that moved
task automatic test_repeat_recharged();
  int used[$];
  int freed[$];
  model_entry_t entries[$];
  model_dump dumps[3];
  model_resume outcome;
  longint unsigned cycles;
  bit [31:0] energy;

  default_config();
  cfg.generation = 60;
  pages_per_block = 16;
  pool_blocks = 2;
  u_pmic.voltage(1800);
  bring_up();
  settle_energy(1800, energy);
  reserve_for(1500, energy, 1000);
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  fill_cache(used);
  u_host.listed(entries);

  fault_until_sealed(3000000, cycles);
  dumps[0] = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(dumps[0], "G");

  // part of the way back up: about 300 more entries
  power_return();
  settle_energy(level_for_count(300), energy);
  cfg.energy = energy;
  u_pmic.power_fail(2'b10);
  wait_sealed(1500000, 0, "G + 1");
  dumps[1] = psb_model::predict_repeat(dumps[0], cfg, entries, dram_errors);
  check_chain_dump(dumps[1], "G + 1");
  expect_kept(dumps[0], dumps[1], "G + 1");

  // RELEASE, flush some persisted and some skipped entries in IDLE, move
  // the journal end, then a third fault in IDLE with enough energy for the
  // rest
  power_return();
  release_block();
  reopen_checks();
  foreach (entries[index]) begin
    if (index % 97 == 3) freed.push_back(entries[index].entry);
  end
  foreach (freed[index]) u_host.flush(FLUSH_START, freed[index]);
  foreach (freed[index]) u_host.flush(FLUSH_DONE, freed[index]);
  u_host.wait_idle();
  cfg.journal_end = 32'h0000_9C00;
  u_apb.write(REG_JOURNAL_END, cfg.journal_end);
  u_host.listed(entries);
  settle_energy(level_for_count(400), energy);
  cfg.energy = energy;
  u_pmic.power_fail(2'b01);
  wait_sealed(1500000, 0, "G + 2");
  dumps[2] = psb_model::predict_repeat(dumps[1], cfg, entries, dram_errors);
  check_chain_dump(dumps[2], "G + 2");
  expect_event_count(EV_REPEAT_DUMP, 2, "G + 2");
  if (dumps[2].link_first.size() != 3) tb_error("G + 2 does not list three links");
  foreach (dumps[1].status[entry]) begin
    if (dumps[1].status[entry] == ST_PERSISTED && u_host.entry_state[entry] != EN_FREE &&
        dumps[2].status[entry] != ST_PERSISTED)
      tb_error($sformatf("entry %0d persisted by G + 1 and still listed lost in G + 2", entry));
  end

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(dumps[2], outcome, "resume of G + 2");
endtask

// A small chain: 40 entries, energy for about 12 entries a dump
task automatic small_chain_start(bit [31:0] generation, int count, output model_dump first,
                                 output model_entry_t entries[$], input int debounce = 0);
  int used[$];
  bit [31:0] energy;
  default_config();
  cfg.generation = generation;
  pages_per_block = 8;
  pool_blocks = 1;
  u_pmic.voltage(1800);
  bring_up();
  settle_energy(1800, energy);
  reserve_for(count, energy, 20000);
  write_config();
  if (debounce != 0) u_apb.write(REG_DEBOUNCE_WINDOW, debounce);
  scan.delete();
  pool_scan(scan);
  u_apb.write(REG_SCAN_COUNT, scan.size());
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "G");
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(first, "G");
endtask

// Review cases of the chain, each from a fresh reset
task automatic test_repeat_cases();
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  model_dump third;
  model_resume outcome;
  bit [31:0] value;
  bit [26:0] seal;
  int used[$];

  // Case 20: the minimal pool is used up by G, so the repeat dump is
  // refused at its freeze, writes nothing and returns to SEALED
  default_config();
  cfg.generation = 100;
  pages_per_block = 4;
  bring_up();
  write_config();
  load_min_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "case 20 G");
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(first, "case 20 G");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  if (!second.refused) tb_error("case 20: the model lets the repeat dump go on");
  power_return();
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 200000, "case 20");
  wait_mode(MODE_SEALED, 200000);
  wait_cycles(20000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 1, "case 20");
  expect_no_pages(101, "case 20");
  check_dump_registers(first);
  if (shed_req == 0 || !quiesce_req) tb_error("case 20: shed or quiesce request dropped in SEALED");
  scan.delete();
  scan = '{'{0, 0, pool_first_block}, '{1, 0, pool_first_block}, '{0, 1, 900}, '{1, 2, 901}};
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(first, outcome, "case 20 resume");

  // Case 21: the seal of G + 1 is not placed, so a third fault ends the
  // chain, and resume falls back from G + 1 to G
  small_chain_start(110, 12, first, entries);
  fail_rules.push_back('{111, -1, PT_SEAL, 4, FAIL_DAMAGED});
  power_return();
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 1, "case 21 G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  second.seal_failed = 1;
  check_chain_dump(second, "case 21 G + 1");
  u_apb.expect_read(REG_STATUS, STATUS_SEAL_FAILED, STATUS_SEAL_FAILED);
  if (psb_model::repeat_on_fault(second) != RP_REFUSED)
    tb_error("case 21: the model starts a third dump");
  fail_rules.delete();
  power_return();
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 200000, "case 21");
  wait_cycles(20000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 1, "case 21");
  expect_no_pages(112, "case 21");
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  if (!outcome.fell_back) tb_error("case 21: the model does not fall back to G");
  check_resumed_entries(first, outcome, "case 21 resume");

  // Case 23, SEAL: power returns in JOURNAL and a new fault qualifies in
  // SEAL. It is remembered and starts G + 1 when G is sealed.
  default_config();
  cfg.generation = 120;
  pages_per_block = 8;
  pool_blocks = 1;
  begin
    bit [31:0] energy;
    u_pmic.voltage(1800);
    bring_up();
    settle_energy(1800, energy);
    reserve_for(12, energy, 20000);
  end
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
  wait_mode(MODE_JOURNAL, 400000);
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 2000);
  wait_mode(MODE_SEAL, 400000);
  fault_qualified();
  if (top_mode != MODE_SEAL)
    tb_error($sformatf("case 23: the fault qualified in mode %0d, not SEAL", top_mode));
  wait_sealed(600000, 0, "case 23 G");
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  tb_check::check_dump(first);
  wait_sealed(600000, 0, "case 23 G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "case 23 G + 1");
  expect_event_count(EV_REPEAT_DUMP, 1, "case 23");

  // Case 23, RESUME, and a journal pointer write that keeps the chain: G
  // sealed, RELEASE, the journal end moves, and a fault stops a RESUME
  small_chain_start(130, 12, first, entries);
  power_return();
  release_block();
  reopen_checks();
  cfg.journal_end = 32'h0000_8C00;
  u_apb.write(REG_JOURNAL_END, cfg.journal_end);
  foreach (scan[index]) begin
    u_apb.write(SCAN_BASE + 16'(4 * index),
                (scan[index].chan << 16) | (scan[index].die << 12) | scan[index].block);
  end
  reads_issued = 0;
  start_resume();
  while (reads_issued < 10) @(posedge clk);

  // The remembered fault starts the repeat dump as if it were qualified
  // when the mode enters IDLE, so flush events are held from then on only
  u_host.open = 0;
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_RESUME_STOPPED, 1, 200000, "case 23 RESUME");
  begin
    longint unsigned start;
    bit held;
    start = cycle;
    held  = 0;
    while (!irq) begin
      @(posedge clk);
      if (cycle - start > 600000) tb_fail("case 23 RESUME: G + 1 never sealed");
      if (top_mode != MODE_IDLE && top_mode != MODE_RESUME) held = 1;
      if (held && fl_ready) begin
        tb_error($sformatf("case 23 RESUME: flush ready high in mode %0d of the repeat dump",
                           top_mode));
        break;
      end
    end
  end
  wait_sealed(600000, 0, "case 23 RESUME G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "case 23 RESUME G + 1");
  expect_event_count(EV_REPEAT_DUMP, 1, "case 23 RESUME");

  // Case 24: a pool-window write after RELEASE ends the chain, so a fault
  // in IDLE starts nothing
  small_chain_start(140, 12, first, entries);
  power_return();
  release_block();
  reopen_checks();
  u_apb.write(pool_count_addr(0, 0), pool_blocks);

  // with no repeat dump the fault leaves flush events open in IDLE
  u_host.open = 0;
  fault_qualified();
  wait_cycles(30000);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 0, "case 24");
  expect_event_count(EV_REPEAT_REFUSED, 0, "case 24");
  expect_no_pages(141, "case 24");

  // Case 25: data page 1 of G is never placed, G + 1 dumps its entries and
  // is complete, so a third fault starts nothing. Case 26 follows on the
  // same flash: ARM refuses a generation at or below DUMP_GENERATION and
  // RESUME_NEWEST.
  default_config();
  cfg.generation = 150;
  pages_per_block = 8;
  pool_blocks = 1;
  fail_rules.push_back('{150, 1, PT_DATA, 4, FAIL_ERASED});
  start_armed();
  used.delete();
  write_entries(24, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "case 25 G");
  first = psb_model::predict_dump(cfg, entries, dram_errors);
  psb_model::mark_unplaced(first, 1);
  check_chain_dump(first, "case 25 G");
  fail_rules.delete();
  power_return();
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "case 25 G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "case 25 G + 1");
  if (second.incomplete()) tb_error("case 25: the model leaves G + 1 incomplete");
  power_return();
  fault_qualified();
  wait_cycles(30000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 1, "case 25");
  expect_event_count(EV_REPEAT_REFUSED, 0, "case 25");
  expect_no_pages(152, "case 25");
  power_return();
  release_block();
  reopen_checks();
  u_apb.expect_read(REG_DUMP_GENERATION, 151);
  u_apb.write(REG_GENERATION, 151);
  arm(CMD_BAD_CONFIG);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(second, outcome, "case 25 resume");
  u_apb.expect_read(REG_RESUME_NEWEST, 151);
  u_apb.expect_read(REG_DUMP_GENERATION, 0);
  load_pool();
  u_apb.write(REG_GENERATION, 150);
  arm(CMD_BAD_CONFIG);
  u_apb.write(REG_GENERATION, 151);
  arm(CMD_BAD_CONFIG);
  u_apb.write(REG_GENERATION, 152);
  arm();

  // Both newest seals of a three-dump chain damaged: resume falls back by
  // one generation only, so G is not reached
  small_chain_start(160, 12, first, entries);
  power_return();
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "two seals G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "two seals G + 1");
  power_return();
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "two seals G + 2");
  third = psb_model::predict_repeat(second, cfg, entries, dram_errors);
  check_chain_dump(third, "two seals G + 2");
  scan.delete();
  pool_scan(scan);
  damage(seal_of(162), 1, 40);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  if (!outcome.fell_back || outcome.generation != 161)
    tb_error("two seals: the model does not fall back to G + 1");
  check_resumed_entries(second, outcome, "newest seal damaged");
  check_tag_table(second, outcome, "newest seal damaged");
  damage(seal_of(161), 2, 40);
  resume_model(scan, 2, outcome);
endtask

// Host tags of skipped and poisoned entries after an energy cut that skips
// more than half of the cache
task automatic tag_pages_run(int writes, int dumped);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  model_resume outcome;
  longint unsigned cycles;
  bit [31:0] energy;

  default_config();
  cfg.generation = 70;
  u_pmic.voltage(1800);
  bring_up();
  settle_energy(1800, energy);
  reserve_for(dumped, energy, 1000);
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();

  // Class 0 drains first, so three of its first entries are poisoned. The
  // writes go in batches of 256 because a write tag is only seen in flight
  // once its admission is taken, and more than TAGS queued writes would
  // take a tag twice.
  for (int written = 0; written < writes; written += 256) begin
    write_entries((writes - written < 256) ? writes - written : 256, (written < writes / 4) ? 0 : -1,
                  used);
    u_host.wait_idle();
  end
  flush_some(used, 60, 40, 10);
  for (int index = 0; index < 3; index++) begin
    bit [39:0] base;
    base = cfg.cache_base + 40'(used[2+7*index]) * SLOT_BYTES + 40'(64 * index);
    dram_errors.push_back('{base, base + 7});
  end
  u_host.listed(entries);

  fault_until_sealed(2000000, cycles);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  check_chain_dump(dump, "tag pages");
  if (dump.poisoned == 0 || dump.skipped <= ENTRIES / 2)
    tb_error($sformatf(
             "the model poisons %0d and skips %0d of %0d entries, the test meant some and most of the cache",
             dump.poisoned, dump.skipped, ENTRIES));

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_tag_table(dump, outcome, "tag pages");
endtask

task automatic test_tag_pages();
  tag_pages_run(1600, 100);
endtask

task automatic test_large_tag_pages();
  tag_pages_run(6000, 200);
endtask

// Power cuts inside a repeat dump: in its data pages, in its tag pages and
// between its pages and its seal. The resume of the torn store must match
// the model.
typedef enum {
  CUT_DATA,
  CUT_TAG,
  CUT_BEFORE_SEAL
} repeat_cut_e;

task automatic repeat_cut_run(repeat_cut_e where, bit [31:0] generation);
  model_entry_t entries[$];
  model_dump first;
  model_resume expected;
  string label;
  bit reached;
  longint unsigned start;

  label = where.name();
  progs.delete();
  seal_data.delete();
  programs_outstanding = 0;
  small_chain_start(generation, 12, first, entries);
  power_return();
  u_pmic.power_fail(2'b01);

  // the point of the cut, seen on the channels or in the mode
  reached = 0;
  start = cycle;
  while (!reached) begin
    @(posedge clk);
    if (cycle - start > 600000) tb_fail($sformatf("%s: the cut point never came", label));
    // SEAL issues the seal only once every page issued before it has
    // completed, so no program is outstanding between the two
    if (where == CUT_BEFORE_SEAL) begin
      reached = top_mode == MODE_SEAL && programs_outstanding == 0;
      continue;
    end
    foreach (progs[index]) begin
      if (!progs[index].magic || progs[index].generation != generation + 1 ||
          !progs[index].has_data || progs[index].done)
        continue;
      if (where == CUT_DATA && progs[index].ptype == PT_DATA && progs[index].seq > first.data_end)
        reached = 1;
      if (where == CUT_TAG && progs[index].ptype == PT_TAG) reached = 1;
    end
  end
  if (where == CUT_BEFORE_SEAL) begin
    foreach (progs[index]) begin
      if (progs[index].magic && progs[index].generation == generation + 1 &&
          progs[index].ptype == PT_SEAL)
        tb_error($sformatf("%s: the seal data was complete before the cut", label));
    end
  end else begin
    wait_cycles(200);
  end
  $display("[%0d] %s: cut %0d cycles after the second fault", cycle, label, cycle - start);

  u_host.drop_queues();
  tear_request = 1;
  rst_n <= 0;
  wait_cycles(3);
  tear_request = 0;
  foreach (tear_done[chan]) tear_done[chan] = 0;

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, -1, expected);
  if (expected.result != 1 || expected.generation != generation)
    tb_error($sformatf("%s: the model resumes generation %0d (result %0d), the test meant G",
                       label, expected.generation, expected.result));
  else begin
    check_resumed_entries(first, expected, label);
    check_tag_table(first, expected, label);
  end
endtask

task automatic test_repeat_cut();
  repeat_cut_run(CUT_DATA, 200);
  repeat_cut_run(CUT_TAG, 210);
  repeat_cut_run(CUT_BEFORE_SEAL, 220);
endtask

// The log emptied before a fault, so that the full log of a dump cannot
// drop the events the test looks for
task automatic drain_log_quiet();
  log_record_t seen[$];
  drain_log(seen);
endtask

// One REPEAT_REFUSED since the log was last emptied, in the given mode
task automatic expect_refused_logged(mode_e mode, string label);
  log_record_t seen[$];
  int found;
  drain_log(seen);
  found = 0;
  foreach (seen[index]) begin
    if (seen[index].code != EV_REPEAT_REFUSED) continue;
    found++;
    if (seen[index].mode != mode || seen[index].arg != 0)
      tb_error($sformatf("%s: %s, expected mode %0d and argument 0", label,
                         entry_text(seen[index]), mode));
  end
  if (found != 1) tb_error($sformatf("%s: REPEAT_REFUSED logged %0d times", label, found));
endtask

// Generations at the top of their range. A chain from 0xFFFFFFFE takes one
// repeat dump at 0xFFFFFFFF, and the fault after it is refused because the
// next generation would wrap. A first dump at 0xFFFFFFFF is accepted, and
// its own repeat dump is refused.
task automatic test_generation_wrap();
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  model_resume outcome;
  bit [31:0] value;

  small_chain_start(32'hFFFF_FFFE, 12, first, entries);
  if (!first.incomplete()) tb_fail("wrap: the first dump is complete, the test needs a cut");
  if (psb_model::repeat_on_fault(first) != RP_REPEAT)
    tb_error("wrap: the model refuses the repeat dump at 0xFFFFFFFF");
  power_return();
  u_pmic.power_fail(2'b01);
  wait_sealed(600000, 0, "wrap G + 1");
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  check_chain_dump(second, "wrap G + 1");
  if (second.generation != 32'hFFFF_FFFF || second.link_generation.size() != 2)
    tb_error($sformatf("wrap: the model gives generation %h with %0d links", second.generation,
                       second.link_generation.size()));
  u_apb.expect_read(REG_DUMP_GENERATION, 32'hFFFF_FFFF);
  if (!second.incomplete()) tb_fail("wrap: G + 1 is complete, the test needs a cut");

  // the refusal: an event, no pages, and the chain as sealed
  if (psb_model::repeat_on_fault(second) != RP_REFUSED)
    tb_error("wrap: the model starts a dump after 0xFFFFFFFF");
  drain_log_quiet();
  power_return();
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 200000, "wrap");
  wait_cycles(20000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 1, "wrap");
  expect_incomplete(1, "wrap after the refusal");
  check_dump_registers(second);
  expect_refused_logged(MODE_SEALED, "wrap");
  expect_no_pages(0, "wrap");

  // a second refused fault, from IDLE after RELEASE, where flush events
  // stay open because no dump starts
  power_return();
  release_block();
  reopen_checks();
  u_host.open = 0;
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 2, 200000, "wrap from IDLE");
  wait_cycles(2000);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 1, "wrap from IDLE");

  // resume takes the chain of both links
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(second, outcome, "wrap resume");
  u_apb.expect_read(REG_RESUME_NEWEST, 32'hFFFF_FFFF);

  // ARM takes 0xFFFFFFFF for a first dump, and that dump cannot be extended
  small_chain_start(32'hFFFF_FFFF, 12, first, entries);
  if (!first.incomplete()) tb_fail("wrap first: the dump is complete, the test needs a cut");
  if (psb_model::repeat_on_fault(first) != RP_REFUSED)
    tb_error("wrap first: the model starts a dump after 0xFFFFFFFF");
  drain_log_quiet();
  power_return();
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 200000, "wrap first");
  wait_cycles(20000);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 0, "wrap first");
  check_dump_registers(first);
  expect_refused_logged(MODE_SEALED, "wrap first");
  u_apb.read(REG_DUMP_GENERATION, value);
  $display("[%0d] wrap: first dump %h sealed, its repeat dump refused", cycle, value);

  // no generation is above it, so ARM is refused until a reset
  power_return();
  release_block();
  reopen_checks();
  u_host.open = 0;
  u_apb.expect_read(REG_STATUS, STATUS_CFG_OK | MODE_IDLE, STATUS_CFG_OK | 32'hF);
  arm(CMD_BAD_CONFIG);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_model(scan, 1, outcome);
  check_resumed_entries(first, outcome, "wrap first resume");
endtask
