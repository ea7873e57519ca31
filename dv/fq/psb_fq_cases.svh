// Test cases of the flash queue testbench, included in tb_psb_fq

typedef enum int {
  WAIT_DATA_ISSUED,
  WAIT_AT_SEAL,
  WAIT_ALL_DONE,
  WAIT_IDLE,
  WAIT_READS,
  WAIT_READ_IDLE,
  WAIT_WINDOW
} wait_e;

int wait_target;

function automatic bit wait_met(wait_e what);
  case (what)
    WAIT_DATA_ISSUED: return (plan_q.size() == 0 || !plan_q[0].data) && !(job_valid && !job_taken);
    WAIT_AT_SEAL: return plan_q.size() == 0 || plan_q[0].seal;
    WAIT_ALL_DONE:
    return plan_q.size() == 0 && !job_valid && dones_seen == jobs_accepted && active_jobs == 0;
    WAIT_IDLE: return fq_idle;
    WAIT_READS:
    return rreq_q.size() == 0 && !rreq_valid && reads_delivered + reads_dropped == reads_accepted &&
        read_status_open == 0;
    WAIT_READ_IDLE: return read_idle;
    WAIT_WINDOW: return win_answers >= wait_target;
    default: return 1'b1;
  endcase
endfunction

// Waits for a condition, and stops the case when it does not come
task automatic wait_for(wait_e what, longint limit);
  longint start;
  start = cycle;
  while (!case_stop && !wait_met(
      what
  )) begin
    step();
    if (cycle - start > limit) begin
      fail($sformatf(
           "%s not reached within %0d cycles (jobs %0d, done %0d, active %0d, reads %0d/%0d)",
           what.name(),
           limit,
           jobs_accepted,
           dones_seen,
           active_jobs,
           reads_delivered,
           reads_accepted
           ));
      case_stop = 1'b1;
    end
  end
endtask

task automatic case_begin(string name);
  case_name   = name;
  case_errors = 0;
  case_stop   = 1'b0;
  plan_tags   = 0;
  $display("case %s", name);
endtask

task automatic case_end();
  case_names[num_cases] = case_name;
  case_fails[num_cases] = case_errors;
  num_cases++;
  if (case_errors == 0) $display("  %s: pass", case_name);
  else $display("  %s: FAIL (%0d errors)", case_name, case_errors);
  source_on = 1'b0;
  free_check_on = 1'b0;
  idle_check_on = 1'b0;
endtask

task automatic reset_dut();
  rst_n = 1'b0;
  model_reset();
  mode = MODE_IDLE;
  steps(4);
  rst_n = 1'b1;
endtask

// Window accesses
task automatic win_access(bit write, int word, logic [31:0] data, output logic [31:0] rdata);
  win_q.push_back('{write: write, word: word, data: data});
  wait_target = win_answers + 1;
  wait_for(WAIT_WINDOW, 20_000);
  rdata = win_last_rdata;
endtask

task automatic win_write_word(int word, logic [31:0] data);
  logic [31:0] unused;
  win_access(1'b1, word, data, unused);
endtask

function automatic logic [31:0] reserve_word(int r);
  return res_valid[r] ? {1'b1, 11'd0, 4'(res_chan[r]), 2'd0, 2'(res_die[r]), 12'(res_block[r])} :
      32'd0;
endfunction

function automatic void pool_clear();
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++) begin
    pool_count[c][d] = 0;
    for (int k = 0; k < POOL_DEPTH; k++) pool_block[c][d][k] = 0;
  end
  for (int r = 0; r < RESERVES; r++) begin
    res_valid[r] = 1'b0;
    res_chan[r]  = 0;
    res_die[r]   = 0;
    res_block[r] = 0;
  end
endfunction

// Every enabled die gets the same number of blocks, in increasing order
function automatic void pool_fill(int blocks);
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++)
  if (die_enabled(c, d)) begin
    pool_count[c][d] = blocks;
    for (int k = 0; k < blocks; k++) pool_block[c][d][k] = 100 + 40 * k + below(40);
  end
endfunction

function automatic void reserve_set(int r, int chan, int die, int block);
  res_valid[r] = 1'b1;
  res_chan[r]  = chan;
  res_die[r]   = die;
  res_block[r] = block;
endfunction

task automatic pool_load();
  for (int c = 0; c < CHANNELS && !case_stop; c++)
    for (int d = 0; d < MAX_DIES && !case_stop; d++) begin
      win_write_word(WIN_COUNT_BASE + c * MAX_DIES + d, 32'(pool_count[c][d]));
      for (int k = 0; k < pool_count[c][d]; k++)
      win_write_word((c * MAX_DIES + d) * POOL_DEPTH + k, 32'(pool_block[c][d][k]));
    end
  for (int r = 0; r < RESERVES; r++) win_write_word(WIN_RESERVE_BASE + r, reserve_word(r));
endtask

// Enabled channels from a mask, the rest of the configuration at its defaults
function automatic void geometry(logic [MAX_CHANNELS-1:0] channels, int dies, int pages);
  cfg.chan_enable = channels;
  cfg.dies = 3'(dies);
  cfg.pages_per_block = 10'(pages);
endfunction

function automatic logic [MAX_CHANNELS-1:0] two_channels();
  return MAX_CHANNELS'(3);
endfunction

task automatic arm();
  mode = MODE_IDLE;
  steps(4);
  cursors_reset();
  dump_clear();
  mode = MODE_ARMED;
  steps(2 * FREE_SETTLE);
  if (int'(free_pages) != total_pool)
    fail($sformatf("o_free_pages %0d after ARM, pool holds %0d pages", free_pages, total_pool));
  if (!fq_idle) fail("o_idle low after ARM with nothing queued");
  if (pool_ok !== (total_pool >= pool_floor()))
    fail($sformatf("o_pool_ok %b for %0d pool pages, floor %0d", pool_ok, total_pool, pool_floor()
         ));
  free_check_on = 1'b1;
  idle_check_on = 1'b1;
  last_change   = cycle;
endtask

// ARM needs the tag pages, the bitmap pages and one more page in the pool
function automatic int pool_floor();
  return TAG_PAGES + int'((cfg.bitmap_len + 32'(PAYLOAD_BYTES - 1)) / 32'(PAYLOAD_BYTES)) + 1;
endfunction

function automatic page_job_t make_job(page_type_e ptype, int index);
  page_job_t made;
  made = '0;
  made.hdr.generation = dump_generation;
  made.hdr.ptype = ptype;
  case (ptype)
    PT_DATA: begin
      made.hdr.slot_valid = chance(70) ? 4'hF : SLOTS'(between(1, 15));
      for (int s = 0; s < SLOTS; s++) begin
        if (made.hdr.slot_valid[s]) begin
          made.hdr.host_tag[s] = {rand32(), rand32()};
          made.hdr.entry[s]    = ENTRY_W'(rand32());
          made.hdr.stamp[s]    = rand32();
          made.hdr.valid_len += 32'(SLOT_BYTES);
        end
      end
      made.src = SRC_ENTRIES;
    end
    PT_JOURNAL: begin
      made.hdr.offset = 32'(PAYLOAD_BYTES * index);
      made.hdr.valid_len = 32'(1024 * between(1, 16));
      made.src = SRC_JOURNAL;
      made.src_offset = 32'(1024 * below(1024));
    end
    PT_BITMAP: begin
      made.hdr.offset = 32'(PAYLOAD_BYTES * index);
      made.hdr.valid_len = 32'(1024 * between(1, 16));
      made.src = SRC_BITMAP;
      made.src_offset = made.hdr.offset;
    end
    PT_TAG: begin
      made.hdr.offset = 32'(PAYLOAD_BYTES * index);
      made.hdr.valid_len = 32'(PAYLOAD_BYTES);
      made.src = SRC_TAGS;
      made.src_offset = made.hdr.offset;
    end
    default: begin
      made.hdr.valid_len = 32'(PAYLOAD_BYTES);
      made.src = SRC_SEAL;
    end
  endcase
  return made;
endfunction

function automatic void plan_dump(int data_pages, int journal_pages, int bitmap_pages, bit seal);
  plan_q.delete();
  for (int i = 0; i < data_pages; i++)
  plan_q.push_back('{job: make_job(PT_DATA, i), data: 1'b1, seal: 1'b0});
  for (int i = 0; i < journal_pages; i++)
  plan_q.push_back('{job: make_job(PT_JOURNAL, i), data: 1'b0, seal: 1'b0});
  for (int i = 0; i < bitmap_pages; i++)
  plan_q.push_back('{job: make_job(PT_BITMAP, i), data: 1'b0, seal: 1'b0});
  for (int i = 0; i < plan_tags; i++)
  plan_q.push_back('{job: make_job(PT_TAG, i), data: 1'b0, seal: 1'b0});
  if (seal) plan_q.push_back('{job: make_job(PT_SEAL, 0), data: 1'b0, seal: 1'b1});
  need_after_data = journal_pages + bitmap_pages + plan_tags + (seal ? 1 : 0);
endfunction

// Checks once every job of the dump has completed
task automatic dump_end_checks();
  int unplaced;
  if (case_stop) return;
  steps(2 * FREE_SETTLE);
  unplaced = 0;
  for (int s = 0; s < next_seq; s++) begin
    if (!job_known[s]) fail($sformatf("sequence %0d was presented and never accepted", s));
    else if (job_dones[s] != 1)
      fail($sformatf("sequence %0d completed %0d times", s, job_dones[s]));
    if (job_known[s] && (job_state[s] == JOB_GAVE_UP || job_state[s] == JOB_NO_SPACE)) unplaced++;
    if (job_known[s] && job_state[s] == JOB_GAVE_UP && job_fails[s] != MAX_ATTEMPTS)
      fail($sformatf("sequence %0d gave up after %0d failures", s, job_fails[s]));

    // A page given up for space must really have had none of its kind
    if (job_known[s] && job_state[s] == JOB_NO_SPACE) begin
      if (job_programs[s] == 0 && job_tab[s].hdr.ptype != PT_SEAL) begin
        if (pool_left() != 0)
          fail($sformatf("sequence %0d completed unplaced with %0d pool pages left", s, pool_left()
               ));
      end else if (pool_left() + reserve_left() != 0)
        fail($sformatf(
             "sequence %0d completed unplaced with %0d pool and %0d reserve pages left",
             s,
             pool_left(),
             reserve_left()
             ));
    end
  end
  if (ev_prog_fail != fails_seen)
    fail($sformatf("%0d program-fail events for %0d failed programs", ev_prog_fail, fails_seen));
  if (ev_die_retired > count_bits(cfg.chan_enable) * int'(cfg.dies))
    fail($sformatf(
         "%0d die-retired events with %0d dies enabled",
         ev_die_retired,
         count_bits(
             cfg.chan_enable
         ) * int'(cfg.dies)
         ));
  if (ev_unplaced != 0 && ev_unplaced != unplaced)
    fail($sformatf("%0d page-unplaced events for %0d unplaced pages", ev_unplaced, unplaced));
  if (!fq_idle) fail("o_idle low after every job completed");
  if (int'(free_pages) != expected_free())
    fail($sformatf(
         "o_free_pages %0d at the end of the dump, expected %0d", free_pages, expected_free()));
  for (int c = 0; c < CHANNELS; c++) begin
    if (prog_wait[c].size() != 0 || sts_q[c].size() != 0)
      fail($sformatf("channel %0d still has work after the dump", c));
    for (int d = 0; d < MAX_DIES; d++)
    if (die_busy[c][d]) fail($sformatf("c%0d d%0d still busy after the dump", c, d));
  end
  for (int l = 0; l < LANES; l++)
    if (lane_active[l] || lane_hdr_q[l].size() != 0 || lane_rj_q[l].size() != 0)
      fail($sformatf("lane %0d still holds a page after the dump", l));
endtask

// Drives the modes of a dump and feeds the plan through the job source
task automatic start_dump(int data_pages, int journal_pages, int bitmap_pages, bit seal,
                          bit repeat_dump = 1'b0);
  if (case_stop) return;
  plan_dump(data_pages, journal_pages, bitmap_pages, seal);
  if (!repeat_dump) begin
    mode = MODE_FENCE;
    step();
  end
  mode = MODE_SHED;
  step();
  mode = MODE_QUIESCE;
  step();
  mode = MODE_DRAIN;
  source_on = 1'b1;
endtask

task automatic finish_dump(longint limit);
  wait_for(WAIT_DATA_ISSUED, limit);
  mode = MODE_JOURNAL;
  wait_for(WAIT_AT_SEAL, limit);
  mode = MODE_SEAL;
  wait_for(WAIT_ALL_DONE, limit);
  mode = MODE_SEALED;
  source_on = 1'b0;
  dump_end_checks();
endtask

task automatic run_dump(int data_pages, int journal_pages, int bitmap_pages, bit seal,
                        longint limit, bit repeat_dump = 1'b0);
  start_dump(data_pages, journal_pages, bitmap_pages, seal, repeat_dump);
  finish_dump(limit);
endtask

// Resume-side reads of every page the dump touched, plus erased ones
task automatic resume_reads(int limit_reads, longint limit);
  int keys[$];
  read_req_t request;
  if (case_stop) return;
  mode = MODE_IDLE;
  steps(2);
  mode = MODE_RESUME;
  foreach (store_fill[key]) keys.push_back(key);
  keys.shuffle();
  while (keys.size() > limit_reads) void'(keys.pop_back());
  for (int i = 0; i < 3; i++)
    keys.push_back(addr_key(below(CHANNELS), below(MAX_DIES), 4000 + i, below(8)));
  keys.shuffle();
  foreach (keys[i]) begin
    request.addr = flash_addr_t'(keys[i]);
    request.kind = read_kind_e'(below(3));
    rreq_q.push_back(request);
  end
  wait_for(WAIT_READS, limit);
  wait_for(WAIT_READ_IDLE, 64);
  mode = MODE_IDLE;
  steps(2);
endtask

function automatic int find_program(int seq, int nth);
  int count;
  count = 0;
  foreach (program_log_seq[i]) begin
    if (program_log_seq[i] == seq) begin
      if (count == nth) return program_log_addr[i];
      count++;
    end
  end
  return -1;
endfunction

// Placement order against the ring, allowing two lanes to swap a pair
function automatic void check_ring(int pages, int held);
  int ring[$];
  int expected[$];
  int start;
  int pointer;
  bit held_busy;
  ring_of(ring);
  if (place_die.size() < pages) begin
    fail($sformatf("only %0d of %0d pages placed", place_die.size(), pages));
    return;
  end
  start = -1;
  for (int s = 0; s < ring.size() && start < 0; s++) begin
    if (LANES == 1 ? ring[s] == place_die[0] : (ring[s] == place_die[0] || ring[s] == place_die[1]))
      start = s;
  end
  if (start < 0) begin
    fail($sformatf("first page on %s, outside the ring", die_text(place_die[0])));
    return;
  end

  // The rule: next enabled die after the last one, skipping the held die
  // once it has a program
  expected.push_back(ring[start]);
  pointer   = start;
  held_busy = ring[start] == held;
  while (expected.size() < pages) begin
    for (int j = 1; j <= ring.size(); j++) begin
      int candidate;
      candidate = ring[(pointer+j)%ring.size()];
      if (!(held_busy && candidate == held)) begin
        pointer = (pointer + j) % ring.size();
        expected.push_back(candidate);
        if (candidate == held) held_busy = 1'b1;
        break;
      end
    end
  end
  note($sformatf("ring of %0d dies, first page on %s", ring.size(), die_text(place_die[0])));
  for (int k = 0; k < pages; k++) begin
    bit match;
    if (LANES == 1) match = place_die[k] == expected[k];
    else begin
      int pair;
      pair = k - k % 2;
      match = pair + 1 < pages ?
          ((place_die[pair] == expected[pair] && place_die[pair+1] == expected[pair+1]) ||
           (place_die[pair] == expected[pair+1] && place_die[pair+1] == expected[pair])) :
          place_die[k] == expected[k];
    end
    if (!match) begin
      fail($sformatf(
           "page %0d (sequence %0d) placed on %s, round robin gives %s",
           k,
           place_seq[k],
           die_text(
               place_die[k]
           ),
           die_text(
               expected[k]
           )
           ));
      break;
    end
  end
endfunction

function automatic logic [MAX_CHANNELS-1:0] ring_channels();
  return CHANNELS == 8 ? MAX_CHANNELS'(16'b0000_0000_0010_0101) :
      MAX_CHANNELS'(16'b1000_0010_0001_1010);
endfunction

function automatic int count_bits(logic [MAX_CHANNELS-1:0] mask);
  return $countones(mask);
endfunction

function automatic int lowest_channel(logic [MAX_CHANNELS-1:0] mask, int skip);
  for (int c = 0; c < CHANNELS; c++) begin
    if (mask[c]) begin
      if (skip == 0) return c;
      skip--;
    end
  end
  return 0;
endfunction

// Window: an access in the first cycle after reset, then the whole layout
task automatic case_window();
  logic [31:0] data;
  int   counts   [CHANNELS][MAX_DIES];
  int   blocks   [CHANNELS][MAX_DIES][POOL_DEPTH];
  logic [31:0] reserves [RESERVES];
  case_begin("window");
  pace_full();
  rst_n = 1'b0;
  model_reset();
  steps(4);
  win_q.push_back('{write: 1'b1, word: WIN_COUNT_BASE + 5, data: 32'd3});
  wait_target = win_answers + 1;
  rst_n = 1'b1;
  drive_window();
  wait_for(WAIT_WINDOW, 20_000);
  note($sformatf(
       "write in the first cycle after reset accepted after %0d cycles", win_accept_latency));
  win_access(1'b0, WIN_COUNT_BASE + 5, '0, data);
  if (data[4:0] != 5'd3) fail($sformatf("count word read back %h after a write of 3", data));

  // Whole layout with random contents and random gaps
  pct_win = 60;
  for (int c = 0; c < CHANNELS && !case_stop; c++)
    for (int d = 0; d < MAX_DIES && !case_stop; d++) begin
      counts[c][d] = below(17);
      win_write_word(WIN_COUNT_BASE + c * MAX_DIES + d, 32'(counts[c][d]));
      for (int k = 0; k < POOL_DEPTH; k++) begin
        blocks[c][d][k] = below(4096);
        win_write_word((c * MAX_DIES + d) * POOL_DEPTH + k, 32'(blocks[c][d][k]));
      end
    end
  for (int r = 0; r < RESERVES; r++) begin
    reserves[r] = {1'(below(2)), 11'd0, 4'(below(CHANNELS)), 2'd0, 2'(below(4)), 12'(below(4096))};
    win_write_word(WIN_RESERVE_BASE + r, reserves[r]);
  end
  for (int c = 0; c < CHANNELS && !case_stop; c++)
    for (int d = 0; d < MAX_DIES && !case_stop; d++) begin
      win_access(1'b0, WIN_COUNT_BASE + c * MAX_DIES + d, '0, data);
      if (data != 32'(counts[c][d]))
        fail($sformatf("count of c%0d d%0d read %h, wrote %0d", c, d, data, counts[c][d]));
      for (int k = 0; k < POOL_DEPTH; k++) begin
        win_access(1'b0, (c * MAX_DIES + d) * POOL_DEPTH + k, '0, data);
        if (data != 32'(blocks[c][d][k]))
          fail($sformatf("block %0d of c%0d d%0d read %h, wrote %h", k, c, d, data, blocks[c][d][k]
               ));
      end
    end
  for (int r = 0; r < RESERVES; r++) begin
    win_access(1'b0, WIN_RESERVE_BASE + r, '0, data);
    if (data != reserves[r]) fail($sformatf("reserve %0d read %h, wrote %h", r, data, reserves[r]));
  end
  pct_win = 100;
  case_end();
endtask

// Pool check level for pools that are clearly valid or clearly not
task automatic pool_ok_step(string what, bit expected);
  pool_load();
  steps(POOL_SETTLE);
  if (pool_ok !== expected)
    fail($sformatf("o_pool_ok %b for %s, expected %b", pool_ok, what, expected));
  if (pool_settled !== 1'b1) fail($sformatf("o_pool_settled low for %s", what));
endtask

task automatic case_pool_ok();
  case_begin("pool_ok");
  reset_dut();
  pace_full();
  cfg_defaults();
  geometry(MAX_CHANNELS'((1 << CHANNELS) - 1), 4, 16);
  pool_clear();
  pool_ok_step("an empty pool", 1'b0);
  pool_count[0][0] = 1;
  pool_block[0][0][0] = 10;
  reserve_set(0, 1, 0, 20);
  reserve_set(1, 2, 0, 21);
  pool_ok_step("one block and two reserve blocks on different dies", 1'b1);
  reserve_set(1, 1, 0, 22);
  pool_ok_step("two reserve blocks on one die", 1'b0);
  res_valid[1] = 1'b0;
  pool_ok_step("one reserve block", 1'b0);
  reserve_set(1, 1, 1, 22);
  pool_ok_step("reserve blocks on two dies of one channel", 1'b1);
  pool_count[0][0] = 0;
  pool_ok_step("reserve blocks and no pool block", 1'b0);
  pool_count[0][0] = 1;
  reserve_set(2, 3, 2, 23);
  reserve_set(3, 0, 3, 24);
  pool_ok_step("four reserve blocks", 1'b1);
  pool_clear();
  pool_count[1][2] = 3;
  for (int k = 0; k < 3; k++) pool_block[1][2][k] = 30 + k;
  reserve_set(0, 2, 0, 40);
  reserve_set(1, 2, 0, 41);
  reserve_set(2, 3, 1, 42);
  pool_ok_step("two of three reserve blocks on one die", 1'b1);
  pool_count[1][2] = 16;
  for (int k = 0; k < 16; k++) pool_block[1][2][k] = 30 + k;
  pool_ok_step("a full list of 16 blocks", 1'b1);

  // Blocks and reserves that the enabled dies cannot use
  geometry(MAX_CHANNELS'(3), 2, 16);
  pool_clear();
  pool_count[2][0] = 2;
  pool_count[0][3] = 2;
  reserve_set(0, 0, 0, 50);
  reserve_set(1, 1, 1, 51);
  pool_ok_step("pool blocks only on disabled dies", 1'b0);
  pool_count[1][0] = 1;
  reserve_set(1, 2, 1, 51);
  pool_ok_step("one of two reserve blocks on a disabled channel", 1'b0);
  reserve_set(1, 1, 3, 51);
  pool_ok_step("one of two reserve blocks on a disabled die", 1'b0);
  reserve_set(1, 1, 1, 51);
  pool_ok_step("reserve blocks on two enabled dies", 1'b1);

  // The pool must hold the tag pages, the bitmap pages and one more page.
  // With one page a block, 20 KiB of bitmap takes two pages.
  cfg.bitmap_len = 32'(20 * 1024);
  geometry(MAX_CHANNELS'(3), 2, 1);
  pool_clear();
  reserve_set(0, 0, 0, 60);
  reserve_set(1, 1, 1, 61);
  pool_count[0][0] = TAG_PAGES + 3;
  for (int k = 0; k < TAG_PAGES + 3; k++) pool_block[0][0][k] = 70 + k;
  pool_ok_step("a pool of exactly the tag, bitmap and one more page", 1'b1);
  pool_count[0][0] = TAG_PAGES + 2;
  pool_ok_step("a pool one page short of the floor", 1'b0);
  pool_count[1][1] = 1;
  pool_block[1][1][0] = 90;
  pool_ok_step("the missing page on another die", 1'b1);
  cfg.bitmap_len = 32'(20 * 1024 + 16 * 1024);
  pool_ok_step("a bitmap one page longer", 1'b0);
  cfg.bitmap_len = 32'(16 * 1024);
  pool_ok_step("a bitmap of exactly one page", 1'b1);
  cfg_defaults();
  case_end();
endtask

// A count above 16 may be refused at ARM, but never walks past the 16
// entries of the list
task automatic case_count_above_16();
  case_begin("count_above_16");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(MAX_CHANNELS'(1), 2, 1);
  pool_clear();
  for (int d = 0; d < 2; d++) begin
    pool_count[0][d] = POOL_DEPTH;
    for (int k = 0; k < POOL_DEPTH; k++) pool_block[0][d][k] = 100 * (d + 1) + k;
  end
  reserve_set(0, 0, 0, 3000);
  reserve_set(1, 0, 1, 3001);
  pool_load();
  win_write_word(WIN_COUNT_BASE, 32'd20);
  steps(POOL_SETTLE);
  if (!pool_ok) note("o_pool_ok low for a count of 20, so the pool is refused at ARM");
  else begin
    note("o_pool_ok high for a count of 20, checking that the list stops at 16 blocks");
    arm();
    run_dump(2 * POOL_DEPTH - 1, 0, 0, 1'b1, 400_000);
    if (!case_stop && pool_left() != 0)
      fail($sformatf("%0d pool pages left after a dump sized to the whole pool", pool_left()));
  end
  case_end();
endtask

// A POOL_COUNT write between the pick of a die and its look. ARM sends every
// die to refill, and we sweep the write over that walk, so that one die
// flips between an empty list and one block while it is being looked at.
// a_look_current in psb_fq_die checks each look, and the case checks that
// the sweep hit the window and that every walk ends.
task automatic case_count_write_in_refill();
  localparam int TARGET_WORD = WIN_COUNT_BASE + 2;
  int turned_before;
  int turned;
  case_begin("count_write_in_refill");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(MAX_CHANNELS'(1), 4, 2);
  pool_clear();
  pool_fill(1);
  reserve_set(0, 0, 0, 3000);
  reserve_set(1, 0, 1, 3001);
  pool_load();
  turned_before = seen_turned_looks;

  for (int delay = 0; delay < 24 && !case_stop; delay++) begin
    for (int blocks = 0; blocks < 2 && !case_stop; blocks++) begin
      mode = MODE_IDLE;
      win_write_word(TARGET_WORD, 32'(blocks));
      mode = MODE_ARMED;
      steps(delay);
      win_write_word(TARGET_WORD, 32'(1 - blocks));
      steps(POOL_SETTLE);
      for (int d = 0; d < MAX_DIES; d++) begin
        if (dut.u_place.u_die.state_r[d] == psb_fq_pkg::DS_REFILL)
          fail($sformatf("c0 d%0d still waits for a block, write %0d cycles after ARM", d, delay));
      end
    end
  end
  turned = seen_turned_looks - turned_before;
  note($sformatf("%0d looks turned by a count write under them", turned));
  if (turned == 0) fail("no count write landed between a pick and its look");

  // a normal dump afterwards
  mode = MODE_IDLE;
  pool_fill(2);
  pool_load();
  arm();
  run_dump(10, 1, 1, 1'b1, 400_000);
  resume_reads(8, 200_000);
  case_end();
endtask

// Stops during resume reads. Slow channels keep reads waiting in their
// places, then the drop is raised at one of three moments: when a request is
// held off by a busy place, so it is taken during the drop; in the cycle
// after the read path loads a command, which must then never show; or at
// random. The second kind reads only trailers, because with one decoder a
// load can take thousands of cycles behind full reads. The reads commanded before must all arrive and o_read_idle must
// rise, and a read chain after the drop must work as usual.
task automatic case_read_drop();
  localparam int ROUNDS = 9;
  longint start;
  read_req_t request;
  int dropped_before;
  int takes_before;
  int hidden_before;
  case_begin("read_drop");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  dropped_before = seen_reads_dropped;
  takes_before = seen_drop_takes;
  hidden_before = seen_hidden_commands;
  mode = MODE_RESUME;

  for (int round = 0; round < ROUNDS && !case_stop; round++) begin
    pct_cmd  = round % 2 == 0 ? 5 : 40;
    read_min = 100;
    read_max = 600;
    for (int i = 0; i < 3 * CHANNELS * MAX_DIES; i++) begin
      request.addr = flash_addr_t'(addr_key(below(CHANNELS), below(MAX_DIES), 4000 + below(8),
                                            below(16)));
      request.kind = round % 3 == 1 ? RK_TRAILER : read_kind_e'(below(3));
      rreq_q.push_back(request);
    end
    steps(between(20, 600));

    // Registers only, because the read path's logic may not have settled
    // on this cycle's inputs yet when the case looks at it.
    start = cycle;
    case (round % 3)
      0:
      while (!(rreq_valid && !rreq_taken &&
               dut.u_read.place_valid_r[{rreq.addr.chan, rreq.addr.die}]) && cycle - start < 4000)
        step();
      1: while (!dut.u_read.cmd_fresh_r && cycle - start < 20_000) step();
      default: ;
    endcase

    // resume keeps an offered request up until it is taken, and asks no more
    read_drop = 1'b1;
    drop_commands = 0;
    if (rreq_valid && !rreq_taken) while (rreq_q.size() > 1) void'(rreq_q.pop_back());
    else rreq_q.delete();
    pct_cmd = 100;
    wait_for(WAIT_READS, 400_000);
    wait_for(WAIT_READ_IDLE, 64);
    steps(between(1, 20));
    read_drop = 1'b0;
  end

  note($sformatf("%0d reads dropped, %0d requests taken and dropped, %0d loaded commands hidden",
                 seen_reads_dropped - dropped_before, seen_drop_takes - takes_before,
                 seen_hidden_commands - hidden_before));
  if (!case_stop && (seen_reads_dropped == dropped_before || seen_drop_takes == takes_before ||
                     seen_hidden_commands == hidden_before))
    fail("a drop moment was not reached");

  pace_full();
  resume_reads(8, 200_000);
  case_end();
endtask

// Reads beside a dump, on dies that the dump does not use. Placement checks
// a channel from a copy of its state one cycle old, and psb_fq holds reads
// back in the cycle before a program can go out. We time each read so that
// it reaches the read path's command register as placement picks a die, on
// the one channel that the dump uses. a_chan_current in psb_fq_place checks
// every program, and the case checks that the reads met the hold.
task automatic case_reads_beside_dump();
  localparam int READS = 24;
  int held_before;
  int hits_before;
  longint start;
  read_req_t request;
  case_begin("reads_beside_dump");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(MAX_CHANNELS'(1), 2, 8);
  pool_clear();
  pool_fill(4);
  reserve_set(0, 0, 0, 3000);
  reserve_set(1, 0, 1, 3001);
  pool_load();
  arm();
  held_before = seen_held_reads;
  hits_before = seen_held_read_hits;

  // The read path shows a command two cycles after it takes the request. A
  // read offered in the cycle before the dispatcher enters D_MASK is
  // therefore shown in D_PICK and held there, if a die is free to be picked
  // and the lane may use the channel. The request is offered at once rather
  // than by the next drive.
  start_dump(2 * READS, 1, 1, 1'b1);
  for (int k = 0; k < READS && !case_stop; k++) begin
    start = cycle;
    while (!case_stop && !(dut.u_place.disp_state_r.name() == "D_IDLE" &&
                           dut.u_place.disp_state_nxt.name() == "D_MASK" &&
                           dut.u_place.free_pool != '0 &&
                           dut.u_place.i_chan_ok[dut.u_place.lane_pick][0])) begin
      step();
      if (cycle - start > 100_000) begin
        fail($sformatf("read %0d: no placement started within 100000 cycles", k));
        case_stop = 1'b1;
      end
    end
    request.addr = flash_addr_t'(addr_key(0, 2 + k % 2, 4000 + k / 16, k % 16 / 2));
    request.kind = RK_TRAILER;
    rreq_q.push_back(request);
    if (!rreq_valid && rreq_q.size() == 1) begin
      rreq_valid = 1'b1;
      rreq_taken = 1'b0;
      rreq       = request;
    end
    step();
  end
  wait_for(WAIT_READS, 400_000);
  finish_dump(600_000);

  note($sformatf("%0d reads held for a program, %0d of them on the channel it took",
                 seen_held_reads - held_before, seen_held_read_hits - hits_before));
  if (!case_stop && seen_held_read_hits == hits_before)
    fail("no read was held on the channel of the next program");
  resume_reads(8, 200_000);
  case_end();
endtask

// Pool lists on disabled dies must not count or be used
task automatic case_disabled_pool();
  case_begin("disabled_pool");
  reset_dut();
  pace_full();
  no_failures();
  fail_percent = 5;
  fail_fill_random = 1'b1;
  cfg_defaults();
  geometry(MAX_CHANNELS'(1 << (CHANNELS - 1)) | MAX_CHANNELS'(2), 4, 4);
  pool_clear();
  for (int c = 0; c < CHANNELS; c++)
    for (int d = 0; d < MAX_DIES; d++) begin
      pool_count[c][d] = 2;
      for (int k = 0; k < 2; k++) pool_block[c][d][k] = 100 + 40 * k + below(40);
    end
  geometry(MAX_CHANNELS'(1 << (CHANNELS - 1)) | MAX_CHANNELS'(2), 2, 4);
  reserve_set(0, 1, 0, 3000);
  reserve_set(1, CHANNELS - 1, 1, 3001);
  reserve_set(2, 0, 0, 3002);
  reserve_set(3, 1, 3, 3003);
  pool_load();
  arm();
  run_dump(20, 1, 1, 1'b1, 1_000_000);
  resume_reads(8, 300_000);
  case_end();
endtask

// Round robin with every die idle when its turn comes
task automatic case_ring();
  int pages;
  int ring  [$];
  case_begin("ring");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(ring_channels(), 2, 4);
  pool_clear();
  pool_fill(2);
  reserve_set(0, lowest_channel(cfg.chan_enable, 0), 0, 3000);
  reserve_set(1, lowest_channel(cfg.chan_enable, 1), 1, 3001);
  pool_load();
  ring_of(ring);
  pages = 2 * ring.size();
  arm();
  run_dump(pages, 0, 0, 1'b1, 400_000);
  if (!case_stop) check_ring(pages, -1);
  case_end();
endtask

// Round robin skips a die whose program is still in flight
task automatic case_busy_skip();
  int pages;
  int ring  [$];
  int held;
  case_begin("busy_skip");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(ring_channels(), 2, 4);
  pool_clear();
  pool_fill(3);
  reserve_set(0, lowest_channel(cfg.chan_enable, 0), 0, 3000);
  reserve_set(1, lowest_channel(cfg.chan_enable, 1), 1, 3001);
  pool_load();
  ring_of(ring);
  pages = 2 * ring.size() + 2;
  held = ring[1];
  hold_die[held/MAX_DIES][held%MAX_DIES] = 1'b1;
  arm();
  plan_dump(pages, 0, 0, 1'b1);
  mode = MODE_DRAIN;
  source_on = 1'b1;
  begin
    longint start;
    start = cycle;
    while (place_die.size() < pages && cycle - start < 400_000) step();
  end
  check_ring(pages, held);
  hold_die[held/MAX_DIES][held%MAX_DIES] = 1'b0;
  wait_for(WAIT_ALL_DONE, 400_000);
  mode = MODE_SEALED;
  dump_end_checks();
  case_end();
endtask

// Free pages step down per accepted job, then follow placement
task automatic case_free_steps();
  int accepted;
  int programs;
  case_begin("free_steps");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(two_channels(), 2, 4);
  pool_clear();
  pool_fill(2);
  reserve_set(0, 0, 1, 3000);
  reserve_set(1, 1, 0, 3001);
  pool_load();
  arm();
  fail_first[2] = 1;
  pct_lane_job = 0;
  pct_rd_job = 0;
  plan_dump(6, 0, 0, 1'b1);
  mode = MODE_DRAIN;
  source_on = 1'b1;
  for (int k = 1; k <= 6 && !case_stop; k++) begin
    longint start;
    source_limit = k;
    start = cycle;
    while (jobs_accepted < k && cycle - start < 400) step();
    if (jobs_accepted < k) begin
      note($sformatf("fq holds job %0d while the lanes take nothing", k));
      break;
    end
    steps(FREE_SETTLE + DATA_GAP);
    if (int'(free_pages) != total_pool - k)
      fail($sformatf(
           "o_free_pages %0d after %0d jobs with nothing placed, expected %0d",
           free_pages,
           k,
           total_pool - k
           ));
  end
  accepted = jobs_accepted;
  note($sformatf("%0d jobs accepted with the lanes stalled", accepted));
  source_limit = -1;
  pct_lane_job = 100;
  pct_rd_job   = 100;
  wait_for(WAIT_AT_SEAL, 200_000);
  wait_for(WAIT_ALL_DONE, 200_000);
  mode = MODE_SEALED;
  dump_end_checks();
  programs = 0;
  for (int s = 0; s < next_seq; s++) programs += job_programs[s];
  note($sformatf("%0d programs, %0d pool pages left", programs, pool_left()));
  case_end();
endtask

// Directed case 1: the seal fails once and leaves a damaged copy
task automatic dump_setup_small(int blocks, int pages);
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(two_channels(), 2, pages);
  pool_clear();
  pool_fill(blocks);
  reserve_set(0, 0, 1, 3000);
  reserve_set(1, 1, 0, 3001);
  pool_load();
endtask

task automatic case_seal_retarget();
  int first;
  case_begin("d1_seal_retarget");
  dump_setup_small(2, 4);
  fail_seal = 1;
  fail_fill = FILL_DAMAGED;
  arm();
  run_dump(4, 1, 1, 1'b1, 300_000);
  if (!case_stop) begin
    first = find_program(seal_seq, 0);
    if (job_programs[seal_seq] != 2 || job_state[seal_seq] != JOB_PLACED)
      fail($sformatf(
           "seal programmed %0d times, state %s", job_programs[seal_seq], job_state[seal_seq].name()
           ));
    else if (first < 0 || store_fill[first] != FILL_DAMAGED || job_addr[seal_seq] == first)
      fail("seal retarget does not sit apart from the damaged copy");
    else
      note($sformatf(
           "damaged copy at %s, seal completed at %s",
           addr_text(
               first
           ),
           addr_text(
               job_addr[seal_seq]
           )
           ));
  end
  resume_reads(16, 200_000);
  case_end();
endtask

// Directed case 2: three seal failures then a good copy, and four failures
task automatic case_seal_three_fails();
  case_begin("d2_seal_three_fails");
  dump_setup_small(3, 4);
  fail_seal = 3;
  fail_fill = FILL_DAMAGED;
  arm();
  run_dump(4, 0, 1, 1'b1, 400_000);
  if (!case_stop && (job_programs[seal_seq] != 4 || job_state[seal_seq] != JOB_PLACED))
    fail($sformatf(
         "seal programmed %0d times, state %s", job_programs[seal_seq], job_state[seal_seq].name()
         ));
  resume_reads(8, 200_000);
  case_end();
endtask

task automatic case_seal_four_fails();
  case_begin("d2_seal_four_fails");
  dump_setup_small(3, 4);
  fail_seal = 4;
  fail_fill = FILL_DAMAGED;
  arm();
  run_dump(4, 0, 0, 1'b1, 400_000);
  steps(5000);
  if (!case_stop && (job_programs[seal_seq] != 4 || job_state[seal_seq] != JOB_GAVE_UP))
    fail($sformatf(
         "seal programmed %0d times, state %s", job_programs[seal_seq], job_state[seal_seq].name()
         ));
  if (!fq_idle) fail("o_idle low after the seal gave up");
  case_end();
endtask

// Directed case 3: a failed page reads back erased and the die moves on
task automatic case_fail_erased_next_block(bit last_page);
  int failed_key;
  int die;
  int after[$];
  int seq;
  case_begin(last_page ? "d3_fail_last_page" : "d3_fail_first_page");
  dump_setup_small(3, 4);
  failed_key = addr_key(0, 0, pool_block[0][0][0], last_page ? 3 : 0);
  fail_addr[failed_key] = 1'b1;
  fail_fill = FILL_ERASED;
  arm();
  run_dump(28, 0, 0, 1'b1, 600_000);
  if (!case_stop) begin
    die = 0;
    seq = -1;
    foreach (program_log_addr[i]) begin
      if (seq >= 0 && program_log_die[i] == die) after.push_back(program_log_addr[i]);
      if (program_log_addr[i] == failed_key) seq = program_log_seq[i];
    end
    if (seq < 0) fail($sformatf("no program at %s", addr_text(failed_key)));
    else if (after.size() < 2)
      fail($sformatf(
           "only %0d programs on c0 d0 after the failure, the case shows nothing", after.size()));
    else begin
      if (after[0] != addr_key(
              0, 0, pool_block[0][0][1], 0
          ) || after[1] != addr_key(
              0, 0, pool_block[0][0][1], 1
          ))
        fail($sformatf(
             "after the failure c0 d0 programmed %s then %s",
             addr_text(
                 after[0]
             ),
             addr_text(
                 after[1]
             )
             ));
      if (job_state[seq] != JOB_PLACED || job_addr[seq] == failed_key)
        fail($sformatf("sequence %0d not placed again after its failure", seq));
      else
        note($sformatf(
             "sequence %0d failed at %s, placed at %s, die went on at %s",
             seq,
             addr_text(
                 failed_key
             ),
             addr_text(
                 job_addr[seq]
             ),
             addr_text(
                 after[0]
             )
             ));
    end
  end
  resume_reads(12, 300_000);
  case_end();
endtask

// Directed case 4: a page fails four times, later pages are skipped for
// space and the seal lands on a reserve block
task automatic case_unplaced_seal_on_reserve();
  case_begin("d4_unplaced_seal_on_reserve");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(two_channels(), 2, 2);
  pool_clear();
  pool_count[0][0] = 1;
  pool_block[0][0][0] = 200;
  reserve_set(0, 0, 0, 3000);
  reserve_set(1, 1, 0, 3001);
  reserve_set(2, 0, 1, 3002);
  reserve_set(3, 1, 1, 3003);
  pool_load();
  fail_first[0] = 4;
  fail_fill = FILL_DAMAGED;
  arm();
  run_dump(10, 0, 0, 1'b1, 400_000);
  if (!case_stop) begin
    if (job_state[0] != JOB_GAVE_UP || job_programs[0] != 4)
      fail($sformatf(
           "sequence 0 programmed %0d times, state %s", job_programs[0], job_state[0].name()));
    if (data_skipped == 0) fail("no data page was skipped for space");
    if (seal_seq < 0 || job_state[seal_seq] != JOB_PLACED || !is_reserve_addr(job_addr[seal_seq]))
      fail($sformatf(
           "seal state %s at %s, expected placed on a reserve block",
           seal_seq < 0 ? "none" : job_state[seal_seq].name(),
           seal_seq < 0 ? "-" : addr_text(
               job_addr[seal_seq]
           )
           ));
    else
      note($sformatf(
           "%0d data pages issued, %0d skipped, seal at %s",
           data_issued,
           data_skipped,
           addr_text(
               job_addr[seal_seq]
           )
           ));
  end
  resume_reads(12, 200_000);
  case_end();
endtask

// Tag pages and the seal take a reserve block only once the ordinary pool is
// used up. One die has a pool block of two pages and three dies hold only a
// reserve block, so the first tag page must wait for the pool die rather
// than go to an idle reserve die.
task automatic case_tags_on_reserve();
  int on_reserve;
  int tag_first;
  case_begin("tags_on_reserve");
  reset_dut();
  pace_full();
  no_failures();
  cfg_defaults();
  geometry(two_channels(), 2, 2);
  pool_clear();
  pool_count[0][0] = 1;
  pool_block[0][0][0] = 210;
  reserve_set(0, 0, 0, 3010);
  reserve_set(1, 1, 0, 3011);
  reserve_set(2, 0, 1, 3012);
  reserve_set(3, 1, 1, 3013);
  pool_load();
  arm();
  plan_tags = TAG_PAGES;
  run_dump(2, 0, 1, 1'b1, 600_000);
  if (!case_stop) begin
    on_reserve = 0;
    tag_first  = -1;
    for (int s = 0; s < next_seq; s++) begin
      if (job_tab[s].hdr.ptype == PT_TAG && tag_first < 0) tag_first = s;
      if (job_state[s] != JOB_PLACED)
        fail($sformatf(
             "sequence %0d (type %0d) ended in state %s",
             s,
             job_tab[s].hdr.ptype,
             job_state[s].name()
             ));
      else if (job_tab[s].hdr.ptype == PT_TAG && is_reserve_addr(job_addr[s])) on_reserve++;
    end
    if (data_issued != 0) fail($sformatf("%0d data pages issued with no room", data_issued));
    if (tag_first < 0 || is_reserve_addr(job_addr[tag_first]))
      fail("the first tag page did not take the last pool page");
    if (on_reserve != TAG_PAGES - 1)
      fail($sformatf(
           "%0d of %0d tag pages on reserve blocks, expected %0d",
           on_reserve,
           TAG_PAGES,
           TAG_PAGES - 1
           ));
    if (seal_seq < 0 || !is_reserve_addr(job_addr[seal_seq]))
      fail("the seal did not go to a reserve block");
  end
  case_end();
endtask

// Directed case 5: statuses held back, one of them a failure. The seal
// must wait for the retarget, which needs o_idle low until then.
task automatic case_held_statuses();
  longint start;
  case_begin("d5_held_statuses");
  dump_setup_small(2, 4);
  fail_first[1] = 1;
  arm();
  plan_dump(6, 0, 0, 1'b1);
  hold_all = 1'b1;
  mode = MODE_DRAIN;
  source_on = 1'b1;
  start = cycle;
  while (place_die.size() < 4 && cycle - start < 100_000) step();
  steps(20_000);
  if (jobs_accepted > 6 || (seal_seq >= 0 && job_known[seal_seq]))
    fail("seal accepted while statuses were held");
  hold_all = 1'b0;
  wait_for(WAIT_ALL_DONE, 300_000);
  mode = MODE_SEALED;
  dump_end_checks();
  if (!case_stop) begin
    if (job_programs[1] != 2 || job_state[1] != JOB_PLACED)
      fail($sformatf(
           "sequence 1 programmed %0d times, state %s", job_programs[1], job_state[1].name()));
    else if (seal_seq < 0 || job_place_cycle[seal_seq] <= job_status_cycle[1])
      fail("seal program programs the retarget completed");
  end
  case_end();
endtask

// Small pools with frequent failures, so dies retire and pages run out of
// space. Every dump must still end.
task automatic case_exhaust();
  for (int round = 0; round < 3; round++) begin
    int first;
    int second;
    int total;
    case_begin($sformatf("exhaust_%0d", round));
    if (round == 0) reset_dut();
    pace_random();
    no_failures();
    fail_percent = 25;
    fail_fill_random = 1'b1;
    cfg_defaults();
    first  = below(CHANNELS);
    second = (first + 1 + below(CHANNELS - 1)) % CHANNELS;
    geometry(MAX_CHANNELS'((1 << first) | (1 << second)), 2, between(2, 3));
    pool_clear();
    total = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int d = 0; d < 2; d++)
    if (die_enabled(c, d)) begin
      pool_count[c][d] = below(3);
      for (int k = 0; k < pool_count[c][d]; k++) pool_block[c][d][k] = 100 + 40 * k + below(40);
      total += pool_count[c][d];
    end
    if (total == 0) begin
      pool_count[first][0] = 1;
      pool_block[first][0][0] = 150;
    end
    reserve_set(0, first, 0, 3000);
    reserve_set(1, second, 1, 3001);
    if (chance(50)) reserve_set(2, second, 0, 3002);
    pool_load();
    arm();
    run_dump(16, 2, 1, 1'b1, 1_500_000);
    note($sformatf(
         "%0d data pages issued, %0d skipped, %0d failed programs, seal %s",
         data_issued,
         data_skipped,
         fails_seen,
         seal_seq < 0 ? "none" : job_state[seal_seq].name()
         ));
    resume_reads(10, 400_000);
    case_end();
  end
endtask

// Random geometry and pool on the enabled dies
function automatic void random_geometry();
  logic [MAX_CHANNELS-1:0] channels;
  int dies;
  int total;
  int placed;
  int picks;
  channels = '0;
  picks = between(1, CHANNELS < 6 ? CHANNELS : 6);
  for (int i = 0; i < picks; i++) channels[below(CHANNELS)] = 1'b1;
  dies = between(1, 4);
  geometry(channels, dies, between(2, 6));
  pool_clear();
  total = 0;
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++)
  if (die_enabled(c, d)) begin
    pool_count[c][d] = below(4);
    for (int k = 0; k < pool_count[c][d]; k++) pool_block[c][d][k] = 100 + 40 * k + below(40);
    total += pool_count[c][d];
  end
  if (total == 0) begin
    pool_count[lowest_channel(channels, 0)][0] = 2;
    pool_block[lowest_channel(channels, 0)][0][0] = 120;
    pool_block[lowest_channel(channels, 0)][0][1] = 170;
  end

  // Reserve blocks on distinct enabled dies, two at least
  placed = 0;
  for (int attempt = 0; attempt < 64 && placed < 4; attempt++) begin
    int chan;
    int die;
    bit taken;
    chan  = lowest_channel(channels, below(count_bits(channels)));
    die   = below(dies);
    taken = 1'b0;
    for (int r = 0; r < placed; r++) if (res_chan[r] == chan && res_die[r] == die) taken = 1'b1;
    if (!taken && (placed < 2 || chance(50))) begin
      reserve_set(placed, chan, die, 3000 + placed);
      placed++;
    end
  end
  if (placed < 2) begin
    geometry(channels, dies < 2 ? 2 : dies, int'(cfg.pages_per_block));
    reserve_set(0, lowest_channel(channels, 0), 0, 3000);
    reserve_set(1, lowest_channel(channels, 0), 1, 3001);
  end
endfunction

// Mid-traffic reset, an access in the first cycle after it, and a full dump
task automatic case_reset_traffic();
  longint start;
  logic [31:0] data;
  case_begin("reset_traffic");
  reset_dut();
  pace_random();
  no_failures();
  fail_percent = 5;
  fail_fill_random = 1'b1;
  cfg_defaults();
  random_geometry();
  pool_load();
  arm();
  plan_dump(30, 1, 1, 1'b1);
  mode = MODE_DRAIN;
  source_on = 1'b1;
  start = cycle;
  while (place_die.size() < 3 && cycle - start < 200_000) step();
  steps(below(3000));
  note($sformatf("reset with %0d jobs accepted and %0d placed", jobs_accepted, place_die.size()));

  rst_n = 1'b0;
  model_reset();
  mode = MODE_IDLE;
  steps(3);
  win_q.push_back('{write: 1'b1, word: WIN_RESERVE_BASE + 3, data: 32'h8000_0000});
  wait_target = win_answers + 1;
  rst_n = 1'b1;
  drive_window();
  wait_for(WAIT_WINDOW, 20_000);
  win_access(1'b0, WIN_RESERVE_BASE + 3, '0, data);
  if (data != 32'h8000_0000) fail($sformatf("reserve word read back %h after reset", data));

  pool_load();
  steps(POOL_SETTLE);
  arm();
  run_dump(20, 1, 1, 1'b1, 1_500_000);
  resume_reads(16, 400_000);

  // Reset with reads on their way to the decoders, then a fresh batch
  if (!case_stop) begin
    read_req_t request;
    int keys[$];
    int first;
    mode = MODE_RESUME;
    foreach (store_fill[key]) keys.push_back(key);
    keys.shuffle();
    for (int i = 0; i < 8 && i < keys.size(); i++) begin
      request.addr = flash_addr_t'(keys[i]);
      request.kind = read_kind_e'(i % 3);
      rreq_q.push_back(request);
    end
    start = cycle;
    first = reads_delivered;
    while (reads_delivered < first + 2 && cycle - start < 200_000) step();
    steps(below(1500));
    note($sformatf("reset with %0d of 8 reads delivered", reads_delivered - first));
    reset_dut();
    mode = MODE_RESUME;
    for (int i = 0; i < 6 && i < keys.size(); i++) begin
      request.addr = flash_addr_t'(keys[keys.size()-1-i]);
      request.kind = i % 2 == 0 ? RK_TRAILER : RK_PAGE;
      rreq_q.push_back(request);
    end
    wait_for(WAIT_READS, 400_000);
    wait_for(WAIT_READ_IDLE, 64);
    mode = MODE_IDLE;
  end
  case_end();
endtask

// Completions held back for a long stretch in the middle of a dump
task automatic case_done_stall();
  case_begin("done_stall");
  dump_setup_small(3, 4);
  fail_first[2] = 1;
  fail_first[5] = 1;
  fail_fill_random = 1'b1;
  arm();
  pct_done = 0;
  start_dump(20, 1, 0, 1'b1);
  steps(60_000);
  pct_done = 100;
  finish_dump(800_000);
  case_end();
endtask

// Every sequence number of the build, the whole pool depth on every die
task automatic case_long_wide();
  case_begin("long_wide");
  reset_dut();
  pace_full();
  pct_lane_beat = 95;
  pct_fw = 95;
  pct_done = 80;
  prog_min = 300;
  prog_max = 2000;
  no_failures();
  fail_percent = 1;
  fail_fill_random = 1'b1;
  cfg_defaults();
  geometry(MAX_CHANNELS'((1 << CHANNELS) - 1), 4, CHANNELS == 8 ? 2 : 3);
  pool_clear();
  pool_fill(POOL_DEPTH);
  reserve_set(0, 0, 0, 3000);
  reserve_set(1, CHANNELS - 1, 3, 3001);
  reserve_set(2, 1, 1, 3002);
  reserve_set(3, 2, 2, 3003);
  pool_load();
  arm();
  run_dump(MAX_PAGES - 4, 2, 1, 1'b1, 12_000_000);
  note($sformatf("%0d pages, %0d failures, last sequence %0d", next_seq, fails_seen, next_seq - 1));
  if (!case_stop && next_seq != MAX_PAGES)
    fail($sformatf("%0d pages issued, the plan had %0d", next_seq, MAX_PAGES));
  resume_reads(24, 1_000_000);
  case_end();
endtask

// Large blocks on one channel, so page numbers pass 255
task automatic case_long_deep();
  case_begin("long_deep");
  reset_dut();
  pace_full();
  prog_min = 300;
  prog_max = 600;
  no_failures();
  cfg_defaults();
  geometry(MAX_CHANNELS'(1 << (CHANNELS - 1)), 2, 512);
  pool_clear();
  pool_count[CHANNELS-1][0] = 1;
  pool_block[CHANNELS-1][0][0] = 4095;
  pool_count[CHANNELS-1][1] = 1;
  pool_block[CHANNELS-1][1][0] = 2048;
  reserve_set(0, CHANNELS - 1, 0, 4000);
  reserve_set(1, CHANNELS - 1, 1, 4001);
  pool_load();
  arm();
  run_dump(600, 1, 1, 1'b1, 6_000_000);
  note($sformatf(
       "%0d pages, die cursors at page %0d and %0d",
       next_seq,
       cur_page[CHANNELS-1][0],
       cur_page[CHANNELS-1][1]
       ));
  resume_reads(12, 600_000);
  case_end();
endtask

// Random dumps, back to back with and without reset, some with a repeat dump
task automatic case_random(int dumps);
  for (int round = 0; round < dumps; round++) begin
    int data_pages;
    int budget;
    case_begin($sformatf("random_%0d", round));
    if (round == 0 || chance(50)) begin
      reset_dut();
      cfg_defaults();
      random_geometry();
      pool_load();
    end else if (chance(50)) begin
      random_geometry();
      pool_load();
    end
    dump_generation = 32'(round + 1);
    pace_random();
    no_failures();
    fail_percent = between(0, 8);
    fail_fill_random = 1'b1;
    arm();
    budget = 0;
    for (int c = 0; c < CHANNELS; c++)
    for (int d = 0; d < MAX_DIES; d++) if (die_enabled(c, d)) budget += pool_count[c][d] * ppb;
    data_pages = between(1, budget < 36 ? budget : 36);
    plan_tags  = chance(50) ? TAG_PAGES : 0;
    run_dump(data_pages, below(3), below(2), 1'b1, 3_000_000);
    note($sformatf(
         "%0d dies, %0d pages a block, %0d pool pages: %0d data pages, %0d skipped, %0d failures",
         count_bits(
             cfg.chan_enable
         ) * int'(cfg.dies),
         ppb,
         total_pool,
         data_issued,
         data_skipped,
         fails_seen
         ));
    if (chance(40) && !case_stop) begin
      dump_clear();
      dump_generation++;
      run_dump(between(1, 8), 1, 0, 1'b1, 2_000_000, 1'b1);
      note($sformatf("repeat dump: %0d data pages, %0d skipped", data_issued, data_skipped));
    end
    resume_reads(12, 600_000);
    case_end();
  end
endtask
