// Resume tests, included in tb_psb_top

scan_block_t scan[$];

// Pass 2 watch. Per decoder we count the cycles with a page read open, and
// the cycles in a row it goes without one while a page waits in a fetch slot
// whose channel has no read between command and status at the ports and is
// not held back as the walk's channel. More than DECODER_IDLE_LIMIT of those
// is an error in any test. We also count the times the walk waited for the
// verdict of an earlier copy. The figures cover every pass 2 since the last
// clear_pass2_watch.
`ifdef PSB_LARGE
localparam int RESUME_DECODERS = 2;
`else
localparam int RESUME_DECODERS = 1;
`endif
localparam int DECODER_IDLE_LIMIT = 64;
localparam int PASS2_PHASE = 2;
localparam int FETCH_SLOTS_SEEN = 8;

int chan_reads_open[MAX_CHANNELS];
longint unsigned pass2_cycles;
int pass2_full_reads;
int pass2_trailer_reads;
longint unsigned pass2_open_cycles[RESUME_DECODERS];
int pass2_page_reads[RESUME_DECODERS];
int decoder_idle_run[RESUME_DECODERS];
int decoder_idle_most;
bit decoder_idle_reported;
int copy_waits;
bit copy_wait_seen;
longint unsigned pass2_first_trailer;
bit resume_full_seen;

function automatic void clear_pass2_watch();
  pass2_cycles = 0;
  pass2_full_reads = 0;
  pass2_trailer_reads = 0;
  decoder_idle_most = 0;
  copy_waits = 0;
  pass2_first_trailer = 0;
  resume_full_seen = 0;
  for (int decoder = 0; decoder < RESUME_DECODERS; decoder++) begin
    pass2_open_cycles[decoder] = 0;
    pass2_page_reads[decoder] = 0;
  end
endfunction

// The watch reads resume signals that the synthesized netlist does not keep,
// so a netlist build (PSB_NETLIST) leaves it out and its figures stay zero.
`ifndef PSB_NETLIST
always @(posedge clk) begin
  if (!rst_n) begin
    for (int chan = 0; chan < MAX_CHANNELS; chan++) chan_reads_open[chan] = 0;
    for (int decoder = 0; decoder < RESUME_DECODERS; decoder++) decoder_idle_run[decoder] = 0;
  end else begin
    bit in_pass2;
    bit page_waits;
    bit copy_wait;
    in_pass2 = int'(u_dut.u_top.u_resume.u_scan.phase_r) == PASS2_PHASE &&
        u_dut.u_top.u_resume.u_scan.o_busy && !u_dut.u_top.u_resume.u_scan.o_drain;

    // a page in a slot that could go to a free decoder
    page_waits = 0;
    for (int slot = 0; slot < FETCH_SLOTS_SEEN; slot++) begin
      int chan;
      chan = int'(u_dut.u_top.u_resume.u_fetch.addr_r[slot].chan);
      if (u_dut.u_top.u_resume.u_fetch.valid_r[slot] &&
          !u_dut.u_top.u_resume.u_fetch.issued_r[slot] && chan_reads_open[chan] == 0 &&
          (u_dut.u_top.u_resume.walk_idle || chan != int'(u_dut.u_top.u_resume.walk_chan)))
        page_waits = 1;
    end

    if (in_pass2) pass2_cycles++;
    copy_wait = in_pass2 && u_dut.u_top.u_resume.u_scan.walk_wait_r &&
        u_dut.u_top.u_resume.pending;
    if (copy_wait && !copy_wait_seen) copy_waits++;
    copy_wait_seen = copy_wait;
    for (int decoder = 0; decoder < RESUME_DECODERS; decoder++) begin
      bit open;
      open = u_dut.u_top.u_resume.u_fetch.open_r[decoder];
      if (in_pass2 && open) pass2_open_cycles[decoder]++;
      if (in_pass2 && u_dut.u_top.u_resume.u_fetch.o_issue[decoder])
        pass2_page_reads[decoder]++;
      if (in_pass2 && !open && page_waits) decoder_idle_run[decoder]++;
      else decoder_idle_run[decoder] = 0;
      if (decoder_idle_run[decoder] > decoder_idle_most)
        decoder_idle_most = decoder_idle_run[decoder];
      if (decoder_idle_run[decoder] > DECODER_IDLE_LIMIT && !decoder_idle_reported) begin
        decoder_idle_reported = 1;
        tb_error($sformatf(
                 "decoder %0d without a page read for %0d cycles while a page waits on a free channel",
                 decoder,
                 decoder_idle_run[decoder]
                 ));
      end
    end

    // reads at the ports, from command to status
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (fc_sts_valid[chan] && fc_sts_ready[chan] && fc_sts[chan].tag[FTAG_W-1] &&
          chan_reads_open[chan] != 0)
        chan_reads_open[chan]--;
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM) begin
        chan_reads_open[chan]++;
        if (in_pass2 && fc_cmd[chan].op == FOP_READ_PAGE) pass2_full_reads++;
        if (in_pass2 && fc_cmd[chan].op == FOP_READ_TRAILER) pass2_trailer_reads++;
      end
    end
  end
end
`endif

// Start of pass 2 at the ports, the first trailer read commanded after a
// full read. Pass 1 commands trailer reads only, and the seal check full
// reads only.
always @(posedge clk) begin
  if (rst_n) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan]) begin
        if (fc_cmd[chan].op == FOP_READ_PAGE) resume_full_seen = 1;
        if (fc_cmd[chan].op == FOP_READ_TRAILER && resume_full_seen && pass2_first_trailer == 0)
          pass2_first_trailer = cycle;
      end
    end
  end
end

// Pass 2 bound. Each read of pass 2 is charged as if it ran alone: a trailer
// read from the walk's step through its verdict, with a page codeword ahead
// of it at the decoder input and a long codeword ahead of it in the decoder,
// and a page read from its pick through its status. The channel model adds
// two cycles to its read time, one to start the read and one for its status.
// A pass 2 that ends in a fall-back is counted to the command of the older
// generation's first seal copy, which adds that copy's command latency.
localparam int PASS2_COMMAND = 3;
localparam int PASS2_STATUS = CHANNELS + 3;
localparam int PASS2_WALK_STEP = 4;
localparam int PASS2_VERDICT = 485;
localparam int PASS2_SLOT_WAIT = 128;
localparam int PASS2_END = 10;
localparam int FLASH_READ_EXTRA = 2;

function automatic longint unsigned pass2_bound(int trailers, int pages, int read_time,
                                                bit to_seal_copy = 0);
  longint unsigned trailer;
  longint unsigned page;
  trailer = PASS2_WALK_STEP + PASS2_COMMAND + read_time + 2 * CODEWORD_BEATS +
      2 * TRAILER_BEATS + PASS2_VERDICT + PASS2_SLOT_WAIT;
  page = PASS2_COMMAND + read_time + 2 * PAGE_BEATS + PASS2_STATUS;
  return longint'(trailers) * trailer + longint'(pages) * page + PASS2_VERDICT + PASS2_END +
      (to_seal_copy ? PASS2_COMMAND : 0);
endfunction

// Cycle of the last RESUME_DONE pulse in the event log, 0 when there is none
task automatic resume_done_cycle(output longint unsigned done_at);
  log_record_t seen[$];
  drain_log(seen);
  done_at = 0;
  foreach (seen[index])
    if (seen[index].code == EV_RESUME_DONE) done_at = reset_end_cycle + seen[index].stamp;
endtask

function automatic resume_cfg_t resume_config();
  return
  '{
      pages_per_block: pages_per_block,
      gen_min: cfg.gen_min,
      gen_max: cfg.gen_max,
      max_pages: BUILD_MAX_PAGES
  }
  ;
endfunction

// Pool blocks in pool order, die by die, then the reserve blocks
function automatic void pool_scan(ref scan_block_t list[$]);
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      for (int k = 0; k < pool_blocks; k++) list.push_back('{chan, die, pool_first_block + k});
    end
  end
  list.push_back('{0, 1, 900});
  list.push_back('{1, 2, 901});
endfunction

task automatic load_scan(scan_block_t list[$]);
  foreach (list[index]) begin
    u_apb.write(SCAN_BASE + 16'(4 * index),
                (list[index].chan << 16) | (list[index].die << 12) | list[index].block);
  end
  u_apb.write(REG_SCAN_COUNT, list.size());
  u_apb.write(REG_PAGES_PER_BLOCK, pages_per_block);
  u_apb.write(REG_GEN_MIN, cfg.gen_min);
  u_apb.write(REG_GEN_MAX, cfg.gen_max);
endtask

// Power back, reset, and everything RESUME needs
task automatic restart_for_resume(scan_block_t list[$]);
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  wait_sweep();
  load_scan(list);
  u_apb.write(REG_IRQ_ENABLE, 32'h0008_0000);
endtask

task automatic start_resume();
  bit [31:0] value;
  u_apb.write(REG_CMD, CMD_RESUME);
  do begin
    u_apb.read(REG_CMD_STATUS, value);
  end while (value[31]);
  if (value[2:0] != 0) tb_error($sformatf("RESUME answered %0d", value[2:0]));
endtask

task automatic wait_resume_end(int limit);
  wait_status(32'hF | STATUS_RESUME_BUSY, 32'h0, limit);
endtask

task automatic check_resume(model_resume expected);
  bit [31:0] value;
  u_apb.read(REG_RESUME_STATUS, value);
  $display("[%0d] resume: status word %h, model result %0d, generation %0d, %0d pages", cycle,
           value, expected.result, expected.generation, expected.pages);
  u_apb.expect_read(REG_RESUME_PAGES, expected.result == 1 ? expected.pages : 0);
  if (expected.result == 1) u_apb.expect_read(REG_RESUME_GENERATION, expected.generation);
  u_apb.expect_read(REG_RESUME_NEWEST, expected.newest);
  for (int counter = 0; counter < 8; counter++) begin
    u_apb.read(REG_RESUME_COUNTER0 + 16'(4 * counter), value);
    if (value != expected.counter[counter])
      tb_error($sformatf(
               "resume counter %0d reads %0d, model %0d", counter, value, expected.counter[counter]
               ));
  end
  for (int page = 0; page < expected.pages + 2; page++) begin
    bit [31:0] word;
    word = expected.manifest_word(page);
    u_apb.read(SCAN_BASE + 16'(4 * (4096 + page)), value);
    if (value != word)
      tb_error(
          $sformatf(
          "manifest entry %0d reads %h, model %h (%s)", page, value, word, addr_text(word[26:0])));
  end
endtask

task automatic resume_and_check(scan_block_t list[$], int expected_result = -1);
  model_resume expected;
  expected = psb_model::predict_resume(store, list, resume_config());
  if (expected_result >= 0 && expected.result != expected_result)
    tb_error(
        $sformatf(
        "the model gives result %0d where the test set up %0d", expected.result, expected_result));
  start_resume();
  wait_resume_end(3000000);
  check_resume(expected);
endtask

// A dump written straight into the store, page by page through the blocks
task automatic preload_dump(model_dump dump, scan_block_t blocks[$], ref bit [26:0] where[int]);
  foreach (dump.pages[seq]) begin
    beat_t beats[];
    bit [26:0] addr;
    scan_block_t block;
    block = blocks[seq/pages_per_block];
    addr  = flash_addr(block.chan, block.die, block.block, seq % pages_per_block);
    dump.pages[seq].encode(beats);
    store.pages[addr] = beats;
    store_state[addr] = PS_PRELOADED;
    where[seq] = addr;
  end
endtask

function automatic void damage(bit [26:0] addr, int chunk, int flips);
  beat_t beats[];
  beats = store.pages[addr];
  for (int flip = 0; flip < flips; flip++) begin
    int position;
    position = (flip * 613) % (CHUNK_BEATS * 64);
    beats[chunk*CODEWORD_BEATS+position/64][position%64] ^= 1'b1;
  end
  store.pages[addr] = beats;
endfunction

function automatic bit [26:0] seal_of(bit [31:0] generation);
  bit [26:0] by_seq[int][$];
  bit [26:0] found;
  find_pages(generation, by_seq);
  foreach (by_seq[seq]) begin
    beat_t beats[];
    beats = store.pages[by_seq[seq][0]];
    if (beats[2113][23:16] == PT_SEAL) found = by_seq[seq][0];
  end
  return found;
endfunction

// One real dump of generation 5 with 40 entries, checked against the model
task automatic dump_for_resume(output model_dump dump);
  int used[$];
  model_entry_t entries[$];
  longint unsigned cycles;
  start_armed();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(400000, cycles);
  check_against_model(entries, dump);
endtask

// A previous generation, complete, in blocks outside the pool
task automatic preload_previous(bit [31:0] generation, ref scan_block_t list[$],
                                ref bit [26:0] where[int]);
  model_cfg_t previous;
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  previous = cfg;
  previous.generation = generation;
  for (int index = 0; index < 30; index++) begin
    entries.push_back('{index * 11 + 3, index % 4, 64'(index) << 20, index});
  end
  dump = psb_model::predict_dump(previous, entries, dram_errors);
  for (int chan = 0; chan < 3; chan++) blocks.push_back('{chan, 3, 700 + chan});
  preload_dump(dump, blocks, where);
  foreach (blocks[index]) list.push_back(blocks[index]);
endtask

// Tests

task automatic test_resume_basic();
  model_dump dump;
  default_config();
  dump_for_resume(dump);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
endtask

// Erased, torn, out-of-range, stale and conflicting pages around a good dump
task automatic test_resume_damage();
  model_dump dump;
  bit [26:0] previous[int];
  scan_block_t damaged[$];
  model_page page;
  beat_t beats[];
  bit [26:0] by_seq[int][$];

  default_config();
  cfg.gen_min = 1;
  cfg.gen_max = 1000;
  dump_for_resume(dump);
  scan.delete();

  // stale generation 2 in a reused block, ahead of everything
  begin
    model_cfg_t stale;
    model_entry_t entries[$];
    model_dump old;
    scan_block_t blocks[$];
    bit [26:0] where[int];
    stale = cfg;
    stale.generation = 2;
    entries.push_back('{77, 1, 64'h77, 0});
    old = psb_model::predict_dump(stale, entries, dram_errors);
    blocks.push_back('{2, 0, 510});
    preload_dump(old, blocks, where);
    scan.push_back('{2, 0, 510});
  end

  // out of range, torn and corrected trailers, then an erased page that
  // hides the page after it
  page = new();
  page.generation = 5;
  page.ptype = PT_JOURNAL;
  page.seq = 2000;
  page.encode(beats);
  store.pages[flash_addr(3, 0, 520, 0)] = beats;
  page.seq = 1;
  page.ptype = 7;
  page.encode(beats);
  store.pages[flash_addr(3, 0, 520, 1)] = beats;
  page.ptype = PT_DATA;
  page.generation = 32'hF000_0000;
  page.encode(beats);
  store.pages[flash_addr(3, 0, 520, 2)] = beats;
  find_pages(5, by_seq);
  beats = store.pages[by_seq[2][0]];
  for (int index = 2128; index < PAGE_BEATS; index++) beats[index] = '1;
  store.pages[flash_addr(3, 0, 520, 3)] = beats;
  beats = store.pages[by_seq[3][0]];
  for (int flip = 0; flip < 12; flip++) beats[2112+flip][flip*5] ^= 1'b1;
  store.pages[flash_addr(3, 0, 520, 4)] = beats;
  store.pages[flash_addr(3, 0, 520, 6)] = store.pages[by_seq[0][0]];
  scan.push_back('{3, 0, 520});

  // conflicting duplicate of data page 1, found before the real copy
  page = dump.pages[1];
  page.payload[100] = ~page.payload[100];
  page.encode(beats);
  store.pages[flash_addr(0, 3, 530, 0)] = beats;
  page.payload[100] = ~page.payload[100];
  scan.push_back('{0, 3, 530});

  preload_previous(4, scan, previous);
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
endtask

// A damaged newest seal falls back to the previous generation, and a
// fallback builds its own page table
task automatic test_resume_fallback();
  model_dump dump;
  bit [26:0] previous[int];
  bit [26:0] seal;
  bit [26:0] by_seq[int][$];
  beat_t saved[];

  default_config();
  dump_for_resume(dump);
  scan.delete();
  preload_previous(4, scan, previous);
  pool_scan(scan);
  seal  = seal_of(5);
  saved = store.pages[seal];
  damage(seal, 0, 40);
  restart_for_resume(scan);
  resume_and_check(scan, 1);

  // generation 5 misses page 3 and generation 4 misses page 0, which only
  // generation 5 holds: nothing is valid
  store.pages[seal] = saved;
  find_pages(5, by_seq);
  damage(by_seq[3][0], 2, 40);
  damage(previous[0], 0, 40);
  resume_and_check(scan, 2);
endtask

task automatic test_resume_no_dump();
  model_dump dump;
  bit [26:0] previous[int];
  default_config();
  dump_for_resume(dump);
  scan.delete();
  preload_previous(4, scan, previous);
  pool_scan(scan);
  damage(seal_of(5), 3, 50);
  damage(previous[previous.num()-1], 0, 45);
  restart_for_resume(scan);
  resume_and_check(scan, 2);
endtask

// Leftover copies of a failed seal program and a failed data program
task automatic test_resume_failed_copy();
  model_dump dump;
  int count;
  default_config();
  fail_rules.push_back('{5, -1, PT_SEAL, 1, FAIL_DAMAGED});
  fail_rules.push_back('{5, 2, PT_DATA, 1, FAIL_DAMAGED});
  dump_for_resume(dump);
  read_event_count(EV_PROG_FAIL, count);
  if (count != 2) tb_error($sformatf("PROG_FAIL count %0d, expected 2", count));
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
endtask

// A fault stops the scan in pass 1 and in pass 2, and a later RESUME starts over
task automatic test_resume_stop();
  model_dump dump;
  bit [31:0] value;
  int count;
  default_config();
  dump_for_resume(dump);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  for (int pass = 1; pass <= 2; pass++) begin
    int reads;
    reads_issued = 0;
    full_reads_issued = 0;
    start_resume();
    if (pass == 1) while (reads_issued < 12) @(posedge clk);
    else while (full_reads_issued < 2) @(posedge clk);
    u_pmic.power_fail(2'b01);
    while (!fault_seen) @(posedge clk);
    reads = reads_issued;
    wait_resume_end(200000);
    if (reads_issued - reads > CHANNELS)
      tb_error($sformatf("%0d reads issued after the fault stopped the scan", reads_issued - reads
               ));
    read_event_count(EV_RESUME_STOPPED, count);
    if (count != pass) tb_error($sformatf("RESUME_STOPPED count %0d after stop %0d", count, pass));
    u_apb.expect_read(REG_RESUME_PAGES, 0);
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
    fault_seen = 0;
    resume_and_check(scan, 1);
  end
endtask

// A data page that fails on every target is not placed, and resume accepts
// its absence
task automatic test_resume_unplaced();
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;
  int count;
  default_config();
  fail_rules.push_back('{5, 1, PT_DATA, 4, FAIL_ERASED});
  start_armed();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(400000, cycles);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  psb_model::mark_unplaced(dump, 1);
  tb_check::check_dump(dump);
  check_dump_registers(dump);
  read_event_count(EV_PAGE_UNPLACED, count);
  if (count != 1) tb_error($sformatf("PAGE_UNPLACED count %0d, expected 1", count));
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
endtask

// Flash reads at the ports with the cycles of their beats

typedef struct {
  bit [26:0]       addr;
  bit              full;
  longint unsigned command;
  longint unsigned first_valid;
  longint unsigned status_valid;
  longint unsigned status;
} port_read_t;

port_read_t port_reads[$];
longint unsigned port_beats[int][$];
int port_beat_wait[MAX_CHANNELS][$];
int port_status_wait[int];
bit port_watch_on;

always @(posedge clk) begin
  if (!rst_n) begin
    for (int chan = 0; chan < MAX_CHANNELS; chan++) port_beat_wait[chan].delete();
    port_status_wait.delete();
  end else if (port_watch_on) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      int index;
      int key;
      if (fr_tvalid[chan] && port_beat_wait[chan].size() != 0) begin
        index = port_beat_wait[chan][0];
        if (port_reads[index].first_valid == 0) port_reads[index].first_valid = cycle;
        if (fr_tready[chan]) begin
          port_beats[index].push_back(cycle);
          if (fr_tlast[chan]) void'(port_beat_wait[chan].pop_front());
        end
      end
      key = chan * 256 + int'(fc_sts[chan].tag);
      if (fc_sts_valid[chan] && port_status_wait.exists(key)) begin
        index = port_status_wait[key];
        if (port_reads[index].status_valid == 0) port_reads[index].status_valid = cycle;
        if (fc_sts_ready[chan]) begin
          port_reads[index].status = cycle;
          port_status_wait.delete(key);
        end
      end
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM) begin
        index = port_reads.size();
        port_reads.push_back('{flash_addr(chan, fc_cmd[chan].die, fc_cmd[chan].block,
                                          fc_cmd[chan].page),
                               fc_cmd[chan].op == FOP_READ_PAGE, cycle, 0, 0, 0});
        port_beat_wait[chan].push_back(index);
        port_status_wait[chan*256+int'(fc_cmd[chan].tag)] = index;
      end
    end
  end
end

function automatic void start_port_reads();
  port_reads.delete();
  port_beats.delete();
  port_watch_on = 1;
endfunction

function automatic longint unsigned first_beat(int read);
  return port_beats.exists(read) && port_beats[read].size() != 0 ? port_beats[read][0] : 0;
endfunction

function automatic longint unsigned last_beat(int read);
  return port_beats.exists(read) && port_beats[read].size() != 0 ?
      port_beats[read][port_beats[read].size()-1] : 0;
endfunction

// Page reads followed on their die by a trailer read further on in the same
// block, which is the walk going on after a page of its own block was
// picked. That trailer read must not be commanded before the page read's
// status was taken.
function automatic int trailers_behind_pages(string label);
  int found;
  found = 0;
  foreach (port_reads[index]) begin
    if (!port_reads[index].full) continue;
    for (int later = index + 1; later < port_reads.size(); later++) begin
      if (port_reads[later].addr[26:21] != port_reads[index].addr[26:21]) continue;
      if (!port_reads[later].full && port_reads[later].addr[20:9] ==
          port_reads[index].addr[20:9] && port_reads[later].addr[8:0] >
          port_reads[index].addr[8:0]) begin
        found++;
        if (port_reads[index].status == 0 ||
            port_reads[later].command <= port_reads[index].status)
          tb_error($sformatf("%s: trailer read of %s in cycle %0d, page read of %s open till %0d",
                             label, addr_text(port_reads[later].addr),
                             port_reads[later].command, addr_text(port_reads[index].addr),
                             port_reads[index].status));
      end
      break;
    end
  end
  return found;
endfunction

// A whole dump in one block of one die, resumed twice without a reset in
// between. Every page of pass 2 sits on the walk's channel, so a page read
// can only be picked while the walk waits for one of the eight slots, and
// the walk's next trailer read on that die then queues behind it. In the
// first run every read status carries the fail bit, which resume ignores.
task automatic test_resume_read_order();
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  bit [26:0] where[int];

  default_config();
  cfg.generation = 660;
  for (int index = 0; index < 36; index++) begin
    entries.push_back('{index * 7 + 5, index % 4, 64'(index) << 24, index});
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (dump.n >= pages_per_block)
    tb_fail($sformatf("the dump needs %0d pages, the block has %0d", dump.n + 1, pages_per_block));
  erase_all();
  blocks.push_back('{0, 0, 200});
  preload_dump(dump, blocks, where);
  scan.delete();
  scan.push_back('{0, 0, 200});
  scan.push_back('{1, 0, 200});
  restart_for_resume(scan);

  for (int run = 0; run < 2; run++) begin
    string label;
    int behind;
    int full;
    label = (run == 0) ? "read status fail set" : "second RESUME without a reset";
    flash_read_fail_pct = (run == 0) ? 100 : 0;
    start_port_reads();
    resume_and_check(scan, 1);
    port_watch_on = 0;
    behind = trailers_behind_pages(label);
    full = 0;
    foreach (port_reads[index]) if (port_reads[index].full) full++;
    $display("[%0d] %s: %0d reads, %0d of them in full, %0d trailer reads behind a page read of their block",
             cycle, label, port_reads.size(), full, behind);
    if (behind == 0) tb_error($sformatf("%s: the walk never went on behind a page read", label));
  end
  flash_read_fail_pct = 0;
endtask
