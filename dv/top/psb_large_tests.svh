// Large-build tests: both lanes, both decoders and all 16 channels

// DRAM bursts per lane, as ARID shows them
bit [39:0] lane_bursts[MAX_LANES][$];
int lane_outstanding[MAX_LANES];
bit [MAX_LANES-1:0] poison_lanes[int];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int lane = 0; lane < MAX_LANES; lane++) begin
      lane_bursts[lane].delete();
      lane_outstanding[lane] = 0;
    end
  end else begin
    if (axi_rvalid && axi_rready && axi_rid < MAX_LANES && lane_bursts[axi_rid].size() != 0) begin
      bit [39:0] addr;
      addr = lane_bursts[axi_rid][0];
      if (axi_rresp != 0 && addr >= cfg.cache_base &&
          addr < cfg.cache_base + 40'(ENTRIES) * SLOT_BYTES) begin
        int entry;
        entry = int'((addr - cfg.cache_base) / SLOT_BYTES);
        poison_lanes[entry] = (poison_lanes.exists(entry) ? poison_lanes[entry] : '0) |
            (MAX_LANES'(1) << axi_rid);
      end
      if (axi_rlast) begin
        void'(lane_bursts[axi_rid].pop_front());
        lane_outstanding[axi_rid]--;
      end
    end
    if (axi_arvalid && axi_arready && axi_arid < MAX_LANES) begin
      lane_bursts[axi_arid].push_back(axi_araddr);
      lane_outstanding[axi_arid]++;
    end
  end
end

// Full page reads between their command and their last beat, over all
// channels, and the most seen at once
bit read_full[MAX_CHANNELS][$];
int full_reads_open;
int full_reads_most;

always @(posedge clk) begin
  if (!rst_n) begin
    for (int chan = 0; chan < MAX_CHANNELS; chan++) read_full[chan].delete();
    full_reads_open = 0;
  end else begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (fr_tvalid[chan] && fr_tready[chan] && fr_tlast[chan] && read_full[chan].size() != 0)
        if (read_full[chan].pop_front()) full_reads_open--;
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM) begin
        read_full[chan].push_back(fc_cmd[chan].op == FOP_READ_PAGE);
        if (fc_cmd[chan].op == FOP_READ_PAGE) full_reads_open++;
      end
    end
    if (full_reads_open > full_reads_most) full_reads_most = full_reads_open;
  end
end

// Common steps

task automatic large_setup(bit [31:0] generation);
  default_config();
  cfg.generation = generation;
  cfg.journal_start = 32'h0000_C000;
  cfg.journal_end = 32'h0000_1A00;
  cfg.bitmap_len = 20 * 1024;
  dram_latency_min = 10;
  dram_latency_max = 400;
  backpressure(30);
endtask

// Entries in drain order: class by class, oldest first
function automatic void drain_order(model_entry_t entries[$], ref model_entry_t order[$]);
  order.delete();
  for (int class_id = 0; class_id < CLASSES; class_id++) begin
    foreach (entries[index])
    if (entries[index].class_id == class_id) order.push_back(entries[index]);
  end
endfunction

task automatic check_resume_word(model_resume expected);
  bit [31:0] value;
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'(expected.result) || value[2] != expected.fell_back || value[3] ||
      (expected.result == 1 && value[7:4] != 4'(expected.seal_copies)))
    tb_error($sformatf(
             "RESUME_STATUS %h, model result %0d, fell back %0d, %0d seal copies",
             value,
             expected.result,
             expected.fell_back,
             expected.seal_copies
             ));
endtask

// Resume against the model, which must give the outcome the test set up.
// A decoder takes at least 263 cycles a chunk (32 bits a cycle over 8,416),
// so a scan that decodes its full reads faster ran both decoders at once.
task automatic large_resume(scan_block_t list[$], int result, bit fell_back, bit both_decoders = 0);
  model_resume expected;
  longint unsigned start;
  longint unsigned one_decoder;
  longint unsigned pass2_one;
  int reads;
  if (list.size() > 256) tb_fail("scan list longer than the 256 entries of the scan window");
  expected = psb_model::predict_resume(store, list, resume_config());
  if (expected.result != result || expected.fell_back != fell_back)
    tb_error($sformatf(
             "the model gives result %0d, fell back %0d, where the test set up %0d, %0d",
             expected.result,
             expected.fell_back,
             result,
             fell_back
             ));
  reads = full_reads_issued;
  full_reads_most = 0;
  clear_pass2_watch();
  start = cycle;
  start_resume();
  wait_resume_end(3000000);
  reads = full_reads_issued - reads;
  one_decoder = longint'(reads) * CHUNKS * (CHUNK_BITS / 32);
  $display(
      "[%0d] resume: %0d full page reads in %0d cycles, at most %0d at once, one decoder needs at least %0d",
      cycle, reads, cycle - start, full_reads_most, one_decoder);
  pass2_one = longint'(pass2_full_reads) * CHUNKS * (CHUNK_BITS / 32);
  $display(
      "[%0d] resume pass 2: %0d full page reads in %0d cycles, one decoder needs at least %0d (%.2f times as long)",
      cycle, pass2_full_reads, pass2_cycles, pass2_one,
      pass2_cycles == 0 ? 0.0 : real'(pass2_one) / real'(pass2_cycles));
  for (int decoder = 0; decoder < RESUME_DECODERS; decoder++)
    $display("[%0d] resume pass 2: decoder %0d took %0d page reads, busy %.1f%% of the pass",
             cycle, decoder, pass2_page_reads[decoder],
             pass2_cycles == 0 ? 0.0 :
             100.0 * real'(pass2_open_cycles[decoder]) / real'(pass2_cycles));
  $display("[%0d] resume pass 2: longest wait of a free decoder with a page on a free channel %0d cycles (limit %0d), %0d waits for an earlier copy's verdict",
           cycle, decoder_idle_most, DECODER_IDLE_LIMIT, copy_waits);
  $display("[%0d] resume counters from the model: %p", cycle, expected.counter);
  if (both_decoders && cycle - start >= one_decoder)
    tb_error("resume took as long as one decoder alone would");
  if (both_decoders && pass2_cycles >= pass2_one)
    tb_error("pass 2 took as long as one decoder alone would");
  check_resume(expected);
  check_resume_word(expected);
endtask

// Copy of a page into block COPY_BLOCK of die 3 on a channel, with errors
// in one chunk
localparam int COPY_BLOCK = 610;

function automatic scan_block_t place_copy(bit [26:0] from, int chan, int page, int chunk,
                                           int errors);
  bit [26:0] addr;
  addr = flash_addr(chan, 3, COPY_BLOCK, page);
  store.pages[addr] = store.pages[from];
  store_state[addr] = PS_PRELOADED;
  damage(addr, chunk, errors);
  return '{chan, 3, COPY_BLOCK};
endfunction

// Programs of this generation that failed: channels, and most in flight at once
function automatic void failed_programs(bit [31:0] generation, output int channels,
                                        output int overlap);
  bit seen  [int];
  int failed[$];
  foreach (progs[index]) begin
    if (!progs[index].fail || !progs[index].magic || progs[index].generation != generation)
      continue;
    failed.push_back(index);
    seen[progs[index].chan] = 1;
  end
  channels = seen.num();
  overlap  = 0;
  foreach (failed[first]) begin
    int together;
    together = 0;
    foreach (failed[second]) begin
      if (progs[failed[second]].cmd_cycle <= progs[failed[first]].cmd_cycle &&
          progs[failed[second]].sts_cycle > progs[failed[first]].cmd_cycle)
        together++;
    end
    if (together > overlap) overlap = together;
  end
endfunction

// Pages of a dump cut short: whatever reached flash matches the model
function automatic int check_partial(model_dump dump);
  bit [26:0] by_seq[int][$];
  int pages;
  find_pages(dump.generation, by_seq);
  pages = 0;
  foreach (by_seq[seq]) begin
    if (seq >= dump.n) begin
      tb_error($sformatf("page %0d (the seal or beyond) of an unsealed dump on flash", seq));
      continue;
    end
    for (int copy = 0; copy < by_seq[seq].size(); copy++) begin
      void'(tb_check::compare_page(dump.pages[seq], by_seq[seq][copy]));
    end
    pages += by_seq[seq].size();
  end
  return pages;
endfunction

// Tests

// Resume with both decoders busy. A copy with a failing chunk and a copy
// with t errors sit on every channel ahead of the dump, then two pages on
// an even and an odd channel fail in place and resume falls back, and last
// both newest seals are damaged.
task automatic test_large_resume();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  bit [26:0] previous[int];
  bit [26:0] by_seq[int][$];
  scan_block_t pool_list[$];
  bit [26:0] damaged[$];
  beat_t saved[$][];
  bit [1:0] parities;

  large_setup(5);
  start_armed();
  write_entries(128, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(2000000, cycles);
  check_against_model(entries, dump);

  pool_list.delete();
  preload_previous(cfg.generation - 1, pool_list, previous);
  pool_scan(pool_list);

  // copies first in the scan list
  find_pages(cfg.generation, by_seq);
  scan.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    void'(place_copy(by_seq[(2*chan)%dump.n][0], chan, 0, chan % CHUNKS, BCH_T + 8));
    scan.push_back(place_copy(by_seq[(2*chan+1)%dump.n][0], chan, 1, (chan + 7) % CHUNKS, BCH_T));
  end
  foreach (pool_list[index]) scan.push_back(pool_list[index]);
  restart_for_resume(scan);
  large_resume(scan, 1, 0, 1);

  // a failing chunk in the only copy of two pages
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int page = 0; page < 2; page++) begin
      store.pages.delete(flash_addr(chan, 3, COPY_BLOCK, page));
      store_state.delete(flash_addr(chan, 3, COPY_BLOCK, page));
    end
  end
  scan = pool_list;
  load_scan(scan);
  parities = 0;
  for (int seq = 0; seq < dump.n && parities != 2'b11; seq++) begin
    bit [26:0] addr;
    if (dump.pages[seq].ptype != PT_DATA) continue;
    addr = by_seq[seq][0];
    if (parities[addr[23]]) continue;
    parities[addr[23]] = 1;
    damaged.push_back(addr);
    saved.push_back(store.pages[addr]);
    damage(addr, seq % CHUNKS, 40);
  end
  if (parities != 2'b11) tb_error("no data pages on both an even and an odd channel");
  large_resume(scan, 1, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, cfg.generation - 1);

  // both newest seals damaged
  foreach (damaged[index]) store.pages[damaged[index]] = saved[index];
  damage(seal_of(cfg.generation), 3, 40);
  damage(previous[previous.num()-1], 9, 40);
  large_resume(scan, 2, 0);
endtask

// Program failures on neighbouring channels at the start of the dump, a
// page that lands on its last retarget, one never placed, and failures of
// the last page before the seal and of the seal
task automatic test_large_prog_fail();
  int used[$];
  model_entry_t entries[$];
  model_dump plan;
  model_dump dump;
  int data[$];
  int last;
  int injected;
  int count;
  int channels;
  int overlap;
  bit [31:0] value;

  large_setup(5);
  start_armed();
  write_entries(200, -1, used);
  u_host.wait_idle();
  flush_some(used, 30, 20, 4);
  u_host.listed(entries);

  // sequence numbers from the model
  plan = psb_model::predict_dump(cfg, entries, dram_errors);
  foreach (plan.pages[seq]) if (plan.pages[seq].ptype == PT_DATA) data.push_back(seq);
  if (data.size() < 8) tb_fail($sformatf("the model gives %0d data pages, 8 needed", data.size()));
  last = plan.n - 1;
  fail_rules.delete();
  for (int index = 0; index < 6; index++)
    fail_rules.push_back('{cfg.generation, data[index], PT_DATA, 1, fail_mode_e'(index % 3)});
  fail_rules.push_back('{cfg.generation, data[6], PT_DATA, 3, FAIL_DAMAGED});
  fail_rules.push_back('{cfg.generation, data[7], PT_DATA, 4, FAIL_DAMAGED});
  fail_rules.push_back('{cfg.generation, last, int'(plan.pages[last].ptype), 2, FAIL_DAMAGED});
  fail_rules.push_back('{cfg.generation, -1, PT_SEAL, 1, FAIL_GARBAGE});
  injected = 6 + 3 + 4 + 2 + 1;

  u_pmic.power_fail(2'b01);
  wait_irq(2000000);
  u_apb.read(REG_STATUS, value);
  if (value[3:0] != MODE_SEALED || (value & STATUS_SEAL_FAILED) || !(value & STATUS_INCOMPLETE))
    tb_error($sformatf("STATUS %h, expected SEALED, seal placed, dump incomplete", value));
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'hC00);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  foreach (fail_rules[index])
    if (fail_rules[index].count != 0)
      tb_error($sformatf(
               "failure rule for page %0d of type %0d left %0d failures unused",
               fail_rules[index].seq,
               fail_rules[index].ptype,
               fail_rules[index].count
               ));

  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  psb_model::mark_unplaced(dump, data[7]);
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  read_event_count(EV_PROG_FAIL, count);
  if (count != injected) tb_error($sformatf("PROG_FAIL count %0d, expected %0d", count, injected));
  read_event_count(EV_PAGE_UNPLACED, count);
  if (count != 1) tb_error($sformatf("PAGE_UNPLACED count %0d, expected 1", count));
  failed_programs(cfg.generation, channels, overlap);
  $display("[%0d] %0d failed programs on %0d channels, at most %0d in flight together", cycle,
           injected, channels, overlap);
  if (channels < 4 || overlap < 2)
    tb_error("program failures did not meet on several channels at once");
  fail_rules.delete();

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  large_resume(scan, 1, 0);
endtask

// A constant estimate that cuts the dump in the middle of class 1
task automatic test_large_energy_cut();
  int used[$];
  model_entry_t entries[$];
  model_entry_t order[$];
  model_dump dump;
  longint unsigned cycles;
  int per_class;
  int target;
  int kept;
  int cut;
  int count;
  bit [31:0] value;

  // the reserve leaves room for class 0 and half of class 1
  large_setup(5);
  per_class = 70;
  target = per_class + per_class / 2;
  cfg.energy_per_entry = 20000;
  cfg.energy = psb_model::energy_of(3000, 1024, 256);
  cfg.energy_valid = 1;
  cfg.energy_reserve = cfg.energy - target * cfg.energy_per_entry - cfg.energy_per_entry / 2;
  u_pmic.voltage(3000);
  start_armed();
  for (int class_id = 0; class_id < CLASSES; class_id++) write_entries(per_class, class_id, used);
  u_host.wait_idle();
  u_host.listed(entries);
  for (int class_id = 0; class_id < CLASSES; class_id++)
    if (u_host.listed_in_class(class_id) != per_class)
      tb_error($sformatf(
               "class %0d lists %0d entries, the test wrote %0d",
               class_id,
               u_host.listed_in_class(
                   class_id
               ),
               per_class
               ));
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  u_apb.expect_read(REG_ENERGY, cfg.energy);

  fault_until_sealed(2000000, cycles);
  check_against_model(entries, dump);

  // the model's cut falls inside class 1
  drain_order(entries, order);
  kept = 0;
  cut  = -1;
  foreach (order[index]) begin
    if (dump.status[order[index].entry] != ST_SKIPPED) kept++;
    else if (cut < 0) cut = index;
  end
  $display("[%0d] energy cut at drain position %0d of %0d, %0d dumped", cycle, cut, order.size(),
           kept);
  if (cut < 0 || order[cut].class_id == 0 || cut == 0 ||
      order[cut-1].class_id != order[cut].class_id)
    tb_error("the cut does not fall inside a class");
  read_event_count(EV_CLASS_CUT, count);
  if (count != 1) tb_error($sformatf("CLASS_CUT count %0d, expected 1", count));
  u_apb.read(REG_STATUS, value);
  if (!(value & STATUS_INCOMPLETE)) tb_error("dump with skipped entries not reported incomplete");

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  large_resume(scan, 1, 0);
endtask

// Poisoned slots spread over the drain order, so that both lanes read some
task automatic test_large_dram_errors();
  int used[$];
  model_entry_t entries[$];
  model_entry_t order[$];
  model_dump dump;
  longint unsigned cycles;
  bit [MAX_LANES-1:0] lanes;
  int per_lane[MAX_LANES];
  int poisoned;
  int count;
  bit [39:0] base;

  large_setup(5);
  start_armed();
  write_entries(200, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  drain_order(entries, order);
  poisoned = 0;
  for (int index = 3; index < order.size(); index += order.size() / 14) begin
    base = cfg.cache_base + 40'(order[index].entry) * SLOT_BYTES +
        40'(test_stream.range(4095 - 64, 0));
    dram_errors.push_back('{base, base + 40'(test_stream.range(63, 0))});
    poisoned++;
  end
  base = cfg.journal_base + 40'(cfg.journal_start) + 40'h1230;
  dram_errors.push_back('{base, base + 3});
  base = cfg.bitmap_base + 40'h4400;
  dram_errors.push_back('{base, base});
  poison_lanes.delete();

  fault_until_sealed(2000000, cycles);
  check_against_model(entries, dump);
  if (dump.poisoned != poisoned)
    tb_error($sformatf("model poisons %0d entries, the test meant %0d", dump.poisoned, poisoned));
  read_event_count(EV_DRAM_ERROR, count);
  if (count == 0) tb_error("no DRAM_ERROR event");

  // lanes that read the poisoned slots
  lanes = '0;
  foreach (per_lane[lane]) per_lane[lane] = 0;
  foreach (dump.status[entry]) begin
    if (dump.status[entry] != ST_POISONED) continue;
    if (!poison_lanes.exists(entry)) begin
      tb_error($sformatf("poisoned entry %0d never returned an error at the AXI port", entry));
      continue;
    end
    lanes |= poison_lanes[entry];
    for (int lane = 0; lane < MAX_LANES; lane++) per_lane[lane] += poison_lanes[entry][lane];
  end
  $display("[%0d] poisoned slots read by lane 0: %0d, lane 1: %0d", cycle, per_lane[0],
           per_lane[1]);
  if (lanes != '1) tb_error("the poisoned slots were not read on both lanes");

  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  large_resume(scan, 1, 0);
endtask

// Reset while both lanes stream a dump, an APB access in the first cycle
// after reset, resume falling back over the unsealed dump, then a new dump
task automatic test_large_reset_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  longint unsigned start;
  bit [26:0] previous[int];
  scan_block_t first_pool[$];
  int done;
  int pages;

  large_setup(5);
  start_armed();
  scan.delete();
  preload_previous(cfg.generation - 1, scan, previous);
  pool_scan(scan);
  write_entries(300, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);

  // reset once pages have completed and both lanes have reads out
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_DRAIN, 100000);
  start = cycle;
  forever begin
    @(posedge clk);
    done = 0;
    foreach (progs[index]) begin
      if (progs[index].done && progs[index].magic && progs[index].generation == cfg.generation)
        done++;
    end
    if (done >= 8 && lane_outstanding[0] != 0 && lane_outstanding[1] != 0) break;
    if (cycle - start > 1000000) tb_fail("both lanes never had reads out after 8 pages");
  end
  $display("[%0d] reset in DRAIN with %0d pages done, lanes %0d and %0d bursts out", cycle, done,
           lane_outstanding[0], lane_outstanding[1]);
  first_cycle_access();
  u_apb.expect_read(REG_STATUS, 32'h0, 32'h1F);
  pages = check_partial(dump);
  $display("[%0d] %0d pages of the unsealed dump on flash, all checked", cycle, pages);
  if (pages == 0) tb_error("no page of the unsealed dump reached flash");

  // the unsealed dump has no seal, so resume takes the one before it
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  load_scan(scan);
  large_resume(scan, 1, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, cfg.generation - 1);

  // a new dump in fresh blocks, and resume takes it. One block a die keeps
  // the scan list inside its 256 entries.
  first_pool = scan;
  cfg.generation = 6;
  pool_first_block = 300;
  pool_blocks = 1;
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  arm();
  used.delete();
  write_entries(80, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(2000000, cycles);
  check_against_model(entries, dump);
  scan = first_pool[0:$-2];
  pool_scan(scan);
  restart_for_resume(scan);
  large_resume(scan, 1, 0);
endtask

// Lane turns on the AR channel

// A lane's encoder takes about 1,100 cycles to empty 8 KiB under the flash
// backpressure, after the reads still out (up to 400 cycles of latency)
// have returned, so 6,000 cycles leave a wide margin.
localparam int TURN_STALLS = 3;
localparam int TURN_STALL_CYCLES = 6000;
localparam int TURN_QUIET_CYCLES = 1000;
localparam int TURN_LANE_BURSTS = 8;
localparam int TURN_SHOWN = 16;

// Last program beat on any channel
longint unsigned last_program_beat;

always @(posedge clk) if (rst_n && (fw_tvalid & fw_tready) != 0) last_program_beat = cycle;

// Data page that each lane is reading, followed from the recorded AR
// addresses. A lane's page is -1 before its first data read and once it
// reads outside the cache.
int turn_page_of[int];
int turn_bursts_of[int];
int turn_next;
int turn_page[MAX_LANES];
int turn_issued[MAX_LANES];
int turn_furthest;

function automatic void turn_plan(model_dump plan);
  turn_page_of.delete();
  turn_bursts_of.delete();
  foreach (plan.pages[seq]) begin
    if (plan.pages[seq].ptype != PT_DATA) continue;
    turn_bursts_of[seq] = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!plan.pages[seq].slot_valid[slot]) continue;
      turn_page_of[plan.pages[seq].entry[slot]] = seq;
      turn_bursts_of[seq] += SLOT_BYTES / BURST_BYTES;
    end
  end
  turn_next = 0;
  turn_furthest = -1;
  for (int lane = 0; lane < MAX_LANES; lane++) begin
    turn_page[lane]   = -1;
    turn_issued[lane] = 0;
  end
endfunction

// Take in the recorded reads accepted up to cycle last
function automatic void turn_follow(longint unsigned last);
  while (turn_next < u_dram.ar_records.size() && u_dram.ar_records[turn_next].cycle <= last) begin
    int lane;
    int seq;
    int entry;
    bit [39:0] addr;
    lane  = u_dram.ar_records[turn_next].id;
    addr  = u_dram.ar_records[turn_next].addr;
    entry = -1;
    if (addr >= cfg.cache_base && addr < cfg.cache_base + 40'(ENTRIES) * SLOT_BYTES)
      entry = int'((addr - cfg.cache_base) / SLOT_BYTES);
    seq = turn_page_of.exists(entry) ? turn_page_of[entry] : -1;
    if (seq != turn_page[lane]) turn_issued[lane] = 0;
    turn_page[lane] = seq;
    turn_issued[lane]++;
    if (seq > turn_furthest) turn_furthest = seq;
    turn_next++;
  end
endfunction

// Bursts the lane has still to ask for in its data page, -1 when unknown
function automatic int turn_left(int lane);
  if (turn_page[lane] < 0) return -1;
  return turn_bursts_of[turn_page[lane]] - turn_issued[lane];
endfunction

// ARREADY stall once the reads pass data page target, then the turns after
// it. The stall starts only while each lane is part-way through a data page
// with 4 or more bursts left (one more read can slip in before ARREADY
// drops). No read is taken during the stall, so both lanes still have a page
// in progress with bursts left when their buffers have drained, and both
// ask until a lane has read the rest of its page or filled its buffer.
task automatic turn_stall(int number, int target, output bit stalled);
  longint unsigned start;
  int left[MAX_LANES];
  int expected;
  int ids[$];
  int turns;
  string seen;

  stalled = 0;
  start   = cycle;
  forever begin
    @(negedge clk);
    turn_follow(cycle);
    if (turn_furthest >= target && turn_left(0) >= 4 && turn_left(1) >= 4) break;
    if (turn_furthest > target + 12 || irq || cycle - start > 500000) begin
      tb_error($sformatf(
               "stall %0d: both lanes never had 4 bursts left in a data page between data pages %0d and %0d",
               number,
               target,
               turn_furthest
               ));
      return;
    end
  end

  u_dram.hold_ar(TURN_STALL_CYCLES);
  stalled = 1;
  turn_follow(u_dram.ar_hold_first - 1);
  for (int lane = 0; lane < MAX_LANES; lane++) left[lane] = turn_left(lane);
  $display(
      "[%0d] stall %0d (from data page %0d on): ARREADY low in cycles %0d to %0d, lane 0 with %0d bursts left of data page %0d, lane 1 with %0d of page %0d",
      cycle, number, target, u_dram.ar_hold_first, u_dram.ar_hold_last, left[0], turn_page[0],
      left[1], turn_page[1]);
  if (u_dram.outstanding != 0)
    tb_error($sformatf(
             "stall %0d: %0d reads still outstanding when ARREADY rose", number, u_dram.outstanding
             ));
  if (last_program_beat + TURN_QUIET_CYCLES > u_dram.ar_hold_last)
    tb_error($sformatf(
             "stall %0d: program beats until cycle %0d, so the lane buffers may not have drained",
             number,
             last_program_beat
             ));
  if (left[0] < 3 || left[1] < 3)
    tb_error($sformatf("stall %0d: a lane has fewer than 3 bursts left of its data page", number));

  // the reads after the stall
  while (u_dram.ar_records.size() - turn_next < TURN_SHOWN && cycle < u_dram.ar_hold_last + 20000)
    @(posedge clk);
  for (int index = turn_next; index < u_dram.ar_records.size() && ids.size() < TURN_SHOWN; index++)
    ids.push_back(u_dram.ar_records[index].id);
  seen = "";
  foreach (ids[index]) seen = {seen, $sformatf(" %0d", ids[index])};
  expected = 2 * ((left[0] < left[1]) ? left[0] : left[1]);
  if (expected > 2 * TURN_LANE_BURSTS) expected = 2 * TURN_LANE_BURSTS;
  turns = 1;
  while (turns < ids.size() && ids[turns] != ids[turns-1]) turns++;
  $display("[%0d] stall %0d: ARIDs after the stall:%s (the first %0d must alternate)", cycle,
           number, seen, expected);
  if (ids.size() < expected || turns < expected)
    tb_error($sformatf(
             "stall %0d: expected the first %0d reads after the stall to alternate between lanes 0 and 1, saw ARIDs%s",
             number,
             expected,
             seen
             ));
endtask

// A large dump with ARREADY held low at three points in its data pages,
// with the dump, seal and entry status checked against the model
task automatic test_large_read_turns();
  int used[$];
  int more[$];
  model_entry_t entries[$];
  model_dump plan;
  model_dump dump;
  longint unsigned cycles;
  int stalls;

  large_setup(5);
  start_armed();
  write_entries(200, -1, used);
  u_host.wait_idle();
  flush_some(used, 40, 25, 6);
  write_entries(200, -1, more);
  u_host.wait_idle();
  check_class_counts();
  u_host.listed(entries);
  plan = psb_model::predict_dump(cfg, entries, dram_errors);
  turn_plan(plan);
  $display("[%0d] %0d entries, the model gives %0d data pages", cycle, entries.size(),
           turn_bursts_of.num());
  if (turn_bursts_of.num() < 64)
    tb_fail($sformatf("the model gives %0d data pages, 64 needed", turn_bursts_of.num()));

  // stalls at 1/8, 3/8 and 5/8 of the 94 or so data pages, with dozens of
  // data pages still to come after each
  u_dram.start_ar_records();
  stalls = 0;
  fork
    fault_until_sealed(4000000, cycles);
    for (int number = 1; number <= TURN_STALLS; number++) begin
      bit stalled;
      turn_stall(number, (2 * number - 1) * turn_bursts_of.num() / 8, stalled);
      stalls += int'(stalled);
    end
  join
  u_dram.ar_record_on = 0;
  $display("[%0d] %0d entries sealed %0d cycles after the line dropped, %0d stalls", cycle,
           entries.size(), cycles, stalls);
  if (stalls != TURN_STALLS)
    tb_error($sformatf("%0d of the %0d stalls were made", stalls, TURN_STALLS));
  check_against_model(entries, dump);
endtask

// The dump that the resume-on-both-decoders tests start from: generation 5
// with 128 entries, a preloaded generation 4 and the pool blocks to scan
task automatic large_resume_setup(ref scan_block_t pool_list[$], ref model_dump dump);
  int used[$];
  model_entry_t entries[$];
  longint unsigned cycles;
  bit [26:0] previous[int];
  large_setup(5);
  start_armed();
  write_entries(128, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(2000000, cycles);
  check_against_model(entries, dump);
  pool_list.delete();
  preload_previous(cfg.generation - 1, pool_list, previous);
  pool_scan(pool_list);
endtask

// Resume until both decoders have a page read open in pass 2
task automatic resume_until_both_busy();
  longint unsigned start;
  clear_pass2_watch();
  start_resume();
  start = cycle;
`ifdef PSB_NETLIST
  tb_fail("the netlist has no net for the decoders' open page reads");
`else
  while (u_dut.u_top.u_resume.u_fetch.open_r != '1) begin
    @(posedge clk);
    if (cycle - start > 2000000) tb_fail("the decoders never had a page read open together");
  end
`endif
  $display("[%0d] both decoders have a page read open, %0d cycles into the scan", cycle,
           cycle - start);
endtask

// Copy of a page in block block of die 3 on a channel, with errors in one chunk
function automatic bit [26:0] place_copy_at(bit [26:0] from, int chan, int block, int page,
                                            int chunk, int errors);
  bit [26:0] addr;
  addr = flash_addr(chan, 3, block, page);
  store.pages[addr] = store.pages[from];
  store_state[addr] = PS_PRELOADED;
  damage(addr, chunk, errors);
  return addr;
endfunction

// Copies just ahead of their pages. For pages 0 to 7 a block right before
// the original's block in the scan holds a failing copy of the page and a
// passing copy of the page eight on, so the walk reaches originals while an
// earlier copy still holds its slot. The last entry of the scan holds the
// only passing copy of page 16.
task automatic test_large_resume_copies();
  model_dump dump;
  scan_block_t pool_list[$];
  bit [26:0] by_seq[int][$];
  int ahead[int][$];
  int last_chan;

  large_resume_setup(pool_list, dump);
  find_pages(cfg.generation, by_seq);
  if (dump.n < 18) tb_fail($sformatf("the dump has %0d pages, 18 needed", dump.n));
  for (int seq = 0; seq < 8; seq++) begin
    bit [26:0] original;
    int chan;
    original = by_seq[seq][0];
    chan = (int'(original[26:23]) + 1) % CHANNELS;
    void'(place_copy_at(original, chan, COPY_BLOCK + seq, 0, seq % CHUNKS, BCH_T + 8));
    void'(place_copy_at(by_seq[seq+8][0], chan, COPY_BLOCK + seq, 1, (seq + 3) % CHUNKS, BCH_T));
    ahead[int'(original[26:9])].push_back(seq);
  end

  scan.delete();
  foreach (pool_list[index]) begin
    bit [17:0] key;
    key = {4'(pool_list[index].chan), 2'(pool_list[index].die), 12'(pool_list[index].block)};
    if (ahead.exists(int'(key))) begin
      foreach (ahead[int'(key)][copy]) begin
        bit [26:0] original;
        original = by_seq[ahead[int'(key)][copy]][0];
        scan.push_back('{(int'(original[26:23]) + 1) % CHANNELS, 3,
                         COPY_BLOCK + ahead[int'(key)][copy]});
      end
    end
    scan.push_back(pool_list[index]);
  end
  if (scan.size() != pool_list.size() + 8) tb_error("a copy block found no place in the scan");

  // page 16 fails in place and passes only in the last entry
  last_chan = (int'(by_seq[16][0][26:23]) + 5) % CHANNELS;
  void'(place_copy_at(by_seq[16][0], last_chan, COPY_BLOCK + 20, 0, 2, BCH_T));
  damage(by_seq[16][0], 4, 40);
  scan.push_back('{last_chan, 3, COPY_BLOCK + 20});

  restart_for_resume(scan);
  large_resume(scan, 1, 0);
  if (copy_waits == 0) tb_error("the walk never waited for the verdict of an earlier copy");
endtask

// A fault with both decoders busy stops the scan. No read is commanded once
// the mode is back in IDLE, and a later RESUME finds the dump.
task automatic test_large_resume_stop();
  model_dump dump;
  scan_block_t pool_list[$];
  int count;
  int late_reads;
  bit [31:0] value;

  large_resume_setup(pool_list, dump);
  scan = pool_list;
  restart_for_resume(scan);
  resume_until_both_busy();
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  wait_resume_end(400000);
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'd3) tb_error($sformatf("RESUME_STATUS %h after the stop", value));
  read_event_count(EV_RESUME_STOPPED, count);
  if (count != 1) tb_error($sformatf("RESUME_STOPPED count %0d", count));
  if (!u_dut.u_top.fq_read_idle) tb_error("fq still has resume reads after the stop");

  late_reads = 0;
  repeat (20000) begin
    @(posedge clk);
    for (int chan = 0; chan < CHANNELS; chan++)
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM)
        late_reads++;
  end
  if (late_reads != 0) tb_error($sformatf("%0d reads commanded after the stop", late_reads));

  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  fault_seen = 0;
  large_resume(scan, 1, 0);
endtask

// A reset with both decoders busy, an access in the first cycle after it,
// then a full RESUME
task automatic test_large_resume_reset();
  model_dump dump;
  scan_block_t pool_list[$];

  large_resume_setup(pool_list, dump);
  scan = pool_list;
  restart_for_resume(scan);
  resume_until_both_busy();
  first_cycle_access();
  u_apb.expect_read(REG_STATUS, 32'h0, 32'hF);
  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  load_scan(scan);
  large_resume(scan, 1, 0);
endtask

// The first choice of a lane after reset

// With ARREADY high in every cycle, a read handshakes in the cycle that
// ARVALID rises, and a read in the next cycle was chosen at that handshake,
// with the lanes that asked in the same cycle. Two reads in consecutive
// cycles from different lanes therefore show that both lanes asked when
// ARVALID first rose: a tie, which lane 0 must win. Each setup starts from
// a reset and varies the data, journal and bitmap pages that the lanes
// start on, until enough ties have been seen.
localparam int TIE_NEEDED = 3;

task automatic test_large_first_tie();
  int ties;
  int setups;
  int entries_list[$];
  int journal_list[$];
  int bitmap_list[$];

  entries_list = '{0, 1, 4, 5, 8, 9, 12};
  journal_list = '{0, 1, 2, 3};
  bitmap_list = '{0, 1, 2};
  ties = 0;
  setups = 0;
  foreach (entries_list[entry_index]) begin
    foreach (journal_list[journal_index]) begin
      foreach (bitmap_list[bitmap_index]) begin
        int used[$];
        model_entry_t entries[$];
        model_dump dump;
        longint unsigned start;
        int first;
        int second;
        string setup;

        if (ties >= TIE_NEEDED) break;
        if (entries_list[entry_index] == 0 && journal_list[journal_index] == 0 &&
            bitmap_list[bitmap_index] == 0)
          continue;
        progs.delete();
        seal_progs.delete();
        seal_data.delete();
        programs_outstanding = 0;
        default_config();
        cfg.generation = 5 + setups;
        cfg.journal_start = 32'h0000_3000;
        cfg.journal_end = cfg.journal_start + 32'(PAYLOAD_BYTES * journal_list[journal_index]);
        cfg.bitmap_len = PAYLOAD_BYTES * bitmap_list[bitmap_index];
        dram_latency_min = 40;
        dram_latency_max = 40;
        backpressure(0);
        start_armed();
        write_entries(entries_list[entry_index], -1, used);
        u_host.wait_idle();
        u_host.listed(entries);
        dump = psb_model::predict_dump(cfg, entries, dram_errors);
        setup = $sformatf("%0d entries, %0d journal and %0d bitmap pages",
                          entries_list[entry_index], dump.journal_pages, dump.bitmap_pages);

        u_dram.start_ar_records();
        u_pmic.power_fail(2'b01);
        start = cycle;
        while (u_dram.ar_records.size() < 2) begin
          @(posedge clk);
          if (cycle - start > 200000) tb_fail($sformatf("%s: fewer than two reads", setup));
        end
        u_dram.ar_record_on = 0;
        setups++;
        first  = u_dram.ar_records[0].id;
        second = u_dram.ar_records[1].id;
        $display("[%0d] %s: first reads lane %0d in cycle %0d and lane %0d in cycle %0d", cycle,
                 setup, first, u_dram.ar_records[0].cycle, second, u_dram.ar_records[1].cycle);
        if (u_dram.ar_records[1].cycle == u_dram.ar_records[0].cycle + 1 && first != second) begin
          ties++;
          if (first != 0)
            tb_error($sformatf("%s: lane %0d won the first tie after reset", setup, first));
        end

        // the dump still matches the model
        wait_irq(2000000);
        u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
        u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
        wait_cycles(4);
        tb_check::check_dump(dump);
      end
    end
  end
  $display("large_first_tie: %0d ties at the first choice in %0d setups", ties, setups);
  if (ties == 0) tb_error("no setup made both lanes ask in the cycle ARVALID first rose");
endtask

// Pass 2 at the ports, from its first trailer read commanded to the
// RESUME_DONE pulse, against its bound for the read time given. The event
// log must be emptied before the RESUME.
task automatic check_pass2_bound(string label, int trailers, int pages, int read_time);
  longint unsigned done_at;
  longint unsigned window;
  longint unsigned bound;
  resume_done_cycle(done_at);
  if (done_at == 0 || pass2_first_trailer == 0 || done_at < pass2_first_trailer) begin
    tb_error($sformatf("%s: pass 2 window not found at the ports, first trailer %0d, RESUME_DONE %0d",
                       label, pass2_first_trailer, done_at));
    return;
  end
  window = done_at - pass2_first_trailer;
  bound  = pass2_bound(trailers, pages, read_time);
  $display("[%0d] %s: pass 2 took %0d cycles at the ports (%0d inside) for %0d trailer reads and %0d pages, bound %0d (%.2f of it)",
           cycle, label, window, pass2_cycles, trailers, pages, bound,
           real'(window) / real'(bound));
  if (window > bound) tb_error($sformatf("%s: pass 2 took longer than its bound", label));
endtask

// Pass 2 over a dump of 42 pages preloaded into blocks of many pages: two
// blocks of 24 on two channels, so the fetch slots hold the pages of one die
// at a time and the second decoder has little to do, then one block of 48 on
// one die, where no read overlaps another. The result must match the model,
// and pass 2, counted at the ports, must end within its bound for a channel
// that takes every command at once, offers each status as soon as its read
// time allows and never pauses its read beats.
task automatic test_large_resume_deep_blocks();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  int trailers;
  log_record_t seen[$];

  default_config();
  cfg.generation = 21;
  for (int index = 0; index < 120; index++) begin
    entries.push_back('{index * 13 + 7, index % 4, 64'(index) << 22, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n + 1 != 42) tb_fail($sformatf("the dump has %0d pages, the test needs 42", dump.n + 1));
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct  = 0;
  flash_sts_idle_pct = 0;

  for (int layout = 0; layout < 2; layout++) begin
    erase_all();
    blocks.delete();
    if (layout == 0) begin
      pages_per_block = 24;
      blocks.push_back('{5, 2, 300});
      blocks.push_back('{11, 0, 301});
    end else begin
      pages_per_block = 48;
      blocks.push_back('{3, 1, 302});
    end
    preload_dump(dump, blocks, where);
    scan = blocks;
    restart_for_resume(scan);
    drain_log(seen);
    large_resume(scan, 1, 0);

    // every page up to the seal, and the erased page after it
    trailers = dump.n + 2;
    if (pass2_trailer_reads != trailers || pass2_full_reads != dump.n)
      tb_error($sformatf(
               "pass 2 read %0d trailers and %0d pages in full, the dump gives %0d and %0d",
               pass2_trailer_reads,
               pass2_full_reads,
               trailers,
               dump.n
               ));
    check_pass2_bound($sformatf("%0d blocks", blocks.size()), trailers, dump.n,
                      flash_read_time + FLASH_READ_EXTRA);
  end
endtask

// Read time of a channel as the pass 2 bound counts it, from the command to
// the first beat and from the last beat to the status offered. The fastest
// read of the channel is the one that did not queue behind another.
function automatic int port_read_time(int chan);
  int fastest;
  fastest = 0;
  foreach (port_reads[index]) begin
    int taken;
    if (port_reads[index].addr[26:23] != chan || port_reads[index].status_valid == 0) continue;
    taken = int'(port_reads[index].first_valid - port_reads[index].command) +
        int'(port_reads[index].status_valid - last_beat(index));
    if (fastest == 0 || taken < fastest) fastest = taken;
  end
  return fastest;
endfunction

// The largest read time of the channels read from the cycle given on
function automatic int largest_read_time(longint unsigned from);
  int largest;
  bit seen[int];
  largest = 0;
  foreach (port_reads[index])
    if (port_reads[index].command >= from) seen[int'(port_reads[index].addr[26:23])] = 1;
  foreach (seen[chan]) if (port_read_time(chan) > largest) largest = port_read_time(chan);
  return largest;
endfunction

// Whether a trailer read went into the decoder of a page read, as their
// beats show: 1 when the page read's beats stop for the whole trailer
// codeword, 0 when they go on beside it, -1 when the two do not meet
function automatic int shares_decoder(int trailer, int page);
  longint unsigned first;
  longint unsigned last;
  first = first_beat(trailer);
  last  = last_beat(trailer);
  if (first == 0 || first_beat(page) == 0) return -1;
  if (first_beat(page) < first && last_beat(page) > last) begin
    foreach (port_beats[page][beat])
    if (port_beats[page][beat] > first && port_beats[page][beat] < last) return 0;
    return 1;
  end
  if (port_reads[page].first_valid < first && first_beat(page) > last) return 1;
  return -1;
endfunction

// Decoder choice at the edges of a page read

localparam int EDGE_PAGE_CHAN = 2;
localparam int EDGE_WALK_CHAN = 9;
localparam int EDGE_WALK_READ_TIME = 200;
localparam int EDGE_WALK_SHORTEST = 100;
localparam int EDGE_WALK_LONGEST = 300;
localparam int EDGE_EMPTY_BLOCKS = 120;
localparam int EDGE_RUNS = 8;

// Whether a trailer read's walk request is known at the ports. fq sends a
// scan read ahead of the page reads, so it is commanded three cycles after
// its request unless its die was still busy.
function automatic bit request_known(int read);
  foreach (port_reads[other]) begin
    if (other == read || port_reads[other].command >= port_reads[read].command) continue;
    if (port_reads[other].addr[26:21] == port_reads[read].addr[26:21] &&
        (port_reads[other].status == 0 || port_reads[other].status + 8 > port_reads[read].command))
      return 0;
  end
  return 1;
endfunction

// Earliest and latest cycle in which a page read can have become open, as
// the ports show. It opens two cycles before its command, or earlier when
// fq sent another command in the cycle before or its die was busy. It opens
// after the last beat of its own trailer read, and no earlier than three
// cycles after the page read before it on its channel closed.
function automatic void open_bounds(int page, output longint unsigned earliest,
                                    output longint unsigned latest);
  latest   = port_reads[page].command - 2;
  earliest = latest;
  foreach (port_reads[other]) begin
    if (other == page || port_reads[other].command >= port_reads[page].command) continue;
    if (port_reads[other].command == port_reads[page].command - 1) earliest = 0;
    if (port_reads[other].addr[26:21] == port_reads[page].addr[26:21] &&
        (port_reads[other].status == 0 || port_reads[other].status + 8 > port_reads[page].command))
      earliest = 0;
  end
  foreach (port_reads[other]) begin
    if (other == page || port_reads[other].command >= port_reads[page].command) continue;
    if (!port_reads[other].full && port_reads[other].addr == port_reads[page].addr &&
        last_beat(other) + 1 > earliest)
      earliest = last_beat(other) + 1;
    if (port_reads[other].full && port_reads[other].addr[26:23] == port_reads[page].addr[26:23] &&
        port_reads[other].status != 0 && port_reads[other].status + 4 > earliest)
      earliest = port_reads[other].status + 4;
  end
endfunction

// Check the decoder of every pass 2 trailer read against the rule. Its
// choice is made in the cycle of its walk request, three cycles before its
// command, from the page reads open then. A page read is open through the
// second cycle after its status. All page reads of this dump sit on one
// channel, so they go one at a time to decoder 0, and a trailer read goes to
// decoder 1 exactly when one is open. The beats show the decoder: a page
// read's beats stop for the whole trailer codeword when both go into one
// decoder.
task automatic check_edge_decoders(longint unsigned from, ref int hits[string]);
  int pages[$];
  int trailers[$];
  int checked;
  checked = 0;
  foreach (port_reads[index]) begin
    if (port_reads[index].command < from) continue;
    if (port_reads[index].full) pages.push_back(index);
    else trailers.push_back(index);
  end

  // one page read at a time on its channel
  for (int k = 1; k < pages.size(); k++) begin
    if (port_reads[pages[k]].command < port_reads[pages[k-1]].status + 6)
      tb_error($sformatf(
               "page read of %s commanded in cycle %0d, the one before took its status in %0d",
               addr_text(port_reads[pages[k]].addr),
               port_reads[pages[k]].command,
               port_reads[pages[k-1]].status
               ));
  end
  foreach (pages[k])
    $display("- page read of %s: command %0d, beats %0d to %0d, status %0d",
             addr_text(port_reads[pages[k]].addr), port_reads[pages[k]].command,
             first_beat(pages[k]), last_beat(pages[k]), port_reads[pages[k]].status);

  foreach (trailers[t]) begin
    int trailer;
    longint unsigned choice;
    int open;
    bit unsure;
    int predicted;
    int observed;
    string corner;
    trailer = trailers[t];
    choice = port_reads[trailer].command - 3;
    open = -1;
    unsure = !request_known(trailer);
    corner = "";
    foreach (pages[k]) begin
      longint unsigned earliest;
      longint unsigned latest;
      longint unsigned closed;
      open_bounds(pages[k], earliest, latest);
      closed = port_reads[pages[k]].status == 0 ? '1 : port_reads[pages[k]].status + 2;
      if (choice >= latest && choice <= closed) open = pages[k];
      else if (choice >= earliest && choice < latest) unsure = 1;
      if (choice == closed) corner = "in the last cycle a page read is open";
      if (choice == closed + 1) corner = "in the first cycle after a page read closed";
      if (choice == latest && earliest == latest)
        corner = "in the first cycle a page read is open";
    end
    predicted = (open >= 0) ? 1 : 0;
    observed  = -1;
    foreach (pages[k]) begin
      int shared;
      shared = shares_decoder(trailer, pages[k]);
      if (shared >= 0 && observed < 0) observed = shared ? 0 : 1;
    end
    $display("- trailer read of %s: command %0d, beats %0d to %0d, status %0d, decoder %0d by the rule, %0d by the beats%s",
             addr_text(port_reads[trailer].addr), port_reads[trailer].command,
             first_beat(trailer), last_beat(trailer), port_reads[trailer].status, predicted,
             observed, unsure ? ", request not known" : "");
    if (unsure || observed < 0) continue;
    checked++;
    if (predicted != observed)
      tb_error($sformatf(
               "trailer read of %s commanded in cycle %0d went to decoder %0d, the page reads open in cycle %0d give decoder %0d",
               addr_text(port_reads[trailer].addr),
               port_reads[trailer].command,
               observed,
               choice,
               predicted
               ));
    if (corner == "") continue;
    hits[corner] = hits.exists(corner) ? hits[corner] + 1 : 1;
    $display("[%0d] trailer read of %s commanded in cycle %0d, chosen %s: decoder %0d", cycle,
             addr_text(port_reads[trailer].addr), port_reads[trailer].command, corner, observed);
  end
  $display("[%0d] %0d pass 2 trailer reads checked against the rule", cycle, checked);
endtask

// Cycles of one run of the edge dump, counted from its RESUME
typedef struct {
  longint signed page_status_valid;
  longint signed statuses[$];
  longint signed trailers[$];
} edge_times_t;

// One RESUME of the edge dump with the walk's channel at the read time
// given. fq takes the status of a channel only in every CHANNELS-th cycle,
// so the RESUME starts phase cycles after a multiple of CHANNELS, which moves
// the page statuses against the trailer reads.
task automatic edge_run(int walk_read_time, int phase, ref int hits[string],
                        ref edge_times_t times);
  log_record_t seen[$];
  longint unsigned start;
  bit first_page;
  flash_chan_read_time[EDGE_WALK_CHAN] = walk_read_time;
  start_port_reads();
  drain_log(seen);
  while (cycle % CHANNELS != phase) @(posedge clk);
  start = cycle;
  large_resume(scan, 1, 0);
  port_watch_on = 0;
  $display("[%0d] walk channel read time %0d, RESUME in phase %0d", cycle, walk_read_time, phase);
  check_edge_decoders(pass2_first_trailer, hits);
  check_pass2_bound($sformatf("walk channel read time %0d", walk_read_time), pass2_trailer_reads,
                    pass2_full_reads, largest_read_time(pass2_first_trailer));
  times.statuses.delete();
  times.trailers.delete();
  first_page = 1;
  foreach (port_reads[index]) begin
    if (port_reads[index].command < pass2_first_trailer) continue;
    if (port_reads[index].full) begin
      if (first_page) times.page_status_valid = longint'(port_reads[index].status_valid - start);
      first_page = 0;
      times.statuses.push_back(longint'(port_reads[index].status - start));
    end else if (port_reads[index].addr[26:23] == EDGE_WALK_CHAN) begin
      times.trailers.push_back(longint'(port_reads[index].command - start));
    end
  end
endtask

// Offsets of trailer commands after page statuses for a walk read time
// changed by change from the first run and a RESUME in phase. Every cycle of
// read time moves the first page's status and each trailer read by what the
// first two runs measured, and the status then waits for fq's next visit of
// its channel. A trailer read commanded 6 cycles after a status waits behind
// the next page, so the prediction ends there. Bit o - 5 of the result is set
// for an offset o of 5, 6 or 7 cycles.
function automatic int edge_offsets(edge_times_t base, edge_times_t shifted, int change,
                                    int phase);
  longint signed valid;
  longint signed status;
  int found;
  valid  = base.page_status_valid + change * (shifted.page_status_valid - base.page_status_valid);
  status = valid;
  while ((status + phase - base.statuses[0]) % CHANNELS != 0) status++;
  found = 0;
  foreach (base.statuses[k]) begin
    bit stop;
    stop = 0;
    for (int j = 0; j < base.trailers.size() && j < shifted.trailers.size(); j++) begin
      longint signed offset;
      offset = base.trailers[j] + change * (shifted.trailers[j] - base.trailers[j]) -
          (status + base.statuses[k] - base.statuses[0]);
      if (offset >= 5 && offset <= 7) found |= 1 << (offset - 5);
      if (offset == 6) stop = 1;
    end
    if (stop) return found;
  end
  return found;
endfunction

// A dump in two blocks on one channel, with empty blocks on a second channel
// between them in the scan. The walk reads the empty blocks while the pages
// of the first block are read in full one at a time. Two runs measure how the
// walk's trailer reads move with the read time of its channel, and later runs
// pick read times and start phases that put a trailer command 5, 6 and 7
// cycles after the status of a page read. Its decoder is then chosen in the
// last cycle that page read is open, in the first cycle after it closed,
// which is the pick of the next page read or the cycle before it, and in the
// first cycle the next page read is open. fq sends one command a cycle, scan
// reads first, so the ports never show a trailer read and a page read
// commanded in one cycle.
task automatic test_large_resume_decoder_edges();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  int hits[string];
  edge_times_t base;
  edge_times_t shifted;
  edge_times_t times;
  string corners[3];
  int runs;
  int missing;

  default_config();
  cfg.generation = 31;
  for (int index = 0; index < 16; index++) begin
    entries.push_back('{index * 17 + 2, index % 4, 64'(index) << 21, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n + 1 != 2 * FETCH_SLOTS_SEEN)
    tb_fail($sformatf("the dump has %0d pages, the test needs %0d", dump.n + 1,
                      2 * FETCH_SLOTS_SEEN));
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct = 0;
  flash_sts_idle_pct = 0;

  erase_all();
  pages_per_block = FETCH_SLOTS_SEEN;
  blocks.push_back('{EDGE_PAGE_CHAN, 0, 300});
  blocks.push_back('{EDGE_PAGE_CHAN, 1, 301});
  preload_dump(dump, blocks, where);
  scan.delete();
  scan.push_back(blocks[0]);
  for (int index = 0; index < EDGE_EMPTY_BLOCKS; index++)
    scan.push_back('{EDGE_WALK_CHAN, index % MAX_DIES, 400 + index});
  scan.push_back(blocks[1]);
  restart_for_resume(scan);

  // a trailer command 5, 6 and 7 cycles after a page status
  corners = '{
      "in the last cycle a page read is open",
      "in the first cycle after a page read closed",
      "in the first cycle a page read is open"
  };
  edge_run(EDGE_WALK_READ_TIME, 0, hits, base);
  edge_run(EDGE_WALK_READ_TIME + 1, 0, hits, shifted);
  runs = 2;
  for (int step = 0; step <= 2 * (EDGE_WALK_LONGEST - EDGE_WALK_SHORTEST); step++) begin
    int change;
    change = (step % 2 == 0) ? step / 2 : -(step / 2 + 1);
    if (EDGE_WALK_READ_TIME + change < EDGE_WALK_SHORTEST ||
        EDGE_WALK_READ_TIME + change > EDGE_WALK_LONGEST)
      continue;
    for (int phase = 0; phase < CHANNELS; phase++) begin
      missing = 0;
      foreach (corners[offset]) if (!hits.exists(corners[offset])) missing |= 1 << offset;
      if (missing == 0 || runs >= EDGE_RUNS) break;
      if ((change == 0 || change == 1) && phase == 0) continue;
      if ((edge_offsets(base, shifted, change, phase) & missing) == 0) continue;
      edge_run(EDGE_WALK_READ_TIME + change, phase, hits, times);
      runs++;
    end
    if (missing == 0 || runs >= EDGE_RUNS) break;
  end

  foreach (corners[offset]) begin
    $display("large_resume_decoder_edges: trailer reads chosen %s: %0d", corners[offset],
             hits.exists(corners[offset]) ? hits[corners[offset]] : 0);
    if (!hits.exists(corners[offset]))
      tb_error($sformatf("no trailer read chosen %s in %0d runs", corners[offset], runs));
  end
endtask

// A dump of 42 pages in blocks of 16 on three channels whose read times
// differ. Pass 2 is bounded with the largest read time seen at the ports.
task automatic test_large_resume_read_times();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  log_record_t seen[$];
  int read_times[int];
  int largest;

  default_config();
  cfg.generation = 41;
  for (int index = 0; index < 120; index++) begin
    entries.push_back('{index * 13 + 7, index % 4, 64'(index) << 22, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n + 1 != 42) tb_fail($sformatf("the dump has %0d pages, the test needs 42", dump.n + 1));
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct = 0;
  flash_sts_idle_pct = 0;
  read_times[1] = 40;
  read_times[7] = 640;
  read_times[13] = 240;
  foreach (read_times[chan]) flash_chan_read_time[chan] = read_times[chan];

  erase_all();
  blocks.push_back('{1, 0, 310});
  blocks.push_back('{7, 2, 311});
  blocks.push_back('{13, 1, 312});
  preload_dump(dump, blocks, where);
  scan = blocks;
  restart_for_resume(scan);
  start_port_reads();
  drain_log(seen);
  large_resume(scan, 1, 0);
  port_watch_on = 0;

  foreach (read_times[chan]) begin
    $display("[%0d] channel %0d: read time %0d at the ports", cycle, chan, port_read_time(chan));
    if (port_read_time(chan) != read_times[chan] + FLASH_READ_EXTRA)
      tb_error($sformatf("channel %0d reads in %0d cycles at the ports, set to %0d", chan,
                         port_read_time(chan), read_times[chan] + FLASH_READ_EXTRA));
  end
  if (pass2_trailer_reads != dump.n + 2 || pass2_full_reads != dump.n)
    tb_error($sformatf(
             "pass 2 read %0d trailers and %0d pages in full, the dump gives %0d and %0d",
             pass2_trailer_reads,
             pass2_full_reads,
             dump.n + 2,
             dump.n
             ));
  largest = largest_read_time(pass2_first_trailer);
  check_pass2_bound($sformatf("largest read time %0d", largest), pass2_trailer_reads,
                    pass2_full_reads, largest);
endtask

// Page reads picked while the walk stood on their channel, each followed by
// the walk's next trailer read on another die of that channel, commanded
// before the page's last beat. That trailer read must get its beats only
// after the page's last beat.
function automatic int trailers_behind_lapse(longint unsigned from);
  int found;
  found = 0;
  foreach (port_reads[page]) begin
    int ahead;
    int following;
    if (!port_reads[page].full || port_reads[page].command < from) continue;
    ahead = -1;
    following  = -1;
    foreach (port_reads[index]) begin
      if (port_reads[index].full || port_reads[index].command < from) continue;
      if (port_reads[index].command < port_reads[page].command) ahead = index;
      if (port_reads[index].command > port_reads[page].command && following < 0) following = index;
    end
    if (ahead < 0 || following < 0) continue;
    if (port_reads[ahead].addr[26:23] != port_reads[page].addr[26:23] ||
        port_reads[following].addr[26:23] != port_reads[page].addr[26:23] ||
        port_reads[following].addr[22:21] == port_reads[page].addr[22:21] ||
        port_reads[following].command > last_beat(page))
      continue;
    found++;
    $display("[%0d] page read of %s commanded in cycle %0d with the walk on its channel, beats %0d to %0d: trailer read of %s commanded in cycle %0d, beats %0d to %0d",
             cycle, addr_text(port_reads[page].addr), port_reads[page].command, first_beat(page),
             last_beat(page), addr_text(port_reads[following].addr), port_reads[following].command,
             first_beat(following), last_beat(following));
    if (first_beat(following) <= last_beat(page))
      tb_error($sformatf("trailer read of %s got a beat before the last beat of the page ahead",
                         addr_text(port_reads[following].addr)));
  end
  return found;
endfunction

// Pages 0 to 3 on one channel and the rest in blocks of four on the dies of
// a second channel. Pages of the first block are picked once the walk moves
// to the second channel. The walk fills the eight fetch slots with the pages
// of die 0 and waits in die 1, and in that lapse a page of die 0 is picked.
// The verdict of a page of the first channel frees a slot, and the walk's
// next trailer read on die 1 is commanded while that page is still read.
task automatic test_large_resume_lapse_die();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  log_record_t seen[$];
  int behind;

  default_config();
  cfg.generation = 51;
  for (int index = 0; index < 40; index++) begin
    entries.push_back('{index * 19 + 4, index % 4, 64'(index) << 23, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n + 1 < 10 || dump.n + 1 > 24)
    tb_fail($sformatf("the dump has %0d pages, the test needs 10 to 24", dump.n + 1));
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct = 0;
  flash_sts_idle_pct = 0;

  erase_all();
  pages_per_block = 4;
  blocks.push_back('{6, 0, 320});
  for (int die = 0; die < MAX_DIES; die++) blocks.push_back('{10, die, 321 + die});
  blocks.push_back('{12, 0, 325});
  preload_dump(dump, blocks, where);
  scan = blocks;
  restart_for_resume(scan);
  start_port_reads();
  drain_log(seen);
  large_resume(scan, 1, 0);
  port_watch_on = 0;

  behind = trailers_behind_lapse(pass2_first_trailer);
  $display("[%0d] %0d trailer reads on another die waited behind a page picked in a lapse", cycle,
           behind);
  if (behind == 0)
    tb_error("no trailer read on another die of the walk's channel waited behind a lapse page");
  if (pass2_full_reads != dump.n)
    tb_error($sformatf("pass 2 read %0d pages in full, the dump gives %0d", pass2_full_reads,
                       dump.n));
  check_pass2_bound("lapse", pass2_trailer_reads, pass2_full_reads,
                    largest_read_time(pass2_first_trailer));
endtask

// Pass 2 of a fall-back at the ports

// A pass 2 starts at the first trailer read after a seal copy and ends at
// the command of the next seal copy, or at RESUME_DONE for the last one.
// Pass 1 reads trailers only and a seal check reads seal copies only, so the
// kind of each read and the page type at its address split the record.
typedef struct {
  longint unsigned first_trailer;
  longint unsigned seal_copy_cycle;
  int              trailers;
  int              pages;
} pass2_run_t;

function automatic bit holds_seal(bit [26:0] addr);
  beat_t beats[];
  if (!store.pages.exists(addr)) return 0;
  beats = store.pages[addr];
  return beats[2112][31:0] == PAGE_MAGIC && beats[2113][23:16] == PT_SEAL;
endfunction

function automatic void split_pass2(ref pass2_run_t runs[$]);
  pass2_run_t run;
  bit in_pass2;
  bit seal_seen;
  runs.delete();
  in_pass2  = 0;
  seal_seen = 0;
  foreach (port_reads[index]) begin
    if (!port_reads[index].full) begin
      if (seal_seen && !in_pass2) begin
        run = '{port_reads[index].command, 0, 0, 0};
        in_pass2 = 1;
      end
      if (in_pass2) run.trailers += 1;
    end else if (holds_seal(port_reads[index].addr)) begin
      if (in_pass2) begin
        run.seal_copy_cycle = port_reads[index].command;
        runs.push_back(run);
      end
      seal_seen = 1;
      in_pass2  = 0;
    end else if (in_pass2) begin
      run.pages += 1;
    end else begin
      tb_error($sformatf(
               "full read of %s in cycle %0d outside pass 2",
               addr_text(
                   port_reads[index].addr
               ),
               port_reads[index].command
               ));
    end
  end
  if (in_pass2) runs.push_back(run);
endfunction

function automatic int trailers_in_block(int pages);
  return (pages < pages_per_block) ? pages + 1 : pages_per_block;
endfunction

// Generation 4 comes first in the scan, behind a block that holds a failing
// copy of its seal, and generation 5 follows. Page 3 of generation 5 fails
// in place, so its pass 2 runs to the end and resume falls back, or with
// seal_fails its seal fails and resume falls back with no pass 2 of
// generation 5. Blocks of eight pages spread both dumps over several
// channels.
localparam int FALLBACK_PAGES_PER_BLOCK = 8;
localparam int FALLBACK_COPY_CHAN = 8;
localparam int FALLBACK_COPY_BLOCK = 620;
localparam int FALLBACK_BAD_PAGE = 3;

task automatic fallback_layout(output model_dump newer, output model_dump older,
                               output int trailers, input bit seal_fails = 0);
  model_cfg_t older_cfg;
  model_entry_t entries[$];
  scan_block_t newer_blocks[$];
  scan_block_t older_blocks[$];
  bit [26:0] newer_where[int];
  bit [26:0] older_where[int];
  int damaged;

  default_config();
  pages_per_block = FALLBACK_PAGES_PER_BLOCK;
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct = 0;
  flash_sts_idle_pct = 0;
  erase_all();

  older_cfg = cfg;
  older_cfg.generation = 4;
  for (int index = 0; index < 30; index++)
    entries.push_back('{index * 11 + 3, index % 4, 64'(index) << 20, index});
  older = psb_model::predict_dump(older_cfg, entries, dram_errors);
  entries.delete();
  for (int index = 0; index < 48; index++)
    entries.push_back('{index * 13 + 7, index % 4, 64'(index) << 22, index});
  newer = psb_model::predict_dump(cfg, entries, dram_errors);

  for (int block = 0; block * pages_per_block <= older.n; block++)
    older_blocks.push_back('{block, 1, 700 + block});
  for (int block = 0; block * pages_per_block <= newer.n; block++)
    newer_blocks.push_back('{4 + block, 2, 710 + block});
  preload_dump(older, older_blocks, older_where);
  preload_dump(newer, newer_blocks, newer_where);
  void'(place_copy_at(older_where[older.n], FALLBACK_COPY_CHAN, FALLBACK_COPY_BLOCK, 0, 2, 40));
  damaged = seal_fails ? newer.n : FALLBACK_BAD_PAGE;
  damage(newer_where[damaged], 5, 40);

  scan.delete();
  scan.push_back('{FALLBACK_COPY_CHAN, 3, FALLBACK_COPY_BLOCK});
  foreach (older_blocks[index]) scan.push_back(older_blocks[index]);
  foreach (newer_blocks[index]) scan.push_back(newer_blocks[index]);

  // every pass walks every block up to its first erased page
  trailers = trailers_in_block(1);
  for (int first = 0; first <= older.n; first += pages_per_block)
    trailers += trailers_in_block(
        (older.n + 1 - first < pages_per_block) ? older.n + 1 - first : pages_per_block
    );
  for (int first = 0; first <= newer.n; first += pages_per_block)
    trailers += trailers_in_block(
        (newer.n + 1 - first < pages_per_block) ? newer.n + 1 - first : pages_per_block
    );
  $display(
      "[%0d] generation 4 has %0d pages in %0d blocks, generation 5 %0d pages in %0d blocks, %0d trailer reads a pass",
      cycle, older.n + 1, older_blocks.size(), newer.n + 1, newer_blocks.size(), trailers);
endtask

// Resume of the fall-back layout with the reads recorded at the ports, split
// into its pass 2 runs
task automatic fallback_resume(output pass2_run_t runs[$], output longint unsigned done_at,
                               input int passes = 2);
  restart_for_resume(scan);
  resume_done_cycle(done_at);
  start_port_reads();
  large_resume(scan, 1, 1);
  port_watch_on = 0;
  resume_done_cycle(done_at);
  split_pass2(runs);
  if (done_at == 0) tb_error("no RESUME_DONE in the event log");
  if (runs.size() != passes)
    tb_error($sformatf("%0d pass 2 runs at the ports, the fall-back gives %0d", runs.size(), passes
             ));
endtask

// A pass 2 that ends in a fall-back, and the pass 2 after it, each within
// its own bound. The first is counted to the command of generation 4's
// first seal copy and the second to RESUME_DONE, and the seal check between
// them, with its failing copy, is not counted. When the seal of generation 5
// fails instead, only generation 4 has a pass 2, with the usual bound.
task automatic test_large_fallback_bound();
  model_dump newer;
  model_dump older;
  int trailers;
  pass2_run_t runs[$];
  longint unsigned done_at;

  for (int layout = 0; layout < 2; layout++) begin
    int passes;
    string failing;
    passes  = (layout == 0) ? 2 : 1;
    failing = "page 3";
    if (layout == 1) failing = "the seal";
    fallback_layout(newer, older, trailers, layout == 1);
    fallback_resume(runs, done_at, passes);
    if (runs.size() != passes) continue;

    foreach (runs[run]) begin
      longint unsigned ends;
      longint unsigned window;
      longint unsigned bound;
      bit [31:0] generation;
      bit last;
      int pages;
      last = run == passes - 1;
      generation = (passes == 2 && run == 0) ? 5 : 4;
      pages = (generation == 5) ? newer.n : older.n;
      ends = last ? done_at : runs[run].seal_copy_cycle;
      if (last && runs[run].seal_copy_cycle != 0)
        tb_error("a seal copy was read after the pass 2 of generation 4");
      if (ends <= runs[run].first_trailer) begin
        tb_error($sformatf(
                 "pass 2 of generation %0d starts in cycle %0d and ends in cycle %0d",
                 generation,
                 runs[run].first_trailer,
                 ends
                 ));
        continue;
      end
      if (runs[run].trailers != trailers || runs[run].pages != pages)
        tb_error($sformatf(
                 "pass 2 of generation %0d read %0d trailers and %0d pages in full, the layout gives %0d and %0d",
                 generation,
                 runs[run].trailers,
                 runs[run].pages,
                 trailers,
                 pages
                 ));
      window = ends - runs[run].first_trailer;
      bound  = pass2_bound(trailers, pages, flash_read_time + FLASH_READ_EXTRA, !last);
      $display(
          "[%0d] %s fails, pass 2 of generation %0d: %0d cycles at the ports from cycle %0d for %0d trailer reads and %0d pages, bound %0d (%.2f of it)",
          cycle, failing, generation, window, runs[run].first_trailer, trailers, pages, bound,
          real'(window) / real'(bound));
      if (window > bound)
        tb_error($sformatf("pass 2 of generation %0d took longer than its bound", generation));
    end
    if (passes == 2)
      $display(
          "[%0d] seal check of generation 4 between the passes: %0d cycles, uncounted",
          cycle,
          runs[1].first_trailer - runs[0].seal_copy_cycle
      );
  end
endtask

// Every read status held back far past the verdict of its read. The next
// scan read on a free die comes before the status of the last, a seal copy
// of the fall-back meets a page read of the failed pass 2 that waits for its
// status, and RESUME ends only after the last status is taken.
localparam int STATUS_HOLD = 2000;

task automatic test_large_slow_status();
  model_dump newer;
  model_dump older;
  int trailers;
  pass2_run_t runs[$];
  longint unsigned done_at;
  longint unsigned last_status;
  longint unsigned final_beat;
  int early;
  int pairs;
  int first_full;
  int met;

  fallback_layout(newer, older, trailers);
  flash_read_status_hold = STATUS_HOLD;
  fallback_resume(runs, done_at);
  flash_read_status_hold = 0;
  foreach (runs[run])
    $display(
        "[%0d] pass 2 of generation %0d: from cycle %0d to %0d, %0d trailer reads and %0d pages in full",
        cycle,
        5 - run,
        runs[run].first_trailer,
        run == 0 ? runs[run].seal_copy_cycle : done_at,
        runs[run].trailers,
        runs[run].pages
    );

  last_status = 0;
  final_beat  = 0;
  first_full  = port_reads.size();
  foreach (port_reads[index]) begin
    if (last_beat(index) == 0 || port_reads[index].status == 0)
      tb_error($sformatf(
               "read of %s commanded in cycle %0d has no last beat or status",
               addr_text(
                   port_reads[index].addr
               ),
               port_reads[index].command
               ));
    if (port_reads[index].status > last_status) last_status = port_reads[index].status;
    if (last_beat(index) > final_beat)
      final_beat = last_beat(index);
    if (port_reads[index].full && index < first_full) first_full = index;
  end

  // pass 1: a trailer read followed by one on a die that was free at its
  // last beat
  pairs = 0;
  early = 0;
  for (int index = 0; index + 1 < first_full; index++) begin
    port_read_t read;
    port_read_t next;
    bit die_free;
    read = port_reads[index];
    next = port_reads[index+1];
    if (next.addr[26:21] == read.addr[26:21]) continue;
    die_free = 1;
    for (int earlier = 0; earlier < index; earlier++)
    if (port_reads[earlier].addr[26:21] == next.addr[26:21] &&
          port_reads[earlier].status >= last_beat(index))
      die_free = 0;
    if (!die_free) continue;
    pairs++;
    if (next.command < read.status) early++;
    else
      tb_error($sformatf(
               "trailer read of %s waited for the status of %s: last beat %0d, status %0d, next command %0d",
               addr_text(
                   next.addr
               ),
               addr_text(
                   read.addr
               ),
               last_beat(index),
               read.status,
               next.command
               ));
  end
  $display(
      "[%0d] pass 1: %0d of %0d trailer reads on a free die commanded before the status of the read before them",
      cycle, early, pairs);
  if (pairs == 0) tb_error("pass 1 never moved to a free die");

  // seal copies alone from command to last beat, and the first copy of
  // generation 4 meeting an open page read of generation 5
  met = 0;
  foreach (port_reads[index]) begin
    port_read_t copy;
    copy = port_reads[index];
    if (!copy.full || !holds_seal(copy.addr)) continue;
    foreach (port_reads[other]) begin
      if (other == index) continue;
      if (port_reads[other].command <= last_beat(index) &&
          last_beat(other) >= copy.command)
        tb_error($sformatf(
                 "read of %s in cycles %0d to %0d beside seal copy %s in %0d to %0d",
                 addr_text(
                     port_reads[other].addr
                 ),
                 port_reads[other].command,
                 last_beat(other),
                 addr_text(
                     copy.addr
                 ),
                 copy.command,
                 last_beat(index)
                 ));
      if (runs.size() == 2 && copy.command == runs[0].seal_copy_cycle &&
          port_reads[other].full && !holds_seal(
              port_reads[other].addr
          ) && port_reads[other].command < copy.command &&
              port_reads[other].status > copy.command) begin
        met++;
        $display(
            "[%0d] seal copy %s commanded in cycle %0d, page read of %s open from %0d, last beat %0d, status %0d",
            cycle, addr_text(copy.addr), copy.command, addr_text(port_reads[other].addr),
            port_reads[other].command, last_beat(other),
            port_reads[other].status);
      end
    end
  end
  if (met == 0) tb_error("the first seal copy of generation 4 met no open page read");

  // A verdict frees its slot before the status, but the channel stays taken
  // until then, so the next page read of that channel is commanded only
  // after the status of the one before
  pairs = 0;
  foreach (port_reads[index]) begin
    port_read_t page;
    page = port_reads[index];
    if (!page.full || holds_seal(page.addr)) continue;
    for (int next = index + 1; next < port_reads.size(); next++) begin
      if (!port_reads[next].full || holds_seal(port_reads[next].addr) ||
          port_reads[next].addr[26:23] != page.addr[26:23])
        continue;
      pairs++;
      if (port_reads[next].command <= page.status)
        tb_error($sformatf(
                 "page read of %s commanded in cycle %0d, the page read of %s on its channel had its status in %0d",
                 addr_text(port_reads[next].addr), port_reads[next].command,
                 addr_text(page.addr), page.status));
      break;
    end
  end
  $display("[%0d] %0d page reads followed another on its channel", cycle, pairs);
  if (pairs == 0) tb_error("no two page reads on one channel");

  // the end of RESUME after the last status
  $display("[%0d] last beat of any read in cycle %0d, last status %0d, RESUME_DONE %0d", cycle,
           final_beat, last_status, done_at);
  if (last_status <= final_beat + PASS2_VERDICT + PASS2_END)
    tb_error("the last status came too soon to outlast the verdicts");
  if (done_at <= last_status || done_at > last_status + 3)
    tb_error(
        $sformatf(
        "RESUME_DONE in cycle %0d, the last status was taken in cycle %0d", done_at, last_status));
endtask
