// Resume tests, included in tb_psb_top

scan_block_t scan[$];

// Log entries drained after the last RESUME
log_record_t resume_log[$];

`ifdef PSB_LARGE
localparam int RESUME_DECODERS = 2;
`else
localparam int RESUME_DECODERS = 1;
`endif

// Figures of the pass bound
localparam int PASS_REQUEST = 6;
localparam int PASS_STATUS = CHANNELS + 3;
localparam int PASS_PAGE = 2 * PAGE_BEATS;
localparam int PASS_TRAILER = 2 * TRAILER_BEATS;
localparam int PASS_NEXT = 6;
localparam int PASS_VERDICT = 485;
localparam int PASS_CODEWORD = 2 * CODEWORD_BEATS;
localparam int PASS_READOUT = 128;
localparam int PASS_END = 10;

// The channel model takes a cycle to start a read's beats after its read
// time and one to offer the status after the last beat
localparam int FLASH_READ_EXTRA = 2;

// Cycles a read's first beat may wait at its channel head while fewer than
// DECODERS other reads of its kind have beats in flight: two to bind, a
// page codeword in progress and the readout that frees its chunk buffer
localparam int HEAD_WAIT_LIMIT = 394;

// Read time from which every die with a walked entry must have a read
// between command and status in some cycle of pass 1
localparam int OVERLAP_READ_TIME = 8 * CHANNELS + 16;

// Beats of one read further apart than this are a pause
localparam int PORT_GAP = 8;

// Flash reads at the ports

typedef struct {
  bit [26:0]         addr;
  bit                full;
  bit [OFFSET_W-1:0] offset;
  longint unsigned   command;
  longint unsigned first_valid;
  longint unsigned first_beat;
  longint unsigned last_beat;
  int              beats;
  longint unsigned status_valid;
  longint unsigned status;
} port_read_t;

typedef struct {
  longint unsigned from;
  longint unsigned to;
} beat_gap_t;

port_read_t port_reads[$];
beat_gap_t port_gaps[int][$];
int port_beat_wait[MAX_CHANNELS][$];
int port_status_wait[int][$];
bit port_watch_on;

always @(posedge clk) begin
  if (!rst_n) begin
    for (int chan = 0; chan < MAX_CHANNELS; chan++) port_beat_wait[chan].delete();
    port_status_wait.delete();
  end else if (port_watch_on) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      int index;
      int key;

      // read beats, in command order on the channel
      if (fr_tvalid[chan] && port_beat_wait[chan].size() != 0) begin
        index = port_beat_wait[chan][0];
        if (port_reads[index].first_valid == 0) port_reads[index].first_valid = cycle;
        if (fr_tready[chan]) begin
          if (port_reads[index].beats == 0) port_reads[index].first_beat = cycle;
          else if (cycle - port_reads[index].last_beat > PORT_GAP)
            port_gaps[index].push_back('{port_reads[index].last_beat, cycle});
          port_reads[index].last_beat = cycle;
          port_reads[index].beats++;
          if (fr_tlast[chan]) void'(port_beat_wait[chan].pop_front());
        end
      end

      // statuses, by tag
      key = chan * 256 + int'(fc_sts[chan].tag);
      if (fc_sts_valid[chan] && port_status_wait.exists(key) &&
          port_status_wait[key].size() != 0) begin
        index = port_status_wait[key][0];
        if (port_reads[index].status_valid == 0) port_reads[index].status_valid = cycle;
        if (fc_sts_ready[chan]) begin
          port_reads[index].status = cycle;
          void'(port_status_wait[key].pop_front());
        end
      end

      // read commands
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM) begin
        index = port_reads.size();
        port_reads.push_back('{flash_addr(chan, fc_cmd[chan].die, fc_cmd[chan].block,
                                          fc_cmd[chan].page),
                               fc_cmd[chan].op == FOP_READ_PAGE, fc_cmd[chan].read_offset, cycle,
                               0, 0, 0, 0, 0, 0});
        port_beat_wait[chan].push_back(index);
        port_status_wait[chan*256+int'(fc_cmd[chan].tag)].push_back(index);
      end
    end
  end
end

function automatic void start_port_reads();
  port_reads.delete();
  port_gaps.delete();
  for (int chan = 0; chan < MAX_CHANNELS; chan++) port_beat_wait[chan].delete();
  port_status_wait.delete();
  port_watch_on = 1;
endfunction

function automatic longint unsigned first_beat(int read);
  return port_reads[read].first_beat;
endfunction

function automatic longint unsigned last_beat(int read);
  return port_reads[read].last_beat;
endfunction

// Die of an address as channel * MAX_DIES + die
function automatic int die_key(bit [26:0] addr);
  return int'(addr[26:21]);
endfunction

function automatic string die_text(int key);
  return $sformatf("c%0d d%0d", key / MAX_DIES, key % MAX_DIES);
endfunction

function automatic int chan_read_time(int chan);
  return flash_chan_read_time.exists(chan) ? flash_chan_read_time[chan] : flash_read_time;
endfunction

// The walk as the flash contents give it

typedef struct {
  bit [26:0]      addr;
  int             entry;
  trailer_class_e verdict;
  bit [31:0]      generation;
  int             seq;
  bit [7:0]       ptype;
} scan_step_t;

typedef struct {
  bit [26:0]         addr;
  bit                full;
  bit [OFFSET_W-1:0] offset;
} die_read_t;

// Trailer reads of each die in one pass, in the die's order
scan_step_t scan_steps[int][$];
bit scan_have_gen;
bit [31:0] scan_newest;

// A trailer read is retried from its entry's level, and the verdict is that
// of the read, not of one attempt
function automatic void predict_scan_walk(scan_block_t list[$]);
  resume_cfg_t settings;
  settings = resume_config();
  scan_steps.delete();
  scan_have_gen = 0;
  scan_newest = 0;
  foreach (list[index]) begin
    int entry_level;
    if (list[index].chan >= CHANNELS || list[index].die >= MAX_DIES) continue;
    entry_level = 0;
    for (int page = 0; page < pages_per_block; page++) begin
      beat_t words[];
      scan_step_t step;
      int level;
      int attempts;
      step = '{flash_addr(list[index].chan, list[index].die, list[index].block, page), index,
               TR_ERASED, 0, 0, 0};
      step.verdict = psb_model::trailer_read(store, step.addr, entry_level, settings, null, words,
                                             level, attempts);
      if (level >= 0) entry_level = level;
      if (step.verdict == TR_ACCEPTED) begin
        step.generation = words[0][63:32];
        step.seq = int'(words[1][11:0]);
        step.ptype = words[1][23:16];
        if (!scan_have_gen || step.generation > scan_newest) scan_newest = step.generation;
        scan_have_gen = 1;
      end
      scan_steps[die_key(step.addr)].push_back(step);
      if (step.verdict == TR_ERASED) break;
    end
  end
endfunction

// Seal copies of a generation: the four lowest scan positions of different
// pages, a page listed twice taking its lower position
function automatic void scan_seal_copies(bit [31:0] generation, ref bit [26:0] copies[$]);
  int lowest[bit [26:0]];
  int positions[$];
  copies.delete();
  foreach (scan_steps[key]) begin
    foreach (scan_steps[key][step]) begin
      int position;
      bit [26:0] addr;
      if (scan_steps[key][step].verdict != TR_ACCEPTED ||
          scan_steps[key][step].ptype != PT_SEAL ||
          scan_steps[key][step].generation != generation)
        continue;
      addr = scan_steps[key][step].addr;
      position = scan_steps[key][step].entry * 512 + int'(addr[8:0]);
      if (!lowest.exists(addr) || position < lowest[addr]) lowest[addr] = position;
    end
  end
  foreach (lowest[addr]) begin
    int slot;
    slot = 0;
    while (slot < positions.size() && positions[slot] < lowest[addr]) slot++;
    positions.insert(slot, lowest[addr]);
    copies.insert(slot, addr);
  end
  while (copies.size() > 4) void'(copies.pop_back());
endfunction

function automatic bit is_seal_copy(bit [26:0] addr);
  beat_t beats[];
  beat_t words[];
  store.read(addr, beats);
  if (psb_model::trailer_check(beats, resume_config(), words) != TR_ACCEPTED) return 0;
  return words[1][23:16] == PT_SEAL;
endfunction

function automatic bit [31:0] seal_generation(bit [26:0] addr);
  beat_t beats[];
  beat_t words[];
  store.read(addr, beats);
  if (psb_model::trailer_check(beats, resume_config(), words) != TR_ACCEPTED) return 0;
  return words[0][63:32];
endfunction

// Reads of each die in a pass 2 that runs on the seal copy given: every
// trailer of the walk, and the full read of each wanted copy right after
// its trailer. Returns 0 when the seal does not give its terms.
function automatic bit pass2_reads(bit [26:0] seal, ref die_read_t reads[int][$]);
  beat_t beats[];
  beat_t word;
  int bad_chunks;
  int n;
  int link_first[$];
  bit [31:0] link_generation[$];
  bit [31:0] owner[$];
  bit unplaced[$];

  reads.delete();
  store.read(seal, beats);
  void'(psb_model::page_decode(beats, bad_chunks));
  n = int'(beats[1][31:0]);
  if (!psb_model::links_good(beats, beats[2112][63:32], link_first, link_generation)) return 0;
  for (int seq = 0; seq < n; seq++) begin
    bit [31:0] generation;
    generation = link_generation[0];
    foreach (link_first[link]) if (link_first[link] <= seq) generation = link_generation[link];
    owner.push_back(generation);
    word = psb_model::seal_word(beats, SEAL_UNPLACED_FIRST + seq / 64);
    unplaced.push_back(word[seq%64]);
  end

  foreach (scan_steps[key]) begin
    foreach (scan_steps[key][step]) begin
      scan_step_t read;
      read = scan_steps[key][step];
      reads[key].push_back('{read.addr, 0, 0});
      if (read.verdict == TR_ACCEPTED && read.ptype != PT_SEAL && read.seq < n &&
          read.generation == owner[read.seq] && !unplaced[read.seq])
        reads[key].push_back('{read.addr, 1, 0});
    end
  end
  return 1;
endfunction

// Phases of a resume at the ports. Pass 1 commands trailer reads only and
// a seal check full reads of seal copies only. A pass 2 starts with the
// first trailer read after a seal check and ends at the next seal check
// or at RESUME_DONE. Each phase is a run of port_reads.

typedef enum int {
  PH_PASS1,
  PH_SEAL,
  PH_PASS2
} phase_e;

typedef struct {
  phase_e          kind;
  int              first;
  int              last;
  longint unsigned start;
  longint unsigned ends;
} resume_phase_t;

resume_phase_t resume_phases[$];

// Reads and bound of each pass, for the tests that print them
typedef struct {
  phase_e          kind;
  longint unsigned start;
  longint unsigned ends;
  int              trailers;
  int              pages;
  int              read_time;
  longint unsigned bound;
} pass_figures_t;

pass_figures_t pass_figures[$];

function automatic string phase_text(phase_e kind);
  case (kind)
    PH_PASS1: return "pass 1";
    PH_SEAL: return "seal check";
    default: return "pass 2";
  endcase
endfunction

function automatic void split_phases(string label, longint unsigned done_at);
  resume_phases.delete();
  foreach (port_reads[index]) begin
    phase_e kind;
    if (!port_reads[index].full) begin
      kind = (resume_phases.size() != 0 && resume_phases[$].kind == PH_SEAL) ? PH_PASS2 :
          (resume_phases.size() == 0 ? PH_PASS1 : resume_phases[$].kind);
    end else if (is_seal_copy(port_reads[index].addr)) begin
      kind = PH_SEAL;
    end else begin
      kind = PH_PASS2;
      if (resume_phases.size() == 0 || resume_phases[$].kind != PH_PASS2)
        tb_error($sformatf(
                 "%s: full read of %s in cycle %0d outside pass 2",
                 label,
                 addr_text(
                     port_reads[index].addr
                 ),
                 port_reads[index].command
                 ));
    end
    if (resume_phases.size() == 0 || resume_phases[$].kind != kind ||
        kind == PH_SEAL && seal_generation(port_reads[index].addr) !=
        seal_generation(port_reads[resume_phases[$].last].addr)) begin
      if (resume_phases.size() != 0) resume_phases[$].ends = port_reads[index].command;
      resume_phases.push_back('{kind, index, index, port_reads[index].command, done_at});
    end else begin
      resume_phases[$].last = index;
    end
  end
endfunction

// Reads of each die in a phase, in command order. With collapse set the
// attempts of one read, which follow one another on the die, count as one
// read at offset 0.
function automatic void phase_die_reads(resume_phase_t phase, ref die_read_t reads[int][$],
                                        input bit collapse = 0);
  reads.delete();
  for (int index = phase.first; index <= phase.last; index++) begin
    int key;
    key = die_key(port_reads[index].addr);
    if (collapse && reads.exists(key) && reads[key].size() != 0 &&
        reads[key][$].addr == port_reads[index].addr &&
        reads[key][$].full == port_reads[index].full)
      continue;
    reads[key].push_back('{port_reads[index].addr, port_reads[index].full,
                           collapse ? '0 : port_reads[index].offset});
  end
endfunction

function automatic string die_read_text(die_read_t read);
  return $sformatf("%s read of %s at offset %0d", read.full ? "full" : "trailer",
                   addr_text(read.addr), int'($signed(read.offset)));
endfunction

function automatic void compare_die_reads(string label, ref die_read_t seen[int][$],
                                          ref die_read_t expected[int][$]);
  foreach (expected[key]) begin
    int length;
    length = seen.exists(key) ? seen[key].size() : 0;
    for (int index = 0; index < expected[key].size() || index < length; index++) begin
      string wanted;
      string found;
      if (index < expected[key].size() && index < length &&
          seen[key][index] == expected[key][index])
        continue;
      wanted = "nothing";
      found = "nothing";
      if (index < expected[key].size()) wanted = die_read_text(expected[key][index]);
      if (index < length) found = die_read_text(seen[key][index]);
      tb_error($sformatf("%s: read %0d of %s is a %s, the walk gives %s", label, index,
                         die_text(key), found, wanted));
      break;
    end
  end
  foreach (seen[key])
    if (!expected.exists(key))
      tb_error($sformatf("%s: %0d reads on %s, which the walk does not visit", label,
                         seen[key].size(), die_text(key)));
endfunction

// Most dies with a read between command and status in one cycle of a
// phase. A die has its last read commanded open or none.
function automatic int phase_overlap(resume_phase_t phase);
  int most;
  int last_of[int];
  most = 0;
  for (int index = phase.first; index <= phase.last; index++) begin
    int open;
    longint unsigned at;
    at = port_reads[index].command;
    last_of[die_key(port_reads[index].addr)] = index;
    open = 0;
    foreach (last_of[key])
    if (port_reads[last_of[key]].status == 0 || port_reads[last_of[key]].status > at) open++;
    if (open > most) most = open;
  end
  return most;
endfunction

// Bound of a pass from the reads of each die, keyed by die
function automatic longint unsigned pass_bound(int trailers[int], int pages[int], int read_time);
  longint unsigned trailer_cost;
  longint unsigned page_cost;
  longint unsigned chain_most;
  longint unsigned queue_most;
  longint unsigned decoder_work;
  longint unsigned queue[int];
  trailer_cost = PASS_NEXT + PASS_REQUEST + read_time + PASS_CODEWORD + PASS_TRAILER +
      PASS_VERDICT + PASS_READOUT + PASS_STATUS;
  page_cost = PASS_NEXT + PASS_REQUEST + read_time + PASS_PAGE + PASS_VERDICT + PASS_STATUS;
  chain_most = 0;
  decoder_work = 0;
  foreach (trailers[key]) begin
    longint unsigned chain;
    longint unsigned work;
    int pages_of;
    pages_of = pages.exists(key) ? pages[key] : 0;
    chain = longint'(trailers[key]) * trailer_cost + longint'(pages_of) * page_cost;
    work = longint'(pages_of) * PASS_PAGE + longint'(trailers[key]) * PASS_TRAILER;
    if (chain > chain_most) chain_most = chain;
    decoder_work += work;
    queue[key/MAX_DIES] = (queue.exists(key / MAX_DIES) ? queue[key/MAX_DIES] : 0) + work;
  end
  queue_most = 0;
  foreach (queue[chan]) if (queue[chan] > queue_most) queue_most = queue[chan];
  return (decoder_work + RESUME_DECODERS - 1) / RESUME_DECODERS + queue_most + chain_most +
      PASS_VERDICT + PASS_END;
endfunction

// The bound holds for channels that take every command at once, offer each
// status as soon as the read time allows and never pause their beats
function automatic bit bound_applies();
  return flash_cmd_idle_pct == 0 && flash_fr_idle_pct == 0 && flash_sts_idle_pct == 0 &&
      flash_read_status_hold == 0;
endfunction

// Longest run of cycles in which a read's first beat waits at its channel
// head while fewer than DECODERS other reads of its kind are between their
// first beat taken and their last beat taken
function automatic int head_wait(int read);
  int run;
  int longest;
  int others[$];
  int trailers[$];
  longint unsigned from;
  longint unsigned to;
  from = port_reads[read].first_valid;
  to = port_reads[read].first_beat;
  if (from == 0 || to <= from + HEAD_WAIT_LIMIT) return 0;
  foreach (port_reads[other]) begin
    if (port_reads[other].command > to) break;
    if (other == read || port_reads[other].first_beat == 0 ||
        port_reads[other].first_beat > to || port_reads[other].last_beat < from)
      continue;
    if (port_reads[other].full == port_reads[read].full) others.push_back(other);
    if (!port_reads[other].full) trailers.push_back(other);
  end

  // Cycles with a trailer read between its first and last beat are left
  // out, a little more than the specification's cycles of trailer beats,
  // because the ports keep only those two beats of each read.
  run = 0;
  longest = 0;
  for (longint unsigned at = from; at < to; at++) begin
    int flowing;
    bit trailer_beats;
    flowing = 0;
    trailer_beats = 0;
    foreach (others[k])
    if (at >= port_reads[others[k]].first_beat && at <= port_reads[others[k]].last_beat)
      flowing++;
    foreach (trailers[k])
    if (at >= port_reads[trailers[k]].first_beat && at <= port_reads[trailers[k]].last_beat)
      trailer_beats = 1;
    if (trailer_beats) continue;
    run = (flowing < RESUME_DECODERS) ? run + 1 : 0;
    if (run > longest) longest = run;
  end
  return longest;
endfunction

// Reads with beats shown between two cycles, for the log
function automatic void show_reads_between(longint unsigned from, longint unsigned to);
  foreach (port_reads[index]) begin
    if (port_reads[index].command > to) break;
    if (port_reads[index].first_valid == 0 || port_reads[index].first_valid > to ||
        port_reads[index].last_beat < from)
      continue;
    $display("- %s read of %s: command %0d, first beat shown %0d, beats %0d to %0d (%0d), status %0d",
             port_reads[index].full ? "full" : "trailer", addr_text(port_reads[index].addr),
             port_reads[index].command, port_reads[index].first_valid,
             port_reads[index].first_beat, port_reads[index].last_beat, port_reads[index].beats,
             port_reads[index].status);
  end
endfunction

// Read commands at the ports, for the check of their offsets
typedef struct {
  bit [26:0]         addr;
  bit                full;
  bit [OFFSET_W-1:0] offset;
  longint unsigned   command;
} level_read_t;

// Level of an offset in the retry table in use, or -1
function automatic int level_of_offset(bit [OFFSET_W-1:0] offset);
  if (offset == 0) return 0;
  for (int level = 1; level <= retry_count; level++) if (retry_offset[level] == offset) return level;
  return -1;
endfunction

// Level of attempt number step of a read that starts at level start: the
// start, the default, then the table in order without the start. -1 when
// the read has no attempt left.
function automatic int nth_level(int start, int step);
  int level;
  if (step == 0) return start;
  if (start != 0) begin
    if (step == 1) return 0;
    step--;
  end
  level = 0;
  while (step > 0) begin
    level++;
    if (level > retry_count) return -1;
    if (level != start) step--;
  end
  return level;
endfunction

// The attempts of each read at the ports. Those of a trailer or page read
// follow one another on their die, and those of a seal copy may be split
// over the two rounds of the seal check. Their offsets must follow the
// read's order of levels, so a read is commanded at most RETRY_COUNT + 1
// times and only at offset 0 with retry off, and a page read in full must
// start at the offset at which its trailer read ended.
function automatic void check_read_levels(ref level_read_t commands[$], input string label);
  bit [26:0] last_addr[int];
  bit last_full[int];
  int last_levels[int][$];
  int seal_levels[bit [26:0]][$];
  bit seal_page[bit [26:0]];
  int shown;
  int retried;
  int reads;
  shown = 0;
  retried = 0;
  reads = 0;
  foreach (commands[index]) begin
    int key;
    int level;
    int wanted;
    bit fresh;
    bit [26:0] addr;
    string problem;
    addr = commands[index].addr;
    key = die_key(addr);
    level = level_of_offset(commands[index].offset);
    problem = "";
    if (level < 0) begin
      problem = "an offset outside the retry table in use";
    end else if (commands[index].full &&
                 (seal_page.exists(addr) ? seal_page[addr] : is_seal_copy(addr))) begin
      seal_page[addr] = 1;
      if (!seal_levels.exists(addr)) begin
        seal_levels[addr].push_back(level);
        reads++;
      end else begin
        wanted = nth_level(seal_levels[addr][0], seal_levels[addr].size());
        if (seal_levels[addr].size() == 1) retried++;
        if (level != wanted)
          problem = $sformatf("level %0d as attempt %0d of the seal copy, its order gives %0d",
                              level, seal_levels[addr].size(), wanted);
        seal_levels[addr].push_back(level);
      end
    end else begin
      if (commands[index].full) seal_page[addr] = 0;
      fresh = !last_addr.exists(key) || last_addr[key] != addr || last_full[key] != commands[index].full;
      if (!fresh) foreach (last_levels[key][step]) if (last_levels[key][step] == level) fresh = 1;
      if (fresh) begin
        if (commands[index].full &&
            (!last_addr.exists(key) || last_addr[key] != addr || last_full[key] ||
             last_levels[key][$] != level))
          problem = $sformatf(
              "a full read at level %0d, not right after the trailer read of its page ending at that level",
              level);
        last_addr[key] = addr;
        last_full[key] = commands[index].full;
        last_levels[key].delete();
        last_levels[key].push_back(level);
        reads++;
      end else begin
        wanted = nth_level(last_levels[key][0], last_levels[key].size());
        if (last_levels[key].size() == 1) retried++;
        if (level != wanted)
          problem = $sformatf("level %0d as attempt %0d of the read, its order gives %0d", level,
                              last_levels[key].size(), wanted);
        last_levels[key].push_back(level);
      end
    end
    if (problem != "" && shown++ < 6)
      tb_error($sformatf("%s: %s read of %s at offset %0d in cycle %0d: %s", label,
                         commands[index].full ? "full" : "trailer", addr_text(addr),
                         int'($signed(commands[index].offset)), commands[index].command, problem));
  end
  $display("[%0d] %s: %0d read commands make %0d reads, %0d of them retried, at a retry count of %0d",
           cycle, label, commands.size(), reads, retried, retry_count);
endfunction

// Checks at the ports of one RESUME that ended with a result. The reads
// must follow the walk die by die, one per die between command and status,
// with the seal copies alone and every wanted copy read in full right after
// its trailer. Reads of different dies must overlap, a first beat must not
// wait at its channel head while a decoder of its kind is free, each pass
// must end within its bound where the channels allow it, and RESUME_DONE
// must come after the last status.
function automatic void check_resume_ports(scan_block_t list[$], model_resume expected,
                                           longint unsigned done_at, string label);
  die_read_t seen[int][$];
  die_read_t wanted[int][$];
  longint unsigned busy_until[int];
  longint unsigned last_status;
  bit [26:0] copies[$];
  bit [26:0] read_copies[$];
  level_read_t commands[$];
  bit [26:0] seal;
  int seal_phases;
  int seal_count;
  int candidate;
  int waits;
  int most_wait;
  int slowest_first;

  predict_scan_walk(list);
  slowest_first = chan_read_time(0) + FLASH_READ_EXTRA;
  for (int chan = 1; chan < CHANNELS; chan++)
    if (chan_read_time(chan) + FLASH_READ_EXTRA < slowest_first)
      slowest_first = chan_read_time(chan) + FLASH_READ_EXTRA;
  if (done_at == 0) tb_error($sformatf("%s: no RESUME_DONE in the event log", label));
  split_phases(label, done_at);

  // one read per die between command and status, every status before the end
  last_status = 0;
  foreach (port_reads[index]) begin
    int key;
    key = die_key(port_reads[index].addr);
    if (port_reads[index].status == 0 || port_reads[index].beats == 0) begin
      tb_error($sformatf("%s: read of %s commanded in cycle %0d has %0d beats and status %0d",
                         label, addr_text(port_reads[index].addr), port_reads[index].command,
                         port_reads[index].beats, port_reads[index].status));
      continue;
    end
    if (busy_until.exists(key) && port_reads[index].command <= busy_until[key])
      tb_error($sformatf(
               "%s: read of %s commanded in cycle %0d, the read before on its die took its status in %0d",
               label,
               addr_text(
                   port_reads[index].addr
               ),
               port_reads[index].command,
               busy_until[key]
               ));
    busy_until[key] = port_reads[index].status;
    if (port_reads[index].status > last_status) last_status = port_reads[index].status;
    if (done_at != 0 && port_reads[index].command > done_at)
      tb_error($sformatf("%s: read of %s commanded in cycle %0d, after RESUME_DONE in %0d", label,
                         addr_text(port_reads[index].addr), port_reads[index].command, done_at));
  end
  if (done_at != 0 && done_at <= last_status)
    tb_error($sformatf("%s: RESUME_DONE in cycle %0d, the last status taken in %0d", label,
                       done_at, last_status));

  // offsets of every read in its order of levels
  foreach (port_reads[index])
    commands.push_back('{port_reads[index].addr, port_reads[index].full, port_reads[index].offset,
                         port_reads[index].command});
  check_read_levels(commands, label);

  // the phases in turn
  seal_phases = 0;
  seal_count = 0;
  seal = 0;
  candidate = -1;
  pass_figures.delete();
  foreach (resume_phases[number]) begin
    resume_phase_t phase;
    string name;
    phase = resume_phases[number];
    name  = $sformatf("%s, %s from cycle %0d", label, phase_text(phase.kind), phase.start);

    if (phase.kind == PH_SEAL) begin
      bit [31:0] generation;
      seal_phases++;
      generation = scan_newest - seal_phases + 1;
      scan_seal_copies(generation, copies);
      if (seal_phases == 1 && copies.size() == 0) begin
        generation = scan_newest - 1;
        scan_seal_copies(generation, copies);
        seal_phases++;
      end
      candidate = (generation == scan_newest) ? 0 : 1;

      // the first round reads the copies in position order, and a second
      // round reads only copies read before
      read_copies.delete();
      for (int index = phase.first; index <= phase.last; index++) begin
        bit again;
        again = 0;
        foreach (read_copies[copy]) if (read_copies[copy] == port_reads[index].addr) again = 1;
        if (!again) read_copies.push_back(port_reads[index].addr);
      end
      seal_count = read_copies.size();
      if (seal_phases > 2 || seal_count > copies.size())
        tb_error($sformatf("%s: %0d seal copies read, generation %0d has %0d", name, seal_count,
                           generation, copies.size()));
      foreach (read_copies[copy])
        if (copy < copies.size() && read_copies[copy] != copies[copy])
          tb_error($sformatf("%s: seal copy %0d read at %s, the walk gives %s", name, copy,
                             addr_text(read_copies[copy]), addr_text(copies[copy])));
      for (int index = phase.first; index <= phase.last; index++) begin
        foreach (port_reads[other]) begin
          if (other == index) continue;
          if (port_reads[other].command <= port_reads[index].last_beat &&
              port_reads[other].last_beat >= port_reads[index].command)
            tb_error($sformatf(
                     "%s: read of %s in cycles %0d to %0d beside seal copy %s in %0d to %0d",
                     name,
                     addr_text(
                         port_reads[other].addr
                     ),
                     port_reads[other].command,
                     port_reads[other].last_beat,
                     addr_text(
                         port_reads[index].addr
                     ),
                     port_reads[index].command,
                     port_reads[index].last_beat
                     ));
        end
      end
      // Without retry the check ends at the copy that passes. With retry a
      // copy kept at a shifted level can be used ahead of later reads, which
      // the ports do not show, so the walk takes the model's copy.
      seal = port_reads[phase.last].addr;
      if (retry_count != 0 && expected.result == 1 && expected.generation == generation) begin
        seal = expected.addr[expected.pages-1];
        read_copies.push_back(seal);
        foreach (read_copies[copy]) if (read_copies[copy] == seal) read_copies.pop_back();
        if (read_copies.size() != seal_count)
          tb_error($sformatf("%s: the model uses seal copy %s, which was not read", name,
                             addr_text(seal)));
      end
      continue;
    end

    // walk order of each die, one entry for all the attempts of a read
    phase_die_reads(phase, seen, 1);
    if (phase.kind == PH_PASS1) begin
      wanted.delete();
      foreach (scan_steps[key])
      foreach (scan_steps[key][step]) wanted[key].push_back('{scan_steps[key][step].addr, 0, 0});
    end else if (seal == 0 || !pass2_reads(seal, wanted)) begin
      tb_error($sformatf("%s: no passing seal copy ahead of it", name));
      continue;
    end
    compare_die_reads(name, seen, wanted);

    // overlap and bound
    begin
      int trailers[int];
      int pages[int];
      int read_time;
      int total_trailers;
      int total_pages;
      int overlap;
      longint unsigned bound;
      read_time = 0;
      total_trailers = 0;
      total_pages = 0;
      for (int index = phase.first; index <= phase.last; index++) begin
        int key;
        key = die_key(port_reads[index].addr);
        if (!trailers.exists(key)) trailers[key] = 0;
        if (!pages.exists(key)) pages[key] = 0;
        if (port_reads[index].full) begin
          pages[key]++;
          total_pages++;
        end else begin
          trailers[key]++;
          total_trailers++;
        end
        if (chan_read_time(key / MAX_DIES) + FLASH_READ_EXTRA > read_time)
          read_time = chan_read_time(key / MAX_DIES) + FLASH_READ_EXTRA;
      end
      overlap = phase_overlap(phase);
      if (trailers.num() >= 2 && overlap < 2)
        tb_error($sformatf("%s: the reads of its %0d dies never overlap", name, trailers.num()));
      if (phase.kind == PH_PASS1 && slowest_first >= OVERLAP_READ_TIME &&
          overlap < scan_steps.num())
        tb_error($sformatf("%s: at most %0d of the %0d walked dies had a read out at once", name,
                           overlap, scan_steps.num()));
      bound = pass_bound(trailers, pages, read_time);
      pass_figures.push_back('{phase.kind, phase.start, phase.ends, total_trailers, total_pages,
                               read_time, bound});
      $display(
          "[%0d] %s: %0d trailer and %0d full reads on %0d dies, at most %0d dies at once, %0d cycles to %0d, bound %0d at R = %0d",
          cycle, name, total_trailers, total_pages, trailers.num(), overlap,
          phase.ends - phase.start, phase.ends, bound, read_time);
      if (!bound_applies()) $display("[%0d] %s: bound not checked, the channels pause", cycle, name);
      if (bound_applies() && phase.ends - phase.start > bound)
        tb_error($sformatf("%s: took %0d cycles, above its bound of %0d", name,
                           phase.ends - phase.start, bound));
    end
  end

  // the reads of each phase against the walks of the model
  if (expected.walks.size() != resume_phases.size())
    tb_error($sformatf("%s: %0d phases at the ports, the model walks %0d", label,
                       resume_phases.size(), expected.walks.size()));
  foreach (resume_phases[number]) begin
    die_read_t modelled[int][$];
    phase_e kind;
    if (number >= expected.walks.size()) break;
    kind = (expected.walks[number].kind == WALK_PASS1) ? PH_PASS1 :
        (expected.walks[number].kind == WALK_SEAL ? PH_SEAL : PH_PASS2);
    if (kind != resume_phases[number].kind) begin
      tb_error($sformatf("%s: phase %0d is a %s at the ports, a %s in the model", label, number,
                         phase_text(resume_phases[number].kind), phase_text(kind)));
      break;
    end
    foreach (expected.walks[number].reads[key])
    foreach (expected.walks[number].reads[key][index])
    modelled[key].push_back('{expected.walks[number].reads[key][index].addr,
                              expected.walks[number].reads[key][index].full,
                              expected.walks[number].reads[key][index].offset});
    phase_die_reads(resume_phases[number], seen);
    compare_die_reads($sformatf("%s, %s from cycle %0d against the model", label, phase_text(kind),
                                resume_phases[number].start), seen, modelled);
  end

  // the outcome the phases give against the model
  if (expected.result == 1) begin
    if (resume_phases.size() == 0 || resume_phases[$].kind != PH_PASS2)
      tb_error($sformatf("%s: the resume does not end in a pass 2", label));
    else if (seal != expected.addr[expected.pages-1] || seal_count != expected.seal_copies ||
             candidate != int'(expected.fell_back))
      tb_error($sformatf(
               "%s: pass 2 ran on seal copy %s, copy %0d of its candidate %0d, the model uses %s, copy %0d of candidate %0d",
               label,
               addr_text(
                   seal
               ),
               seal_count,
               candidate,
               addr_text(
                   expected.addr[expected.pages-1]
               ),
               expected.seal_copies,
               expected.fell_back
               ));
  end

  // first beats at the channel heads
  waits = 0;
  most_wait = 0;
  foreach (port_reads[index]) begin
    int held;
    held = head_wait(index);
    if (port_reads[index].first_beat - port_reads[index].first_valid > most_wait)
      most_wait = int'(port_reads[index].first_beat - port_reads[index].first_valid);
    if (held <= HEAD_WAIT_LIMIT) continue;
    waits++;
    if (waits <= 5) show_reads_between(port_reads[index].first_valid, port_reads[index].first_beat);
    if (waits <= 5)
      tb_error($sformatf(
               "%s: %s read of %s shown at its channel head in cycle %0d, first beat taken in %0d, %0d cycles in a row with a decoder of its kind free",
               label,
               port_reads[index].full ? "full" : "trailer",
               addr_text(
                   port_reads[index].addr
               ),
               port_reads[index].first_valid,
               port_reads[index].first_beat,
               held
               ));
  end
  $display("[%0d] %s: %0d reads, longest wait of a first beat at its channel head %0d cycles (limit %0d with a decoder free)",
           cycle, label, port_reads.size(), most_wait, HEAD_WAIT_LIMIT);
  if (waits > 5) tb_error($sformatf("%s: %0d reads waited at their channel head", label, waits));
endfunction

// Checks at the ports of a stopped RESUME: at most one read command taken
// after the fault pulse, every read with its last beat and status by the
// end of the stop, and nothing commanded after it until now
function automatic void check_stop_ports(longint unsigned fault_at, longint unsigned stopped_at,
                                         string label);
  int late;
  if (stopped_at == 0) tb_error($sformatf("%s: no RESUME_STOPPED in the event log", label));
  late = 0;
  foreach (port_reads[index]) begin
    if (port_reads[index].command > fault_at) late++;
    if (port_reads[index].command > stopped_at)
      tb_error($sformatf("%s: read of %s commanded in cycle %0d, after the stop ended in %0d",
                         label, addr_text(port_reads[index].addr), port_reads[index].command,
                         stopped_at));
    else if (port_reads[index].status == 0 || port_reads[index].status > stopped_at ||
             port_reads[index].beats == 0 || port_reads[index].last_beat > stopped_at)
      tb_error($sformatf(
               "%s: read of %s commanded in cycle %0d: last beat %0d, status %0d, the stop ended in %0d",
               label,
               addr_text(
                   port_reads[index].addr
               ),
               port_reads[index].command,
               port_reads[index].last_beat,
               port_reads[index].status,
               stopped_at
               ));
  end
  $display("[%0d] %s: %0d reads, %0d commanded after the fault pulse in cycle %0d, stop ended in %0d",
           cycle, label, port_reads.size(), late, fault_at, stopped_at);
  if (late > CHANNELS + 1)
    tb_error($sformatf("%s: %0d read commands taken after the fault pulse, above %0d", label,
                       late, CHANNELS + 1));
endfunction

// Trailer reads of one walk over the scan list last checked
function automatic int scan_trailers();
  int reads;
  reads = 0;
  foreach (scan_steps[key]) reads += scan_steps[key].size();
  return reads;
endfunction

// Full reads of the last pass 2 of the copies of one page
function automatic int last_pass2_full_reads(bit [31:0] generation, int seq);
  int found;
  found = 0;
  if (resume_phases.size() == 0 || resume_phases[$].kind != PH_PASS2) return 0;
  for (int index = resume_phases[$].first; index <= resume_phases[$].last; index++) begin
    beat_t beats[];
    beat_t words[];
    if (!port_reads[index].full) continue;
    store.read(port_reads[index].addr, beats);
    if (psb_model::trailer_check(beats, resume_config(), words) == TR_ACCEPTED &&
        words[0][63:32] == generation && int'(words[1][11:0]) == seq)
      found++;
  end
  return found;
endfunction

// Cycle of the last pulse of an event in the log, 0 when there is none. The
// log must be emptied before the RESUME.
task automatic event_cycle(int code, output longint unsigned at);
  drain_log(resume_log);
  at = 0;
  foreach (resume_log[index])
    if (resume_log[index].code == code) at = reset_end_cycle + resume_log[index].stamp;
endtask

task automatic resume_done_cycle(output longint unsigned done_at);
  event_cycle(EV_RESUME_DONE, done_at);
endtask

function automatic resume_cfg_t resume_config();
  return
  '{
      pages_per_block: pages_per_block,
      gen_min: cfg.gen_min,
      gen_max: cfg.gen_max,
      max_pages: BUILD_MAX_PAGES,
      retry_count: retry_count,
      retry_offset: retry_offset
  }
  ;
endfunction

// The retry table, count last, when the test uses one. A reset leaves
// RETRY_COUNT at 0, so tests with retry off write nothing.
task automatic load_retry_table();
  if (retry_count == 0) return;
  u_apb.write(REG_RETRY_COUNT, 0);
  for (int level = 1; level <= RETRY_LEVELS; level++)
    u_apb.write(retry_offset_addr(level), retry_offset[level]);
  u_apb.write(REG_RETRY_COUNT, retry_count);
endtask

// A table of count levels spaced by step, from the offset start on
function automatic void spaced_table(int count, int start, int step);
  retry_count = count;
  retry_offset = '0;
  for (int level = 1; level <= count; level++)
    retry_offset[level] = OFFSET_W'(start + (level - 1) * step);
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
  load_retry_table();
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
  for (int counter = 0; counter < checked_counters(); counter++) begin
    u_apb.read(resume_counter_addr(counter), value);
    if (value != expected.counter[counter])
      tb_error($sformatf(
               "resume counter %0d reads %0d, model %0d", counter, value, expected.counter[counter]
               ));
  end
  for (int page = 0; page < expected.pages + 2; page++) begin
    bit [31:0] word;
    word = expected.manifest_word(page);
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_MANIFEST + page)), value);
    if (value != word)
      tb_error(
          $sformatf(
          "manifest entry %0d reads %h, model %h (%s)", page, value, word, addr_text(word[26:0])));
  end
  check_level_words(expected, "resume");
endtask

// Resume counters that a RESUME's checks read. With retry off the two
// retry counters are left to retry_regs, which checks them on a RESUME at
// a retry count of 0 after one with retry on.
function automatic int checked_counters();
  return (retry_count != 0) ? RESUME_COUNTERS : int'(RC_RETRIED);
endfunction

// Level words of the manifest against the model, all of them when the
// manifest is short
task automatic check_level_words(model_resume expected, string label);
  bit [31:0] value;
  int shown;
  int levelled;
  int last;
  shown = 0;
  levelled = 0;
  last = expected.pages + 2;
  for (int page = 0; page < last; page++) begin
    bit [31:0] word;
    word = expected.level_word(page);
    if (word != 0) levelled++;
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + page)), value);
    if (value != word && shown++ < 6)
      tb_error($sformatf("%s: level word of manifest entry %0d reads %h, model %h", label, page,
                         value, word));
  end
  $display("[%0d] %s: %0d level words read, %0d of them above the default level", cycle, label,
           last, levelled);
endtask

// RETRY_FAIL in the log of a RESUME with a result: once, with RESUME_DONE's
// timestamp and after it, when some read was retried and decoded at no
// attempt, and then with the address and kind of the model's read
function automatic void check_retry_event(ref log_record_t seen[$], input model_resume expected,
                                          input string label);
  int done;
  int failed[$];
  done = -1;
  foreach (seen[index]) begin
    if (seen[index].code == EV_RESUME_DONE) done = index;
    if (seen[index].code == EV_RETRY_FAIL) failed.push_back(index);
  end
  if (!expected.retry_fail) begin
    if (failed.size() != 0)
      tb_error($sformatf("%s: RETRY_FAIL logged with argument %h, the model has no failed retry",
                         label, seen[failed[0]].arg));
    return;
  end
  $display("[%0d] %s: the model's RETRY_FAIL names the %s read of %s", cycle, label,
           expected.fail_kind.name(), addr_text(expected.fail_addr));
  if (failed.size() != 1) begin
    tb_error($sformatf("%s: RETRY_FAIL logged %0d times, the model has it once", label,
                       failed.size()));
    return;
  end
  if (seen[failed[0]].arg != expected.retry_fail_arg())
    tb_error($sformatf("%s: RETRY_FAIL argument %h, model %h (%s read of %s)", label,
                       seen[failed[0]].arg, expected.retry_fail_arg(), expected.fail_kind.name(),
                       addr_text(expected.fail_addr)));
  if (done < 0 || failed[0] < done || seen[failed[0]].stamp != seen[done].stamp ||
      seen[failed[0]].mode != MODE_RESUME)
    tb_error($sformatf("%s: RETRY_FAIL is %s, RESUME_DONE %s", label,
                       entry_text(seen[failed[0]]), done < 0 ? "not logged" :
                                                               entry_text(seen[done])));
endfunction

// RESUME with the reads recorded at the ports, then the result against the
// model and the reads against the walk
task automatic resume_and_check(scan_block_t list[$], int expected_result = -1);
  model_resume expected;
  log_record_t seen[$];
  longint unsigned done_at;
  expected = psb_model::predict_resume(store, list, resume_config());
  if (expected_result >= 0 && expected.result != expected_result)
    tb_error(
        $sformatf(
        "the model gives result %0d where the test set up %0d", expected.result, expected_result));
  drain_log(seen);
  start_port_reads();
  start_resume();
  wait_resume_end(3000000);
  port_watch_on = 0;
  resume_done_cycle(done_at);
  check_retry_event(resume_log, expected, "resume");
  check_resume(expected);
  check_resume_ports(list, expected, done_at, "resume");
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

// Every resume_and_check also holds the reads at the ports to the walk, the
// seal check and the head rule (check_resume_ports)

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

// Leftover copies of a failed seal program and a failed data program. Both
// copies of data page 2 are wanted, so pass 2 reads both in full whichever
// passes first.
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
  count = last_pass2_full_reads(5, 2);
  if (count != 2)
    tb_error($sformatf("pass 2 read %0d copies of data page 2 in full, 2 are on flash", count));
endtask

// A fault stops the scan in pass 1 and in pass 2, and a later RESUME starts
// over and matches the model. At most one read command follows the fault
// pulse, every read has its last beat and status before the stop ends, and
// nothing is commanded after it. RESUME_NEWEST keeps the value of the RESUME
// before when pass 1 was cut, zero after the reset, and takes the newest
// generation once pass 1 has ended.
task automatic test_resume_stop();
  model_dump dump;
  model_resume expected;
  log_record_t seen[$];
  bit [31:0] newest;
  int count;
  default_config();
  dump_for_resume(dump);
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  expected = psb_model::predict_resume(store, scan, resume_config());
  for (int pass = 1; pass <= 2; pass++) begin
    longint unsigned stopped_at;
    string label;
    label = $sformatf("stop in pass %0d", pass);
    newest = (pass == 1) ? 0 : expected.newest;
    reads_issued = 0;
    full_reads_issued = 0;
    drain_log(seen);
    start_port_reads();
    start_resume();
    if (pass == 1) while (reads_issued < 12) @(posedge clk);
    else while (full_reads_issued < 2) @(posedge clk);
    u_pmic.power_fail(2'b01);
    while (!fault_seen) @(posedge clk);
    wait_resume_end(200000);
    event_cycle(EV_RESUME_STOPPED, stopped_at);
    read_event_count(EV_RESUME_STOPPED, count);
    if (count != pass) tb_error($sformatf("RESUME_STOPPED count %0d after stop %0d", count, pass));
    u_apb.expect_read(REG_RESUME_STATUS, 32'h3, 32'h3);
    u_apb.expect_read(REG_RESUME_NEWEST, newest);
    u_pmic.power_up();
    wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
    port_watch_on = 0;
    check_stop_ports(fault_cycle, stopped_at, label);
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

// Full reads each followed on their die by the trailer read of a later page
// of the same block, which must be commanded after the full read's status
function automatic int trailers_behind_pages(string label);
  int found;
  found = 0;
  foreach (port_reads[index]) begin
    if (!port_reads[index].full) continue;
    for (int later = index + 1; later < port_reads.size(); later++) begin
      if (die_key(port_reads[later].addr) != die_key(port_reads[index].addr)) continue;
      if (!port_reads[later].full && port_reads[later].addr[20:9] ==
          port_reads[index].addr[20:9] && port_reads[later].addr[8:0] >
          port_reads[index].addr[8:0]) begin
        found++;
        if (port_reads[index].status == 0 ||
            port_reads[later].command <= port_reads[index].status)
          tb_error($sformatf("%s: trailer read of %s in cycle %0d, full read of %s open till %0d",
                             label, addr_text(port_reads[later].addr),
                             port_reads[later].command, addr_text(port_reads[index].addr),
                             port_reads[index].status));
      end
      break;
    end
  end
  return found;
endfunction

// A whole dump in one block of one die, beside an erased block on another
// die, resumed twice without a reset in between. The die's reads form one
// chain: in pass 2 each page's full read comes right after its trailer read,
// and the next trailer read of the block only after the full read's status.
// In the first run every read status carries the fail bit, which resume
// ignores.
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
    resume_and_check(scan, 1);
    behind = trailers_behind_pages(label);
    full = 0;
    foreach (port_reads[index]) if (port_reads[index].full) full++;
    $display("[%0d] %s: %0d reads, %0d of them in full, %0d trailer reads behind a full read of their block",
             cycle, label, port_reads.size(), full, behind);
    if (behind != dump.n)
      tb_error($sformatf("%s: %0d trailer reads follow a page read of their block, the dump gives %0d",
                         label, behind, dump.n));
  end
  flash_read_fail_pct = 0;
endtask
