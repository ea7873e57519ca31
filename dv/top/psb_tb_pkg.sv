// State shared by the top-level testbench, its models and its tests
package psb_tb_pkg;

  import psb_pkg::*;
  import psb_model_pkg::*;

  // Register map, byte offsets
  localparam bit [15:0] REG_ID = 16'h000;
  localparam bit [15:0] REG_BUILD = 16'h004;
  localparam bit [15:0] REG_CMD = 16'h010;
  localparam bit [15:0] REG_CMD_STATUS = 16'h014;
  localparam bit [15:0] REG_STATUS = 16'h020;
  localparam bit [15:0] REG_VFILT = 16'h024;
  localparam bit [15:0] REG_ENERGY = 16'h028;
  localparam bit [15:0] REG_TAGS_IN_FLIGHT = 16'h02C;
  localparam bit [15:0] REG_CLASS_COUNT0 = 16'h040;
  localparam bit [15:0] REG_DUMP_PERSISTED = 16'h050;
  localparam bit [15:0] REG_DUMP_SKIPPED = 16'h054;
  localparam bit [15:0] REG_DUMP_POISONED = 16'h058;
  localparam bit [15:0] REG_DUMP_PAGES = 16'h05C;
  localparam bit [15:0] REG_RESUME_STATUS = 16'h060;
  localparam bit [15:0] REG_RESUME_GENERATION = 16'h064;
  localparam bit [15:0] REG_RESUME_PAGES = 16'h068;
  localparam bit [15:0] REG_DUMP_GENERATION = 16'h06C;
  localparam bit [15:0] REG_DUMP_LINKS = 16'h070;
  localparam bit [15:0] REG_RESUME_NEWEST = 16'h074;
  localparam bit [15:0] REG_RESUME_RETRIED = 16'h078;
  localparam bit [15:0] REG_RESUME_RECOVERED = 16'h07C;
  localparam bit [15:0] REG_RESUME_COUNTER0 = 16'h080;
  localparam bit [15:0] REG_EVENT_STATUS = 16'h0A0;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0A4;
  localparam bit [15:0] REG_IRQ_STATUS = 16'h0A8;
  localparam bit [15:0] REG_EVENT_COUNT0 = 16'h100;
  localparam bit [15:0] REG_PG_ENABLE = 16'h200;
  localparam bit [15:0] REG_FAULT_WINDOW = 16'h204;
  localparam bit [15:0] REG_DEBOUNCE_WINDOW = 16'h208;
  localparam bit [15:0] REG_IIR_SHIFT = 16'h20C;
  localparam bit [15:0] REG_V_DROPOUT = 16'h210;
  localparam bit [15:0] REG_CAP_COEFF = 16'h214;
  localparam bit [15:0] REG_STALE_TIMEOUT = 16'h218;
  localparam bit [15:0] REG_SHED_BUDGET = 16'h280;
  localparam bit [15:0] REG_QUIESCE_BUDGET = 16'h284;
  localparam bit [15:0] REG_DRAIN_BUDGET = 16'h288;
  localparam bit [15:0] REG_JOURNAL_BUDGET = 16'h28C;
  localparam bit [15:0] REG_SEAL_BUDGET = 16'h290;
  localparam bit [15:0] REG_SHED_MASK = 16'h294;
  localparam bit [15:0] REG_ENERGY_PER_ENTRY = 16'h298;
  localparam bit [15:0] REG_ENERGY_RESERVE = 16'h29C;
  localparam bit [15:0] REG_GENERATION = 16'h2A0;
  localparam bit [15:0] REG_CHAN_ENABLE = 16'h300;
  localparam bit [15:0] REG_DIES = 16'h304;
  localparam bit [15:0] REG_PAGES_PER_BLOCK = 16'h308;
  localparam bit [15:0] REG_CACHE_BASE_LO = 16'h380;
  localparam bit [15:0] REG_CACHE_BASE_HI = 16'h384;
  localparam bit [15:0] REG_JOURNAL_BASE_LO = 16'h388;
  localparam bit [15:0] REG_JOURNAL_BASE_HI = 16'h38C;
  localparam bit [15:0] REG_JOURNAL_SIZE = 16'h390;
  localparam bit [15:0] REG_JOURNAL_START = 16'h394;
  localparam bit [15:0] REG_JOURNAL_END = 16'h398;
  localparam bit [15:0] REG_JOURNAL_FULL = 16'h39C;
  localparam bit [15:0] REG_BITMAP_BASE_LO = 16'h3A0;
  localparam bit [15:0] REG_BITMAP_BASE_HI = 16'h3A4;
  localparam bit [15:0] REG_BITMAP_LEN = 16'h3A8;
  localparam bit [15:0] REG_GEN_MIN = 16'h400;
  localparam bit [15:0] REG_GEN_MAX = 16'h404;
  localparam bit [15:0] REG_SCAN_COUNT = 16'h408;
  localparam bit [15:0] REG_RETRY_COUNT = 16'h40C;
  localparam bit [15:0] POOL_BASE = 16'h4000;
  localparam bit [15:0] SCAN_BASE = 16'h8000;

  localparam int CMD_ARM = 0;
  localparam int CMD_RELEASE = 1;
  localparam int CMD_RESUME = 2;

  localparam bit [31:0] STATUS_PWR_OK = 32'h10;
  localparam bit [31:0] STATUS_ENERGY_VALID = 32'h20;
  localparam bit [31:0] STATUS_CFG_OK = 32'h80;
  localparam bit [31:0] STATUS_SEAL_FAILED = 32'h200;
  localparam bit [31:0] STATUS_INCOMPLETE = 32'h400;
  localparam bit [31:0] STATUS_RESUME_BUSY = 32'h800;

  // Resume counter c: counters 0 to 7, then RESUME_RETRIED and
  // RESUME_RECOVERED
  function automatic bit [15:0] resume_counter_addr(int counter);
    if (counter < 8) return REG_RESUME_COUNTER0 + 16'(4 * counter);
    return (counter == 8) ? REG_RESUME_RETRIED : REG_RESUME_RECOVERED;
  endfunction

  function automatic bit [15:0] retry_offset_addr(int level);
    return 16'h41C + 16'(4 * level);
  endfunction

  // Scan window words of the manifest and its level words
  localparam int WINDOW_MANIFEST = 4096;
  localparam int WINDOW_LEVEL = 1024;

  function automatic bit [15:0] pool_block_addr(int chan, int die, int k);
    return POOL_BASE + 16'(4 * ((chan * 4 + die) * 16 + k));
  endfunction

  function automatic bit [15:0] pool_count_addr(int chan, int die);
    return POOL_BASE + 16'(4 * (1024 + chan * 4 + die));
  endfunction

  function automatic bit [15:0] pool_reserve_addr(int reserve);
    return POOL_BASE + 16'(4 * (1088 + reserve));
  endfunction

  string test_name = "top";
  longint unsigned cycle;
  int errors;
  int error_limit = 40;

  function automatic void tb_error(string message);
    errors++;
    if (errors <= error_limit) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  function automatic void tb_fail(string message);
    $display("[%0d] fatal: %s", cycle, message);
    $display("%s: FAIL %s", test_name, message);
    $fatal(1);
  endfunction

  // Random streams. Every model and the test process draw from a stream of
  // their own rather than from $urandom, whose one generator is shared by
  // every process. With $urandom the values a model got depended on the
  // order in which the simulator ran the processes that draw at the same
  // edge, and the RTL and netlist builds order them differently. A stream is
  // seeded from the run's seed (+verilator+seed+N) and its own name.
  function automatic int unsigned run_seed();
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    return seed;
  endfunction

  class tb_random;
    local bit [63:0] state;

    function new(string name);
      bit [63:0] name_hash;
      name_hash = 64'hCBF2_9CE4_8422_2325;
      foreach (name[index]) name_hash = (name_hash ^ 64'(name[index])) * 64'h0000_0100_0000_01B3;
      state = 64'(run_seed());
      state = next() ^ name_hash;
    endfunction

    function bit [63:0] next();
      bit [63:0] mixed;
      state += 64'h9E37_79B9_7F4A_7C15;
      mixed = state;
      mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
      return mixed ^ (mixed >> 31);
    endfunction

    function int unsigned word();
      bit [63:0] value;
      value = next();
      return value[63:32];
    endfunction

    // Bounds as in $urandom_range, both included and in either order
    function int unsigned range(int unsigned maximum, int unsigned minimum = 0);
      bit [63:0] span;
      if (minimum > maximum) begin
        int unsigned swap;
        swap = minimum;
        minimum = maximum;
        maximum = swap;
      end
      span = 64'(maximum) - 64'(minimum) + 64'd1;
      return minimum + 32'((64'(word()) * span) >> 32);
    endfunction

    function int percent();
      return int'(range(99, 0));
    endfunction

    function void shuffle(ref int items[$]);
      for (int index = items.size() - 1; index > 0; index--) begin
        int other;
        int swap;
        other = int'(range(index, 0));
        swap = items[index];
        items[index] = items[other];
        items[other] = swap;
      end
    endfunction
  endclass

  function automatic bit [26:0] flash_addr(int chan, int die, int block, int page);
    return {4'(chan), 2'(die), 12'(block), 9'(page)};
  endfunction

  function automatic string addr_text(bit [26:0] addr);
    return $sformatf("c%0d d%0d b%0d p%0d", addr[26:23], addr[22:21], addr[20:9], addr[8:0]);
  endfunction

  // Flash page store, kept across resets of the block
  typedef enum {
    PS_PROGRAMMED,
    PS_FAILED,
    PS_TORN,
    PS_PRELOADED
  } page_state_e;

  flash_image store = new();
  page_state_e store_state[bit [26:0]];
  bit [8:0] block_last_page[bit [20:0]];

  // Programs as seen on the channel ports
  typedef struct {
    int              chan;
    bit [26:0]       addr;
    bit [7:0]        tag;
    longint unsigned cmd_cycle;
    longint unsigned first_beat_cycle;
    beat_t           first_beat;
    longint unsigned data_cycle;
    longint unsigned sts_cycle;
    bit              has_data;
    bit              done;
    bit              dropped;
    bit              fail;
    bit              magic;
    bit [31:0]       generation;
    int              seq;
    bit [7:0]        ptype;
  } prog_rec_t;

  prog_rec_t progs[$];
  int programs_outstanding;
  int reads_issued;
  int full_reads_issued;
  bit seal_gate_violation;
  int seal_progs[$];
  beat_t seal_data[int][];

  // Power cut: every channel tears its programs at its next clock edge
  bit tear_request;
  bit tear_done[MAX_CHANNELS];

  // Program-fail injection, matched on the raw trailer of the page
  // A failed program leaves the page erased, a page whose trailer decodes
  // but whose payload does not, noise, or (shifted) the whole page with its
  // levels shifted, so that it decodes only in the window of
  // fail_shift_center and fail_shift_width. Only the shifted page depends
  // on the offset it is read at, unless a test gives the page a drift.
  typedef enum {
    FAIL_ERASED,
    FAIL_DAMAGED,
    FAIL_GARBAGE,
    FAIL_SHIFTED
  } fail_mode_e;

  typedef struct {
    bit [31:0]  generation;
    int         seq;
    int         ptype;
    int         count;
    fail_mode_e mode;
  } fail_rule_t;

  fail_rule_t fail_rules[$];
  int fail_random_pct;
  int fail_shift_center = 12;
  int fail_shift_width = 2;

  // Read retry table that the tests load before RESUME, RETRY_COUNT and
  // RETRY_OFFSET1 to 8. A count of 0 leaves the registers at their reset
  // values.
  int retry_count;
  bit [RETRY_LEVELS:1][OFFSET_W-1:0] retry_offset;

  // Flash knobs
  int flash_prog_time = 3000;
  int flash_prog_jitter = 200;
  int flash_read_time = 40;
  // Channels whose read time differs from flash_read_time
  int flash_chan_read_time[int];
  int flash_cmd_idle_pct = 20;
  int flash_fw_idle_pct = 5;
  int flash_fr_idle_pct = 5;
  int flash_sts_idle_pct = 10;
  // Channels whose command ready a test holds low
  bit [MAX_CHANNELS-1:0] flash_cmd_hold;
  // Percentage of read statuses returned with the fail bit set, which
  // resume must ignore
  int flash_read_fail_pct = 0;
  // Cycles a read's status is held back after its last beat, which also
  // holds the statuses queued behind it on that channel
  int flash_read_status_hold = 0;
  int flash_dies = 4;
  bit [15:0] flash_chan_enable = 16'hFFFF;
  bit flash_check_pool = 1;
  bit pool_allowed[bit [17:0]];

  // DRAM knobs
  bit [31:0] dram_seed = 32'h5EED_0001;
  int dram_latency_min = 20;
  int dram_latency_max = 120;
  int dram_ar_idle_pct = 10;
  int dram_r_idle_pct = 5;
  bit dram_interleave = 1;
  dram_range_t dram_errors[$];
  int dram_bursts;
  int dram_max_outstanding;

  // Host knobs
  int host_ack_idle_pct = 10;
  int host_valid_idle_pct = 0;

  // Reset and fault timing seen at the ports
  longint unsigned reset_end_cycle;
  longint unsigned fault_cycle;
  bit fault_seen;
  bit power_restored;

  // Answer the host model expects for a completion
  typedef enum {
    EXPECT_REFUSE,
    EXPECT_GRANT,
    EXPECT_EITHER
  } expect_e;

  // Entry of the host shadow, one per cache entry
  typedef enum {
    EN_FREE,
    EN_LISTED,
    EN_FLUSH
  } host_entry_e;

  // Fresh pre-erased flash
  function automatic void erase_all();
    store.pages.delete();
    store.drift.delete();
    store_state.delete();
    block_last_page.delete();
  endfunction

  // Pages of one generation found in the store, by sequence number
  function automatic void find_pages(bit [31:0] generation, ref bit [26:0] by_seq[int][$]);
    beat_t beats[];
    by_seq.delete();
    foreach (store.pages[addr]) begin
      if (store_state[addr] != PS_PROGRAMMED) continue;
      beats = store.pages[addr];
      if (beats[2112][31:0] != PAGE_MAGIC || beats[2112][63:32] != generation) continue;
      by_seq[int'(beats[2113][11:0])].push_back(addr);
    end
  endfunction

  // Seal payload word w is page beat (w / 128) * 132 + w % 128
  function automatic beat_t payload_word(beat_t beats[], int word);
    return beats[(word/CHUNK_BEATS)*CODEWORD_BEATS+word%CHUNK_BEATS];
  endfunction

  // Dump checks against the model, compiled once rather than at every call
  class tb_check;

    static function string beat_region(int beat);
      int position;
      if (beat >= CHUNKS * CODEWORD_BEATS) begin
        position = beat - CHUNKS * CODEWORD_BEATS;
        if (position < TRAILER_MSG_BEATS) return $sformatf("header W%0d", position);
        return "trailer parity";
      end
      position = beat % CODEWORD_BEATS;
      if (position < CHUNK_BEATS)
        return $sformatf("chunk %0d payload beat %0d", beat / CODEWORD_BEATS, position);
      return $sformatf("chunk %0d parity", beat / CODEWORD_BEATS);
    endfunction

    static function int compare_page(model_page page, bit [26:0] addr);
      beat_t expected[];
      beat_t seen[];
      int mismatches;
      page.encode(expected);
      seen = store.pages[addr];
      mismatches = 0;
      foreach (expected[beat]) begin
        if (seen[beat] !== expected[beat]) begin
          if (mismatches < 4)
            tb_error($sformatf(
                     "page %0d (type %0d) at %s, %s: %h, expected %h",
                     page.seq,
                     page.ptype,
                     addr_text(
                         addr
                     ),
                     beat_region(
                         beat
                     ),
                     seen[beat],
                     expected[beat]
                     ));
          mismatches++;
        end
      end
      if (mismatches > 4)
        tb_error($sformatf("page %0d: %0d beats differ in all", page.seq, mismatches));
      return mismatches;
    endfunction

    static function void check_seal_entries(model_dump dump, bit [26:0] addr);
      beat_t seen[];
      int shown;
      seen  = store.pages[addr];
      shown = 0;
      for (int word = 0; word < SEAL_WORDS; word++) begin
        beat_t value;
        value = payload_word(seen, word);
        if (value === dump.seal[word]) continue;
        if (word >= SEAL_STATUS_FIRST && word < SEAL_UNPLACED_FIRST) begin
          for (int lane = 0; lane < 32; lane++) begin
            if (value[2*lane+:2] != dump.seal[word][2*lane+:2] && shown < 12) begin
              tb_error($sformatf(
                       "seal: entry %0d has status %0d, expected %0d",
                       (word - SEAL_STATUS_FIRST) * 32 + lane,
                       value[2*lane+:2],
                       dump.seal[word][2*lane+:2]
                       ));
              shown++;
            end
          end
        end else if (shown < 12) begin
          tb_error($sformatf("seal word %0d: %h, expected %h", word, value, dump.seal[word]));
          shown++;
        end
      end
    endfunction

    // The CRC the seal lists for a page that was never placed is not specified,
    // so the model takes it from the seal on flash
    static function void unplaced_crcs_from_flash(model_dump dump, bit [26:0] addr);
      beat_t seen[];
      bit patched;
      seen = store.pages[addr];
      patched = 0;
      for (int seq = 0; seq < dump.n; seq++) begin
        if (!dump.pages[seq].unplaced) continue;
        dump.seal[SEAL_WORD_CRC+seq/2][32*(seq%2)+:32] =
            payload_word(seen, SEAL_WORD_CRC + seq / 2) [32*(seq%2)+:32];
        patched = 1;
      end
      if (patched) dump.pages[dump.n].payload = dump.seal;
    endfunction

    // Every page of the model is on flash exactly once, found by generation
    // and sequence number, and matches beat for beat. Pages inherited from
    // earlier links of a chain are looked up under their own generation.
    static function void check_dump(model_dump dump);
      bit [26:0] by_seq[int][$];
      bit [26:0] earlier[int][$];
      int bad_pages;
      find_pages(dump.generation, by_seq);
      for (int seq = 0; seq < dump.first_seq; seq++) begin
        bit [26:0] found[int][$];
        if (seq > 0 && dump.pages[seq].generation == dump.pages[seq-1].generation) continue;
        find_pages(dump.pages[seq].generation, found);
        for (int other = seq; other < dump.first_seq; other++) begin
          if (dump.pages[other].generation != dump.pages[seq].generation) break;
          if (found.exists(other)) earlier[other] = found[other];
        end
      end
      bad_pages = 0;
      foreach (by_seq[seq])
      if (seq > dump.n || seq < dump.first_seq)
        tb_error($sformatf(
                 "page %0d of generation %0d outside its own pages %0d to %0d",
                 seq,
                 dump.generation,
                 dump.first_seq,
                 dump.n
                 ));
      foreach (earlier[seq]) by_seq[seq] = earlier[seq];
      for (int seq = 0; seq <= dump.n; seq++) begin
        if (dump.pages[seq].unplaced || seq == dump.n && dump.seal_failed) begin
          if (by_seq.exists(seq))
            tb_error($sformatf("page %0d is on flash but should not be placed", seq));
          continue;
        end
        if (!by_seq.exists(seq)) begin
          tb_error($sformatf("page %0d of generation %0d not on flash", seq, dump.generation));
          bad_pages++;
          continue;
        end
        if (by_seq[seq].size() != 1)
          tb_error($sformatf(
                   "page %0d of generation %0d programmed %0d times",
                   seq,
                   dump.generation,
                   by_seq[seq].size()
                   ));
        if (seq == dump.n) begin
          unplaced_crcs_from_flash(dump, by_seq[seq][0]);
          check_seal_entries(dump, by_seq[seq][0]);
        end
        // the check of the dump that wrote an inherited page compared it
        if (seq >= dump.first_seq && compare_page(dump.pages[seq], by_seq[seq][0]) != 0)
          bad_pages++;
      end
      $display(
          "[%0d] dump of generation %0d: %0d pages (%0d data, %0d journal, %0d bitmap, %0d tag) from page %0d, %0d bad",
          cycle, dump.generation, dump.n + 1, dump.data_pages, dump.journal_pages,
          dump.bitmap_pages, dump.tag_pages, dump.first_seq, bad_pages);
    endfunction

  endclass

endpackage
