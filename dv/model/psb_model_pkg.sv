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
  localparam int JOURNAL_TAIL_MAX = 2 * 1024 * 1024;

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
  } model_cfg_t;

  // Field arithmetic

  // CRC-32C

  typedef struct {
    int unsigned chan;
    int unsigned die;
    int unsigned block;
  } scan_block_t;

  typedef struct {
    int unsigned pages_per_block;
    bit [31:0]   gen_min;
    bit [31:0]   gen_max;
    int unsigned max_pages;
  } resume_cfg_t;

  typedef enum int {
    RC_ERASED = 0,
    RC_UNCORRECTABLE = 1,
    RC_HEADER_BAD = 2,
    RC_OUT_OF_RANGE = 3,
    RC_STALE = 4,
    RC_DUPLICATE = 5,
    RC_SEAL_BAD = 6,
    RC_CHUNK_BAD = 7
  } resume_counter_e;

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

    // Entries that the energy rule lets through for a constant estimate. With
    // a constant estimate the live check is never tighter than the running
    // budget, so the count is the budget over the per-entry energy.
    static function longint energy_count(model_cfg_t cfg);
      longint budget;
      if (cfg.energy_per_entry == 0) return longint'(1) << 40;
      budget = 0;
      if (cfg.energy_valid && cfg.energy > cfg.energy_reserve)
        budget = cfg.energy - cfg.energy_reserve;
      return budget / cfg.energy_per_entry;
    endfunction

    // Energy estimate for a filtered voltage code
    static function bit [31:0] energy_of(bit [11:0] level, bit [11:0] dropout, bit [15:0] coeff);
      longint unsigned product;
      if (level <= dropout) return 0;
      product = longint'(coeff) * (longint'(level) * level - longint'(dropout) * dropout);
      return 32'(product >> 8);
    endfunction

    static function bit [31:0] round_up_kib(bit [31:0] value);
      return (value + 32'd1023) & ~32'd1023;
    endfunction

    static function model_dump predict_dump(model_cfg_t cfg, model_entry_t entries[$],
                                            dram_range_t errors[$]);
      model_dump dump;
      model_entry_t order[$];
      model_entry_t by_class[CLASSES][$];
      longint allowed;
      longint space_pages;
      bit [31:0] start;
      bit [31:0] finish;
      bit [31:0] length;
      int journal_pages;
      int bitmap_pages;
      int slot;
      model_page page;
      beat_t words[];

      model_init();
      dump = new();
      dump.generation = cfg.generation;
      dump.status = new[cfg.entries];
      foreach (dump.status[index]) dump.status[index] = ST_NOT_ACKED;

      // Journal tail, ends rounded out to 1 KiB
      start  = cfg.journal_start & ~32'd1023;
      finish = round_up_kib(cfg.journal_end) % cfg.journal_size;
      if (cfg.journal_start == cfg.journal_end) length = cfg.journal_full ? cfg.journal_size : 0;
      else length = (finish + cfg.journal_size - start) % cfg.journal_size;
      if (length == 0 && cfg.journal_start != cfg.journal_end) length = cfg.journal_size;
      if (length > JOURNAL_TAIL_MAX) begin
        start = (finish + cfg.journal_size - JOURNAL_TAIL_MAX) % cfg.journal_size;
        length = JOURNAL_TAIL_MAX;
        dump.journal_truncated = 1;
      end
      journal_pages = (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
      bitmap_pages  = (cfg.bitmap_len + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;

      // Drain order: class by class, oldest acknowledgment first
      foreach (entries[index]) by_class[entries[index].class_id].push_back(entries[index]);
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        by_class[class_id].sort() with (item.stamp);
        foreach (by_class[class_id][index]) order.push_back(by_class[class_id][index]);
      end
      dump.listed = order.size();

      allowed = cfg.force_count ? longint'(cfg.forced_count) : energy_count(cfg);
      if (allowed < order.size()) dump.class_cut = 1;
      if (cfg.pool_pages > 0) begin
        space_pages = cfg.pool_pages - journal_pages - bitmap_pages - 1;
        if (space_pages < 0) space_pages = 0;
        if (allowed > 4 * space_pages) begin
          if (order.size() > 4 * space_pages) dump.pool_exhausted = 1;
          allowed = 4 * space_pages;
        end
      end
      dump.dumped = (allowed < order.size()) ? int'(allowed) : order.size();

      // Data pages
      slot = SLOTS;
      for (int index = 0; index < order.size(); index++) begin
        bit [39:0] base;
        if (index >= dump.dumped) begin
          dump.status[order[index].entry] = ST_SKIPPED;
          dump.skipped++;
          continue;
        end
        if (slot == SLOTS) begin
          page = new();
          page.generation = cfg.generation;
          page.seq = dump.pages.size();
          page.ptype = PT_DATA;
          dump.pages.push_back(page);
          slot = 0;
        end
        base = cfg.cache_base + 40'(order[index].entry) * SLOT_BYTES;
        for (int beat = 0; beat < SLOT_BEATS; beat++) begin
          page.payload[slot*SLOT_BEATS+beat] = dram_word(cfg.dram_seed, base + 40'(8 * beat));
        end
        page.slot_valid[slot] = 1;
        page.poison[slot] = dram_error(errors, base, base + SLOT_BYTES - 1);
        page.host_tag[slot] = order[index].host_tag;
        page.entry[slot] = order[index].entry;
        page.stamp[slot] = order[index].stamp;
        page.valid_len += SLOT_BYTES;
        if (page.poison[slot]) begin
          dump.status[order[index].entry] = ST_POISONED;
          dump.poisoned++;
        end else begin
          dump.status[order[index].entry] = ST_PERSISTED;
          dump.persisted++;
        end
        slot++;
      end
      dump.data_pages = dump.pages.size();

      // Journal pages, bytes past the valid length are zero
      for (int journal = 0; journal < journal_pages; journal++) begin
        bit [31:0] offset;
        bit [31:0] valid;
        page = new();
        page.generation = cfg.generation;
        page.seq = dump.pages.size();
        page.ptype = PT_JOURNAL;
        offset = journal * PAYLOAD_BYTES;
        valid = (length - offset < PAYLOAD_BYTES) ? length - offset : PAYLOAD_BYTES;
        page.offset = offset;
        page.valid_len = valid;
        for (int beat = 0; beat < valid / 8; beat++) begin
          bit [39:0] addr;
          addr = cfg.journal_base + 40'((start + offset + 8 * beat) % cfg.journal_size);
          page.payload[beat] = dram_word(cfg.dram_seed, addr);
          if (dram_error(errors, addr, addr + 7)) page.poison[beat/SLOT_BEATS] = 1;
        end
        dump.pages.push_back(page);
      end

      // Bitmap pages
      for (int bitmap = 0; bitmap < bitmap_pages; bitmap++) begin
        bit [31:0] offset;
        bit [31:0] valid;
        page = new();
        page.generation = cfg.generation;
        page.seq = dump.pages.size();
        page.ptype = PT_BITMAP;
        offset = bitmap * PAYLOAD_BYTES;
        valid = (cfg.bitmap_len - offset < PAYLOAD_BYTES) ? cfg.bitmap_len - offset : PAYLOAD_BYTES;
        page.offset = offset;
        page.valid_len = valid;
        for (int beat = 0; beat < valid / 8; beat++) begin
          bit [39:0] addr;
          addr = cfg.bitmap_base + 40'(offset + 8 * beat);
          page.payload[beat] = dram_word(cfg.dram_seed, addr);
          if (dram_error(errors, addr, addr + 7)) page.poison[beat/SLOT_BEATS] = 1;
        end
        dump.pages.push_back(page);
      end

      dump.journal_pages = journal_pages;
      dump.bitmap_pages = bitmap_pages;
      dump.journal_bytes = length;
      dump.bitmap_bytes = cfg.bitmap_len;
      dump.n = dump.pages.size();

      dump.repeat_dump = cfg.repeat_dump;
      page = new();
      page.generation = cfg.generation;
      page.seq = dump.n;
      page.ptype = PT_SEAL;
      page.valid_len = PAYLOAD_BYTES;
      dump.pages.push_back(page);
      build_seal(dump);
      return dump;
    endfunction

    // Seal payload from the pages and statuses of a dump
    static function void build_seal(model_dump dump);
      bit unplaced;
      unplaced = 0;
      foreach (dump.pages[index]) if (dump.pages[index].unplaced) unplaced = 1;
      dump.seal = new[SEAL_WORDS];
      foreach (dump.seal[index]) dump.seal[index] = '0;
      dump.seal[0] = {dump.generation, SEAL_MAGIC};
      dump.seal[1] = {29'h0, unplaced, dump.repeat_dump, dump.journal_truncated, 32'(dump.n)};
      dump.seal[2] = {dump.bitmap_bytes, dump.journal_bytes};
      dump.seal[3] = {32'(dump.persisted), 32'(dump.status.size())};
      dump.seal[4] = {32'(dump.poisoned), 32'(dump.skipped)};
      dump.seal[5] = {32'(dump.bitmap_pages), 32'(dump.journal_pages)};
      for (int index = 0; index < dump.n; index++) begin
        dump.seal[SEAL_WORD_CRC+index/2][32*(index%2)+:32] = dump.pages[index].payload_crc();
        if (dump.pages[index].unplaced) dump.seal[SEAL_UNPLACED_FIRST+index/64][index%64] = 1;
      end
      foreach (dump.status[index]) begin
        dump.seal[SEAL_STATUS_FIRST+index/32][2*(index%32)+:2] = dump.status[index];
      end
      dump.pages[dump.n].payload = dump.seal;
    endfunction

    // A data page that could not be placed leaves its entries skipped
    static function void mark_unplaced(model_dump dump, int seq);
      model_page page;
      page = dump.pages[seq];
      page.unplaced = 1;
      if (page.ptype == PT_DATA) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (!page.slot_valid[slot]) continue;
          if (dump.status[page.entry[slot]] == ST_POISONED) dump.poisoned--;
          else dump.persisted--;
          dump.status[page.entry[slot]] = ST_SKIPPED;
          dump.skipped++;
        end
      end else if (page.ptype == PT_JOURNAL) begin
        dump.journal_truncated = 1;
      end
      build_seal(dump);
    endfunction

    // Trailer codeword of a page: decode, then the erased, header and range checks
    static function trailer_class_e trailer_check(ref beat_t beats[], input resume_cfg_t cfg,
                                                  output beat_t words[]);
      beat_t trailer[];
      int corrected;
      int zeros;
      bit [7:0] ptype;
      trailer = new[TRAILER_BEATS];
      foreach (trailer[index]) trailer[index] = beats[CHUNKS*CODEWORD_BEATS+index];
      words = new[TRAILER_MSG_BEATS];
      if (!bch_decode(trailer, 0, TRAILER_MSG_BITS, corrected)) begin
        zeros = 0;
        for (int index = 0; index < TRAILER_MSG_BEATS; index++) begin
          zeros += $countones(~beats[CHUNKS*CODEWORD_BEATS+index]);
        end
        return (zeros <= 16) ? TR_ERASED : TR_UNCORRECTABLE;
      end
      foreach (words[index]) words[index] = trailer[index];
      if (words[0][31:0] != PAGE_MAGIC || crc32c(words, 0, 15) != words[15][31:0])
        return TR_HEADER_BAD;
      ptype = words[1][23:16];
      if (words[1][11:0] >= cfg.max_pages || ptype < PT_DATA || ptype > PT_SEAL ||
          words[0][63:32] < cfg.gen_min || words[0][63:32] > cfg.gen_max)
        return TR_OUT_OF_RANGE;
      return TR_ACCEPTED;
    endfunction

    // Full page: every chunk and the trailer decode, result in place
    static function bit page_decode(ref beat_t beats[], output int bad_chunks);
      int corrected;
      bit good;
      good = 1;
      bad_chunks = 0;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        if (!bch_decode(beats, chunk * CODEWORD_BEATS, CHUNK_MSG_BITS, corrected)) begin
          bad_chunks++;
          good = 0;
        end
      end
      if (!bch_decode(beats, CHUNKS * CODEWORD_BEATS, TRAILER_MSG_BITS, corrected)) good = 0;
      return good;
    endfunction

    static function bit [31:0] corrected_payload_crc(ref beat_t beats[]);
      bit [31:0] state;
      state = '1;
      for (int chunk = 0; chunk < CHUNKS; chunk++) begin
        for (int index = 0; index < CHUNK_BEATS; index++) begin
          state = crc_add_beat(state, beats[chunk*CODEWORD_BEATS+index]);
        end
      end
      return ~state;
    endfunction

    static function model_resume predict_resume(flash_image image, scan_block_t scan[$],
                                                resume_cfg_t cfg);
      model_resume outcome;
      bit have_gen;
      bit [31:0] newest;
      bit [31:0] generations[$];
      bit [26:0] seal_new[$];
      bit [26:0] seal_old[$];

      model_init();
      outcome = new();
      foreach (outcome.counter[index]) outcome.counter[index] = 0;

      // Pass 1: trailers in scan order, a block ends at its first erased page
      foreach (scan[index]) begin
        for (int page = 0; page < cfg.pages_per_block; page++) begin
          beat_t beats[];
          beat_t words[];
          trailer_class_e verdict;
          bit [26:0] addr;
          addr = image.addr_of(scan[index].chan, scan[index].die, scan[index].block, page);
          image.read(addr, beats);
          verdict = trailer_check(beats, cfg, words);
          if (verdict == TR_ERASED) begin
            outcome.count(RC_ERASED);
            break;
          end
          if (verdict == TR_UNCORRECTABLE) outcome.count(RC_UNCORRECTABLE);
          else if (verdict == TR_HEADER_BAD) outcome.count(RC_HEADER_BAD);
          else if (verdict == TR_OUT_OF_RANGE) outcome.count(RC_OUT_OF_RANGE);
          else begin
            bit [31:0] generation;
            generation = words[0][63:32];
            if (!have_gen || generation > newest) begin
              if (have_gen && generation == newest + 1) seal_old = seal_new;
              else seal_old.delete();
              seal_new.delete();
              newest   = generation;
              have_gen = 1;
            end
            if (generation == newest) begin
              if (words[1][23:16] == PT_SEAL && seal_new.size() < 4) seal_new.push_back(addr);
            end else if (generation == newest - 1) begin
              if (words[1][23:16] == PT_SEAL && seal_old.size() < 4) seal_old.push_back(addr);
            end
            generations.push_back(generation);
          end
        end
      end

      // Stale counts against the newest generation of the whole scan
      foreach (generations[index])
      if (generations[index] != newest && generations[index] != newest - 1) outcome.count(RC_STALE);

      outcome.result = 2;
      for (int candidate = 0; candidate < 2 && have_gen; candidate++) begin
        bit [31:0] generation;
        bit [26:0] copies[$];
        bit sealed;
        int n;
        bit [31:0] crc_list[];
        bit unplaced[];
        bit [26:0] seal_addr;
        bit found[];
        bit [26:0] found_addr[];
        bit [7:0] found_type[];
        bit complete;
        generation = newest - candidate;
        copies = (candidate == 0) ? seal_new : seal_old;
        if (candidate == 1 && copies.size() == 0) break;

        // Seal copies in scan order until one passes
        sealed = 0;
        outcome.seal_copies = 0;
        foreach (copies[index]) begin
          beat_t beats[];
          beat_t words[];
          int bad_chunks;
          bit good;
          image.read(copies[index], beats);
          outcome.seal_copies++;
          good = page_decode(beats, bad_chunks);
          if (good) begin
            words = new[TRAILER_MSG_BEATS];
            foreach (words[word]) words[word] = beats[CHUNKS*CODEWORD_BEATS+word];
            good = words[0][31:0] == PAGE_MAGIC && crc32c(words, 0, 15) == words[15][31:0] &&
                words[1][23:16] == PT_SEAL && words[0][63:32] == generation &&
                corrected_payload_crc(beats) == words[15][63:32] &&
                beats[0] == {generation, SEAL_MAGIC} && beats[1][31:0] == words[1][11:0];
          end
          if (!good) begin
            outcome.count(RC_SEAL_BAD);
            continue;
          end
          n = beats[1][31:0];
          crc_list = new[n];
          unplaced = new[n];
          for (int page = 0; page < n; page++) begin
            int word;
            word = SEAL_WORD_CRC + page / 2;
            crc_list[page] = beats[(word/CHUNK_BEATS)*CODEWORD_BEATS+word%CHUNK_BEATS][32*(page%2)+:32];
            word = SEAL_UNPLACED_FIRST + page / 64;
            unplaced[page] = beats[(word/CHUNK_BEATS)*CODEWORD_BEATS+word%CHUNK_BEATS][page%64];
          end
          seal_addr = copies[index];
          sealed = 1;
          break;
        end
        if (!sealed) continue;

        // Pass 2: a fresh page table for this candidate
        found = new[n];
        found_addr = new[n];
        found_type = new[n];
        foreach (found[index]) found[index] = 0;
        foreach (scan[index]) begin
          for (int page = 0; page < cfg.pages_per_block; page++) begin
            beat_t beats[];
            beat_t words[];
            trailer_class_e verdict;
            bit [26:0] addr;
            int seq;
            int bad_chunks;
            addr = image.addr_of(scan[index].chan, scan[index].die, scan[index].block, page);
            image.read(addr, beats);
            verdict = trailer_check(beats, cfg, words);
            if (verdict == TR_ERASED) break;
            if (verdict != TR_ACCEPTED || words[0][63:32] != generation || words[1][23:16] == PT_SEAL)
              continue;
            seq = words[1][11:0];
            if (seq >= n || found[seq] || unplaced[seq]) continue;
            if (!page_decode(beats, bad_chunks)) begin
              for (int chunk = 0; chunk < bad_chunks; chunk++) outcome.count(RC_CHUNK_BAD);
              outcome.count(RC_DUPLICATE);
              continue;
            end
            if (corrected_payload_crc(beats) != crc_list[seq]) begin
              outcome.count(RC_DUPLICATE);
              continue;
            end
            found[seq] = 1;
            found_addr[seq] = addr;
            found_type[seq] = words[1][23:16];
          end
        end
        complete = 1;
        for (int page = 0; page < n; page++) if (!found[page] && !unplaced[page]) complete = 0;
        if (!complete) continue;

        outcome.result = 1;
        outcome.fell_back = candidate == 1;
        outcome.generation = generation;
        outcome.pages = n + 1;
        outcome.valid = new[n + 1];
        outcome.ptype = new[n + 1];
        outcome.addr = new[n + 1];
        for (int page = 0; page < n; page++) begin
          outcome.valid[page] = found[page];
          outcome.ptype[page] = found[page] ? found_type[page] : 8'h0;
          outcome.addr[page]  = found[page] ? found_addr[page] : 27'h0;
        end
        outcome.valid[n] = 1;
        outcome.ptype[n] = PT_SEAL;
        outcome.addr[n]  = seal_addr;
        break;
      end
      if (outcome.result == 2) outcome.seal_copies = 0;
      return outcome;
    endfunction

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

  // Predicted outcome of one dump
  class model_dump;
    bit        [31:0] generation;
    model_page        pages             [ $];
    bit        [ 1:0] status            [];
    int               listed;
    int               dumped;
    int               persisted;
    int               skipped;
    int               poisoned;
    int               data_pages;
    int               journal_pages;
    int               bitmap_pages;
    bit        [31:0] journal_bytes;
    bit        [31:0] bitmap_bytes;
    bit               journal_truncated;
    bit               class_cut;
    bit               pool_exhausted;
    int               n;
    bit               repeat_dump;
    beat_t            seal              [];
  endclass

  // Resume

  // A page image as read back from flash, or nothing for an erased page
  class flash_image;
    beat_t pages[bit [26:0]][];

    function bit [26:0] addr_of(int chan, int die, int block, int page);
      return {4'(chan), 2'(die), 12'(block), 9'(page)};
    endfunction

    function void read(bit [26:0] addr, ref beat_t beats[]);
      beats = new[PAGE_BEATS];
      if (pages.exists(addr)) beats = pages[addr];
      else foreach (beats[index]) beats[index] = '1;
    endfunction
  endclass




  class model_resume;
    int                 result;
    bit                 fell_back;
    int                 seal_copies;
    bit          [31:0] generation;
    int                 pages;
    int unsigned        counter     [ 8];
    bit                 valid       [];
    bit          [ 7:0] ptype       [];
    bit          [26:0] addr        [];

    function void count(resume_counter_e which);
      if (counter[which] != 16'hFFFF) counter[which]++;
    endfunction
  endclass


  `include "psb_model_events.svh"

endpackage
