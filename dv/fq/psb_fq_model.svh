// Models and checks of the flash queue testbench, included in tb_psb_fq

// Configuration and pacing
function automatic void cfg_defaults();
  cfg                 = '0;
  cfg.pg_enable       = 2'b11;
  cfg.fault_window    = 16'd32;
  cfg.debounce_window = 16'd32;
  cfg.iir_shift       = 4'd2;
  cfg.v_dropout       = 12'd1024;
  cfg.cap_coeff       = 16'd256;
  cfg.stale_timeout   = 16'd4096;
  cfg.health_pulse    = 16'd256;
  cfg.health_settle   = 16'd64;
  cfg.health_current  = 16'd256;
  cfg.cap_max         = 16'hFFFF;
  cfg.shed_budget     = 32'd65536;
  cfg.quiesce_budget  = 32'd65536;
  cfg.drain_budget    = 32'd4194304;
  cfg.journal_budget  = 32'd1048576;
  cfg.seal_budget     = 32'd1048576;
  cfg.shed_mask       = 8'hFF;
  cfg.generation      = 32'd1;
  cfg.chan_enable     = MAX_CHANNELS'((1 << CHANNELS) - 1);
  cfg.dies            = 3'(DIES);
  cfg.pages_per_block = 10'd64;
  cfg.journal_base    = 40'h01_0000_0000;
  cfg.journal_size    = 32'h0010_0000;
  cfg.bitmap_base     = 40'h01_0010_0000;
  cfg.gen_max         = 32'hFFFF_FFFF;
endfunction

function automatic void pace_full();
  pct_job       = 100;
  pct_done      = 100;
  pct_lane_job  = 100;
  pct_rd_job    = 100;
  pct_lane_beat = 100;
  pct_cmd       = 100;
  pct_sts       = 100;
  pct_fw        = 100;
  pct_fr        = 100;
  pct_rreq      = 100;
  pct_dec       = 100;
  pct_win       = 100;
  prog_min      = 300;
  prog_max      = 400;
  read_min      = 20;
  read_max      = 40;
endfunction

function automatic void pace_random();
  pct_job       = between(30, 100);
  pct_done      = between(20, 100);
  pct_lane_job  = between(20, 100);
  pct_rd_job    = between(20, 100);
  pct_lane_beat = between(60, 100);
  pct_cmd       = between(30, 100);
  pct_sts       = between(30, 100);
  pct_fw        = between(60, 100);
  pct_fr        = between(50, 100);
  pct_rreq      = between(30, 100);
  pct_dec       = between(40, 100);
  pct_win       = between(30, 100);
  prog_min      = between(200, 3000);
  prog_max      = prog_min + between(0, 6000);
  read_min      = between(10, 200);
  read_max      = read_min + between(0, 300);
endfunction

function automatic void no_failures();
  fail_percent = 0;
  fail_fill_random = 1'b0;
  fail_fill = FILL_ERASED;
  fail_seal = 0;
  fail_addr.delete();
  for (int s = 0; s < MAX_PAGES; s++) fail_first[s] = 0;
endfunction

function automatic bit die_enabled(int chan, int die);
  return cfg.chan_enable[chan] && die < int'(cfg.dies);
endfunction

function automatic int die_pool_left(int chan, int die);
  int left;
  left = (pool_count[chan][die] - cur_index[chan][die]) * ppb - cur_page[chan][die];
  return left > 0 ? left : 0;
endfunction

function automatic int pool_left();
  int total;
  total = 0;
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++) if (die_enabled(c, d)) total += die_pool_left(c, d);
  return total;
endfunction

function automatic int reserve_left();
  int total;
  total = 0;
  for (int r = 0; r < RESERVES; r++)
  if (res_valid[r] && !res_dead[r] && die_enabled(res_chan[r], res_die[r]))
    total += ppb - res_next[r];
  return total;
endfunction

function automatic int expected_free();
  int value;
  value = pool_left() - waiting_count;
  return value > 0 ? value : 0;
endfunction

// Ring of enabled dies, channel first
function automatic void ring_of(ref int ring[$]);
  ring.delete();
  for (int d = 0; d < int'(cfg.dies); d++)
  for (int c = 0; c < CHANNELS; c++) if (cfg.chan_enable[c]) ring.push_back(c * MAX_DIES + d);
endfunction

function automatic string die_text(int index);
  return $sformatf("c%0d d%0d", index / MAX_DIES, index % MAX_DIES);
endfunction

// State cleared at reset. The page store stays, as flash does.
function automatic void model_reset();
  for (int c = 0; c < CHANNELS; c++) begin
    for (int d = 0; d < MAX_DIES; d++) begin
      die_busy[c][d] = 1'b0;
      die_programming[c][d] = 1'b0;
      hold_die[c][d] = 1'b0;
    end
    prog_wait[c].delete();
    read_q[c].delete();
    sts_q[c].delete();
    read_pending[c].delete();
    sts_taken[c] = 1'b0;
    fr_taken[c] = 1'b0;
    prev_cmd_hold[c] = 1'b0;
    prev_fw_hold[c] = 1'b0;
  end
  hold_all = 1'b0;
  for (int l = 0; l < LANES; l++) begin
    lane_hdr_q[l].delete();
    lane_rj_q[l].delete();
    lane_active[l] = 1'b0;
    lane_beat[l] = 0;
    lane_taken[l] = 1'b0;
    prev_lane_job_hold[l] = 1'b0;
    prev_rd_job_hold[l] = 1'b0;
  end
  full_q.delete();
  trailer_q.delete();
  for (int k = 0; k < DECODERS; k++) begin
    full_busy[k] = 1'b0;
    trailer_busy[k] = 1'b0;
    kind_q[k].delete();
    cw_open[k] = 1'b0;
    prev_dec_hold[k] = 1'b0;
  end
  prev_done_hold = 1'b0;
  rreq_q.delete();
  rreq_taken = 1'b0;
  reads_accepted = 0;
  reads_delivered = 0;
  read_status_open = 0;
  req_open.delete();
  read_idle_reported = 1'b0;
  reads_dropped = 0;
  drop_commands = 0;
  prev_rcmd_hold = 1'b0;
  read_drop = 1'b0;
  win_q.delete();
  win_taken = 1'b0;
  win_outstanding = 0;
  win_busy = 1'b0;
  plan_q.delete();
  job_taken = 1'b0;
  source_on = 1'b0;
  source_limit = -1;
  free_check_on = 1'b0;
  idle_check_on = 1'b0;
  abandon_pending = 1'b0;
  unknown_programs = 0;
  dump_clear();

  job_valid = 1'b0;
  done_ready = 1'b0;
  lane_job_ready = '0;
  rd_job_ready = '0;
  lane_pg_valid = '0;
  lane_pg_last = '0;
  fc_cmd_ready = '0;
  fc_sts_valid = '0;
  fw_ready = '0;
  fr_valid = '0;
  fr_last = '0;
  rreq_valid = 1'b0;
  dec_ready = '0;
  dec_kind_ready = '0;
  win_valid = 1'b0;
endfunction

// Per-dump job state. Cursors are left alone, so a repeat dump goes on
// from where the last one stopped.
function automatic void dump_clear();
  for (int s = 0; s < MAX_PAGES; s++) begin
    job_known[s] = 1'b0;
    job_headers[s] = 0;
    job_programs[s] = 0;
    job_fails[s] = 0;
    job_dones[s] = 0;
    job_addr[s] = -1;
  end
  jobs_accepted = 0;
  dones_seen = 0;
  waiting_count = 0;
  retarget_count = 0;
  active_jobs = 0;
  last_change = cycle;
  last_accept = -100;
  increase_cycle = -100;
  free_reported_seen = -1;
  free_reported_expected = -1;
  fails_seen = 0;
  ev_prog_fail = 0;
  ev_die_retired = 0;
  ev_unplaced = 0;
  place_die.delete();
  place_seq.delete();
  program_log_die.delete();
  program_log_addr.delete();
  program_log_seq.delete();
  next_seq = 0;
  data_stopped = 1'b0;
  data_skipped = 0;
  data_issued = 0;
  seal_seq = -1;
  job_gap_until = 0;
endfunction

// Cursors back to the start of each list and the dump blocks erased
function automatic void cursors_reset();
  ppb = int'(cfg.pages_per_block);
  total_pool = 0;
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++) begin
    cur_index[c][d] = 0;
    cur_page[c][d]  = 0;
    if (die_enabled(c, d)) total_pool += pool_count[c][d] * ppb;
  end
  for (int r = 0; r < RESERVES; r++) begin
    res_next[r] = 0;
    res_dead[r] = 1'b0;
  end
  store_fill.delete();
  store_seq.delete();
  store_attempt.delete();
  block_last.delete();
endfunction

// Which pool list entry or reserve block holds a block of a die
function automatic int pool_index_of(int chan, int die, int block);
  for (int k = 0; k < pool_count[chan][die] && k < POOL_DEPTH; k++)
  if (pool_block[chan][die][k] == block) return k;
  return -1;
endfunction

function automatic int reserve_of(int chan, int die, int block);
  for (int r = 0; r < RESERVES; r++)
  if (res_valid[r] && res_chan[r] == chan && res_die[r] == die && res_block[r] == block) return r;
  return -1;
endfunction

function automatic bit is_reserve_addr(int key);
  flash_addr_t addr;
  addr = flash_addr_t'(key);
  return reserve_of(int'(addr.chan), int'(addr.die), int'(addr.block)) >= 0;
endfunction

function automatic logic [BEAT_W-1:0] read_beat(int key, int index);
  if (!store_fill.exists(key)) return ERASED_BEAT;
  return stored_beat(store_fill[key], store_seq[key], store_attempt[key], index);
endfunction

// Reset: every valid and ready output low from the first edge in reset on
function automatic void check_reset_outputs();
  if (job_ready || done_valid || lane_job_valid != '0 || rd_job_valid != '0 ||
      lane_pg_ready != '0 || fc_cmd_valid != '0 || fc_sts_ready != '0 || fw_valid != '0 ||
      fr_ready != '0 || rreq_ready || dec_valid != '0 || dec_kind_valid != '0 ||
      win_ready || win_rvalid)
    fail($sformatf(
         {
           "valid or ready high in reset: job_ready %b done %b lane_job %b rd_job %b ",
           "pg_ready %b cmd %b sts_ready %b fw %b fr_ready %b rreq_ready %b dec %b win %b/%b"
         },
         job_ready,
         done_valid,
         lane_job_valid,
         rd_job_valid,
         lane_pg_ready,
         fc_cmd_valid,
         fc_sts_ready,
         fw_valid,
         fr_ready,
         rreq_ready,
         dec_valid,
         win_ready,
         win_rvalid
         ));
endfunction

// Window
function automatic void sample_window();
  if (win_rvalid) begin
    if (win_outstanding == 0) fail("o_win_rvalid without an accepted request");
    else begin
      win_outstanding--;
      win_answers++;
      win_last_rdata = win_rdata;
      win_busy = 1'b0;
    end
  end
  if (win_valid && win_ready) begin
    win_outstanding++;
    win_accept_cycle = cycle;
    win_accept_latency = cycle - win_present_cycle;
    win_taken = 1'b1;
    void'(win_q.pop_front());
  end
  if (win_outstanding > 0 && cycle - win_accept_cycle > WIN_ANSWER_LIMIT) begin
    fail($sformatf("window request not answered within %0d cycles", WIN_ANSWER_LIMIT));
    win_outstanding = 0;
    win_busy = 1'b0;
  end
endfunction

function automatic void drive_window();
  if (win_valid && !win_taken) return;
  win_valid = 1'b0;
  win_taken = 1'b0;
  if (win_q.size() != 0 && !win_busy && win_outstanding == 0 && chance(pct_win)) begin
    win_valid = 1'b1;
    win_write = win_q[0].write;
    win_addr = APB_ADDR_W'(win_q[0].word);
    win_wdata = win_q[0].write ? win_q[0].data : 32'(rand32());
    win_busy = 1'b1;
    win_present_cycle = cycle;
  end
endfunction

// Job source
function automatic void sample_job();
  int seq;
  if (!(job_valid && job_ready)) return;
  job_taken = 1'b1;
  seq = int'(job.hdr.seq);
  void'(plan_q.pop_front());
  last_change = cycle;
  last_accept = cycle;
  if (seq >= MAX_PAGES || job_known[seq]) begin
    fail($sformatf("job with sequence %0d accepted twice", seq));
    return;
  end
  job_known[seq] = 1'b1;
  job_tab[seq]   = job;
  job_state[seq] = JOB_WAITING;
  jobs_accepted++;
  waiting_count++;
  active_jobs++;
  if (job.hdr.ptype == PT_DATA) job_gap_until = cycle + DATA_GAP;
endfunction

function automatic bit seal_gate();
  return dones_seen == jobs_accepted && fq_idle;
endfunction

function automatic void drive_job();
  plan_t head;
  if (job_valid && !job_taken) return;
  job_valid = 1'b0;
  job_taken = 1'b0;
  if (!source_on || plan_q.size() == 0 || cycle < job_gap_until) return;
  if (source_limit >= 0 && next_seq >= source_limit) return;

  // A data page goes out only while the free pages cover it and the pages
  // still to come after the data.
  if (plan_q[0].data && !data_stopped && int'(free_pages) <= need_after_data) data_stopped = 1'b1;
  while (data_stopped && plan_q.size() != 0 && plan_q[0].data) begin
    void'(plan_q.pop_front());
    data_skipped++;
  end
  if (plan_q.size() == 0) return;
  head = plan_q[0];
  if (head.seal && !seal_gate()) return;
  if (!chance(pct_job)) return;

  job = head.job;
  job.hdr.seq = SEQ_W'(next_seq);
  if (head.seal) seal_seq = next_seq;
  if (head.data) data_issued++;
  next_seq++;
  job_valid = 1'b1;
endfunction

// Completions
function automatic void note_done_valid();
  int seq;
  seq = int'(done.seq);
  if (seq >= MAX_PAGES || !job_known[seq] || done.placed) return;
  if (job_state[seq] == JOB_WAITING || job_state[seq] == JOB_RETARGET) begin
    if (job_state[seq] == JOB_WAITING) waiting_count--;
    else retarget_count--;
    active_jobs--;
    job_state[seq] = JOB_NO_SPACE;
    seen_no_space++;
    job_status_cycle[seq] = cycle;
    increase_cycle = cycle;
    last_change = cycle;
  end
endfunction

function automatic void sample_done();
  int seq;
  page_job_t entry;
  if (!done_valid) return;
  note_done_valid();
  if (!done_ready) return;
  seq = int'(done.seq);
  last_change = cycle;
  if (seq >= MAX_PAGES || !job_known[seq]) begin
    fail($sformatf("completion for sequence %0d, which was never accepted", seq));
    return;
  end
  dones_seen++;
  job_dones[seq]++;
  if (job_dones[seq] > 1) fail($sformatf("sequence %0d completed %0d times", seq, job_dones[seq]));
  entry = job_tab[seq];
  if (done.ptype != entry.hdr.ptype || done.slot_valid != entry.hdr.slot_valid ||
      done.entry != entry.hdr.entry)
    fail($sformatf(
         "completion of sequence %0d carries type %0d slots %b, job had %0d %b",
         seq,
         done.ptype,
         done.slot_valid,
         entry.hdr.ptype,
         entry.hdr.slot_valid
         ));
  case (job_state[seq])
    JOB_PLACED: begin
      if (!done.placed)
        fail($sformatf(
             "sequence %0d programmed at %s but completed with placed = 0",
             seq,
             addr_text(
                 job_addr[seq]
             )
             ));
      else if (int'(done.addr) != job_addr[seq])
        fail($sformatf(
             "sequence %0d completed at %s, flash holds it at %s",
             seq,
             addr_text(
                 int'(done.addr)
             ),
             addr_text(
                 job_addr[seq]
             )
             ));
      if (done.placed && done.crc != page_crc(seq, job_good_attempt[seq]))
        fail($sformatf(
             "sequence %0d completion CRC %h, lane gave %h",
             seq,
             done.crc,
             page_crc(
                 seq, job_good_attempt[seq]
             )
             ));
      if (done.placed && done.poison != page_poison(seq, job_good_attempt[seq]))
        fail($sformatf(
             "sequence %0d completion poison %b, lane gave %b",
             seq,
             done.poison,
             page_poison(
                 seq, job_good_attempt[seq]
             )
             ));
    end
    JOB_GAVE_UP, JOB_NO_SPACE: begin
      if (done.placed) fail($sformatf("sequence %0d placed = 1 with no good program", seq));
    end
    JOB_FLYING:
    fail($sformatf(
         "sequence %0d completed while its program is in flight (placed %b)", seq, done.placed));
    default:
    fail($sformatf(
         "sequence %0d completed with placed = %b before any good program", seq, done.placed));
  endcase
endfunction

// Lanes
function automatic void sample_lanes();
  for (int l = 0; l < LANES; l++) begin
    if (lane_job_valid[l] && lane_job_ready[l]) begin
      page_hdr_t hdr;
      int seq;
      hdr = lane_job_hdr[l];
      seq = int'(hdr.seq);
      last_change = cycle;
      if (seq >= MAX_PAGES || !job_known[seq]) begin
        fail($sformatf("lane %0d header for unknown sequence %0d", l, seq));
        lane_hdr_q[l].push_back('{seq: -1, attempt: 0});
      end else begin
        if (hdr != job_tab[seq].hdr)
          fail($sformatf("lane %0d header for sequence %0d differs from the job", l, seq));
        if (job_state[seq] != JOB_WAITING && job_state[seq] != JOB_RETARGET)
          fail($sformatf(
               "lane %0d header for sequence %0d in state %s", l, seq, job_state[seq].name()));
        if (job_headers[seq] >= MAX_ATTEMPTS)
          fail($sformatf("sequence %0d opened on a lane %0d times", seq, job_headers[seq] + 1));
        lane_hdr_q[l].push_back('{seq: seq, attempt: job_headers[seq]});
        job_headers[seq]++;
      end
    end
    if (rd_job_valid[l] && rd_job_ready[l]) lane_rj_q[l].push_back(rd_job[l]);
    if (lane_pg_valid[l] && lane_pg_ready[l]) begin
      lane_taken[l] = 1'b1;
      lane_beat[l]++;
      if (lane_beat[l] == PAGE_BEATS) lane_active[l] = 1'b0;
    end

    // Next page once its header and read job are both in
    if (!lane_active[l] && lane_hdr_q[l].size() != 0 && lane_rj_q[l].size() != 0) begin
      lane_page_t page;
      read_job_t  read_job;
      page = lane_hdr_q[l].pop_front();
      read_job = lane_rj_q[l].pop_front();
      if (page.seq >= 0 && read_job != read_job_of(job_tab[page.seq]))
        fail($sformatf(
             "lane %0d read job (src %0d slots %b offset %h len %0d) does not match sequence %0d",
             l,
             read_job.src,
             read_job.slot_valid,
             read_job.src_offset,
             read_job.valid_len,
             page.seq
             ));
      lane_cur[l] = page;
      lane_beat[l] = 0;
      lane_active[l] = 1'b1;
    end
  end
endfunction

function automatic void drive_lanes();
  for (int l = 0; l < LANES; l++) begin
    lane_job_ready[l] = lane_hdr_q[l].size() < LANE_DEPTH && chance(pct_lane_job);
    rd_job_ready[l]   = lane_rj_q[l].size() < LANE_DEPTH && chance(pct_rd_job);
    if (lane_pg_valid[l] && !lane_taken[l]) continue;
    lane_taken[l] = 1'b0;
    lane_pg_valid[l] = 1'b0;
    lane_pg_last[l] = 1'b0;
    lane_pg_crc[l] = '0;
    lane_pg_poison[l] = '0;
    if (lane_active[l] && chance(pct_lane_beat)) begin
      lane_pg_valid[l] = 1'b1;
      lane_pg_data[l]  = page_beat(lane_cur[l].seq, lane_cur[l].attempt, lane_beat[l]);
      if (lane_beat[l] == PAGE_BEATS - 1) begin
        lane_pg_last[l]   = 1'b1;
        lane_pg_crc[l]    = page_crc(lane_cur[l].seq, lane_cur[l].attempt);
        lane_pg_poison[l] = page_poison(lane_cur[l].seq, lane_cur[l].attempt);
      end
    end
  end
endfunction

// Flash statuses, taken by fq
function automatic void finish_program(int chan, int die, bit failed);
  int key;
  int seq;
  flash_addr_t addr;
  key = die_addr[chan][die];
  addr = flash_addr_t'(key);
  seq = die_seq[chan][die];
  store_fill[key] = failed ? die_fill[chan][die] : FILL_GOOD;
  store_seq[key] = seq < 0 ? 0 : seq;
  store_attempt[key] = die_attempt[chan][die];

  // A failure abandons the block while the die is still in it
  if (failed) begin
    fails_seen++;
    if (die_pool_index[chan][die] >= 0) begin
      if (cur_index[chan][die] == die_pool_index[chan][die] &&
          cur_page[chan][die] == int'(addr.page) + 1) begin
        int lost;
        lost = ppb - cur_page[chan][die];
        abandon_ceiling = int'(free_pages) - lost;
        abandon_deadline = cycle + FREE_SETTLE;
        abandon_pending = 1'b1;
        seen_abandons++;
        cur_index[chan][die]++;
        cur_page[chan][die] = 0;
      end
    end else if (die_reserve[chan][die] >= 0) begin
      if (res_next[die_reserve[chan][die]] == int'(addr.page) + 1 && int'(addr.page) < ppb - 1)
        res_dead[die_reserve[chan][die]] = 1'b1;
    end
  end

  if (seq < 0 || !job_known[seq]) return;
  job_status_cycle[seq] = cycle;
  if (job_state[seq] != JOB_FLYING) begin
    fail($sformatf("status for sequence %0d in state %s", seq, job_state[seq].name()));
    return;
  end
  if (!failed) begin
    job_state[seq] = JOB_PLACED;
    job_addr[seq] = key;
    job_good_attempt[seq] = die_attempt[chan][die];
    active_jobs--;
  end else begin
    job_fails[seq]++;
    if (job_programs[seq] >= MAX_ATTEMPTS) begin
      job_state[seq] = JOB_GAVE_UP;
      seen_gave_up++;
      active_jobs--;
    end else begin
      job_state[seq] = JOB_RETARGET;
      retarget_count++;
    end
  end
endfunction

function automatic void sample_status(int chan);
  status_t status;
  int die;
  if (!(fc_sts_valid[chan] && fc_sts_ready[chan])) return;
  sts_taken[chan] = 1'b1;
  status = sts_q[chan].pop_front();
  die = status.die;
  last_change = cycle;
  die_busy[chan][die] = 1'b0;
  if (status.is_read) read_status_open--;
  else finish_program(chan, die, status.fail);
endfunction

// Commands
function automatic void accept_program(int chan, flash_cmd_t cmd);
  int die;
  int key;
  int index;
  int reserve;
  int block_key;
  die = int'(cmd.die);
  key = addr_key(chan, die, int'(cmd.block), int'(cmd.page));
  block_key = addr_key(chan, die, int'(cmd.block), 0);
  index = pool_index_of(chan, die, int'(cmd.block));
  reserve = reserve_of(chan, die, int'(cmd.block));

  if (!die_enabled(chan, die)) fail($sformatf("program on disabled die %s", addr_text(key)));
  if (int'(cmd.page) >= ppb)
    fail($sformatf("program at %s beyond %0d pages a block", addr_text(key), ppb));

  // Placement order in the die's pool list
  if (index >= 0) begin
    if (index != cur_index[chan][die] || int'(cmd.page) != cur_page[chan][die])
      fail($sformatf(
           "program at %s (pool entry %0d), die cursor is at entry %0d page %0d",
           addr_text(
               key
           ),
           index,
           cur_index[chan][die],
           cur_page[chan][die]
           ));
    cur_index[chan][die] = index;
    cur_page[chan][die]  = int'(cmd.page) + 1;
    if (cur_page[chan][die] >= ppb) begin
      cur_index[chan][die]++;
      cur_page[chan][die] = 0;
    end
  end else if (reserve >= 0) begin
    if (res_dead[reserve])
      fail($sformatf("program at %s in abandoned reserve block %0d", addr_text(key), reserve));
    if (int'(cmd.page) != res_next[reserve])
      fail($sformatf(
           "program at %s, reserve block %0d is at page %0d",
           addr_text(
               key
           ),
           reserve,
           res_next[reserve]
           ));
    res_next[reserve] = int'(cmd.page) + 1;
  end else fail($sformatf("program at %s outside the pool and reserve", addr_text(key)));

  // Flash rules
  if (store_fill.exists(key)) fail($sformatf("page %s programmed twice", addr_text(key)));
  if (block_last.exists(block_key) && int'(cmd.page) <= block_last[block_key])
    fail($sformatf(
         "page %s programmed after page %0d of its block", addr_text(key), block_last[block_key]));
  block_last[block_key] = int'(cmd.page);
  die_addr[chan][die] = key;
  die_pool_index[chan][die] = index;
  die_reserve[chan][die] = reserve;
  die_seq[chan][die] = -1;
  die_attempt[chan][die] = 0;
  prog_wait[chan].push_back('{die: die, addr: key, seq: -1, attempt: 0, beats: 0, known: 1'b0,
                            bad: 1'b0});
  unknown_programs++;
endfunction

function automatic void accept_read(int chan, flash_cmd_t cmd);
  int die;
  int key;
  bit trailer_only;
  bit found;
  die = int'(cmd.die);
  key = addr_key(chan, die, int'(cmd.block), int'(cmd.page));
  trailer_only = cmd.op == FOP_READ_TRAILER;
  if (cmd.op != FOP_READ_PAGE && cmd.op != FOP_READ_TRAILER)
    fail($sformatf("unknown flash operation %0d on channel %0d", cmd.op, chan));
  found = 1'b0;
  foreach (read_pending[chan][i]) begin
    if (read_pending[chan][i].addr == key &&
        (read_pending[chan][i].kind == RK_TRAILER) == trailer_only) begin
      stream_t stream;
      stream = '{addr: key, kind: read_pending[chan][i].kind, beat: 0,
                 request: read_pending[chan][i].request};
      if (trailer_only) trailer_q.push_back(stream);
      else full_q.push_back(stream);
      read_pending[chan].delete(i);
      found = 1'b1;
      break;
    end
  end
  if (!found)
    fail($sformatf(
         "%s command at %s with no such request",
         trailer_only ? "trailer read" : "page read",
         addr_text(
             key
         )
         ));
  die_addr[chan][die] = key;
  read_q[chan].push_back('{die: die, addr: key, trailer_only: trailer_only, tag: int'(cmd.tag),
                         ready_cycle: cycle + between(read_min, read_max), beat: 0});
endfunction

function automatic void sample_command(int chan);
  flash_cmd_t cmd;
  int die;
  if (!(fc_cmd_valid[chan] && fc_cmd_ready[chan])) return;
  cmd = fc_cmd[chan];
  die = int'(cmd.die);
  last_change = cycle;
  if (die_busy[chan][die])
    fail(
        $sformatf(
        "command %s on c%0d d%0d while the die has an operation in flight", cmd.op.name(), chan, die
        ));
  for (int d = 0; d < MAX_DIES; d++)
  if (die_busy[chan][d] && d != die && die_tag[chan][d] == int'(cmd.tag))
    fail($sformatf("tag %0d reused on channel %0d while outstanding", cmd.tag, chan));
  die_busy[chan][die] = 1'b1;
  die_tag[chan][die]  = int'(cmd.tag);
  if (cmd.op == FOP_PROGRAM) accept_program(chan, cmd);
  else accept_read(chan, cmd);
endfunction

// Program data
function automatic void identify(int chan, ref program_t write_op, input logic [BEAT_W-1:0] data);
  int seq;
  int attempt;
  bit reserve;
  seq = int'(data[51:40]);
  attempt = int'(data[55:52]);
  unknown_programs--;
  last_change = cycle;
  if (data != page_beat(seq, attempt, 0)) begin
    fail($sformatf("program data on channel %0d does not start a page (%h)", chan, data));
    write_op.bad = 1'b1;
    return;
  end
  write_op.seq = seq;
  write_op.attempt = attempt;
  write_op.known = 1'b1;
  die_seq[chan][write_op.die] = seq;
  die_attempt[chan][write_op.die] = attempt;
  program_log_die.push_back(chan * MAX_DIES + write_op.die);
  program_log_addr.push_back(write_op.addr);
  program_log_seq.push_back(seq);
  if (seq >= MAX_PAGES || !job_known[seq]) begin
    fail($sformatf("program of unknown sequence %0d at %s", seq, addr_text(write_op.addr)));
    die_seq[chan][write_op.die] = -1;
    return;
  end
  if (attempt != job_programs[seq])
    fail($sformatf(
         "sequence %0d attempt %0d programmed as its program %0d", seq, attempt, job_programs[seq]
         ));
  if (job_programs[seq] >= MAX_ATTEMPTS)
    fail($sformatf("sequence %0d programmed a %0dth time", seq, job_programs[seq] + 1));
  // Only the seal and tag pages start on a reserve block, and only once the
  // ordinary pool is used up
  reserve = is_reserve_addr(write_op.addr);
  if (reserve && job_programs[seq] == 0 && job_tab[seq].hdr.ptype != PT_SEAL &&
      job_tab[seq].hdr.ptype != PT_TAG)
    fail($sformatf(
         "first attempt of sequence %0d (type %0d) on reserve block %s",
         seq,
         job_tab[seq].hdr.ptype,
         addr_text(
             write_op.addr
         )
         ));
  else if (reserve && job_programs[seq] == 0 && pool_left() != 0)
    fail($sformatf(
         "first attempt of sequence %0d (type %0d) on reserve block %s with %0d pool pages left",
         seq,
         job_tab[seq].hdr.ptype,
         addr_text(
             write_op.addr
         ),
         pool_left()
         ));
  job_programs[seq]++;
  if (attempt > 0) seen_retargets++;
  if (reserve) seen_reserve_programs++;
  case (job_state[seq])
    JOB_WAITING: begin
      waiting_count--;
      place_die.push_back(chan * MAX_DIES + write_op.die);
      place_seq.push_back(seq);
      job_place_cycle[seq] = cycle;
      if (reserve) increase_cycle = cycle;
    end
    JOB_RETARGET: retarget_count--;
    default: fail($sformatf("program of sequence %0d in state %s", seq, job_state[seq].name()));
  endcase
  job_state[seq] = JOB_FLYING;
endfunction

function automatic bit decide_fail(program_t write_op);
  if (!write_op.known) return 1'b0;
  if (fail_addr.exists(write_op.addr)) begin
    fail_addr.delete(write_op.addr);
    return 1'b1;
  end
  if (write_op.attempt < fail_first[write_op.seq]) return 1'b1;
  if (job_tab[write_op.seq].hdr.ptype == PT_SEAL && write_op.attempt < fail_seal) return 1'b1;
  return chance(fail_percent);
endfunction

function automatic void sample_program_data(int chan);
  program_t write_op;
  logic [BEAT_W-1:0] data;
  int die;
  if (!(fw_valid[chan] && fw_ready[chan])) return;
  if (prog_wait[chan].size() == 0) begin
    fail($sformatf("program data on channel %0d with no program command waiting", chan));
    return;
  end
  write_op = prog_wait[chan][0];
  data = fw_data[chan];
  if (write_op.beats == 0) identify(chan, write_op, data);
  else if (write_op.known && data != page_beat(write_op.seq, write_op.attempt, write_op.beats))
    fail($sformatf(
         "channel %0d beat %0d of sequence %0d is %h, lane sent %h",
         chan,
         write_op.beats,
         write_op.seq,
         data,
         page_beat(
             write_op.seq, write_op.attempt, write_op.beats
         )
         ));
  if (fw_last[chan] != (write_op.beats == PAGE_BEATS - 1))
    fail($sformatf("channel %0d tlast %b on beat %0d", chan, fw_last[chan], write_op.beats));
  write_op.beats++;
  seen_program_beats++;
  if (write_op.beats < PAGE_BEATS) begin
    prog_wait[chan][0] = write_op;
    return;
  end
  void'(prog_wait[chan].pop_front());
  die = write_op.die;
  die_fail[chan][die] = decide_fail(write_op);
  die_fill[chan][die] = fail_fill_random ? fill_e'(below(3)) : fail_fill;
  die_programming[chan][die] = 1'b1;
  die_done_cycle[chan][die] = cycle + between(prog_min, prog_max);
endfunction

// Read data
function automatic void sample_read_data(int chan);
  read_op_t op;
  if (!(fr_valid[chan] && fr_ready[chan])) return;
  fr_taken[chan] = 1'b1;
  op = read_q[chan][0];
  op.beat++;
  if (op.beat < (op.trailer_only ? TRAILER_BEATS : PAGE_BEATS)) begin
    read_q[chan][0] = op;
    return;
  end
  void'(read_q[chan].pop_front());
  sts_q[chan].push_back('{tag: op.tag, fail: 1'b0, die: op.die, is_read: 1'b1});
endfunction

function automatic void take_read_request(read_req_t request);
  int chan;
  int key;
  key  = int'(request.addr);
  chan = int'(request.addr.chan);
  if (chan < CHANNELS)
    read_pending[chan].push_back('{addr: key, kind: request.kind, request: reads_accepted});
  req_open[reads_accepted] = cycle;
  read_status_open++;
  reads_accepted++;
endfunction

function automatic void sample_read_request();
  if (rreq_valid && rreq_ready) begin
    rreq_taken = 1'b1;
    void'(rreq_q.pop_front());
    take_read_request(rreq);
  end
endfunction

// Owners come with the first beat of their codeword or earlier
function automatic void sample_kind(int index);
  if (dec_kind_valid[index] && dec_kind_ready[index]) kind_q[index].push_back(dec_kind[index]);
endfunction

function automatic bit owns(stream_t stream, read_tag_t owner);
  flash_addr_t addr;
  addr = flash_addr_t'(stream.addr);
  return addr.chan == owner.chan && addr.die == owner.die && stream.kind == owner.kind;
endfunction

// Which read of a kind a decoder starts depends on when the dies come free
// and on binding, so a read that starts is matched on its owner and first
// beat among those not started. Reads of the same content are
// interchangeable.
function automatic int start_stream(stream_t queue[$], read_tag_t owner, logic [BEAT_W-1:0] data);
  foreach (queue[i]) begin
    if (queue[i].beat == 0 && owns(queue[i], owner) &&
        read_beat(queue[i].addr, queue[i].kind == RK_TRAILER ? TRAILER_FIRST : 0) == data)
      return i;
  end
  return -1;
endfunction

function automatic void sample_decoder(int index);
  stream_t stream;
  int beat;
  int length;
  int position;
  bit trailer;
  bit last;
  bit short_cw;
  if (!(dec_valid[index] && dec_ready[index])) return;
  if (!cw_open[index]) begin
    if (kind_q[index].size() == 0) begin
      fail($sformatf("decoder %0d codeword with no owner reported", index));
      return;
    end
    cw_owner[index] = kind_q[index].pop_front();
    cw_open[index]  = 1'b1;
  end
  trailer = cw_owner[index].kind == RK_TRAILER;

  // the read under way of that kind, or one that starts now
  if (trailer ? !trailer_busy[index] : !full_busy[index]) begin
    if (trailer) position = start_stream(trailer_q, cw_owner[index], dec_data[index]);
    else position = start_stream(full_q, cw_owner[index], dec_data[index]);
    if (position < 0) begin
      fail($sformatf("decoder %0d %s codeword %h of c%0d d%0d matches no commanded read", index,
                     cw_owner[index].kind.name(), dec_data[index], cw_owner[index].chan,
                     cw_owner[index].die));
      cw_open[index] = !dec_last[index];
      return;
    end
    if (trailer) begin
      trailer_cur[index]  = trailer_q[position];
      trailer_busy[index] = 1'b1;
      trailer_q.delete(position);
    end else begin
      full_cur[index]  = full_q[position];
      full_busy[index] = 1'b1;
      full_q.delete(position);
    end
  end

  stream = trailer ? trailer_cur[index] : full_cur[index];
  if (!owns(stream, cw_owner[index]))
    fail($sformatf("decoder %0d codeword reported for %s c%0d d%0d, read %0d is %s at %s", index,
                   cw_owner[index].kind.name(), cw_owner[index].chan, cw_owner[index].die,
                   stream.request, stream.kind.name(), addr_text(stream.addr)));
  beat = trailer ? TRAILER_FIRST + stream.beat : stream.beat;
  length = trailer ? TRAILER_BEATS : PAGE_BEATS;
  short_cw = beat >= TRAILER_FIRST;
  last = beat == PAGE_BEATS - 1 || (!short_cw && beat % CODEWORD_BEATS == CODEWORD_BEATS - 1);
  if (dec_data[index] != read_beat(stream.addr, beat))
    fail($sformatf(
         "decoder %0d request %0d beat %0d of %s is %h, flash holds %h",
         index,
         stream.request,
         beat,
         addr_text(
             stream.addr
         ),
         dec_data[index],
         read_beat(
             stream.addr, beat
         )
         ));
  if (dec_last[index] != last || dec_short[index] != short_cw)
    fail($sformatf(
         "decoder %0d request %0d beat %0d: last %b short %b, expected %b %b",
         index,
         stream.request,
         beat,
         dec_last[index],
         dec_short[index],
         last,
         short_cw
         ));
  stream.beat++;
  seen_decoder_beats++;
  if (last) cw_open[index] = 1'b0;
  if (trailer) trailer_cur[index] = stream;
  else full_cur[index] = stream;
  if (stream.beat < length) return;
  if (trailer) trailer_busy[index] = 1'b0;
  else full_busy[index] = 1'b0;
  req_open.delete(stream.request);
  reads_delivered++;
endfunction

// Dies finish their programs unless held
function automatic void advance_dies();
  for (int c = 0; c < CHANNELS; c++)
  for (int d = 0; d < MAX_DIES; d++)
  if (die_programming[c][d] && cycle >= die_done_cycle[c][d] && !hold_all && !hold_die[c][d]) begin
    die_programming[c][d] = 1'b0;
    sts_q[c].push_back('{tag: die_tag[c][d], fail: die_fail[c][d], die: d, is_read: 1'b0});
  end
endfunction

// Valid, once high, holds its payload until taken
function automatic void check_holds();
  if (prev_done_hold && (!done_valid || done != prev_done))
    fail("o_done changed or dropped before it was taken");
  prev_done_hold = done_valid && !done_ready;
  prev_done = done;
  for (int l = 0; l < LANES; l++) begin
    if (prev_lane_job_hold[l] && (!lane_job_valid[l] || lane_job_hdr[l] != prev_lane_job[l]))
      fail($sformatf("lane %0d header changed or dropped before it was taken", l));
    if (prev_rd_job_hold[l] && (!rd_job_valid[l] || rd_job[l] != prev_rd_job[l]))
      fail($sformatf("lane %0d read job changed or dropped before it was taken", l));
    prev_lane_job_hold[l] = lane_job_valid[l] && !lane_job_ready[l];
    prev_lane_job[l] = lane_job_hdr[l];
    prev_rd_job_hold[l] = rd_job_valid[l] && !rd_job_ready[l];
    prev_rd_job[l] = rd_job[l];
  end
  for (int c = 0; c < CHANNELS; c++) begin
    if (prev_cmd_hold[c] && (!fc_cmd_valid[c] || fc_cmd[c] != prev_cmd[c]))
      fail($sformatf("channel %0d command changed or dropped before it was taken", c));
    if (prev_fw_hold[c] && (!fw_valid[c] || {fw_last[c], fw_data[c]} != prev_fw[c]))
      fail($sformatf("channel %0d program beat changed or dropped before it was taken", c));
    prev_cmd_hold[c] = fc_cmd_valid[c] && !fc_cmd_ready[c];
    prev_cmd[c] = fc_cmd[c];
    prev_fw_hold[c] = fw_valid[c] && !fw_ready[c];
    prev_fw[c] = {fw_last[c], fw_data[c]};
  end
  for (int k = 0; k < DECODERS; k++) begin
    if (prev_dec_hold[k] && (!dec_valid[k] || {dec_short[k], dec_last[k], dec_data[k]} != prev_dec[k]))
      fail($sformatf("decoder %0d beat changed or dropped before it was taken", k));
    prev_dec_hold[k] = dec_valid[k] && !dec_ready[k];
    prev_dec[k] = {dec_short[k], dec_last[k], dec_data[k]};
  end
endfunction

// Levels: free pages, idle, read idle and events
function automatic void check_levels();
  logic [EVENTS-1:0] allowed;
  allowed = (EVENTS'(1) << EV_PROG_FAIL) | (EVENTS'(1) << EV_DIE_RETIRED) |
      (EVENTS'(1) << EV_PAGE_UNPLACED);
  if ((events & ~allowed) != '0) fail($sformatf("fq drives event bits %h", events & ~allowed));
  if (events[EV_PROG_FAIL]) ev_prog_fail++;
  if (events[EV_DIE_RETIRED]) ev_die_retired++;
  if (events[EV_PAGE_UNPLACED]) ev_unplaced++;

  if (free_check_on) begin
    if (int'(free_pages) > total_pool)
      fail($sformatf("o_free_pages %0d above the %0d pool pages", free_pages, total_pool));

    // Exact value once nothing has moved for a while and every placement
    // that changes the count is visible on a channel
    if (cycle - last_change >= FREE_SETTLE && unknown_programs == 0 && retarget_count == 0 &&
        !(seal_seq >= 0 && job_known[seal_seq] && job_state[seal_seq] == JOB_WAITING)) begin
      seen_free_checks++;
      if (int'(free_pages) != expected_free() &&
          (int'(free_pages) != free_reported_seen || expected_free() != free_reported_expected)) begin
        fail($sformatf(
             "o_free_pages %0d, expected %0d (pool pages left %0d, jobs waiting for a page %0d)",
             free_pages,
             expected_free(),
             pool_left(),
             waiting_count
             ));
        free_reported_seen = int'(free_pages);
        free_reported_expected = expected_free();
      end
    end

    // Abandoned pages leave the count at once
    if (abandon_pending && cycle >= abandon_deadline) begin
      abandon_pending = 1'b0;
      if (increase_cycle < abandon_deadline - FREE_SETTLE &&
          int'(free_pages) > (abandon_ceiling > 0 ? abandon_ceiling : 0))
        fail($sformatf(
             "o_free_pages %0d, %0d cycles after a failure abandoned pages, expected at most %0d",
             free_pages,
             FREE_SETTLE,
             abandon_ceiling > 0 ? abandon_ceiling : 0
             ));
    end
  end

  if (idle_check_on && fq_idle) begin
    int recent;
    seen_idle_samples++;
    recent = cycle - last_accept < IDLE_LAG ? 1 : 0;
    if (active_jobs > recent)
      fail($sformatf(
           "o_idle high with %0d jobs queued, in flight or waiting for a retarget", active_jobs));
  end

  if (read_idle && !read_idle_reported) begin
    foreach (req_open[request]) begin
      if (cycle - req_open[request] >= IDLE_LAG) begin
        fail($sformatf("o_read_idle high while read request %0d is outstanding", request));
        read_idle_reported = 1'b1;
        break;
      end
    end
  end
endfunction

// Drop. No read command may first show during a drop and at most one is
// taken. The shown command is read inside psb_fq, where the read path hands
// it to the channel slots. Once the read path is idle every request it took
// and did not command is dropped.
function automatic void check_read_drop();
  if (read_drop) begin
    if (dut.rcmd_valid &&
        !(prev_rcmd_hold && dut.rcmd == prev_rcmd && dut.rcmd_chan == prev_rcmd_chan))
      fail($sformatf("read command c%0d d%0d first shown during a drop", dut.rcmd_chan,
                     dut.rcmd.die));
    if (dut.rcmd_valid && dut.rcmd_ready) begin
      drop_commands++;
      if (drop_commands == 2) fail("second read command taken during a drop");
    end
    if (dut.u_read.cmd_cancel) seen_hidden_commands++;
    if (rreq_valid && rreq_ready) seen_drop_takes++;
    if (read_idle) begin
      for (int c = 0; c < CHANNELS; c++) begin
        foreach (read_pending[c][i]) begin
          req_open.delete(read_pending[c][i].request);
          read_status_open--;
          reads_dropped++;
          seen_reads_dropped++;
        end
        read_pending[c].delete();
      end
    end
  end
  prev_rcmd_hold = dut.rcmd_valid && !dut.rcmd_ready;
  prev_rcmd = dut.rcmd;
  prev_rcmd_chan = dut.rcmd_chan;
endfunction

// Checks made just before each rising edge, then the transfers of that edge
function automatic void sample ();
  if (cycle == 0) return;
  if (!rst_n) begin
    if (reset_edges > 0) check_reset_outputs();
    reset_edges++;
    return;
  end
  reset_edges = 0;

  sample_window();
  sample_job();
  sample_done();
  sample_lanes();
  for (int c = 0; c < CHANNELS; c++) sample_status(c);
  for (int c = 0; c < CHANNELS; c++) sample_command(c);
  for (int c = 0; c < CHANNELS; c++) sample_program_data(c);
  for (int c = 0; c < CHANNELS; c++) sample_read_data(c);
  sample_read_request();
  for (int k = 0; k < DECODERS; k++) sample_kind(k);
  for (int k = 0; k < DECODERS; k++) sample_decoder(k);
  advance_dies();
  check_read_drop();
  check_holds();
  check_levels();
endfunction

function automatic void drive_channels();
  for (int c = 0; c < CHANNELS; c++) begin
    fc_cmd_ready[c] = prog_wait[c].size() < CMD_DEPTH && read_q[c].size() < CMD_DEPTH &&
        chance(pct_cmd);
    fw_ready[c] = chance(pct_fw);

    if (!fc_sts_valid[c] || sts_taken[c]) begin
      sts_taken[c] = 1'b0;
      fc_sts_valid[c] = 1'b0;
      if (sts_q[c].size() != 0 && chance(pct_sts)) begin
        fc_sts_valid[c] = 1'b1;
        fc_sts[c].tag   = FTAG_W'(sts_q[c][0].tag);
        fc_sts[c].fail  = sts_q[c][0].fail;
      end
    end

    if (!fr_valid[c] || fr_taken[c]) begin
      fr_taken[c] = 1'b0;
      fr_valid[c] = 1'b0;
      fr_last[c]  = 1'b0;
      if (read_q[c].size() != 0 && cycle >= read_q[c][0].ready_cycle && chance(pct_fr)) begin
        read_op_t op;
        int beat;
        op = read_q[c][0];
        beat = op.trailer_only ? TRAILER_FIRST + op.beat : op.beat;
        fr_valid[c] = 1'b1;
        fr_data[c] = read_beat(op.addr, beat);
        fr_last[c] = beat == PAGE_BEATS - 1;
      end
    end
  end
endfunction

function automatic void drive_read_request();
  if (!(rreq_valid && !rreq_taken)) begin
    rreq_valid = 1'b0;
    rreq_taken = 1'b0;
    if (rreq_q.size() != 0 && chance(pct_rreq)) begin
      rreq_valid = 1'b1;
      rreq = rreq_q[0];
    end
  end
endfunction

function automatic void drive();
  if (!rst_n) begin
    job_valid = 1'b0;
    done_ready = 1'b0;
    lane_job_ready = '0;
    rd_job_ready = '0;
    lane_pg_valid = '0;
    fc_cmd_ready = '0;
    fc_sts_valid = '0;
    fw_ready = '0;
    fr_valid = '0;
    rreq_valid = 1'b0;
    dec_ready = '0;
    dec_kind_ready = '0;
    win_valid = 1'b0;
    return;
  end
  drive_window();
  drive_job();
  done_ready = chance(pct_done);
  drive_lanes();
  drive_channels();
  drive_read_request();
  for (int k = 0; k < DECODERS; k++) dec_ready[k] = chance(pct_dec);
  dec_kind_ready = '1;
endfunction
