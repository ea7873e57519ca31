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

// Resume against the model, which must give the outcome the test set up,
// with the reads at the ports checked against the walk. A decoder takes at
// least 263 cycles a chunk (32 bits a cycle over 8,416), so a scan or a pass
// 2 that decodes its full reads faster ran both decoders at once.
task automatic large_resume(scan_block_t list[$], int result, bit fell_back, bit both_decoders = 0);
  model_resume expected;
  log_record_t seen[$];
  longint unsigned start;
  longint unsigned done_at;
  longint unsigned one_decoder;
  longint unsigned pass2_one;
  longint unsigned pass2_window;
  int pass2_pages;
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
  drain_log(seen);
  start_port_reads();
  start = cycle;
  start_resume();
  wait_resume_end(3000000);
  port_watch_on = 0;
  resume_done_cycle(done_at);
  reads = full_reads_issued - reads;
  one_decoder = longint'(reads) * CHUNKS * (CHUNK_BITS / 32);
  $display(
      "[%0d] resume: %0d full page reads in %0d cycles, at most %0d at once, one decoder needs at least %0d",
      cycle, reads, cycle - start, full_reads_most, one_decoder);
  $display("[%0d] resume counters from the model: %p", cycle, expected.counter);
  check_resume(expected);
  check_resume_word(expected);
  check_resume_ports(list, expected, done_at, "resume");

  // the last pass 2 at the ports
  pass2_pages  = 0;
  pass2_window = 0;
  foreach (pass_figures[index]) begin
    if (pass_figures[index].kind != PH_PASS2) continue;
    pass2_pages  = pass_figures[index].pages;
    pass2_window = pass_figures[index].ends - pass_figures[index].start;
  end
  pass2_one = longint'(pass2_pages) * CHUNKS * (CHUNK_BITS / 32);
  $display(
      "[%0d] resume pass 2: %0d full page reads in %0d cycles at the ports, one decoder needs at least %0d (%.2f times as long)",
      cycle, pass2_pages, pass2_window, pass2_one,
      pass2_window == 0 ? 0.0 : real'(pass2_one) / real'(pass2_window));
  if (both_decoders && cycle - start >= one_decoder)
    tb_error("resume took as long as one decoder alone would");
  if (both_decoders && pass2_window >= pass2_one)
    tb_error("pass 2 took as long as one decoder alone would");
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

// RESUME with the reads recorded at the ports, until two full reads have
// beats in flight on two channels at once, which takes both decoders. A seal
// copy has no read beside it, so these are page reads of pass 2.
task automatic resume_until_two_pages();
  longint unsigned start;
  log_record_t seen[$];
  drain_log(seen);
  start_port_reads();
  start_resume();
  start = cycle;
  forever begin
    int flowing;
    @(posedge clk);
    #1;
    flowing = 0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      int index;
      if (port_beat_wait[chan].size() == 0) continue;
      index = port_beat_wait[chan][0];
      if (port_reads[index].full && port_reads[index].beats != 0) flowing++;
    end
    if (flowing >= 2) break;
    if (cycle - start > 2000000) tb_fail("two full reads never had beats in flight together");
  end
  $display("[%0d] two full reads have beats in flight, %0d cycles into the scan", cycle,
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
// passing copy of the page eight on. The last entry of the scan holds the
// only passing copy of page 16. Every copy of pages 0 to 16 is wanted, so
// pass 2 reads both copies of each in full, the second passing copy of
// pages 8 to 15 too, and the manifest and duplicate count follow the model.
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
  for (int seq = 0; seq <= 16; seq++) begin
    int copies;
    copies = last_pass2_full_reads(cfg.generation, seq);
    if (copies != 2)
      tb_error($sformatf(
               "pass 2 read %0d copies of page %0d in full, 2 are in the scan", copies, seq));
  end
endtask

// A fault with both decoders busy stops the scan. At most one read command
// follows the fault pulse, every read has its beats and status before the
// stop ends, no read is commanded after it, RESUME_NEWEST holds the
// generation of this RESUME's pass 1, and a later RESUME finds the dump.
task automatic test_large_resume_stop();
  model_dump dump;
  model_resume expected;
  scan_block_t pool_list[$];
  longint unsigned stopped_at;
  int count;
  bit [31:0] value;

  large_resume_setup(pool_list, dump);
  scan = pool_list;
  restart_for_resume(scan);
  expected = psb_model::predict_resume(store, scan, resume_config());
  resume_until_two_pages();
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  wait_resume_end(400000);
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'd3) tb_error($sformatf("RESUME_STATUS %h after the stop", value));
  u_apb.expect_read(REG_RESUME_NEWEST, expected.newest);
  read_event_count(EV_RESUME_STOPPED, count);
  if (count != 1) tb_error($sformatf("RESUME_STOPPED count %0d", count));
  event_cycle(EV_RESUME_STOPPED, stopped_at);
  repeat (20000) @(posedge clk);
  port_watch_on = 0;
  check_stop_ports(fault_cycle, stopped_at, "stop with both decoders busy");

  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  fault_seen = 0;
  large_resume(scan, 1, 0);
endtask

// A reset with both decoders busy, an access in the first cycle after it,
// then a full RESUME that matches the model
task automatic test_large_resume_reset();
  model_dump   dump;
  scan_block_t pool_list[$];

  large_resume_setup(pool_list, dump);
  scan = pool_list;
  restart_for_resume(scan);
  resume_until_two_pages();
  port_watch_on = 0;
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
  int bitmap_list [$];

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
        setup = $sformatf(
            "%0d entries, %0d journal and %0d bitmap pages",
            entries_list[entry_index],
            dump.journal_pages,
            dump.bitmap_pages
        );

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

// The last pass 2 of the resume just run, with its reads at the ports
// against those the test gives. Its bound was checked with the resume.
function automatic void check_pass2_reads(string label, int trailers, int pages);
  pass_figures_t last;
  bit found;
  found = 0;
  foreach (pass_figures[index]) begin
    if (pass_figures[index].kind != PH_PASS2) continue;
    last  = pass_figures[index];
    found = 1;
  end
  if (!found) begin
    tb_error($sformatf("%s: no pass 2 at the ports", label));
    return;
  end
  $display(
      "[%0d] %s: pass 2 took %0d cycles at the ports for %0d trailer reads and %0d pages, bound %0d at R = %0d (%.2f of it)",
      cycle, label, last.ends - last.start, last.trailers, last.pages, last.bound, last.read_time,
      real'(last.ends - last.start) / real'(last.bound));
  if (last.trailers != trailers || last.pages != pages)
    tb_error($sformatf(
             "%s: pass 2 read %0d trailers and %0d pages in full, the test gives %0d and %0d",
             label,
             last.trailers,
             last.pages,
             trailers,
             pages
             ));
endfunction

// The example of the bound: one block per die on 16 channels with 4 dies,
// 35 trailer reads on each die and 34 full reads on each but the seal's
function automatic void check_bound_example();
  int trailers[int];
  int pages[int];
  longint unsigned bound;
  if (CHANNELS != 16 || RESUME_DECODERS != 2) return;
  for (int key = 0; key < CHANNELS * MAX_DIES; key++) begin
    trailers[key] = 35;
    pages[key] = (key == 0) ? 33 : 34;
  end
  bound = pass_bound(trailers, pages, 8000);
  if (bound != 6015599)
    tb_error($sformatf("the bound of the example gives %0d cycles, not 6,015,599", bound));
endfunction

// Pass 2 over a dump of 42 pages preloaded into blocks of many pages: two
// blocks of 24 on two dies of two channels, then one block of 48 on one
// die. Each die's chain of reads carries most of the pass, a full read right
// after each trailer read. The result must match the model, pass 2 must read
// every page up to the seal in full and the erased page after it, and each
// pass, counted at the ports, must end within the bound for channels that
// take every command at once, offer each status as soon as the read time
// allows and never pause their read beats.
task automatic test_large_resume_deep_blocks();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];

  check_bound_example();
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
    large_resume(scan, 1, 0);
    check_pass2_reads($sformatf("%0d blocks", blocks.size()), dump.n + 2, dump.n);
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

// Whether a trailer read went into the decoder of a full read, as their
// beats show: 1 when the full read's beats pause for the whole trailer
// codeword, 0 when they go on beside it, -1 when the two do not meet
function automatic int shares_decoder(int trailer, int full);
  longint unsigned first;
  longint unsigned last;
  first = first_beat(trailer);
  last  = last_beat(trailer);
  if (first == 0 || first_beat(full) == 0) return -1;
  if (first_beat(full) >= first || last_beat(full) <= last) return -1;
  if (port_gaps.exists(full)) begin
    foreach (port_gaps[full][gap]) begin
      if (port_gaps[full][gap].from < first && port_gaps[full][gap].to > last) return 1;
      if (port_gaps[full][gap].from < last && port_gaps[full][gap].to > first) return -1;
    end
  end
  return 0;
endfunction

// Decoder choice at the edges of a binding

localparam int EDGE_PAGE_CHAN = 2;
localparam int EDGE_WALK_CHAN = 9;
localparam int EDGE_PAGES = 8;
localparam int EDGE_WALK_READ_TIME = 200;
localparam int EDGE_WALK_SHORTEST = 100;
localparam int EDGE_WALK_LONGEST = 300;
localparam int EDGE_EMPTY_BLOCKS = 120;
localparam int EDGE_RUNS = 8;
localparam int EDGE_NEAR = 2;

// Check the decoder of every trailer read of the walk's channel whose beats
// come while a page of the page channel flows. The page holds one decoder
// and the other holds nothing or a trailer read that has had its last beat,
// which frees it from the next cycle. The trailer read must therefore take
// the other decoder, and the page's beats must go on beside it. Trailer
// reads shown at the head in the first cycle after the last beat of the
// trailer read before them, or near the first or last beat of the page, are
// the edges of a binding and are counted.
function automatic void check_edge_decoders(ref int hits[string]);
  int checked;
  checked = 0;
  foreach (port_reads[trailer]) begin
    string corner;
    int page;
    int shared;
    longint unsigned shown;
    if (port_reads[trailer].full || port_reads[trailer].addr[26:23] != EDGE_WALK_CHAN) continue;
    page = -1;
    foreach (port_reads[full])
    if (port_reads[full].full && port_reads[full].addr[26:23] == EDGE_PAGE_CHAN && first_beat(
            full
        ) != 0 && first_beat(
            full
        ) < first_beat(
            trailer
        ) && last_beat(
            full
        ) > last_beat(
            trailer
        ))
      page = full;
    if (page < 0) continue;
    shared = shares_decoder(trailer, page);
    shown  = port_reads[trailer].first_valid;
    corner = "";
    if (shown <= first_beat(page) + EDGE_NEAR) corner = "at the start of a page";
    foreach (port_reads[other])
    if (other != trailer && !port_reads[other].full &&
          port_reads[other].addr[26:23] == EDGE_WALK_CHAN && last_beat(
            other
        ) + 1 == shown)
      corner = "in the first cycle after the trailer read before it";
    if (last_beat(trailer) + EDGE_NEAR + 2 * TRAILER_BEATS >= last_beat(page))
      corner = "at the end of a page";
    checked++;
    if (shared != 0)
      tb_error($sformatf(
               "trailer read of %s shown in cycle %0d, beats %0d to %0d, %s the decoder of the page read of %s (beats %0d to %0d)",
               addr_text(
                   port_reads[trailer].addr
               ),
               shown,
               first_beat(
                   trailer
               ),
               last_beat(
                   trailer
               ),
               shared > 0 ? "went into" : "met unclear beats of",
               addr_text(
                   port_reads[page].addr
               ),
               first_beat(
                   page
               ),
               last_beat(
                   page
               )
               ));
    if (corner == "") continue;
    hits[corner] = hits.exists(corner) ? hits[corner] + 1 : 1;
    $display("[%0d] trailer read of %s shown %s: beats %0d to %0d beside the page read of %s",
             cycle, addr_text(port_reads[trailer].addr), corner, first_beat(trailer), last_beat(
             trailer), addr_text(port_reads[page].addr));
  end
  $display("[%0d] %0d trailer reads beside a page read checked", cycle, checked);
  if (checked == 0) tb_error("no trailer read of the walk's channel came beside a page read");
endfunction

// One RESUME of the edge dump with the walk's channel at the read time
// given, started phase cycles after a multiple of CHANNELS
task automatic edge_run(int walk_read_time, int phase, ref int hits[string]);
  flash_chan_read_time[EDGE_WALK_CHAN] = walk_read_time;
  while (cycle % CHANNELS != phase) @(posedge clk);
  large_resume(scan, 1, 0);
  $display("[%0d] walk channel read time %0d, RESUME in phase %0d", cycle, walk_read_time, phase);
  check_edge_decoders(hits);
endtask

// A dump in two blocks of eight on two dies of one channel, with empty
// blocks on the four dies of a second channel between them in the scan.
// The pages are read in full one after the other on their channel while the
// second channel's dies read their empty blocks. A trailer read that comes
// while a page flows must take the decoder with nothing bound, not the
// page's, and the runs vary the read time of the second channel and the
// start phase until trailer reads have come at the start of a page, at its
// end and in the first cycle after the trailer read before them. The result
// of every run matches the model, and the reads at the ports follow the
// walk and the head rule.
task automatic test_large_resume_decoder_edges();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  int hits[string];
  string corners[3];
  int runs;

  default_config();
  cfg.generation = 31;
  for (int index = 0; index < 16; index++) begin
    entries.push_back('{index * 17 + 2, index % 4, 64'(index) << 21, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n + 1 != 2 * EDGE_PAGES)
    tb_fail($sformatf("the dump has %0d pages, the test needs %0d", dump.n + 1, 2 * EDGE_PAGES));
  flash_cmd_idle_pct = 0;
  flash_fr_idle_pct  = 0;
  flash_sts_idle_pct = 0;

  erase_all();
  pages_per_block = EDGE_PAGES;
  blocks.push_back('{EDGE_PAGE_CHAN, 0, 300});
  blocks.push_back('{EDGE_PAGE_CHAN, 1, 301});
  preload_dump(dump, blocks, where);
  scan.delete();
  scan.push_back(blocks[0]);
  for (int index = 0; index < EDGE_EMPTY_BLOCKS; index++)
    scan.push_back('{EDGE_WALK_CHAN, index % MAX_DIES, 400 + index});
  scan.push_back(blocks[1]);
  restart_for_resume(scan);

  corners = '{
      "at the start of a page",
      "at the end of a page",
      "in the first cycle after the trailer read before it"
  };
  runs = 0;
  for (int step = 0; runs < EDGE_RUNS; step++) begin
    int read_time;
    int missing;
    read_time = EDGE_WALK_READ_TIME + ((step % 2 == 0) ? step / 2 : -(step / 2 + 1)) * 7;
    if (read_time < EDGE_WALK_SHORTEST || read_time > EDGE_WALK_LONGEST) break;
    missing = 0;
    foreach (corners[corner]) if (!hits.exists(corners[corner])) missing++;
    if (missing == 0 && runs >= 2) break;
    edge_run(read_time, (step * 5) % CHANNELS, hits);
    runs++;
  end

  foreach (corners[corner]) begin
    $display("large_resume_decoder_edges: trailer reads shown %s: %0d", corners[corner],
             hits.exists(corners[corner]) ? hits[corners[corner]] : 0);
    if (!hits.exists(corners[corner]))
      tb_error($sformatf("no trailer read shown %s in %0d runs", corners[corner], runs));
  end
endtask

// A dump of 42 pages in blocks of 16 on three channels whose read times
// differ. The read time of each channel at the ports must be the one set,
// pass 2 must read every page up to the seal in full, and each pass must end
// within the bound taken at the largest read time of the channels it reads.
task automatic test_large_resume_read_times();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
  int read_times[int];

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
  large_resume(scan, 1, 0);

  foreach (read_times[chan]) begin
    $display("[%0d] channel %0d: read time %0d at the ports", cycle, chan, port_read_time(chan));
    if (port_read_time(chan) != read_times[chan] + FLASH_READ_EXTRA)
      tb_error($sformatf(
               "channel %0d reads in %0d cycles at the ports, set to %0d",
               chan,
               port_read_time(
                   chan
               ),
               read_times[chan] + FLASH_READ_EXTRA
               ));
  end
  check_pass2_reads("three read times", dump.n + 2, dump.n);
  if (pass_figures.size() != 0 && pass_figures[$].read_time != 640 + FLASH_READ_EXTRA)
    tb_error($sformatf(
             "pass 2 bounded at R = %0d, the largest read time is %0d",
             pass_figures[$].read_time,
             640 + FLASH_READ_EXTRA
             ));
endtask

// Trailer reads of one die commanded while a full read of another die of the
// same channel is between its command and its last beat, from the cycle
// given on. Their beats must come after the full read's last beat, because
// a channel returns its data in command order.
function automatic int trailers_behind_pages_of_channel(longint unsigned from);
  int found;
  found = 0;
  foreach (port_reads[page]) begin
    if (!port_reads[page].full || port_reads[page].command < from) continue;
    for (int index = page + 1; index < port_reads.size(); index++) begin
      if (port_reads[index].command > last_beat(page)) break;
      if (port_reads[index].full || port_reads[index].addr[26:23] != port_reads[page].addr[26:23] ||
          die_key(
              port_reads[index].addr
          ) == die_key(
              port_reads[page].addr
          ))
        continue;
      found++;
      $display(
          "[%0d] full read of %s commanded in cycle %0d, beats %0d to %0d: trailer read of %s commanded in cycle %0d, beats %0d to %0d",
          cycle, addr_text(port_reads[page].addr), port_reads[page].command, first_beat(page),
          last_beat(page), addr_text(port_reads[index].addr), port_reads[index].command,
          first_beat(index), last_beat(index));
      if (first_beat(index) <= last_beat(page))
        tb_error($sformatf(
                 "trailer read of %s got a beat before the last beat of the full read ahead",
                 addr_text(
                     port_reads[index].addr
                 )
                 ));
    end
  end
  return found;
endfunction

// Pages 0 to 3 on one channel, the rest in blocks of four on the four dies
// of a second channel and the last ones on a third. The four dies of the
// second channel walk side by side, so trailer reads of one die are
// commanded while a full read of another die of that channel is in flight,
// and their beats wait behind it. Pass 2 must read every page up to the
// seal in full, and each pass must end within its bound, which charges
// that wait to the channel.
task automatic test_large_resume_lapse_die();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];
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
  flash_fr_idle_pct  = 0;
  flash_sts_idle_pct = 0;

  erase_all();
  pages_per_block = 4;
  blocks.push_back('{6, 0, 320});
  for (int die = 0; die < MAX_DIES; die++) blocks.push_back('{10, die, 321 + die});
  blocks.push_back('{12, 0, 325});
  preload_dump(dump, blocks, where);
  scan = blocks;
  restart_for_resume(scan);
  large_resume(scan, 1, 0);

  behind = 0;
  foreach (resume_phases[index])
    if (resume_phases[index].kind == PH_PASS2)
      behind = trailers_behind_pages_of_channel(resume_phases[index].start);
  $display("[%0d] %0d trailer reads of pass 2 waited behind a full read of another die", cycle,
           behind);
  if (behind == 0)
    tb_error("no trailer read of pass 2 was commanded behind a full read of another die");
  check_pass2_reads("four dies of one channel", scan_trailers(), dump.n);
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
  large_resume(scan, 1, 1);
  done_at = (resume_phases.size() != 0) ? resume_phases[$].ends : 0;
  split_pass2(runs);
  if (runs.size() != passes)
    tb_error($sformatf("%0d pass 2 runs at the ports, the fall-back gives %0d", runs.size(), passes
             ));
endtask

// A pass 2 that ends in a fall-back, and the pass 2 after it, each within
// its own bound with its own reads per die. The first is counted to the
// command of generation 4's first seal copy and the second to RESUME_DONE,
// and the seal check between them, with its failing copy, is not counted.
// When the seal of generation 5 fails instead, only generation 4 has a pass
// 2. Pass 1 is bounded too, up to the first seal copy.
task automatic test_large_fallback_bound();
  model_dump newer;
  model_dump older;
  int trailers;
  pass2_run_t runs[$];
  longint unsigned done_at;

  for (int layout = 0; layout < 2; layout++) begin
    pass_figures_t passes2[$];
    int passes;
    string failing;
    passes  = (layout == 0) ? 2 : 1;
    failing = "page 3";
    if (layout == 1) failing = "the seal";
    fallback_layout(newer, older, trailers, layout == 1);
    fallback_resume(runs, done_at, passes);
    foreach (pass_figures[index])
    if (pass_figures[index].kind == PH_PASS2) passes2.push_back(pass_figures[index]);
    if (runs.size() != passes || passes2.size() != passes) continue;

    foreach (runs[run]) begin
      longint unsigned window;
      bit [31:0] generation;
      bit last;
      int pages;
      last = run == passes - 1;
      generation = (passes == 2 && run == 0) ? 5 : 4;
      pages = (generation == 5) ? newer.n : older.n;
      if (last && runs[run].seal_copy_cycle != 0)
        tb_error("a seal copy was read after the pass 2 of generation 4");
      if (passes2[run].start != runs[run].first_trailer ||
          passes2[run].ends != (last ? done_at : runs[run].seal_copy_cycle))
        tb_error($sformatf(
                 "pass 2 of generation %0d counted from cycle %0d to %0d, its first trailer read is in %0d",
                 generation,
                 passes2[run].start,
                 passes2[run].ends,
                 runs[run].first_trailer
                 ));
      if (runs[run].trailers != trailers || runs[run].pages != pages)
        tb_error($sformatf(
                 "pass 2 of generation %0d read %0d trailers and %0d pages in full, the layout gives %0d and %0d",
                 generation,
                 runs[run].trailers,
                 runs[run].pages,
                 trailers,
                 pages
                 ));
      window = passes2[run].ends - passes2[run].start;
      $display(
          "[%0d] %s fails, pass 2 of generation %0d: %0d cycles at the ports from cycle %0d for %0d trailer reads and %0d pages, bound %0d (%.2f of it)",
          cycle, failing, generation, window, passes2[run].start, trailers, pages,
          passes2[run].bound, real'(window) / real'(passes2[run].bound));
    end
    if (passes == 2)
      $display(
          "[%0d] seal check of generation 4 between the passes: %0d cycles, uncounted",
          cycle,
          runs[1].first_trailer - runs[0].seal_copy_cycle
      );
  end
endtask

// Every read status held back far past the verdict of its read, which also
// holds the statuses queued behind it on its channel. A die waits for its
// own status before its next command, and no other die waits for it, so in
// pass 1 reads are commanded while reads of other dies wait for their
// statuses. The first seal copy of the fall-back meets a page read of the
// failed pass 2 that waits for its status, and RESUME ends only after the
// last status is taken.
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
    if (port_reads[index].status > last_status) last_status = port_reads[index].status;
    if (last_beat(index) > final_beat) final_beat = last_beat(index);
    if (port_reads[index].full && index < first_full) first_full = index;
  end

  // pass 1: reads commanded while a read of another die waits for its status
  early = 0;
  for (int index = 0; index < first_full; index++) begin
    for (int earlier = index - 1; earlier >= 0; earlier--) begin
      if (die_key(port_reads[earlier].addr) == die_key(port_reads[index].addr)) continue;
      if (last_beat(
              earlier
          ) < port_reads[index].command &&
              port_reads[earlier].status > port_reads[index].command) begin
        early++;
        break;
      end
    end
  end
  $display(
      "[%0d] pass 1: %0d of %0d trailer reads commanded while a read of another die waited for its status",
      cycle, early, first_full);
  if (early == 0)
    tb_error("no read of pass 1 was commanded while another die waited for its status");

  // the first copy of generation 4 meeting a page read of generation 5 that
  // waits for its status
  met = 0;
  foreach (port_reads[index]) begin
    port_read_t copy;
    copy = port_reads[index];
    if (runs.size() != 2 || !copy.full || copy.command != runs[0].seal_copy_cycle) continue;
    foreach (port_reads[other]) begin
      if (!port_reads[other].full || holds_seal(
              port_reads[other].addr
          ) || port_reads[other].command >= copy.command ||
              port_reads[other].status <= copy.command)
        continue;
      met++;
      $display(
          "[%0d] seal copy %s commanded in cycle %0d, page read of %s commanded in %0d, last beat %0d, status %0d",
          cycle, addr_text(copy.addr), copy.command, addr_text(port_reads[other].addr),
          port_reads[other].command, last_beat(other), port_reads[other].status);
    end
  end
  if (met == 0)
    tb_error("the first seal copy of generation 4 met no page read waiting for its status");

  // each full read of pass 2 followed on its die only after its status
  pairs = 0;
  foreach (port_reads[index]) begin
    if (!port_reads[index].full || holds_seal(port_reads[index].addr)) continue;
    for (int next = index + 1; next < port_reads.size(); next++) begin
      if (die_key(port_reads[next].addr) != die_key(port_reads[index].addr)) continue;
      pairs++;
      if (port_reads[next].command <= port_reads[index].status)
        tb_error($sformatf(
                 "read of %s commanded in cycle %0d, the full read of %s on its die had its status in %0d",
                 addr_text(
                     port_reads[next].addr
                 ),
                 port_reads[next].command,
                 addr_text(
                     port_reads[index].addr
                 ),
                 port_reads[index].status
                 ));
      break;
    end
  end
  $display("[%0d] %0d full reads followed by another read on their die", cycle, pairs);
  if (pairs == 0) tb_error("no full read was followed by another read on its die");

  // the end of RESUME after the last status
  $display("[%0d] last beat of any read in cycle %0d, last status %0d, RESUME_DONE %0d", cycle,
           final_beat, last_status, done_at);
  if (last_status <= final_beat + PASS_VERDICT + PASS_END)
    tb_error("the last status came too soon to outlast the verdicts");
  if (done_at <= last_status)
    tb_error(
        $sformatf(
        "RESUME_DONE in cycle %0d, the last status was taken in cycle %0d", done_at, last_status));
endtask
