// Parallel resume walk: port monitor, model comparison and tests

`ifdef PSB_LARGE
localparam int WALK_DECODERS = 2;
`else
localparam int WALK_DECODERS = 1;
`endif

// Pass bound figures
localparam int WALK_BOUND_C = 6;
localparam int WALK_BOUND_S = CHANNELS + 3;
localparam int WALK_BOUND_D = 2 * PAGE_BEATS;
localparam int WALK_BOUND_B = 2 * TRAILER_BEATS;
localparam int WALK_BOUND_W = 6;
localparam int WALK_BOUND_V = 485;
localparam int WALK_BOUND_CODEWORD = 2 * CODEWORD_BEATS;
localparam int WALK_BOUND_READOUT = 128;
localparam int WALK_BOUND_END = 10;

// The channel model starts a read one cycle after its read time and offers
// its status one cycle after the last beat, so R is the read time plus two
localparam int WALK_READ_EXTRA = 2;

// Every channel's read time must reach this for the parallel rule to hold
localparam int WALK_PARALLEL_READ_TIME = 8 * CHANNELS + 16;

localparam int WALK_SHOWN = 6;

// Close to an SLC page read, 25 us at 320 MHz
localparam int WALK_SLC_READ_TIME = 8000;

typedef struct {
  bit                full;
  bit [26:0]         addr;
  bit [OFFSET_W-1:0] offset;
  longint unsigned   command;
  longint unsigned first_beat;
  longint unsigned last_beat;
  longint unsigned status;
} walk_read_t;

// Reads commanded while walk_record is set, in command order
walk_read_t walk_reads[$];
bit walk_record;

// Per die: an operation between command and status, and whether it is a read
bit walk_op_open[MAX_CHANNELS][MAX_DIES];
bit walk_read_open[MAX_CHANNELS][MAX_DIES];
bit walk_full_open[MAX_CHANNELS][MAX_DIES];
int walk_open_index[MAX_CHANNELS][MAX_DIES];
int walk_beat_order[MAX_CHANNELS][$];
int walk_status_die[MAX_CHANNELS];

// Dies with a read between command and status, the most in one cycle
// before the first full read of the recording (pass 1), and the most with
// a full read
int walk_dies_reading;
int walk_pass1_most;
int walk_full_most;
bit walk_full_seen;
longint unsigned walk_beats_taken;
longint unsigned walk_read_statuses;

// Results of the last walk_resume
longint unsigned walk_start_cycle;
longint unsigned walk_done_at;
int walk_first[$];

// The die of the status at the head of each channel model's queue. The
// model pops it at the rising edge of the handshake, so we take it at the
// falling edge before.
for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_walk_status
  always @(negedge clk)
    walk_status_die[chan] = g_chan[chan].u_flash.statuses.size() != 0 ?
        g_chan[chan].u_flash.statuses[0].die : -1;
end

// At most one read per die between its command and its status, in every test
always @(posedge clk) begin
  if (!rst_n) begin
    for (int chan = 0; chan < MAX_CHANNELS; chan++) begin
      for (int die = 0; die < MAX_DIES; die++) begin
        walk_op_open[chan][die] = 0;
        walk_read_open[chan][die] = 0;
        walk_full_open[chan][die] = 0;
        walk_open_index[chan][die] = -1;
      end
      walk_beat_order[chan].delete();
    end
    walk_dies_reading = 0;
  end else begin
    int reading;
    int full;
    for (int chan = 0; chan < CHANNELS; chan++) begin

      // statuses
      if (fc_sts_valid[chan] && fc_sts_ready[chan] && walk_status_die[chan] >= 0) begin
        int die;
        int index;
        die = walk_status_die[chan];
        index = walk_open_index[chan][die];
        if (walk_read_open[chan][die]) begin
          walk_read_statuses++;
          if (index >= 0 && index < walk_reads.size()) walk_reads[index].status = cycle;
        end
        walk_op_open[chan][die] = 0;
        walk_read_open[chan][die] = 0;
        walk_full_open[chan][die] = 0;
        walk_open_index[chan][die] = -1;
      end

      // read beats, in command order
      if (fr_tvalid[chan] && fr_tready[chan]) begin
        walk_beats_taken++;
        if (walk_beat_order[chan].size() == 0) begin
          tb_error($sformatf("read beat on channel %0d with no read commanded", chan));
        end else begin
          int index;
          index = walk_beat_order[chan][0];
          if (index >= 0 && index < walk_reads.size()) begin
            if (walk_reads[index].first_beat == 0) walk_reads[index].first_beat = cycle;
            if (fr_tlast[chan]) walk_reads[index].last_beat = cycle;
          end
          if (fr_tlast[chan]) void'(walk_beat_order[chan].pop_front());
        end
      end

      // commands
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan]) begin
        int die;
        die = int'(fc_cmd[chan].die);
        if (fc_cmd[chan].op != FOP_PROGRAM) begin
          if (walk_op_open[chan][die])
            tb_error($sformatf(
                     "read of %s commanded while channel %0d die %0d has %s between command and status",
                     addr_text(
                         flash_addr(chan, die, fc_cmd[chan].block, fc_cmd[chan].page)
                     ),
                     chan,
                     die,
                     walk_read_open[chan][die] ? "a read" : "a program"
                     ));
          walk_read_open[chan][die] = 1;
          walk_full_open[chan][die] = fc_cmd[chan].op == FOP_READ_PAGE;
          walk_open_index[chan][die] = walk_record ? walk_reads.size() : -1;
          walk_beat_order[chan].push_back(walk_open_index[chan][die]);
          if (walk_record) begin
            walk_reads.push_back('{fc_cmd[chan].op == FOP_READ_PAGE,
                                   flash_addr(chan, die, fc_cmd[chan].block, fc_cmd[chan].page),
                                   fc_cmd[chan].read_offset, cycle, 0, 0, 0});
            if (fc_cmd[chan].op == FOP_READ_PAGE) walk_full_seen = 1;
          end
        end
        walk_op_open[chan][die] = 1;
      end
    end

    reading = 0;
    full = 0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      for (int die = 0; die < MAX_DIES; die++) begin
        reading += walk_read_open[chan][die];
        full += walk_full_open[chan][die];
      end
    end
    walk_dies_reading = reading;
    if (walk_record && !walk_full_seen && reading > walk_pass1_most) walk_pass1_most = reading;
    if (walk_record && full > walk_full_most) walk_full_most = full;
  end
end

function automatic void walk_clear();
  walk_reads.delete();
  walk_pass1_most = 0;
  walk_full_most = 0;
  walk_full_seen = 0;
  walk_first.delete();
  walk_done_at = 0;
endfunction

function automatic bit walk_ports_idle();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    if (walk_beat_order[chan].size() != 0) return 0;
    for (int die = 0; die < MAX_DIES; die++) if (walk_read_open[chan][die]) return 0;
  end
  return 1;
endfunction

// Model walks

function automatic string walk_name(model_walk plan);
  case (plan.kind)
    WALK_PASS1: return "pass 1";
    WALK_SEAL: return $sformatf("seal check of %0d", plan.generation);
    default: return $sformatf("pass 2 of %0d", plan.generation);
  endcase
endfunction

function automatic string read_text(bit full, bit [26:0] addr, bit [OFFSET_W-1:0] offset = 0);
  if (offset == 0) return $sformatf("%s %s", full ? "page" : "trailer", addr_text(addr));
  return $sformatf("%s %s at offset %0d", full ? "page" : "trailer", addr_text(addr),
                   int'($signed(offset)));
endfunction

function automatic int walk_reads_of(model_walk plan, bit full);
  int found;
  found = 0;
  foreach (plan.reads[place]) found += plan.count(place, full);
  return found;
endfunction

// The reads at the ports against the model's walks. Each walk's reads are
// commanded after those of the walk before, and each die makes them in
// exactly the model's order, so the walks split the command order by their
// sizes.
function automatic void walk_compare(model_resume expected, string label);
  int next;
  int shown;
  next  = 0;
  shown = 0;
  walk_first.delete();
  foreach (expected.walks[walk]) begin
    model_walk plan;
    int cursor[int];
    plan = expected.walks[walk];
    walk_first.push_back(next);
    for (int index = next; index < next + plan.total && index < walk_reads.size(); index++) begin
      int place;
      string wanted;
      place = int'(walk_reads[index].addr[26:21]);
      if (!cursor.exists(place)) cursor[place] = 0;
      wanted = "nothing";
      if (plan.reads.exists(place) && cursor[place] < plan.reads[place].size())
        wanted = read_text(
            plan.reads[place][cursor[place]].full,
            plan.reads[place][cursor[place]].addr,
            plan.reads[place][cursor[place]].offset
        );
      if (wanted != read_text(walk_reads[index].full, walk_reads[index].addr,
                              walk_reads[index].offset)) begin
        if (shown++ < WALK_SHOWN)
          tb_error($sformatf(
                   "%s: read %0d of the scan, %s in cycle %0d, where the model's %s has %s next on that die",
                   label,
                   index,
                   read_text(
                       walk_reads[index].full, walk_reads[index].addr, walk_reads[index].offset
                   ),
                   walk_reads[index].command,
                   walk_name(
                       plan
                   ),
                   wanted
                   ));
      end else begin
        cursor[place]++;
      end
    end
    next += plan.total;
  end
  if (walk_reads.size() != next)
    tb_error($sformatf(
             "%s: %0d reads at the ports, the model's walks make %0d", label, walk_reads.size(), next
             ));
endfunction

// The seal checks read their copies in full one at a time, with nothing
// else between command and last beat, and the walk after a seal check
// starts only after its last copy is in
function automatic void walk_check_seal_reads(model_resume expected, string label);
  foreach (expected.walks[walk]) begin
    int first;
    int last;
    if (expected.walks[walk].kind != WALK_SEAL || walk >= walk_first.size()) continue;
    first = walk_first[walk];
    last  = first + expected.walks[walk].total - 1;
    if (last >= walk_reads.size()) continue;
    for (int index = 0; index < first; index++) begin
      if (walk_reads[index].last_beat >= walk_reads[first].command)
        tb_error($sformatf(
                 "%s: %s commanded in cycle %0d, while %s had its last beat only in cycle %0d",
                 label,
                 walk_name(
                     expected.walks[walk]
                 ),
                 walk_reads[first].command,
                 read_text(
                     walk_reads[index].full, walk_reads[index].addr
                 ),
                 walk_reads[index].last_beat
                 ));
    end
    for (int index = first + 1; index <= last + 1 && index < walk_reads.size(); index++) begin
      if (walk_reads[index].command <= walk_reads[index-1].last_beat)
        tb_error($sformatf(
                 "%s: %s commanded in cycle %0d, before the last beat of seal copy %s in cycle %0d",
                 label,
                 read_text(
                     walk_reads[index].full, walk_reads[index].addr
                 ),
                 walk_reads[index].command,
                 addr_text(
                     walk_reads[index-1].addr
                 ),
                 walk_reads[index-1].last_beat
                 ));
    end
  end
endfunction

// Offsets of the reads against their orders of levels
function automatic void walk_check_levels(string label);
  level_read_t commands[$];
  foreach (walk_reads[index])
    commands.push_back('{walk_reads[index].addr, walk_reads[index].full, walk_reads[index].offset,
                         walk_reads[index].command});
  check_read_levels(commands, label);
endfunction

// Start cycle of each walk at the ports, and its end: the start of the next
// walk or RESUME_DONE
function automatic longint unsigned walk_begin(int walk);
  if (walk >= walk_first.size() || walk_first[walk] >= walk_reads.size()) return 0;
  return walk_reads[walk_first[walk]].command;
endfunction

function automatic longint unsigned walk_end(int walk);
  if (walk + 1 < walk_first.size() && walk_first[walk+1] < walk_reads.size())
    return walk_reads[walk_first[walk+1]].command;
  return walk_done_at;
endfunction

// Largest R of the channels a walk reads
function automatic int walk_pass_read_time(model_walk plan);
  int most;
  most = 0;
  foreach (plan.reads[place]) begin
    int chan;
    int read_time;
    chan = place / MAX_DIES;
    read_time = flash_chan_read_time.exists(chan) ? flash_chan_read_time[chan] : flash_read_time;
    if (read_time > most) most = read_time;
  end
  return most + WALK_READ_EXTRA + flash_read_status_hold;
endfunction

// Pass bound: decoder time of the whole pass, the busiest channel's data
// and the longest chain of one die
function automatic longint unsigned walk_bound(model_walk plan, int read_time);
  longint unsigned trailer_cost;
  longint unsigned page_cost;
  longint unsigned trailers;
  longint unsigned pages;
  longint unsigned channel_data[MAX_CHANNELS];
  longint unsigned channel_most;
  longint unsigned chain_most;
  trailer_cost = WALK_BOUND_W + WALK_BOUND_C + read_time + WALK_BOUND_CODEWORD + WALK_BOUND_B + WALK_BOUND_V +
      WALK_BOUND_READOUT + WALK_BOUND_S;
  page_cost = WALK_BOUND_W + WALK_BOUND_C + read_time + WALK_BOUND_D + WALK_BOUND_V + WALK_BOUND_S;
  trailers = 0;
  pages = 0;
  chain_most = 0;
  channel_most = 0;
  foreach (channel_data[chan]) channel_data[chan] = 0;
  foreach (plan.reads[place]) begin
    longint unsigned die_trailers;
    longint unsigned die_pages;
    longint unsigned chain;
    die_trailers = plan.count(place, 0);
    die_pages = plan.count(place, 1);
    trailers += die_trailers;
    pages += die_pages;
    chain = die_trailers * trailer_cost + die_pages * page_cost;
    if (chain > chain_most) chain_most = chain;
    channel_data[place/MAX_DIES] += die_pages * WALK_BOUND_D + die_trailers * WALK_BOUND_B;
  end
  foreach (channel_data[chan]) if (channel_data[chan] > channel_most) channel_most = channel_data[chan];
  return (pages * WALK_BOUND_D + trailers * WALK_BOUND_B + WALK_DECODERS - 1) / WALK_DECODERS + channel_most +
      chain_most + WALK_BOUND_V + WALK_BOUND_END;
endfunction

function automatic string cycles_ms(longint unsigned cycles);
  return $sformatf("%0d cycles (%.3f ms at 320 MHz)", cycles, real'(cycles) / 320.0e3);
endfunction

// Pass times against their bounds. The seal checks are not bounded.
function automatic void walk_check_bounds(model_resume expected, string label, bit enforce);
  foreach (expected.walks[walk]) begin
    model_walk plan;
    longint unsigned taken;
    longint unsigned bound;
    int read_time;
    plan = expected.walks[walk];
    if (plan.kind == WALK_SEAL) continue;
    if (walk_begin(walk) == 0 || walk_end(walk) < walk_begin(walk)) begin
      tb_error($sformatf("%s: %s has no start or end at the ports", label, walk_name(plan)));
      continue;
    end
    taken = walk_end(walk) - walk_begin(walk);
    read_time = walk_pass_read_time(plan);
    bound = walk_bound(plan, read_time);
    $display("%s: %s took %s, bound %0d (R = %0d), %.3f of it", label, walk_name(plan),
             cycles_ms(taken), bound, read_time, real'(taken) / real'(bound));
    if (enforce && taken > bound)
      tb_error($sformatf(
               "%s: %s took %0d cycles, above its bound of %0d", label, walk_name(plan), taken, bound
               ));
  end
endfunction

function automatic void walk_report(model_resume expected, string label);
  foreach (expected.walks[walk]) begin
    model_walk plan;
    plan = expected.walks[walk];
    $display("%s: %s, %0d trailer and %0d full reads on %0d dies, cycles %0d to %0d", label,
             walk_name(plan), walk_reads_of(plan, 0), walk_reads_of(plan, 1), plan.reads.num(),
             walk_begin(walk), walk_end(walk));
  end
endfunction

// Registers and manifest against the model
task automatic walk_check_results(model_resume expected, string label);
  bit [31:0] value;
  int shown;
  u_apb.read(REG_RESUME_STATUS, value);
  $display("%s: RESUME_STATUS %h, model result %0d, fell back %0d, generation %0d, %0d pages",
           label, value, expected.result, expected.fell_back, expected.generation, expected.pages);
  if (value[1:0] != 2'(expected.result) || value[2] != expected.fell_back || value[3] ||
      (expected.result == 1 && value[7:4] != 4'(expected.seal_copies)))
    tb_error($sformatf(
             "%s: RESUME_STATUS %h, model result %0d, fell back %0d, %0d seal copies",
             label,
             value,
             expected.result,
             expected.fell_back,
             expected.seal_copies
             ));
  u_apb.read(REG_RESUME_PAGES, value);
  if (value != (expected.result == 1 ? expected.pages : 0))
    tb_error($sformatf("%s: RESUME_PAGES %0d, model %0d", label, value, expected.pages));
  if (expected.result == 1) begin
    u_apb.read(REG_RESUME_GENERATION, value);
    if (value != expected.generation)
      tb_error($sformatf(
               "%s: RESUME_GENERATION %0d, model %0d", label, value, expected.generation));
  end
  u_apb.read(REG_RESUME_NEWEST, value);
  if (value != expected.newest)
    tb_error($sformatf("%s: RESUME_NEWEST %0d, model %0d", label, value, expected.newest));
  for (int counter = 0; counter < checked_counters(); counter++) begin
    u_apb.read(resume_counter_addr(counter), value);
    if (value != expected.counter[counter])
      tb_error($sformatf(
               "%s: resume counter %0d reads %0d, model %0d",
               label,
               counter,
               value,
               expected.counter[counter]
               ));
  end
  shown = 0;
  for (int page = 0; page < expected.pages + 2; page++) begin
    bit [31:0] word;
    word = expected.manifest_word(page);
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_MANIFEST + page)), value);
    if (value != word && shown++ < WALK_SHOWN)
      tb_error($sformatf(
               "%s: manifest entry %0d reads %h, model %h (%s)",
               label,
               page,
               value,
               word,
               addr_text(
                   word[26:0]
               )
               ));
  end
  check_level_words(expected, label);
endtask

// Resume steps

function automatic resume_cfg_t walk_resume_config();
  return resume_config();
endfunction

task automatic walk_load_scan(scan_block_t list[$]);
  if (list.size() > 256) tb_fail("scan list longer than its 256 entries");
  foreach (list[index]) begin
    u_apb.write(SCAN_BASE + 16'(4 * index),
                (list[index].chan << 16) | (list[index].die << 12) | list[index].block);
  end
  u_apb.write(REG_SCAN_COUNT, list.size());
  u_apb.write(REG_PAGES_PER_BLOCK, pages_per_block);
  u_apb.write(REG_GEN_MIN, cfg.gen_min);
  u_apb.write(REG_GEN_MAX, cfg.gen_max);
  load_retry_table();
endtask

// Power, reset and the scan list, with the store as it stands
task automatic walk_restart(scan_block_t list[$]);
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  wait_sweep();
  walk_load_scan(list);
endtask

task automatic walk_command_resume();
  bit [31:0] value;
  int polls;
  u_apb.write(REG_CMD, CMD_RESUME);
  polls = 0;
  do begin
    u_apb.read(REG_CMD_STATUS, value);
    if (++polls > 10000) tb_fail("RESUME stays busy");
  end while (value[31]);
  if (value[2:0] != 0) tb_error($sformatf("RESUME answered %0d", value[2:0]));
endtask

// Cycle of the last RESUME_DONE in the event log, which this empties
task automatic walk_log_done(output longint unsigned done_at);
  drain_log(resume_log);
  done_at = 0;
  foreach (resume_log[index])
    if (resume_log[index].code == EV_RESUME_DONE)
      done_at = reset_end_cycle + resume_log[index].stamp;
endtask

// Wait for IDLE with the scan done, and show where the scan stands if it
// does not get there before the limit or the watchdog
task automatic walk_wait_end(string label, longint unsigned limit);
  bit [31:0] status;
  longint unsigned start;
  start = cycle;
  if (timeout > cycle + 2000 && limit > timeout - cycle - 2000) limit = timeout - cycle - 2000;
  forever begin
    u_apb.read(REG_STATUS, status);
    if ((status & (32'hF | STATUS_RESUME_BUSY)) == 0) break;
    if (cycle - start > limit) begin
      int open;
      open = 0;
      for (int chan = 0; chan < CHANNELS; chan++) begin
        for (int die = 0; die < MAX_DIES; die++) begin
          if (!walk_read_open[chan][die]) continue;
          open++;
          if (open <= WALK_SHOWN && walk_open_index[chan][die] >= 0)
            $display("%s: channel %0d die %0d has %s open since cycle %0d, beats from %0d to %0d",
                     label, chan, die, read_text(walk_reads[walk_open_index[chan][die]].full,
                                                 walk_reads[walk_open_index[chan][die]].addr),
                     walk_reads[walk_open_index[chan][die]].command,
                     walk_reads[walk_open_index[chan][die]].first_beat,
                     walk_reads[walk_open_index[chan][die]].last_beat);
        end
      end
      tb_fail($sformatf(
              "%s: scan not done %0d cycles after RESUME, STATUS %h, %0d reads made, the last in cycle %0d, %0d open",
              label,
              cycle - start,
              status,
              walk_reads.size(),
              walk_reads.size() == 0 ? 0 : walk_reads[walk_reads.size()-1].command,
              open
              ));
    end
    wait_cycles(20);
  end
endtask

// One RESUME recorded at the ports and checked against the model: the
// result registers, the manifest, every die's reads in the model's order,
// the seal check's reads one at a time, and every read's status in by
// RESUME_DONE
task automatic walk_resume(scan_block_t list[$], string label, output model_resume expected,
                           input longint unsigned limit = 4000000);
  log_record_t seen[$];
  expected = psb_model::predict_resume(store, list, walk_resume_config());
  drain_log(seen);
  walk_clear();
  walk_record = 1;
  walk_start_cycle = cycle;
  walk_command_resume();
  walk_wait_end(label, limit);
  walk_record = 0;
  walk_log_done(walk_done_at);
  if (walk_done_at == 0) tb_error($sformatf("%s: no RESUME_DONE in the event log", label));
  $display("%s: RESUME in cycle %0d, RESUME_DONE in cycle %0d, %s in all, %0d reads", label,
           walk_start_cycle, walk_done_at, cycles_ms(walk_done_at - walk_start_cycle),
           walk_reads.size());

  walk_compare(expected, label);
  walk_check_seal_reads(expected, label);
  walk_check_levels(label);
  check_retry_event(resume_log, expected, label);
  foreach (walk_reads[index]) begin
    if (walk_reads[index].status == 0 || walk_reads[index].status > walk_done_at) begin
      tb_error($sformatf(
               "%s: %s commanded in cycle %0d has no status by RESUME_DONE in cycle %0d",
               label,
               read_text(
                   walk_reads[index].full, walk_reads[index].addr
               ),
               walk_reads[index].command,
               walk_done_at
               ));
      break;
    end
  end
  walk_report(expected, label);
  $display("%s: model counters %p", label, expected.counter);
  walk_check_results(expected, label);
endtask

// Dumps written into the store

// Entries spread over the cache, host tags marked with the generation
function automatic model_dump walk_model_dump(bit [31:0] generation, int count);
  model_cfg_t dump_cfg;
  model_entry_t entries[$];
  dump_cfg = cfg;
  dump_cfg.generation = generation;
  for (int index = 0; index < count; index++)
    entries.push_back('{(index * 5 + 2) % ENTRIES, index % CLASSES, {generation, 32'(index)}, index});
  return psb_model::predict_dump(dump_cfg, entries, dram_errors);
endfunction

// Dies channel first: channel 0 die 0, channel 1 die 0, ...
function automatic void walk_dies(int count, ref scan_block_t dies[$]);
  dies.delete();
  for (int slot = 0; slot < count; slot++)
    dies.push_back('{slot % CHANNELS, (slot / CHANNELS) % MAX_DIES, 0});
endfunction

function automatic void walk_store(bit [26:0] addr, ref beat_t beats[]);
  store.pages[addr] = beats;
  store_state[addr] = PS_PRELOADED;
endfunction

// Page i goes to die i mod the dies given, filling that die's blocks from
// first_block on. blocks gets blocks_per_die blocks of every die (at least
// those used), die by die.
function automatic void walk_preload(model_dump dump, scan_block_t dies[$], int first_block,
                                     int blocks_per_die, ref scan_block_t blocks[$]);
  int used[int];
  blocks.delete();
  foreach (dump.pages[seq]) begin
    beat_t beats[];
    int slot;
    int index;
    slot  = seq % dies.size();
    index = seq / dies.size();
    dump.pages[seq].encode(beats);
    walk_store(flash_addr(dies[slot].chan, dies[slot].die, first_block + index / pages_per_block,
                          index % pages_per_block), beats);
    used[slot] = index / pages_per_block + 1;
  end
  foreach (dies[slot]) begin
    int count;
    count = used.exists(slot) ? used[slot] : 0;
    if (count < blocks_per_die) count = blocks_per_die;
    for (int block = 0; block < count; block++)
      blocks.push_back('{dies[slot].chan, dies[slot].die, first_block + block});
  end
endfunction

function automatic bit [26:0] walk_find(bit [31:0] generation, int seq);
  bit [26:0] by_seq[int][$];
  find_preloaded(generation, by_seq);
  if (!by_seq.exists(seq)) tb_fail($sformatf("page %0d of generation %0d not in the store", seq,
                                             generation));
  return by_seq[seq][0];
endfunction

// find_pages looks at programmed pages only
function automatic void find_preloaded(bit [31:0] generation, ref bit [26:0] by_seq[int][$]);
  beat_t beats[];
  by_seq.delete();
  foreach (store.pages[addr]) begin
    beats = store.pages[addr];
    if (beats[2112][31:0] != PAGE_MAGIC || beats[2112][63:32] != generation) continue;
    by_seq[int'(beats[2113][11:0])].push_back(addr);
  end
endfunction

// A chunk with more errors than the code corrects
function automatic void walk_damage(bit [26:0] addr, int chunk);
  beat_t beats[];
  beats = store.pages[addr];
  for (int flip = 0; flip < 2 * BCH_T + 8; flip++)
    beats[chunk*CODEWORD_BEATS+(flip*7)%CHUNK_BEATS][(flip*13)%64] ^= 1'b1;
  store.pages[addr] = beats;
endfunction

function automatic void walk_copy(bit [26:0] from, bit [26:0] to);
  beat_t beats[];
  beats = store.pages[from];
  walk_store(to, beats);
endfunction

function automatic int walk_seq_of(bit [26:0] addr);
  beat_t beats[];
  beats = store.pages[addr];
  return int'(beats[2113][11:0]);
endfunction

// Every die that holds a walked entry has a read between command and status
// in one cycle of pass 1
task automatic walk_check_parallel(model_resume expected, string label);
  int walked;
  walked = expected.walks[0].reads.num();
  $display("%s: at most %0d dies with a read between command and status in one cycle of pass 1, %0d dies hold walked entries",
           label, walk_pass1_most, walked);
  if (flash_read_time < WALK_PARALLEL_READ_TIME)
    tb_fail($sformatf("read time %0d below the %0d the parallel rule needs", flash_read_time,
                      WALK_PARALLEL_READ_TIME));
  if (walk_pass1_most != walked)
    tb_error($sformatf(
             "%s: pass 1 had at most %0d dies reading at once, %0d dies hold walked entries",
             label,
             walk_pass1_most,
             walked
             ));
endtask

// Tests

task automatic walk_parallel(int entries, string label);
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  default_config();
  erase_all();
  dump = walk_model_dump(7, entries);
  walk_dies(CHANNELS * MAX_DIES, dies);
  walk_preload(dump, dies, 300, 1, blocks);
  flash_read_time = 2000;
  walk_restart(blocks);
  walk_resume(blocks, label, expected);
  if (expected.result != 1) tb_error($sformatf("%s: the model finds no dump", label));
  walk_check_parallel(expected, label);
endtask

// A dump over every die of the large build, at a read time of 2,000 cycles
task automatic test_large_walk_parallel();
  walk_parallel(512, "parallel");
endtask

task automatic test_small_walk_parallel();
  walk_parallel(200, "small parallel");
endtask

// Two blocks on every die, listed die by die and then shuffled. Dies with
// two pages fill their first block, so that entry ends after its last page,
// and their second block is erased.
task automatic test_large_walk_order();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t shuffled[$];
  int order[$];
  default_config();
  erase_all();
  pages_per_block = 2;
  dump = walk_model_dump(8, 512);
  walk_dies(CHANNELS * MAX_DIES, dies);
  walk_preload(dump, dies, 310, 2, blocks);
  if (blocks.size() != 2 * CHANNELS * MAX_DIES)
    tb_fail($sformatf("%0d blocks for %0d dies", blocks.size(), CHANNELS * MAX_DIES));
  walk_restart(blocks);
  walk_resume(blocks, "die by die", expected);
  if (expected.result != 1) tb_error("die by die: the model finds no dump");

  foreach (blocks[index]) order.push_back(index);
  test_stream.shuffle(order);
  foreach (order[index]) shuffled.push_back(blocks[order[index]]);
  walk_load_scan(shuffled);
  walk_resume(shuffled, "shuffled", expected);
  if (expected.result != 1) tb_error("shuffled: the model finds no dump");
endtask

// A fault qualified in the cycle a channel takes one read while another die
// of that channel has one waiting. The fault is swept over the first cycles
// of the scan, where all eight dies of channels 0 and 1 want their first
// reads and channel commands are taken at random. Every stop must leave
// nothing at the ports, and the RESUME after it must match the model.
localparam int STOP_OFFSETS = 20;
localparam int STOP_FAULT_WINDOW = 2;

function automatic bit walk_die_waits(int chan, int die, longint unsigned at, model_walk plan);
  int made;
  made = 0;
  foreach (walk_reads[index]) begin
    if (walk_reads[index].addr[26:21] != {4'(chan), 2'(die)}) continue;
    if (walk_reads[index].command >= at) continue;
    if (walk_reads[index].status == 0 || walk_reads[index].status >= at) return 0;
    made++;
  end
  return made < plan.count(chan * MAX_DIES + die, 0);
endfunction

task automatic test_large_stop_at_take();
  model_dump dump;
  model_resume expected;
  model_resume plan;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  bit [31:0] newest;
  int hits;

  default_config();
  erase_all();
  for (int die = 0; die < MAX_DIES; die++) begin
    dies.push_back('{0, die, 0});
    dies.push_back('{1, die, 0});
  end
  dump = walk_model_dump(9, 24);
  walk_preload(dump, dies, 320, 1, blocks);
  plan = psb_model::predict_resume(store, blocks, walk_resume_config());
  flash_read_time = 40;
  flash_cmd_idle_pct = 60;
  walk_restart(blocks);
  u_apb.write(REG_FAULT_WINDOW, STOP_FAULT_WINDOW);
  newest = 0;
  hits = 0;

  for (int offset = 0; offset < STOP_OFFSETS; offset++) begin
    string label;
    bit [31:0] value;
    int after;
    int taken;
    longint unsigned beats;
    longint unsigned statuses;
    label = $sformatf("stop %0d", offset);

    walk_clear();
    walk_record = 1;
    fault_seen = 0;
    fork
      begin
        while (walk_reads.size() == 0) @(posedge clk);
        repeat (offset) @(posedge clk);
        u_pmic.power_fail(2'b01);
      end
    join_none
    walk_command_resume();
    while (!fault_seen) @(posedge clk);
    walk_wait_end(label, 400000);
    walk_record = 0;

    // commands at and after the fault pulse
    after = 0;
    taken = -1;
    foreach (walk_reads[index]) begin
      if (walk_reads[index].command > fault_cycle) after++;
      if (walk_reads[index].command == fault_cycle) taken = index;
    end
    if (after > CHANNELS + 1)
      tb_error($sformatf("%s: %0d read commands taken after the fault pulse, above %0d", label,
                         after, CHANNELS + 1));
    if (taken >= 0) begin
      int chan;
      chan = int'(walk_reads[taken].addr[26:23]);
      for (int die = 0; die < MAX_DIES; die++) begin
        if (die == int'(walk_reads[taken].addr[22:21])) continue;
        if (walk_die_waits(chan, die, fault_cycle, plan.walks[0])) begin
          hits++;
          $display("%s: fault in cycle %0d, where channel %0d took %s and die %0d waited", label,
                   fault_cycle, chan, addr_text(walk_reads[taken].addr), die);
          break;
        end
      end
    end

    u_apb.read(REG_RESUME_STATUS, value);
    if (value[1:0] != 2'd3) tb_error($sformatf("%s: RESUME_STATUS %h after the stop", label, value));
    if (walk_reads.size() < plan.walks[0].total) u_apb.expect_read(REG_RESUME_NEWEST, newest);
    if (!walk_ports_idle()) tb_error($sformatf("%s: reads still open at the ports after the stop", label));

    // nothing of the stopped scan arrives later
    beats = walk_beats_taken;
    statuses = walk_read_statuses;
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
    fault_seen = 0;
    wait_cycles(500);
    if (walk_beats_taken != beats || walk_read_statuses != statuses)
      tb_error($sformatf(
               "%s: %0d beats and %0d read statuses after the stop ended",
               label,
               walk_beats_taken - beats,
               walk_read_statuses - statuses
               ));

    walk_resume(blocks, {label, ", next RESUME"}, expected);
    newest = expected.newest;
  end
  $display("stop_at_take: %0d of %0d faults met a take with another die of the channel waiting",
           hits, STOP_OFFSETS);
  if (hits == 0) tb_error("no fault met a take with another die of the channel waiting");
endtask

// Two passing copies of page 0: P in the dump's block on channel 0 and Q
// in a block on channel 12, listed after it, with P's block listed again at
// the end. Channels 0 and 12 read fast and the rest slow, so the two full
// reads race each other to the decoders, and the sweep of channel 0's read
// time against channel 12's puts their last beats in both orders and in
// neighbouring cycles. The manifest must hold P every time.
localparam int ORDER_SLOW = 3000;
localparam int ORDER_FAST = 600;
localparam int ORDER_COPY_CHAN = 12;
localparam int ORDER_MISSING = 1000000;

// The layout of both copy tests, the scan list, the model's result and the
// read times, with the design restarted for the first RESUME
task automatic copy_order_setup(output scan_block_t list[$], output model_resume expected,
                                output bit [26:0] lower, output bit [26:0] higher);
  model_dump dump;
  scan_block_t dies[$];
  scan_block_t blocks[$];

  default_config();
  erase_all();
  walk_dies(8, dies);
  dump = walk_model_dump(10, 24);
  walk_preload(dump, dies, 330, 1, blocks);
  lower = walk_find(10, 0);
  higher = flash_addr(ORDER_COPY_CHAN, 0, 700, 0);
  walk_copy(lower, higher);
  list = blocks;
  list.push_back('{ORDER_COPY_CHAN, 0, 700});
  list.push_back(blocks[0]);
  expected = psb_model::predict_resume(store, list, walk_resume_config());
  if (expected.result != 1 || expected.addr[0] != lower || expected.counter[RC_DUPLICATE] != 0)
    tb_error($sformatf(
             "the model gives result %0d, page 0 at %s, %0d duplicates",
             expected.result,
             addr_text(
                 expected.addr[0]
             ),
             expected.counter[RC_DUPLICATE]
             ));

  for (int chan = 0; chan < CHANNELS; chan++) flash_chan_read_time[chan] = ORDER_SLOW;
  flash_chan_read_time[ORDER_COPY_CHAN] = ORDER_FAST;
  walk_restart(list);
endtask

// One RESUME with channel 0 at the fast read time plus shift. The result is
// the last beat of the lower copy's first pass 2 full read minus that of the
// higher copy, or ORDER_MISSING when one is missing.
task automatic copy_order_run(scan_block_t list[$], model_resume expected, bit [26:0] lower,
                              bit [26:0] higher, int shift, output int apart);
  string label;
  longint unsigned lower_done;
  longint unsigned higher_done;
  int first;
  label = $sformatf("copy orders, channel 0 read time %0d", ORDER_FAST + shift);
  if (flash_chan_read_time.exists(ORDER_COPY_CHAN) &&
      flash_chan_read_time[ORDER_COPY_CHAN] != ORDER_FAST)
    label = $sformatf("%s, channel %0d read time %0d", label, ORDER_COPY_CHAN,
                      flash_chan_read_time[ORDER_COPY_CHAN]);
  flash_chan_read_time[0] = ORDER_FAST + shift;
  walk_resume(list, label, expected);

  lower_done = 0;
  higher_done = 0;
  first = (walk_first.size() > 2) ? walk_first[2] : walk_reads.size();
  for (int index = first; index < walk_reads.size(); index++) begin
    if (!walk_reads[index].full) continue;
    if (walk_reads[index].addr == lower && lower_done == 0)
      lower_done = walk_reads[index].last_beat;
    if (walk_reads[index].addr == higher && higher_done == 0)
      higher_done = walk_reads[index].last_beat;
  end
  apart = ORDER_MISSING;
  if (lower_done == 0 || higher_done == 0) begin
    tb_error($sformatf("%s: a full read of a copy of page 0 is missing in pass 2", label));
    return;
  end
  apart = int'(lower_done) - int'(higher_done);
  $display("%s: last beat of the lower copy in cycle %0d, of the higher copy in %0d", label,
           lower_done, higher_done);
endtask

task automatic test_large_copy_orders();
  model_resume expected;
  scan_block_t list[$];
  bit [26:0] lower;
  bit [26:0] higher;
  int shifts[$];
  int lower_first;
  int higher_first;
  int closest;

  copy_order_setup(list, expected, lower, higher);
  shifts = '{-400, -3, -2, -1, 0, 1, 2, 3, 400};
  lower_first = 0;
  higher_first = 0;
  closest = -1;
  foreach (shifts[run]) begin
    int apart;
    copy_order_run(list, expected, lower, higher, shifts[run], apart);
    if (apart == ORDER_MISSING) continue;
    if (apart < 0) lower_first++;
    if (apart > 0) higher_first++;
    if (closest < 0 || (apart < 0 ? -apart : apart) < closest) closest = apart < 0 ? -apart : apart;
  end
  flash_chan_read_time.delete();
  $display("copy orders: lower copy first in %0d runs, higher copy first in %0d, closest %0d cycles apart",
           lower_first, higher_first, closest);
  if (lower_first == 0 || higher_first == 0)
    tb_error("the sweep did not finish the two copies in both orders");
endtask

// The copies of large_copy_orders with their last beats one cycle apart,
// each copy first once. They hold the same data on two decoders, so their
// verdicts come in consecutive cycles. Channel 0's read time is stepped up
// until the higher copy comes first. Each step moves the offset by about two
// cycles and can jump over the one we want, and another read can land
// between the copies right at the turn. So channel 12's read time is then
// lowered a few cycles at a time, and at each we step channel 0 across the
// turn again, starting where we expect it. Offsets of ADJACENT_NEAR cycles or
// more come from such a read in between and do not mark the turn.
localparam int ADJACENT_FIRST = 600;
localparam int ADJACENT_LAST = 640;
localparam int ADJACENT_ROWS = 14;
localparam int ADJACENT_ROW_STEP = 3;
localparam int ADJACENT_ROW_RUNS = 8;
localparam int ADJACENT_RUNS = 64;
localparam int ADJACENT_NEAR = 50;

task automatic test_large_copy_adjacent();
  model_resume expected;
  scan_block_t list[$];
  bit [26:0] lower;
  bit [26:0] higher;
  int found[int];
  int apart;
  int runs;
  int turn;
  bit turned;

  copy_order_setup(list, expected, lower, higher);
  runs = 0;
  turn = ADJACENT_LAST;
  turned = 0;

  // channel 0 up to the turn
  for (int read_time = ADJACENT_FIRST; read_time <= ADJACENT_LAST && !turned && found.num() < 2;
       read_time++) begin
    copy_order_run(list, expected, lower, higher, read_time - ORDER_FAST, apart);
    runs++;
    if (apart == -1 || apart == 1) found[apart] = 1;
    if (apart > 0 && apart < ADJACENT_NEAR) begin
      turn = read_time;
      turned = 1;
    end
  end
  if (!turned)
    tb_error($sformatf("channel 0 read times %0d to %0d never put the higher copy first",
                       ADJACENT_FIRST, ADJACENT_LAST));

  // channel 12 lowered, channel 0 across the turn again
  for (int row = 1; row <= ADJACENT_ROWS && turned && found.num() < 2 && runs < ADJACENT_RUNS;
       row++) begin
    int read_time;
    int direction;
    int smallest;
    int row_turn;
    bit below;
    bit above;

    flash_chan_read_time[ORDER_COPY_CHAN] = ORDER_FAST - row * ADJACENT_ROW_STEP;
    read_time = turn - 2;
    direction = 0;
    smallest = ADJACENT_NEAR;
    row_turn = turn;
    below = 0;
    above = 0;
    for (int step = 0; step < ADJACENT_ROW_RUNS && !(below && above) && found.num() < 2 &&
         runs < ADJACENT_RUNS; step++) begin
      copy_order_run(list, expected, lower, higher, read_time - ORDER_FAST, apart);
      runs++;
      if (apart == -1 || apart == 1) found[apart] = 1;
      if (apart < 0 && apart > -ADJACENT_NEAR) below = 1;
      if (apart > 0 && apart < ADJACENT_NEAR) begin
        above = 1;
        if (apart < smallest) begin
          smallest = apart;
          row_turn = read_time;
        end
      end
      if (direction == 0) direction = above ? -1 : 1;
      read_time += direction;
    end
    turn = row_turn;
  end
  flash_chan_read_time.delete();
  $display("copy adjacent: %0d of the offsets -1 and 1 reached in %0d runs", found.num(), runs);
  for (int offset = -1; offset <= 1; offset += 2)
    if (!found.exists(offset))
      tb_error($sformatf(
               "no read times of channels 0 and %0d put the lower copy's last beat %0d cycles after the higher copy's",
               ORDER_COPY_CHAN,
               offset
               ));
endtask

// Read time 40 with the decoders' input throttled at the ports: read beats
// held back three cycles in four, then statuses held 2,000 cycles. Every
// die with a wanted page must get its full read commanded while the
// decoders are still busy with others.
task automatic test_large_slots_throttled();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  int wanting;

  default_config();
  erase_all();
  walk_dies(CHANNELS * MAX_DIES, dies);
  dump = walk_model_dump(11, 240);
  walk_preload(dump, dies, 340, 1, blocks);
  flash_read_time = 40;
  flash_fr_idle_pct = 75;
  walk_restart(blocks);
  walk_resume(blocks, "beats throttled", expected);
  wanting = 0;
  foreach (expected.walks[walk]) begin
    if (expected.walks[walk].kind != WALK_PASS2) continue;
    foreach (expected.walks[walk].reads[place])
      if (expected.walks[walk].count(place, 1) != 0) wanting++;
  end
  $display("beats throttled: at most %0d dies with a full read open at once, %0d dies have wanted pages",
           walk_full_most, wanting);
  if (walk_full_most < wanting)
    tb_error($sformatf(
             "at most %0d dies had a full read open at once, %0d dies have wanted pages",
             walk_full_most,
             wanting
             ));

  flash_fr_idle_pct = 5;
  flash_read_status_hold = 2000;
  walk_resume(blocks, "statuses held", expected);
  flash_read_status_hold = 0;
endtask

// Generation 13 is sealed but its page at the far end of one die's block
// fails, so resume falls back to 12 after the last full reads of 13, which
// the decoders still hold when that die's walk ends
task automatic test_large_fallback_inflight();
  model_dump newer;
  model_dump older;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t newer_blocks[$];
  scan_block_t older_blocks[$];
  scan_block_t list[$];
  bit [26:0] missing;

  default_config();
  erase_all();
  walk_dies(CHANNELS * MAX_DIES, dies);
  older = walk_model_dump(12, 240);
  walk_preload(older, dies, 350, 1, older_blocks);
  newer = walk_model_dump(13, 512);
  walk_preload(newer, dies, 360, 1, newer_blocks);
  missing = walk_find(13, newer.n - 1);
  walk_damage(missing, 7);
  list = newer_blocks;
  foreach (older_blocks[index]) list.push_back(older_blocks[index]);
  flash_read_time = 40;
  walk_restart(list);
  walk_resume(list, "fall-back", expected);
  if (expected.result != 1 || !expected.fell_back || expected.generation != 12)
    tb_error($sformatf(
             "the model gives result %0d, fell back %0d, generation %0d",
             expected.result,
             expected.fell_back,
             expected.generation
             ));
  if (walk_first.size() == 5 && walk_first[3] < walk_reads.size()) begin
    longint unsigned last;
    last = 0;
    for (int index = walk_first[2]; index < walk_first[3]; index++)
      if (walk_reads[index].full && walk_reads[index].last_beat > last)
        last = walk_reads[index].last_beat;
    $display("fall-back: last beat of pass 2 of 13 in cycle %0d, seal check of 12 from %0d", last,
             walk_reads[walk_first[3]].command);
  end else begin
    tb_error($sformatf("fall-back: %0d walks, five expected", walk_first.size()));
  end
endtask

// A block listed twice, and then the seal failed in blocks A, B and C with
// its trailer intact, A listed twice, and good in E further on
task automatic test_large_listed_twice();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  scan_block_t list[$];
  scan_block_t failed[$];
  bit [26:0] seal;

  default_config();
  erase_all();
  walk_dies(16, dies);
  dump = walk_model_dump(14, 240);
  walk_preload(dump, dies, 370, 1, blocks);
  list = blocks;
  list.push_back(blocks[3]);
  walk_restart(list);
  walk_resume(list, "block listed twice", expected);
  if (expected.result != 1 || expected.counter[RC_DUPLICATE] != 0)
    tb_error($sformatf(
             "block listed twice: the model gives result %0d and %0d duplicates",
             expected.result,
             expected.counter[RC_DUPLICATE]
             ));

  seal = walk_find(14, dump.n);
  failed.push_back('{2, 3, 380});
  failed.push_back('{7, 3, 381});
  failed.push_back('{11, 3, 382});
  foreach (failed[index]) begin
    bit [26:0] addr;
    addr = flash_addr(failed[index].chan, failed[index].die, failed[index].block, 0);
    walk_copy(seal, addr);
    walk_damage(addr, 3 + index);
  end
  list.delete();
  list.push_back(failed[0]);
  list.push_back(failed[0]);
  list.push_back(failed[1]);
  list.push_back(failed[2]);
  foreach (blocks[index]) list.push_back(blocks[index]);
  walk_load_scan(list);
  walk_resume(list, "seal listed twice", expected);
  if (expected.result != 1 || expected.generation != 14 || expected.seal_copies != 4 ||
      expected.counter[RC_SEAL_BAD] != 3 || expected.addr[dump.n] != seal)
    tb_error($sformatf(
             "seal listed twice: the model gives result %0d, generation %0d, %0d copies, %0d failed, seal at %s",
             expected.result,
             expected.generation,
             expected.seal_copies,
             expected.counter[RC_SEAL_BAD],
             addr_text(
                 expected.addr[dump.n]
             )
             ));
endtask

// Pass times against the bound at read times 40 and 8,000, with channels
// that never hold back a command, a beat or a status
task automatic test_large_walk_bound();
  model_dump dump;
  model_resume expected;
  scan_block_t dies[$];
  scan_block_t blocks[$];
  int read_times[$];

  default_config();
  erase_all();
  backpressure(0);
  walk_dies(CHANNELS * MAX_DIES, dies);
  dump = walk_model_dump(15, 1024);
  walk_preload(dump, dies, 390, 1, blocks);
  read_times = '{40, WALK_SLC_READ_TIME};
  foreach (read_times[run]) begin
    string label;
    label = $sformatf("bound at read time %0d", read_times[run]);
    flash_read_time = read_times[run];
    walk_restart(blocks);
    walk_resume(blocks, label, expected, 8000000);
    walk_check_bounds(expected, label, 1);
  end
endtask
