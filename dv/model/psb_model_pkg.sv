// Transaction-level reference model of the Pasubio-PLP dump and resume
package psb_model_pkg;

  import psb_pkg::*;

  typedef bit [63:0] beat_t;
  typedef beat_t beats_t[];

  // Field, code and CRC tables, built once by model_init
  localparam int GF_ORDER = 16383;
  localparam int GF_POLY = 'h4443;
  localparam int PARITY = 224;
  localparam int CHUNK_BITS = CHUNK_MSG_BITS + PARITY;
  localparam int TRAILER_BITS = TRAILER_MSG_BITS + PARITY;
  localparam int SEAL_WORDS = 2048;
  localparam int SEAL_STATUS_FIRST = 1160;
  localparam int SEAL_UNPLACED_FIRST = 1416;
  localparam int SEAL_LINK_FIRST = 1452;
  localparam int JOURNAL_TAIL_MAX = 2 * 1024 * 1024;
  localparam int TAG_PAGE_ENTRIES = 1024;

  int unsigned gf_exp[2*GF_ORDER];
  int gf_log[GF_ORDER+1];
  bit [PARITY:0] gen_poly;
  bit [31:0] crc_table[256];
  bit model_ready;

  // Entry as the front end saw it acknowledged
  typedef struct {
    int unsigned entry;
    int unsigned class_id;
    bit [63:0]   host_tag;
    bit [31:0]   stamp;
  } model_entry_t;

  // DRAM byte range that answers with an error, bounds included
  typedef struct {
    bit [39:0] first;
    bit [39:0] last;
  } dram_range_t;

  // Settings of one dump. pool_pages is the ordinary pool of a first dump
  // (0 for no limit), and max_pages 0 means the build's ENTRIES / 4 + 256.
  // The phase budgets run on cycles, which the model does not count, so a
  // test that lets one expire gives the point it reached: forced_count
  // dump entries before the DRAIN budget ran out, or forced_journal journal
  // pages issued before the JOURNAL budget did. In a repeat dump
  // forced_count counts only entries that are not inherited, because the
  // budget never skips an inherited one.
  // limit_journal caps the journal pages issued at journal_limit, for a
  // dump whose program failures used up room that the pool count shows.
  typedef struct {
    int unsigned entries;
    bit [31:0]   generation;
    bit [39:0]   cache_base;
    bit [39:0]   journal_base;
    bit [31:0]   journal_size;
    bit [31:0]   journal_start;
    bit [31:0]   journal_end;
    bit          journal_full;
    bit [39:0]   bitmap_base;
    bit [31:0]   bitmap_len;
    bit [31:0]   energy_per_entry;
    bit [31:0]   energy_reserve;
    bit [31:0]   energy;
    bit          energy_valid;
    longint      pool_pages;
    bit          repeat_dump;
    bit [31:0]   dram_seed;
    bit [31:0]   gen_min;
    bit [31:0]   gen_max;
    bit          force_count;
    int          forced_count;
    bit          force_journal;
    int          forced_journal;
    bit          limit_journal;
    int          journal_limit;
    int unsigned max_pages;
  } model_cfg_t;

  // What a fault after a dump does
  typedef enum int {
    RP_NOTHING,
    RP_REPEAT,
    RP_REFUSED
  } repeat_e;

  typedef struct {
    int unsigned chan;
    int unsigned die;
    int unsigned block;
  } scan_block_t;

  // retry_offset[k] is RETRY_OFFSETk, used up to retry_count
  typedef struct {
    int unsigned                          pages_per_block;
    bit [31:0]                            gen_min;
    bit [31:0]                            gen_max;
    int unsigned                          max_pages;
    int unsigned                          retry_count;
    bit [RETRY_LEVELS:1][OFFSET_W-1:0]    retry_offset;
  } resume_cfg_t;

  typedef enum int {
    RC_ERASED = 0,
    RC_UNCORRECTABLE = 1,
    RC_HEADER_BAD = 2,
    RC_OUT_OF_RANGE = 3,
    RC_STALE = 4,
    RC_DUPLICATE = 5,
    RC_SEAL_BAD = 6,
    RC_CHUNK_BAD = 7,
    RC_RETRIED = 8,
    RC_RECOVERED = 9
  } resume_counter_e;

  localparam int RESUME_COUNTERS = 10;

  typedef enum int {
    TR_ERASED,
    TR_UNCORRECTABLE,
    TR_HEADER_BAD,
    TR_OUT_OF_RANGE,
    TR_ACCEPTED
  } trailer_class_e;

  typedef class model_page;
  typedef class model_dump;
  typedef class flash_image;
  typedef class model_resume;
  typedef class model_walk;

  typedef enum int {
    WALK_PASS1,
    WALK_SEAL,
    WALK_PASS2
  } walk_kind_e;

  // One read command of a walk. A read that is retried gives one of these
  // for each attempt.
  typedef struct {
    bit                full;
    bit [26:0]         addr;
    bit [OFFSET_W-1:0] offset;
  } model_read_t;

  // An accepted seal trailer of pass 1 and the level it decoded at
  typedef struct {
    bit [31:0] generation;
    bit [26:0] addr;
    int        position;
    int        level;
  } seal_trailer_t;

  // Read-level drift of one page: its trailer codeword decodes at the
  // offsets within width of center and at no others, and its chunks do the
  // same around center + chunk_shift
  typedef struct {
    int center;
    int width;
    int chunk_shift;
  } drift_t;

  // Raw bit errors of a drifted codeword: at most DRIFT_INSIDE inside the
  // window, and outside it at least DRIFT_OUTSIDE, DRIFT_SLOPE more for
  // every unit of offset further out, up to DRIFT_MOST
  localparam int DRIFT_INSIDE = 6;
  localparam int DRIFT_OUTSIDE = 2 * BCH_T + 8;
  localparam int DRIFT_SLOPE = 4;
  localparam int DRIFT_MOST = 400;

  // Model functions, kept in a class so that the simulator compiles each
  // one once instead of inlining it at every call
  class psb_model;

    static function void gf_init();
      int unsigned value;
      value = 1;
      for (int power = 0; power < GF_ORDER; power++) begin
        gf_exp[power] = value;
        gf_exp[power+GF_ORDER] = value;
        gf_log[value] = power;
        value = value << 1;
        if (value[14]) value = value ^ GF_POLY;
      end
      gf_log[0] = -1;
    endfunction

    static function int unsigned gf_mul(int unsigned a, int unsigned b);
      if (a == 0 || b == 0) return 0;
      return gf_exp[gf_log[a]+gf_log[b]];
    endfunction

    static function int unsigned gf_div(int unsigned a, int unsigned b);
      if (a == 0) return 0;
      return gf_exp[gf_log[a]+GF_ORDER-gf_log[b]];
    endfunction

    static function int unsigned gf_pow(int unsigned a, longint power);
      longint exponent;
      if (a == 0) return (power == 0) ? 1 : 0;
      exponent = (longint'(gf_log[a]) * power) % GF_ORDER;
      if (exponent < 0) exponent += GF_ORDER;
      return gf_exp[exponent];
    endfunction

    // Generator: product of (x + alpha^i) over the cyclotomic cosets of 1, 3, ..., 31
    static function void gen_init();
      int unsigned coeff[PARITY+1];
      bit taken[GF_ORDER];
      int degree;
      int member;
      foreach (coeff[index]) coeff[index] = 0;
      foreach (taken[index]) taken[index] = 0;
      coeff[0] = 1;
      degree   = 0;
      for (int odd = 1; odd < 2 * BCH_T; odd += 2) begin
        if (taken[odd]) continue;
        member = odd;
        do begin
          taken[member] = 1;
          for (int index = degree + 1; index > 0; index--) begin
            coeff[index] = coeff[index-1] ^ gf_mul(coeff[index], gf_exp[member]);
          end
          coeff[0] = gf_mul(coeff[0], gf_exp[member]);
          degree++;
          member = (member * 2) % GF_ORDER;
        end while (member != odd);
      end
      if (degree != PARITY) $fatal(1, "model: generator degree %0d", degree);
      for (int index = 0; index <= PARITY; index++) begin
        if (coeff[index] > 1) $fatal(1, "model: generator coefficient %0d not binary", index);
        gen_poly[index] = coeff[index][0];
      end
    endfunction

    static function void crc_init();
      bit [31:0] state;
      for (int value = 0; value < 256; value++) begin
        state = value;
        for (int step = 0; step < 8; step++) begin
          state = state[0] ? (state >> 1) ^ 32'h82F6_3B78 : state >> 1;
        end
        crc_table[value] = state;
      end
    endfunction

    static function void model_init();
      if (model_ready) return;
      gf_init();
      gen_init();
      crc_init();
      model_ready = 1;
    endfunction

    static function bit [31:0] crc_add_beat(bit [31:0] state, beat_t beat);
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        state = (state >> 8) ^ crc_table[state[7:0]^beat[8*byte_index+:8]];
      end
      return state;
    endfunction

    static function bit [31:0] crc32c(ref beat_t beats[], input int first, input int count);
      bit [31:0] state;
      state = '1;
      for (int index = first; index < first + count; index++) begin
        state = crc_add_beat(state, beats[index]);
      end
      return ~state;
    endfunction

    static function bit [31:0] crc32c_bytes(byte unsigned data[]);
      bit [31:0] state;
      state = '1;
      foreach (data[index]) state = (state >> 8) ^ crc_table[state[7:0]^data[index]];
      return ~state;
    endfunction

    // BCH, bit-serial LFSR over the message in stream order
    static function bit [PARITY-1:0] bch_parity(ref beat_t beats[], input int first,
                                                input int msg_bits);
      bit [PARITY-1:0] state;
      bit [PARITY-1:0] taps;
      bit feedback;
      state = '0;
      taps  = gen_poly[PARITY-1:0];
      for (int s = 0; s < msg_bits; s++) begin
        feedback = beats[first+s/64][s%64] ^ state[PARITY-1];
        state = state << 1;
        if (feedback) state = state ^ taps;
      end
      return state;
    endfunction

    // Parity stream bit p is the coefficient of x^(223-p)
    static function void put_parity(ref beat_t beats[], input int first,
                                    input bit [PARITY-1:0] parity);
      for (int index = 0; index < PARITY_BEATS; index++) beats[first+index] = '0;
      for (int p = 0; p < PARITY; p++) beats[first+p/64][p%64] = parity[PARITY-1-p];
    endfunction

    static function void bch_encode(ref beat_t beats[], input int first, input int msg_bits);
      put_parity(beats, first + msg_bits / 64, bch_parity(beats, first, msg_bits));
    endfunction

    // A codeword whose parity matches its message has every syndrome zero.
    // Checking that first keeps the full-page decodes of resume affordable.
    static function bit parity_matches(ref beat_t beats[], input int first, input int msg_bits);
      bit [PARITY-1:0] parity;
      parity = bch_parity(beats, first, msg_bits);
      for (int p = 0; p < PARITY; p++) begin
        int s;
        s = msg_bits + p;
        if (beats[first+s/64][s%64] != parity[PARITY-1-p]) return 0;
      end
      return 1;
    endfunction

    // BCH decoder: odd syndromes, Berlekamp-Massey, Chien search over the
    // shortened length. It fails when deg(lambda) differs from L or from the
    // number of roots, like the decoder the design specifies.
    static function bit bch_decode(ref beat_t beats[], input int first, input int msg_bits,
                                   output int corrected);
      int n;
      int unsigned syndrome[2*BCH_T+1];
      int unsigned lambda[2*BCH_T+2];
      int unsigned previous[2*BCH_T+2];
      int unsigned saved[2*BCH_T+2];
      int unsigned discrepancy;
      int unsigned last_discrepancy;
      int unsigned scale;
      int unsigned value;
      int length;
      int shift;
      int degree;
      int roots;
      int positions[$];
      bit all_zero;
      n = msg_bits + PARITY;
      corrected = 0;
      if (parity_matches(beats, first, msg_bits)) return 1;

      all_zero = 1;
      for (int j = 1; j <= 2 * BCH_T; j += 2) begin
        int unsigned step;
        int unsigned acc;
        step = gf_exp[j];
        acc  = 0;
        for (int s = 0; s < n; s++) begin
          acc = gf_mul(acc, step);
          if (beats[first+s/64][s%64]) acc = acc ^ 1;
        end
        syndrome[j] = acc;
        if (acc != 0) all_zero = 0;
      end
      if (all_zero) return 1;
      for (int j = 2; j <= 2 * BCH_T; j += 2) syndrome[j] = gf_mul(syndrome[j/2], syndrome[j/2]);

      foreach (lambda[index]) begin
        lambda[index]   = 0;
        previous[index] = 0;
      end
      lambda[0] = 1;
      previous[0] = 1;
      length = 0;
      shift = 1;
      last_discrepancy = 1;
      for (int step = 0; step < 2 * BCH_T; step++) begin
        discrepancy = syndrome[step+1];
        for (int index = 1; index <= length; index++) begin
          discrepancy = discrepancy ^ gf_mul(lambda[index], syndrome[step+1-index]);
        end
        if (discrepancy == 0) begin
          shift++;
        end else begin
          scale = gf_div(discrepancy, last_discrepancy);
          saved = lambda;
          for (int index = 0; index + shift < 2 * BCH_T + 2; index++) begin
            lambda[index+shift] = lambda[index+shift] ^ gf_mul(scale, previous[index]);
          end
          if (2 * length <= step) begin
            length = step + 1 - length;
            previous = saved;
            last_discrepancy = discrepancy;
            shift = 1;
          end else begin
            shift++;
          end
        end
      end
      degree = 0;
      foreach (lambda[index]) if (lambda[index] != 0) degree = index;
      if (degree != length) return 0;

      // error at stream position s is a root at alpha^-(n-1-s)
      roots = 0;
      for (int s = 0; s < n; s++) begin
        longint power;
        power = GF_ORDER - ((n - 1 - s) % GF_ORDER);
        value = 0;
        for (int index = 0; index <= degree; index++) begin
          if (lambda[index] != 0)
            value = value ^ gf_exp[(gf_log[lambda[index]]+power*index)%GF_ORDER];
        end
        if (value == 0) positions.push_back(s);
      end
      if (positions.size() != degree) return 0;
      foreach (positions[index]) beats[first+positions[index]/64][positions[index]%64] ^= 1'b1;
      corrected = degree;
      return 1;
    endfunction

    // DRAM contents: a splitmix64 hash of the seed and the 8-byte word address
    static function beat_t dram_word(bit [31:0] seed, bit [39:0] addr);
      bit [63:0] value;
      value = {seed, 32'h0} ^ {24'h0, addr[39:3], 3'b0};
      value = value + 64'h9E37_79B9_7F4A_7C15;
      value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
      return value ^ (value >> 31);
    endfunction

    static function bit dram_error(ref dram_range_t errors[$], input bit [39:0] first,
                                   input bit [39:0] last);
      foreach (errors[index]) begin
        if (errors[index].first <= last && errors[index].last >= first) return 1;
      end
      return 0;
    endfunction


`include "psb_model_dump.svh"
`include "psb_model_resume.svh"

  endclass

  // One page of a dump, as the model expects it on flash
  class model_page;
    bit    [31:0] generation;
    int           seq;
    bit    [ 7:0] ptype;
    bit    [ 3:0] slot_valid;
    bit    [ 3:0] poison;
    bit    [31:0] offset;
    bit    [31:0] valid_len;
    bit    [63:0] host_tag   [SLOTS];
    bit    [31:0] entry      [SLOTS];
    bit    [31:0] stamp      [SLOTS];
    bit           unplaced;
    beat_t        payload    [   ];

    function new();
      payload = new[PAYLOAD_BEATS];
      foreach (payload[index]) payload[index] = '0;
      foreach (host_tag[slot]) begin
        host_tag[slot] = '0;
        entry[slot] = '0;
        stamp[slot] = '0;
      end
      slot_valid = '0;
      poison = '0;
      offset = '0;
      valid_len = '0;
    endfunction

    function bit [31:0] payload_crc();
      return psb_model::crc32c(payload, 0, PAYLOAD_BEATS);
    endfunction

    // Header words W0 to W15
    function void header(ref beat_t words[]);
      words = new[TRAILER_MSG_BEATS];
      foreach (words[index]) words[index] = '0;
      words[0] = {generation, PAGE_MAGIC};
      words[1] = {32'h0, poison, slot_valid, ptype, 4'h0, 12'(seq)};
      words[2] = {valid_len, offset};
      for (int slot = 0; slot < SLOTS; slot++) begin
        words[3+2*slot] = host_tag[slot];
        words[4+2*slot] = {stamp[slot], entry[slot]};
      end
      words[15] = {payload_crc(), psb_model::crc32c(words, 0, 15)};
    endfunction

    // The 2,132 beats that should reach the channel
    function void encode(ref beat_t beats[]);
      beat_t words[];
      beats = new[PAGE_BEATS];
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        for (int index = 0; index < CHUNK_BEATS; index++) begin
          beats[chunk*CODEWORD_BEATS+index] = payload[chunk*CHUNK_BEATS+index];
        end
        psb_model::bch_encode(beats, chunk * CODEWORD_BEATS, CHUNK_MSG_BITS);
      end
      header(words);
      for (int index = 0; index < TRAILER_MSG_BEATS; index++) begin
        beats[CHUNKS*CODEWORD_BEATS+index] = words[index];
      end
      psb_model::bch_encode(beats, CHUNKS * CODEWORD_BEATS, TRAILER_MSG_BITS);
    endfunction
  endclass

  // Predicted outcome of one dump. pages holds every page of the chain up to
  // this dump's seal: the inherited data pages below first_seq keep their own
  // generation, and the rest are this dump's own.
  class model_dump;
    bit        [31:0] generation;
    model_page        pages             [ $];
    bit        [ 1:0] status            [];
    int               listed;
    int               dumped;
    int               inherited;
    int               persisted;
    int               skipped;
    int               poisoned;
    int               first_seq;
    int               data_end;
    int               data_pages;
    int               journal_pages;
    int               bitmap_pages;
    int               tag_pages;
    bit        [31:0] journal_bytes;
    bit        [31:0] bitmap_bytes;
    bit               journal_truncated;
    bit               journal_expired;
    bit               class_cut;
    int               cut_entry;
    int               cut_class;
    bit               pool_exhausted;
    int               n;
    bit               repeat_dump;
    bit               refused;
    bit               seal_failed;
    bit               earlier_sealed;
    longint           pool_left;
    int               link_first        [ $];
    bit        [31:0] link_generation   [ $];
    beat_t            seal              [];

    // Own skipped entries, a truncated journal, own pages not placed or a
    // failed seal
    function bit incomplete();
      if (skipped != 0 || journal_truncated || seal_failed) return 1;
      for (int seq = first_seq; seq < n; seq++) if (pages[seq].unplaced) return 1;
      return 0;
    endfunction

    // Generation that the links give for sequence number seq
    function bit [31:0] generation_of(int seq);
      bit [31:0] found;
      found = link_generation[0];
      foreach (link_first[link]) if (link_first[link] <= seq) found = link_generation[link];
      return found;
    endfunction

    function bit [31:0] dump_links_word();
      return {3'h0, 13'(first_seq), 13'h0, 3'(link_first.size())};
    endfunction
  endclass

  // Resume

  // A page image as read back from flash, or nothing for an erased page.
  // A page with a drift reads with raw bit errors in every codeword that
  // depend only on the address, the codeword, the offset and drift_seed, so
  // one offset always returns the same data. Without a drift a page reads
  // the same at every offset. An erased page with a drift is a
  // program-disturbed one, whose errors are zero bits.
  class flash_image;
    beat_t pages[bit [26:0]][];
    drift_t drift[bit [26:0]];
    bit [63:0] drift_seed = 64'h5EED_D81F_7000_0001;

    function bit [26:0] addr_of(int chan, int die, int block, int page);
      return {4'(chan), 2'(die), 12'(block), 9'(page)};
    endfunction

    function void read(bit [26:0] addr, ref beat_t beats[]);
      beats = new[PAGE_BEATS];
      if (pages.exists(addr)) beats = pages[addr];
      else foreach (beats[index]) beats[index] = '1;
    endfunction

    static function bit [63:0] mix(bit [63:0] value);
      value = value + 64'h9E37_79B9_7F4A_7C15;
      value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
      return value ^ (value >> 31);
    endfunction

    function bit [63:0] drift_hash(bit [26:0] addr, int codeword, bit [OFFSET_W-1:0] offset,
                                   int draw);
      return mix(drift_seed ^ {8'h0, 16'(draw), 27'(addr), 5'(codeword), offset});
    endfunction

    // Raw bit errors of one codeword at one offset
    function int drift_errors(bit [26:0] addr, int codeword, bit [OFFSET_W-1:0] offset);
      int distance;
      int errors;
      bit [63:0] hash;
      if (!drift.exists(addr)) return 0;
      distance = int'($signed(offset)) - drift[addr].center;
      if (codeword < CHUNKS) distance -= drift[addr].chunk_shift;
      if (distance < 0) distance = -distance;
      hash = drift_hash(addr, codeword, offset, 0);
      if (distance <= drift[addr].width) return int'(hash % (DRIFT_INSIDE + 1));
      errors = DRIFT_OUTSIDE + DRIFT_SLOPE * (distance - drift[addr].width - 1) + int'(hash % 8);
      return (errors > DRIFT_MOST) ? DRIFT_MOST : errors;
    endfunction

    // The page as a read at the offset returns it
    function void read_at(bit [26:0] addr, bit [OFFSET_W-1:0] offset, ref beat_t beats[]);
      read(addr, beats);
      if (!drift.exists(addr)) return;
      for (int codeword = 0; codeword <= CHUNKS; codeword++) begin
        bit flipped[int];
        int bits;
        int errors;
        int draw;
        bits = ((codeword == CHUNKS) ? TRAILER_MSG_BITS : CHUNK_MSG_BITS) + PARITY;
        errors = drift_errors(addr, codeword, offset);
        draw = 1;
        while (flipped.num() < errors) begin
          int position;
          position = int'(drift_hash(addr, codeword, offset, draw) % bits);
          draw++;
          if (flipped.exists(position)) continue;
          flipped[position] = 1;
          beats[codeword*CODEWORD_BEATS+position/64][position%64] ^= 1'b1;
        end
      end
    endfunction

    function void set_drift(bit [26:0] addr, int center, int width, int chunk_shift = 0);
      drift[addr] = '{center, width, chunk_shift};
    endfunction
  endclass

  // Reads of one walk of resume, per die in the order the die makes them.
  // A die is chan * MAX_DIES + die.
  class model_walk;
    walk_kind_e         kind;
    bit          [31:0] generation;
    model_read_t        reads[int] [$];
    int                 total;

    function new(walk_kind_e kind, bit [31:0] generation);
      this.kind = kind;
      this.generation = generation;
      total = 0;
    endfunction

    function void add(bit full, bit [26:0] addr, bit [OFFSET_W-1:0] offset = 0);
      reads[int'(addr[26:21])].push_back('{full, addr, offset});
      total++;
    endfunction

    function int count(int place, bit full);
      int found;
      found = 0;
      if (reads.exists(place))
        foreach (reads[place][index]) if (reads[place][index].full == full) found++;
      return found;
    endfunction
  endclass

  class model_resume;
    model_walk                                walks       [ $];
    int                                       result;
    bit                                       fell_back;
    int                                       seal_copies;
    bit          [                      31:0] generation;
    bit          [                      31:0] newest;
    int                                       pages;
    int unsigned                              counter     [RESUME_COUNTERS];
    bit                                       valid       [];
    bit          [                       7:0] ptype       [];
    bit                                       earlier     [];
    bit          [                      26:0] addr        [];
    int                                       level       [];
    bit          [RETRY_LEVELS:1][OFFSET_W-1:0] retry_offset;

    // The failed read that RETRY_FAIL names: the lowest key of position,
    // phase and kind
    bit                                       retry_fail;
    longint                                   fail_key;
    bit          [                      26:0] fail_addr;
    read_kind_e                               fail_kind;

    function void count(resume_counter_e which);
      if (counter[which] != 16'hFFFF) counter[which]++;
    endfunction

    // Retry counters of one read that was not erased
    function void count_attempts(int attempts, bit decoded);
      if (attempts > 1) count(RC_RETRIED);
      if (attempts > 1 && decoded) count(RC_RECOVERED);
    endfunction

    // A read retried that decoded at no attempt. The phase is 0 for pass 1,
    // then 1 + 2c for the seal check and 2 + 2c for pass 2 of candidate c.
    function void failed_read(int position, int phase, bit full, bit [26:0] where,
                              read_kind_e kind);
      longint key;
      key = longint'(position) * 16 + phase * 2 + int'(full);
      if (retry_fail && key >= fail_key) return;
      retry_fail = 1;
      fail_key = key;
      fail_addr = where;
      fail_kind = kind;
    endfunction

    function bit [31:0] retry_fail_arg();
      return {2'b00, 2'(fail_kind), 1'b0, fail_addr};
    endfunction

    // Scan window word of manifest entry page
    function bit [31:0] manifest_word(int page);
      if (result != 1 || page >= pages || !valid[page]) return 0;
      return {1'b1, 3'(ptype[page]), earlier[page], addr[page]};
    endfunction

    // Level word at window word 1,024 + page
    function bit [31:0] level_word(int page);
      bit [OFFSET_W-1:0] offset;
      if (manifest_word(page) == 0) return 0;
      offset = (level[page] == 0) ? '0 : retry_offset[level[page]];
      return {16'h0, offset, 4'h0, 4'(level[page])};
    endfunction
  endclass


  `include "psb_model_events.svh"

endpackage
