// Read retry tests, included in tb_psb_top

// Tables of these tests step by 8 units downwards from -8. A wide window
// covers the levels on either side of its own, so a block whose pages
// spread over neighbouring levels pays for a retry on its first page only.
// A narrow window covers one level.
localparam int RETRY_STEP = 8;
localparam int RETRY_WIDE = 12;
localparam int RETRY_NARROW = 2;

// Far outside every table of these tests
localparam int RETRY_LOST = 100;

function automatic int offset_of_level(int level);
  return (level == 0) ? 0 : int'($signed(retry_offset[level]));
endfunction

// The page's trailer decodes around a level, and its chunks around
// chunk_level (the same level when negative)
function automatic void drift_to_level(bit [26:0] addr, int level, int width, int chunk_level = -1);
  int center;
  center = offset_of_level(level);
  store.set_drift(addr, center, width, (chunk_level < 0) ? 0 : offset_of_level(chunk_level) - center);
endfunction

// Every programmed page of a block drifted to level less up to spread
// levels at random. Erased pages keep reading as erased.
function automatic void drift_block(scan_block_t block, int level, int spread, int width);
  for (int page = 0; page < pages_per_block; page++) begin
    bit [26:0] addr;
    addr = flash_addr(block.chan, block.die, block.block, page);
    if (!store.pages.exists(addr)) continue;
    drift_to_level(addr, level - int'(test_stream.range(spread, 0)), width);
  end
endfunction

// Pages of a preloaded block, the first erased one included
function automatic int block_pages(scan_block_t block);
  int page;
  page = 0;
  while (page < pages_per_block && store.pages.exists(flash_addr(block.chan, block.die, block.block,
                                                                 page)))
    page++;
  return page;
endfunction

// A torn copy of a page: more weak cells in its trailer codeword than the
// code corrects, so it fails at every offset without reading as erased
function automatic void store_torn(bit [26:0] addr, beat_t beats[]);
  beat_t words[];
  int cells;
  cells = 0;
  for (int position = 0; cells < 2 * BCH_T + 8 && position < TRAILER_BITS; position += 17) begin
    if (beats[CHUNKS*CODEWORD_BEATS+position/64][position%64]) continue;
    beats[CHUNKS*CODEWORD_BEATS+position/64][position%64] = 1'b1;
    cells++;
  end
  store.pages[addr] = beats;
  store_state[addr] = PS_TORN;
  if (psb_model::trailer_check(beats, resume_config(), words) != TR_UNCORRECTABLE)
    tb_fail($sformatf("the torn page at %s does not read as uncorrectable", addr_text(addr)));
endfunction

// A page of noise, which no level decodes
function automatic void store_noise(bit [26:0] addr);
  beat_t beats[];
  beats = new[PAGE_BEATS];
  foreach (beats[index]) beats[index] = {test_stream.word(), test_stream.word()};
  store.pages[addr] = beats;
  store_state[addr] = PS_TORN;
endfunction

function automatic void retry_summary(model_resume expected, string label);
  $display("%s: the model gives result %0d, fell back %0d, %0d reads retried, %0d recovered, RETRY_FAIL %0d%s",
           label, expected.result, expected.fell_back, expected.counter[RC_RETRIED],
           expected.counter[RC_RECOVERED], expected.retry_fail,
           expected.retry_fail ? $sformatf(" on the %s read of %s", expected.fail_kind.name(),
                                           addr_text(expected.fail_addr)) : "");
endfunction

// A test that cannot show its case fails
function automatic void retry_expect(bit holds, string what);
  if (!holds) tb_error($sformatf("the layout does not give %s", what));
endfunction

// Every manifest entry read back at the offset of its level word, as
// firmware would, must decode to the page the model has for it
task automatic check_read_back(model_resume expected, model_dump dump, string label);
  int shifted;
  shifted = 0;
  for (int seq = 0; seq < expected.pages; seq++) begin
    bit [31:0] entry;
    bit [31:0] level;
    beat_t beats[];
    int bad_chunks;
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_MANIFEST + seq)), entry);
    if (!entry[31]) continue;
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + seq)), level);
    if (level[3:0] != 0) shifted++;
    store.read_at(entry[26:0], level[15:8], beats);
    if (!psb_model::page_decode(beats, bad_chunks) ||
        psb_model::corrected_payload_crc(beats) != dump.pages[seq].payload_crc())
      tb_error($sformatf("%s: page %0d at %s does not decode at offset %0d of its level word %h",
                         label, seq, addr_text(entry[26:0]), int'($signed(level[15:8])), level));
  end
  $display("%s: %0d manifest entries read back at their levels, %0d of them shifted", label,
           expected.pages, shifted);
endtask

// The entry of review row 75 and its neighbours, with the table -6, +6,
// -12. In entry E (channel 0) page 0 decodes only at level 1 and page 1
// only at the default, then pages 2 and 3 only at levels 2 and 3. In the
// block of channel 2, page 0 decodes only at level 2 and page 1's trailer
// at the default and at level 2 while its chunks decode only at the
// default, so its full read in pass 2 starts at level 2 and is retried.
task automatic test_retry_levels();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  bit [31:0] words[$];

  default_config();
  erase_all();
  retry_count = 3;
  retry_offset[1] = 8'hFA;
  retry_offset[2] = 8'h06;
  retry_offset[3] = 8'hF4;
  dump = walk_model_dump(40, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 200, 1, blocks);
  if (block_pages(blocks[0]) < 4 || block_pages(blocks[2]) < 2)
    tb_fail("the dump leaves too few pages in the blocks of channels 0 and 2");
  drift_to_level(flash_addr(0, 0, 200, 0), 1, RETRY_NARROW);
  drift_to_level(flash_addr(0, 0, 200, 1), 0, RETRY_NARROW);
  drift_to_level(flash_addr(0, 0, 200, 2), 2, RETRY_NARROW);
  drift_to_level(flash_addr(0, 0, 200, 3), 3, RETRY_NARROW);
  drift_to_level(flash_addr(2, 0, 200, 0), 2, RETRY_NARROW);
  store.set_drift(flash_addr(2, 0, 200, 1), 3, 3, -3);
  walk_restart(blocks);
  walk_resume(blocks, "levels", expected);
  retry_summary(expected, "levels");
  retry_expect(expected.result == 1 && !expected.fell_back, "a valid dump of generation 40");
  retry_expect(expected.counter[RC_RECOVERED] >= 8, "reads recovered in both passes");
  retry_expect(!expected.retry_fail, "no failed retry");
  check_read_back(expected, dump, "levels");

  // The level words give the offsets as the table stood for the RESUME,
  // also after firmware has rewritten it
  for (int seq = 0; seq < expected.pages; seq++) begin
    bit [31:0] value;
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + seq)), value);
    words.push_back(value);
  end
  u_apb.write(REG_RETRY_COUNT, 0);
  u_apb.write(retry_offset_addr(1), 8'h10);
  u_apb.write(retry_offset_addr(2), 8'h20);
  u_apb.write(retry_offset_addr(3), 8'h30);
  u_apb.write(REG_RETRY_COUNT, 3);
  foreach (words[seq]) u_apb.expect_read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + seq)), words[seq]);
endtask

// Trailers recovered by retry: blocks drifted around levels 3 and 4 with a
// spread of one level, a block whose pages each decode at level 4 only,
// and a data page whose trailer no level decodes, which has a good copy in
// another block
task automatic test_retry_trailer();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  bit [26:0] lost;
  bit [26:0] copy;

  default_config();
  erase_all();
  spaced_table(4, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(41, 160);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 210, 1, blocks);
  drift_block(blocks[0], 4, 1, RETRY_WIDE);
  drift_block(blocks[1], 3, 1, RETRY_WIDE);
  for (int page = 0; page < block_pages(blocks[2]); page++)
    drift_to_level(flash_addr(blocks[2].chan, blocks[2].die, blocks[2].block, page), 4,
                   RETRY_NARROW);
  lost = walk_find(41, 3);
  copy = flash_addr(5, 2, 260, 0);
  walk_copy(lost, copy);
  store.set_drift(lost, RETRY_LOST, RETRY_NARROW, -RETRY_LOST);
  list = blocks;
  list.push_back('{5, 2, 260});
  walk_restart(list);
  walk_resume(list, "trailers", expected);
  retry_summary(expected, "trailers");
  retry_expect(expected.result == 1 && expected.addr[3] == copy, "page 3 from its copy");
  retry_expect(expected.counter[RC_UNCORRECTABLE] == 1, "one uncorrectable trailer");
  retry_expect(expected.retry_fail && expected.fail_kind == RK_TRAILER && expected.fail_addr == lost,
               "RETRY_FAIL on the lost trailer");
  check_read_back(expected, dump, "trailers");
endtask

// A seal copy recovered in the second round: its trailer decodes at levels
// 2 and 3 and its chunks at level 3 only, so the first round's attempt at
// level 2 fails and the second round passes it at level 3. Then the seal
// decodes at no level and resume falls back to the generation before,
// whose seal decodes at level 1 only.
task automatic test_retry_seal();
  model_dump dump;
  model_dump older;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t older_blocks[$];
  scan_block_t list[$];
  bit [26:0] seal;
  bit [26:0] older_seal;

  default_config();
  erase_all();
  spaced_table(3, -RETRY_STEP, -RETRY_STEP);
  older = walk_model_dump(42, 40);
  walk_dies(4, dies);
  foreach (dies[index]) dies[index].die = 1;
  walk_preload(older, dies, 220, 1, older_blocks);
  dump = walk_model_dump(43, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 230, 1, blocks);
  seal = walk_find(43, dump.n);
  older_seal = walk_find(42, older.n);
  store.set_drift(seal, -20, 4, -4);
  drift_to_level(older_seal, 1, RETRY_NARROW);
  list = blocks;
  foreach (older_blocks[index]) list.push_back(older_blocks[index]);
  walk_restart(list);
  walk_resume(list, "seal in round 2", expected);
  retry_summary(expected, "seal in round 2");
  retry_expect(expected.result == 1 && expected.generation == 43 && expected.addr[dump.n] == seal &&
               expected.level[dump.n] == 3, "the seal used at level 3");
  retry_expect(expected.counter[RC_RECOVERED] >= 2 && expected.counter[RC_SEAL_BAD] == 0,
               "the seal copy recovered");

  store.set_drift(seal, -20, 4, RETRY_LOST);
  walk_resume(list, "seal lost", expected);
  retry_summary(expected, "seal lost");
  retry_expect(expected.result == 1 && expected.fell_back && expected.generation == 42 &&
               expected.level[older.n] == 1, "a fall-back to the seal at level 1");
  retry_expect(expected.counter[RC_SEAL_BAD] == 1 && expected.retry_fail &&
               expected.fail_kind == RK_SEAL && expected.fail_addr == seal,
               "RETRY_FAIL on the lost seal copy");
endtask

// A page read in full that exhausts the table falls to its duplicate, and
// one without a duplicate forces the fall-back
task automatic test_retry_exhaust();
  model_dump dump;
  model_dump older;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t older_blocks[$];
  scan_block_t list[$];
  bit [26:0] first_copy;
  bit [26:0] second_copy;
  bit [26:0] alone;

  default_config();
  erase_all();
  spaced_table(5, -RETRY_STEP, -RETRY_STEP);
  older = walk_model_dump(44, 40);
  walk_dies(4, dies);
  foreach (dies[index]) dies[index].die = 2;
  walk_preload(older, dies, 240, 1, older_blocks);
  dump = walk_model_dump(45, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 250, 1, blocks);
  drift_block(blocks[1], 5, 1, RETRY_WIDE);

  // page 2's trailer decodes at level 2 and its chunks nowhere, and its
  // duplicate sits in a later block
  first_copy = walk_find(45, 2);
  second_copy = flash_addr(6, 3, 255, 0);
  walk_copy(first_copy, second_copy);
  store.set_drift(first_copy, offset_of_level(2), RETRY_NARROW, RETRY_LOST);
  list = blocks;
  list.push_back('{6, 3, 255});
  foreach (older_blocks[index]) list.push_back(older_blocks[index]);
  walk_restart(list);
  walk_resume(list, "duplicate", expected);
  retry_summary(expected, "duplicate");
  retry_expect(expected.result == 1 && !expected.fell_back && expected.addr[2] == second_copy,
               "page 2 from its duplicate");
  retry_expect(expected.counter[RC_DUPLICATE] == 1 && expected.counter[RC_CHUNK_BAD] == CHUNKS,
               "one duplicate with every chunk uncorrectable");
  retry_expect(expected.retry_fail && expected.fail_kind == RK_PAGE &&
               expected.fail_addr == first_copy, "RETRY_FAIL on the page read");

  // page 5 alone
  alone = walk_find(45, 5);
  store.set_drift(alone, 0, RETRY_NARROW, RETRY_LOST);
  walk_resume(list, "fall-back", expected);
  retry_summary(expected, "fall-back");
  retry_expect(expected.result == 1 && expected.fell_back && expected.generation == 44,
               "a fall-back to generation 44");
endtask

// Retry off with the drifted dump of retry_trailer: every read has one
// attempt at offset 0, the drifted pages are uncorrectable, generation 47
// is incomplete and resume falls back to 46. RETRY_COUNT keeps its reset
// value.
task automatic test_retry_off();
  model_dump dump;
  model_dump older;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t older_blocks[$];
  scan_block_t list[$];

  default_config();
  erase_all();
  spaced_table(4, -RETRY_STEP, -RETRY_STEP);
  older = walk_model_dump(46, 40);
  walk_dies(4, dies);
  foreach (dies[index]) dies[index].die = 3;
  walk_preload(older, dies, 270, 1, older_blocks);
  dump = walk_model_dump(47, 160);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 280, 1, blocks);
  drift_block(blocks[0], 4, 1, RETRY_WIDE);
  drift_block(blocks[3], 2, 0, RETRY_NARROW);
  retry_count = 0;
  list = blocks;
  foreach (older_blocks[index]) list.push_back(older_blocks[index]);
  walk_restart(list);
  walk_resume(list, "retry off", expected);
  retry_summary(expected, "retry off");
  retry_expect(expected.result == 1 && expected.fell_back && expected.generation == 46,
               "a fall-back to generation 46");
  retry_expect(expected.counter[RC_UNCORRECTABLE] != 0 && expected.counter[RC_RETRIED] == 0,
               "uncorrectable trailers and no retry");
endtask

// A fault in the middle of a retry. Page 0 of every block decodes only at
// level 8, so every die retries its first read eight times. The fault
// comes once some read has been commanded at level 5: at most CHANNELS + 1
// read commands follow it, nothing is commanded after the stop, no
// RETRY_FAIL is logged, and the RESUME after it matches the model.
// After a stopped RESUME: RESUME_STOPPED logged and neither RETRY_FAIL
// nor RESUME_DONE, and every recorded read commanded and answered before
// the stop ended
task automatic retry_stopped_checks(string label, output longint unsigned stopped_at);
  walk_log_done(stopped_at);
  stopped_at = 0;
  foreach (resume_log[index]) begin
    if (resume_log[index].code == EV_RESUME_STOPPED)
      stopped_at = reset_end_cycle + resume_log[index].stamp;
    if (resume_log[index].code == EV_RETRY_FAIL || resume_log[index].code == EV_RESUME_DONE)
      tb_error($sformatf("%s: %s logged", label, entry_text(resume_log[index])));
  end
  if (stopped_at == 0) tb_error($sformatf("%s: no RESUME_STOPPED in the log", label));
  foreach (walk_reads[index]) begin
    if (walk_reads[index].command > stopped_at || walk_reads[index].status == 0 ||
        walk_reads[index].status > stopped_at)
      tb_error($sformatf("%s: %s commanded in cycle %0d, status %0d, stop ended in %0d", label,
                         read_text(walk_reads[index].full, walk_reads[index].addr,
                                   walk_reads[index].offset), walk_reads[index].command,
                         walk_reads[index].status, stopped_at));
  end
endtask

// Power returns after a stopped RESUME, and no beat or status of it comes
task automatic retry_quiet_after_stop(string label);
  longint unsigned beats;
  longint unsigned statuses;
  beats = walk_beats_taken;
  statuses = walk_read_statuses;
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  fault_seen = 0;
  wait_cycles(2000);
  if (walk_beats_taken != beats || walk_read_statuses != statuses)
    tb_error($sformatf("%s: %0d beats and %0d statuses after the stop", label,
                       walk_beats_taken - beats, walk_read_statuses - statuses));
endtask

task automatic test_retry_stop();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  longint unsigned stopped_at;
  int after;
  bit [31:0] value;

  default_config();
  erase_all();
  spaced_table(8, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(48, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 290, 1, blocks);
  foreach (blocks[index]) drift_to_level(flash_addr(blocks[index].chan, blocks[index].die,
                                                    blocks[index].block, 0), 8, RETRY_NARROW);
  flash_read_time = 400;
  walk_restart(blocks);
  u_apb.write(REG_FAULT_WINDOW, 2);

  walk_clear();
  walk_record = 1;
  fault_seen = 0;
  fork
    begin
      bit found;
      longint unsigned start;
      found = 0;
      start = cycle;
      while (!found) begin
        @(posedge clk);
        foreach (walk_reads[index]) if (walk_reads[index].offset == retry_offset[5]) found = 1;
        if (cycle - start > 400000) tb_fail("stop in a retry: no read commanded at level 5");
      end
      u_pmic.power_fail(2'b01);
    end
  join_none
  walk_command_resume();
  while (!fault_seen) @(posedge clk);
  walk_wait_end("stop in a retry", 400000);
  walk_record = 0;
  retry_stopped_checks("stop in a retry", stopped_at);
  after = 0;
  foreach (walk_reads[index]) if (walk_reads[index].command > fault_cycle) after++;
  $display("stop in a retry: fault in cycle %0d, %0d reads, %0d commanded after the fault, stop ended in %0d",
           fault_cycle, walk_reads.size(), after, stopped_at);
  if (after > CHANNELS + 1)
    tb_error($sformatf("stop in a retry: %0d read commands after the fault pulse", after));
  walk_check_levels("stop in a retry");
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'd3) tb_error($sformatf("stop in a retry: RESUME_STATUS %h", value));

  // nothing of the stopped scan comes later
  retry_quiet_after_stop("stop in a retry");
  walk_resume(blocks, "RESUME after the stop", expected);
  retry_summary(expected, "RESUME after the stop");
  retry_expect(expected.result == 1 && expected.counter[RC_RECOVERED] >= CHANNELS,
               "first pages recovered on every die");
endtask

// A fault while the seal check retries a copy: the check stops with the
// scan, no read is commanded after the stop ends, and RESUME at once after
// power returns uses the copy at level 3
task automatic test_retry_seal_stop();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  bit [26:0] seal;
  longint unsigned stopped_at;
  bit [31:0] value;

  default_config();
  erase_all();
  spaced_table(3, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(43, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 230, 1, blocks);
  seal = walk_find(43, dump.n);
  // trailer at levels 2 and 3, chunks at level 3 only: the check reads the
  // copy at 2 in its first round and at 0, 1 and 3 in its second
  store.set_drift(seal, -20, 4, -4);
  flash_read_time = 400;
  walk_restart(blocks);
  u_apb.write(REG_FAULT_WINDOW, 2);

  walk_clear();
  walk_record = 1;
  fault_seen = 0;
  fork
    begin
      bit found;
      int seen;
      longint unsigned start;
      found = 0;
      seen = 0;
      start = cycle;
      while (!found) begin
        @(posedge clk);
        for (; seen < walk_reads.size(); seen++)
          if (walk_reads[seen].full && walk_reads[seen].addr == seal &&
              walk_reads[seen].offset == retry_offset[1])
            found = 1;
        if (cycle - start > 2000000) tb_fail("stop in a seal retry: seal not read at level 1");
      end
      u_pmic.power_fail(2'b01);
    end
  join_none
  walk_command_resume();
  while (!fault_seen) @(posedge clk);
  walk_wait_end("stop in a seal retry", 400000);
  walk_record = 0;
  retry_stopped_checks("stop in a seal retry", stopped_at);
  foreach (walk_reads[index])
    if (walk_reads[index].full && walk_reads[index].addr == seal &&
        walk_reads[index].offset == retry_offset[3])
      tb_error($sformatf("stop in a seal retry: seal read at level 3 in cycle %0d, fault in %0d",
                         walk_reads[index].command, fault_cycle));
  $display("stop in a seal retry: fault in cycle %0d, %0d reads, stop ended in %0d", fault_cycle,
           walk_reads.size(), stopped_at);
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'd3) tb_error($sformatf("stop in a seal retry: RESUME_STATUS %h", value));

  // nothing of the stopped check comes later, and the next RESUME uses the
  // copy at level 3
  retry_quiet_after_stop("stop in a seal retry");
  walk_resume(blocks, "RESUME after the seal stop", expected);
  retry_summary(expected, "RESUME after the seal stop");
  retry_expect(expected.result == 1 && expected.generation == 43 && expected.addr[dump.n] == seal &&
               expected.level[dump.n] == 3, "the seal used at level 3");
endtask

// RETRY_COUNT and RETRY_OFFSETk: reset values, the field checks, the
// checks of the offsets in use, the reserved words around them, and
// writes during RESUME refused with the table kept
task automatic test_retry_regs();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];

  default_config();
  erase_all();
  walk_restart(blocks);
  u_apb.expect_read(REG_RETRY_COUNT, 0);
  for (int level = 1; level <= RETRY_LEVELS; level++) u_apb.expect_read(retry_offset_addr(level), 0);

  // the count: its field, and offsets in use that are zero
  u_apb.expect_error(1, REG_RETRY_COUNT, 9);
  u_apb.expect_error(1, REG_RETRY_COUNT, 32'h10);
  u_apb.expect_error(1, REG_RETRY_COUNT, 1);
  u_apb.expect_read(REG_RETRY_COUNT, 0);

  // offsets not in use take any value of the field
  u_apb.write(retry_offset_addr(1), 8'hFA);
  u_apb.write(retry_offset_addr(2), 8'h06);
  u_apb.write(retry_offset_addr(3), 8'hF4);
  u_apb.write(retry_offset_addr(4), 8'hFA);
  u_apb.write(retry_offset_addr(8), 0);
  u_apb.expect_error(1, retry_offset_addr(1), 32'hFFFF_FFFA);
  u_apb.expect_read(retry_offset_addr(1), 8'hFA);

  // a count that puts two equal offsets in use
  u_apb.expect_error(1, REG_RETRY_COUNT, 4);
  u_apb.write(REG_RETRY_COUNT, 3);
  u_apb.expect_read(REG_RETRY_COUNT, 3);

  // offsets in use: zero or equal to another one in use refused
  u_apb.expect_error(1, retry_offset_addr(2), 0);
  u_apb.expect_error(1, retry_offset_addr(2), 8'hF4);
  u_apb.expect_error(1, retry_offset_addr(3), 8'hFA);
  u_apb.expect_read(retry_offset_addr(2), 8'h06);
  u_apb.write(retry_offset_addr(2), 8'h10);
  u_apb.expect_read(retry_offset_addr(2), 8'h10);
  u_apb.write(retry_offset_addr(4), 8'h06);
  u_apb.write(retry_offset_addr(5), 0);

  // the full table
  for (int level = 1; level <= RETRY_LEVELS; level++)
    u_apb.write(retry_offset_addr(level), {24'h0, 8'(-RETRY_STEP * level)});
  u_apb.write(REG_RETRY_COUNT, 8);
  u_apb.expect_read(REG_RETRY_COUNT, 8);
  u_apb.expect_error(1, REG_RETRY_COUNT, 9);
  u_apb.expect_read(REG_RETRY_COUNT, 8);

  // reserved words around the table
  u_apb.expect_error(0, 16'h410);
  u_apb.expect_error(0, 16'h414);
  u_apb.expect_error(0, 16'h418);
  u_apb.expect_error(0, 16'h41C);
  u_apb.expect_error(1, 16'h41C, 1);
  u_apb.expect_error(0, 16'h440);
  u_apb.expect_error(1, 16'h440, 1);

  // writes during RESUME, which then reads with the table it started with
  spaced_table(8, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(49, 80);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 300, 1, blocks);
  drift_block(blocks[0], 8, 0, RETRY_NARROW);
  drift_block(blocks[1], 6, 1, RETRY_WIDE);
  flash_read_time = 2000;
  walk_load_scan(blocks);
  fork
    walk_resume(blocks, "table written during RESUME", expected);
    begin
      while (walk_reads.size() < 2) @(posedge clk);
      u_apb.expect_error(1, REG_RETRY_COUNT, 2);
      u_apb.expect_error(1, REG_RETRY_COUNT, 0);
      u_apb.expect_error(1, retry_offset_addr(1), 8'h01);
      u_apb.expect_error(1, retry_offset_addr(8), 8'h02);
      u_apb.expect_read(REG_RETRY_COUNT, 8);
      u_apb.expect_read(retry_offset_addr(1), {24'h0, 8'(-RETRY_STEP)});
      u_apb.expect_read(REG_STATUS, STATUS_RESUME_BUSY, STATUS_RESUME_BUSY);
    end
  join
  retry_summary(expected, "table written during RESUME");
  retry_expect(expected.result == 1 && expected.counter[RC_RECOVERED] != 0,
               "a valid dump with reads recovered");
  u_apb.expect_read(REG_RETRY_COUNT, 8);
  u_apb.expect_read(retry_offset_addr(8), {24'h0, 8'(-RETRY_STEP * 8)});

  // retry off again: one attempt per read, and both retry counters cleared
  // by the RESUME and left at zero
  retry_count = 0;
  u_apb.write(REG_RETRY_COUNT, 0);
  walk_resume(blocks, "retry off after retry on", expected);
  retry_summary(expected, "retry off after retry on");
  u_apb.expect_read(REG_RESUME_RETRIED, 0);
  u_apb.expect_read(REG_RESUME_RECOVERED, 0);
endtask

// Review row 76. A block drifted as a whole to level 5 ends at an erased
// page that program disturb has left with zero bits: few at the default
// level and more than 16 at level 5. Its trailer read starts at level 5,
// fails, and ends the entry at the default level as an erased page.
task automatic test_retry_disturbed_erased();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  bit [26:0] erased;
  beat_t beats[];
  int pages;

  default_config();
  erase_all();
  spaced_table(6, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(50, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 310, 1, blocks);
  for (int index = 0; index < 3; index++) begin
    pages = block_pages(blocks[index]);
    if (pages >= pages_per_block) tb_fail("a drifted block has no erased page");
    drift_block(blocks[index], 5, 0, RETRY_NARROW);
    erased = flash_addr(blocks[index].chan, blocks[index].die, blocks[index].block, pages);
    store.set_drift(erased, 0, RETRY_NARROW);
    store.read_at(erased, retry_offset[5], beats);
    if (psb_model::trailer_zeros(beats) <= 16)
      tb_fail($sformatf("the disturbed page at %s has %0d zero bits at level 5", addr_text(erased),
                        psb_model::trailer_zeros(beats)));
    store.read_at(erased, 0, beats);
    if (psb_model::trailer_zeros(beats) > 16)
      tb_fail($sformatf("the disturbed page at %s has %0d zero bits at the default level",
                        addr_text(erased), psb_model::trailer_zeros(beats)));
  end
  walk_restart(blocks);
  walk_resume(blocks, "disturbed erased", expected);
  retry_summary(expected, "disturbed erased");
  retry_expect(expected.result == 1 && expected.counter[RC_ERASED] == blocks.size() &&
               expected.counter[RC_UNCORRECTABLE] == 0, "every entry ended at an erased page");

  // each of the three blocks retries its first page in pass 1 only
  retry_expect(expected.counter[RC_RETRIED] == 3 && expected.counter[RC_RECOVERED] == 3,
               "one retried read per drifted block");
endtask

// Review row 77, through a real dump: data page 2 and the seal each fail
// once and leave the whole page with its levels shifted to level 2, ahead
// of their good retargets in the scan list. The manifest must give the
// retargets at the default level.
task automatic test_retry_failed_program();
  model_dump dump;
  model_resume expected;
  scan_block_t pool[$];
  scan_block_t list[$];
  bit [26:0] failed[$];
  bit [26:0] by_seq[int][$];
  int count;

  default_config();
  spaced_table(4, -RETRY_STEP, -RETRY_STEP);
  fail_shift_center = offset_of_level(2);
  fail_shift_width = RETRY_NARROW;
  fail_rules.push_back('{5, -1, PT_SEAL, 1, FAIL_SHIFTED});
  fail_rules.push_back('{5, 2, PT_DATA, 1, FAIL_SHIFTED});
  dump_for_resume(dump);
  fail_rules.delete();
  read_event_count(EV_PROG_FAIL, count);
  if (count != 2) tb_error($sformatf("PROG_FAIL count %0d, expected 2", count));
  foreach (progs[index]) if (progs[index].fail) failed.push_back(progs[index].addr);
  if (failed.size() != 2) tb_fail($sformatf("%0d failed programs, 2 expected", failed.size()));

  // the blocks of the failed programs first
  pool_scan(pool);
  foreach (failed[index]) list.push_back('{failed[index][26:23], failed[index][22:21],
                                           failed[index][20:9]});
  foreach (pool[index]) begin
    bit listed;
    listed = 0;
    foreach (list[other])
      if (list[other].chan == pool[index].chan && list[other].die == pool[index].die &&
          list[other].block == pool[index].block)
        listed = 1;
    if (!listed) list.push_back(pool[index]);
  end
  find_pages(5, by_seq);
  walk_restart(list);
  walk_resume(list, "failed programs", expected);
  retry_summary(expected, "failed programs");
  retry_expect(expected.result == 1 && expected.addr[2] == by_seq[2][0] &&
               expected.addr[dump.n] == by_seq[dump.n][0], "the retargets in the manifest");
  retry_expect(expected.level[2] == 0 && expected.level[dump.n] == 0 && expected.seal_copies == 2,
               "both retargets at the default level after the shifted seal copy");
  check_read_back(expected, dump, "failed programs");
endtask

// A heavily drifted resume on every die: blocks drifted to levels 3 to 8
// with a spread of one level, and behind each die's dump block a block of
// three noise pages that fail all nine attempts in both passes. The log
// must still hold RESUME_DONE and one RETRY_FAIL, with nothing dropped.
task automatic test_retry_heavy();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  int found;

  default_config();
  erase_all();
  spaced_table(8, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(51, 4 * CHANNELS * MAX_DIES);
  walk_dies(CHANNELS * MAX_DIES, dies);
  walk_preload(dump, dies, 320, 1, blocks);
  foreach (blocks[index]) begin
    drift_block(blocks[index], int'(test_stream.range(8, 3)), 1, RETRY_WIDE);
    list.push_back(blocks[index]);
    for (int page = 0; page < 3; page++) store_noise(flash_addr(blocks[index].chan,
                                                                 blocks[index].die, 321, page));
    list.push_back('{blocks[index].chan, blocks[index].die, 321});
  end
  flash_read_time = 200;
  walk_restart(list);
  u_apb.write(REG_LOG_DROPPED, 0);
  walk_resume(list, "heavy drift", expected, 20000000);
  retry_summary(expected, "heavy drift");
  retry_expect(expected.result == 1 && expected.counter[RC_UNCORRECTABLE] == 3 * blocks.size(),
               "a valid dump beside the noise");
  found = 0;
  foreach (resume_log[index]) if (resume_log[index].code == EV_RESUME_DONE) found++;
  if (found != 1) tb_error($sformatf("heavy drift: RESUME_DONE logged %0d times", found));
  u_apb.expect_read(REG_LOG_DROPPED, 0);
endtask

// Review row 82: generation 53 was cut in the middle of its dump and left
// a torn page on every die, after its pages there. With a retry count of 8
// every torn trailer fails all nine attempts in pass 1 and in the pass 2
// of generation 52, which holds the seal. One RETRY_FAIL names the torn
// trailer of lowest scan position.
task automatic test_retry_torn_pages();
  model_dump dump;
  model_dump older;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t older_blocks[$];
  scan_block_t list[$];
  bit [26:0] torn[$];
  int found;

  default_config();
  erase_all();
  spaced_table(8, -RETRY_STEP, -RETRY_STEP);
  older = walk_model_dump(52, 60);
  walk_dies(8, dies);
  foreach (dies[index]) dies[index].die = 3;
  walk_preload(older, dies, 330, 1, older_blocks);
  dump = walk_model_dump(53, 3 * CHANNELS * MAX_DIES);
  walk_dies(CHANNELS * MAX_DIES, dies);
  walk_preload(dump, dies, 340, 1, blocks);
  store.pages.delete(walk_find(53, dump.n));
  foreach (blocks[index]) begin
    int pages;
    bit [26:0] addr;
    beat_t beats[];
    pages = block_pages(blocks[index]);
    if (pages == 0) pages = 1;
    addr = flash_addr(blocks[index].chan, blocks[index].die, blocks[index].block, pages - 1);
    if (store.pages.exists(addr)) beats = store.pages[addr];
    else beats = store.pages[walk_find(53, 0)];
    addr = flash_addr(blocks[index].chan, blocks[index].die, blocks[index].block,
                      block_pages(blocks[index]));
    store_torn(addr, beats);
    torn.push_back(addr);
  end
  list = blocks;
  foreach (older_blocks[index]) list.push_back(older_blocks[index]);
  flash_read_time = 200;
  walk_restart(list);
  u_apb.write(REG_LOG_DROPPED, 0);
  walk_resume(list, "torn pages", expected, 20000000);
  retry_summary(expected, "torn pages");
  retry_expect(expected.result == 1 && expected.fell_back && expected.generation == 52,
               "a fall-back to generation 52");
  retry_expect(expected.counter[RC_UNCORRECTABLE] == torn.size() &&
               expected.counter[RC_RETRIED] >= 2 * torn.size(), "every torn trailer retried twice");
  retry_expect(expected.retry_fail && expected.fail_kind == RK_TRAILER && expected.fail_addr == torn[0],
               "RETRY_FAIL on the torn trailer of the first entry");
  found = 0;
  foreach (resume_log[index]) if (resume_log[index].code == EV_RETRY_FAIL) found++;
  $display("torn pages: %0d torn pages, %0d RETRY_FAIL logged", torn.size(), found);
  u_apb.expect_read(REG_LOG_DROPPED, 0);
endtask

// Review rows 75 and 78: the same drifted dump resumed at read times of 40
// and 3,000 cycles must give the same results and counters, each equal to
// the model's
task automatic test_retry_read_times();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  bit [31:0] seen[2][$];
  int differ;
  int read_times[2];
  bit [26:0] lost;

  default_config();
  erase_all();
  spaced_table(6, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(54, 160);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 350, 1, blocks);
  foreach (blocks[index]) if (index % 2 == 0) drift_block(blocks[index], 6 - index / 2, 1, RETRY_WIDE);
  drift_block(blocks[1], 3, 0, RETRY_NARROW);
  lost = walk_find(54, 4);
  walk_copy(lost, flash_addr(7, 1, 356, 0));
  store.set_drift(lost, 0, RETRY_NARROW, RETRY_LOST);
  list = blocks;
  list.push_back('{7, 1, 356});
  read_times = '{40, 3000};
  foreach (read_times[run]) begin
    string label;
    label = $sformatf("read time %0d", read_times[run]);
    flash_read_time = read_times[run];
    walk_restart(list);
    walk_resume(list, label, expected, 8000000);
    retry_summary(expected, label);
    begin
      bit [31:0] value;
      u_apb.read(REG_RESUME_STATUS, value);
      seen[run].push_back(value);
    end
    for (int counter = 0; counter < RESUME_COUNTERS; counter++) begin
      bit [31:0] value;
      u_apb.read(resume_counter_addr(counter), value);
      seen[run].push_back(value);
    end
    for (int seq = 0; seq < expected.pages; seq++) begin
      bit [31:0] value;
      u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_MANIFEST + seq)), value);
      seen[run].push_back(value);
      u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + seq)), value);
      seen[run].push_back(value);
    end
  end
  retry_expect(expected.result == 1 && expected.counter[RC_RECOVERED] != 0 &&
               expected.counter[RC_DUPLICATE] == 1, "retries and one duplicate");
  differ = (seen[0].size() != seen[1].size()) ? 1 : 0;
  foreach (seen[0][index]) if (index < seen[1].size() && seen[0][index] != seen[1][index]) differ++;
  $display("read times: %0d result words compared, %0d differ", seen[0].size(), differ);
  if (differ != 0) tb_error("the two read times give different results");
endtask

// Data page 32 lies at page 4 of channel 0's block and decodes only at
// level 2. Its copy is page 0 of a block of channel 7 die 1, listed last,
// and decodes at the default level. That die has nothing else to read, so
// the copy's verdict comes long before that of page 32, and the page table
// must keep the copy although it lies higher.
task automatic test_retry_default_kept();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  bit [26:0] shifted;
  bit [26:0] copy;
  longint unsigned copy_end;
  longint unsigned shifted_start;

  default_config();
  erase_all();
  spaced_table(3, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(55, 120);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 400, 1, blocks);
  shifted = walk_find(55, 32);
  if (shifted != flash_addr(0, 0, 400, 4)) tb_fail("page 32 is not page 4 of channel 0's block");
  copy = flash_addr(7, 1, 405, 0);
  walk_copy(shifted, copy);
  drift_to_level(shifted, 2, RETRY_NARROW);
  list = blocks;
  list.push_back('{7, 1, 405});
  walk_restart(list);
  walk_resume(list, "default kept", expected);
  retry_summary(expected, "default kept");
  retry_expect(expected.result == 1 && expected.addr[32] == copy && expected.level[32] == 0,
               "the copy of page 32 at the default level");
  check_read_back(expected, dump, "default kept");

  // One decoder takes one full read at a time, so a full read whose last
  // beat is in before the other's first beat also has the earlier verdict
  copy_end = 0;
  shifted_start = 0;
  foreach (walk_reads[index]) begin
    if (!walk_reads[index].full) continue;
    if (walk_reads[index].addr == copy) copy_end = walk_reads[index].last_beat;
    if (walk_reads[index].addr == shifted) shifted_start = walk_reads[index].first_beat;
  end
  $display("default kept: the copy's last beat in cycle %0d, page 32's first beat in cycle %0d",
           copy_end, shifted_start);
  retry_expect(WALK_DECODERS == 1 && copy_end != 0 && copy_end < shifted_start,
               "the copy read in full before page 32");
endtask

// Two seal copies that pass only at shifted levels. The seal's trailer
// decodes at levels 2 and 3 and its chunks at level 3 only, so the first
// round fails it at level 2. A copy in a block listed last passes at level
// 1 and is kept. The second round then passes the seal at level 3, and the
// seal, the lower of the two, replaces the kept copy.
task automatic test_retry_seal_replaced();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  bit [26:0] seal;
  bit [26:0] copy;

  default_config();
  erase_all();
  spaced_table(3, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(56, 60);
  walk_dies(CHANNELS, dies);
  walk_preload(dump, dies, 410, 1, blocks);
  seal = walk_find(56, dump.n);
  copy = flash_addr(6, 2, 415, 0);
  walk_copy(seal, copy);
  store.set_drift(seal, -20, 4, -4);
  drift_to_level(copy, 1, RETRY_NARROW);
  list = blocks;
  list.push_back('{6, 2, 415});
  walk_restart(list);
  walk_resume(list, "seal replaced", expected);
  retry_summary(expected, "seal replaced");
  retry_expect(expected.result == 1 && !expected.fell_back && expected.addr[dump.n] == seal &&
               expected.level[dump.n] == 3 && expected.seal_copies == 2,
               "the seal used at level 3 after its copy");
  retry_expect(expected.walks[1].kind == WALK_SEAL && expected.walks[1].total == 5 &&
               expected.counter[RC_SEAL_BAD] == 0,
               "the seal, its copy, then the seal at levels 0, 1 and 3");
endtask

// Two dies with three blocks each, in blocks of eight pages, every block
// drifted as a whole to its own level: 2, 3 and 4 in list order. Pass 2
// starts each later block at the level that pass 1 left it with, so page
// 0 of the second and third block takes one attempt there.
task automatic test_retry_drifted_entries();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  model_walk pass2;

  default_config();
  erase_all();
  pages_per_block = 8;
  spaced_table(4, -RETRY_STEP, -RETRY_STEP);
  dump = walk_model_dump(57, 120);
  walk_dies(2, dies);
  walk_preload(dump, dies, 420, 3, blocks);
  if (blocks.size() != 6) tb_fail($sformatf("%0d blocks, 6 expected", blocks.size()));
  foreach (blocks[index]) begin
    if (block_pages(blocks[index]) == 0)
      tb_fail($sformatf("block %0d of channel %0d is empty", blocks[index].block,
                        blocks[index].chan));
    drift_block(blocks[index], 2 + index % 3, 0, RETRY_NARROW);
  end
  walk_restart(blocks);
  walk_resume(blocks, "drifted entries", expected);
  retry_summary(expected, "drifted entries");
  retry_expect(expected.result == 1 && !expected.fell_back, "a valid dump of generation 57");

  // the model's pass 2 reads page 0 of each later block once, at its level
  pass2 = expected.walks[expected.walks.size()-1];
  retry_expect(pass2.kind == WALK_PASS2, "a pass 2 of generation 57");
  foreach (blocks[index]) begin
    bit [26:0] first;
    int attempts;
    bit [OFFSET_W-1:0] offset;
    if (index % 3 == 0) continue;
    offset = 0;
    first = flash_addr(blocks[index].chan, blocks[index].die, blocks[index].block, 0);
    attempts = 0;
    foreach (pass2.reads[place])
      foreach (pass2.reads[place][read])
        if (!pass2.reads[place][read].full && pass2.reads[place][read].addr == first) begin
          if (attempts == 0) offset = pass2.reads[place][read].offset;
          attempts++;
        end
    retry_expect(attempts == 1 && offset == retry_offset[2+index%3],
                 $sformatf("pass 2 reading %s once at level %0d", addr_text(first), 2 + index % 3));
  end
endtask

// Retry on for a power-cut trial, with two blocks of the scan list in
// three drifted around levels 2 to 4 and a spread of one level
function automatic void drift_cut_blocks(scan_block_t list[$]);
  spaced_table(4, -RETRY_STEP, -RETRY_STEP);
  foreach (list[index])
    if (test_stream.range(2, 0) != 0)
      drift_block(list[index], int'(test_stream.range(4, 2)), 1, RETRY_WIDE);
endfunction

// The full-size dump with a quarter of its blocks drifted to the last level
// and a spread of one level from page to page, at a read time of 8,000
// cycles
task automatic test_measure_resume_drift();
  model_dump dump;
  scan_block_t list[$];
  int drifted;
  full_size_cut(dump);
  flash_read_time = WALK_SLC_READ_TIME;
  measure_scan(list);
  spaced_table(RETRY_LEVELS, -RETRY_STEP, -RETRY_STEP);
  drifted = 0;
  for (int index = 0; index < list.size(); index += 4) begin
    drift_block(list[index], RETRY_LEVELS, 1, RETRY_WIDE);
    drifted++;
  end
  $display("%s: %0d of %0d blocks drifted to level %0d and one below", test_name, drifted,
           list.size(), RETRY_LEVELS);
  walk_restart(list);
  measure_run(dump, list, $sformatf("%s, read time %0d", test_name, flash_read_time));
endtask
