    // Resume prediction, included in class psb_model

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
      if (words[1][11:0] >= cfg.max_pages || ptype < PT_DATA || ptype > PT_TAG ||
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

    // Seal payload word of a page image
    static function beat_t seal_word(ref beat_t beats[], input int word);
      return beats[(word/CHUNK_BEATS)*CODEWORD_BEATS+word%CHUNK_BEATS];
    endfunction

    // Links of a seal: L from 1 to 4, link 0 at 0, first sequence numbers and
    // generations strictly increasing, firsts at or below N, and the last
    // link of the candidate generation
    static function bit links_good(ref beat_t beats[], input bit [31:0] generation,
                                   output int link_first[$], output bit [31:0] link_generation[$]);
      int count;
      int n;
      count = beats[1][37:35];
      n = beats[1][31:0];
      link_first.delete();
      link_generation.delete();
      if (count < 1 || count > CHAIN_LINKS) return 0;
      for (int link = 0; link < count; link++) begin
        beat_t word;
        word = seal_word(beats, SEAL_LINK_FIRST + link);
        link_first.push_back(word[31:0]);
        link_generation.push_back(word[63:32]);
      end
      if (link_first[0] != 0 || link_generation[count-1] != generation) return 0;
      for (int link = 0; link < count; link++) begin
        if (link_first[link] > n) return 0;
        if (link > 0 && (link_first[link] <= link_first[link-1] ||
                         link_generation[link] <= link_generation[link-1]))
          return 0;
      end
      return 1;
    endfunction

    // Seal copies: the four lowest scan positions of distinct pages
    static function void keep_copy(ref bit [26:0] copies[$], input bit [26:0] addr);
      foreach (copies[index]) if (copies[index] == addr) return;
      if (copies.size() < 4) copies.push_back(addr);
    endfunction

    static function model_resume predict_resume(flash_image image, scan_block_t scan[$],
                                                resume_cfg_t cfg);
      model_resume outcome;
      model_walk walk;
      bit have_gen;
      bit [31:0] newest;
      bit [31:0] generations[$];
      bit [26:0] seal_new[$];
      bit [26:0] seal_old[$];

      model_init();
      outcome = new();
      foreach (outcome.counter[index]) outcome.counter[index] = 0;

      // Pass 1: trailers in scan order, a block ends at its first erased page
      walk = new(WALK_PASS1, 0);
      outcome.walks.push_back(walk);
      foreach (scan[index]) begin
        for (int page = 0; page < cfg.pages_per_block; page++) begin
          beat_t beats[];
          beat_t words[];
          trailer_class_e verdict;
          bit [26:0] addr;
          addr = image.addr_of(scan[index].chan, scan[index].die, scan[index].block, page);
          image.read(addr, beats);
          walk.add(0, addr);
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
            // a block listed twice gives a seal page a second position, which
            // takes no place of its own
            if (words[1][23:16] == PT_SEAL) begin
              if (generation == newest) keep_copy(seal_new, addr);
              else if (generation == newest - 1) keep_copy(seal_old, addr);
            end
            generations.push_back(generation);
          end
        end
      end
      outcome.newest = have_gen ? newest : 0;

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
        int link_first[$];
        bit [31:0] link_generation[$];
        int link_of[];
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
        if (copies.size() != 0) begin
          walk = new(WALK_SEAL, generation);
          outcome.walks.push_back(walk);
        end
        foreach (copies[index]) begin
          beat_t beats[];
          beat_t words[];
          int bad_chunks;
          bit good;
          image.read(copies[index], beats);
          walk.add(1, copies[index]);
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
          if (good) good = links_good(beats, generation, link_first, link_generation);
          if (!good) begin
            outcome.count(RC_SEAL_BAD);
            continue;
          end
          n = beats[1][31:0];
          crc_list = new[n];
          unplaced = new[n];
          link_of = new[n];
          for (int page = 0; page < n; page++) begin
            crc_list[page] = seal_word(beats, SEAL_WORD_CRC + page / 2) [32*(page%2)+:32];
            unplaced[page] = seal_word(beats, SEAL_UNPLACED_FIRST + page / 64) [page%64];
            link_of[page]  = 0;
            foreach (link_first[link]) if (link_first[link] <= page) link_of[page] = link;
          end
          seal_addr = copies[index];
          sealed = 1;
          break;
        end
        if (!sealed) continue;

        // Pass 2: a fresh page table for this candidate, each page taken
        // from the generation of its link. Every wanted copy is read in
        // full, and the first passing copy in scan order, which is the
        // lowest scan position, holds its sequence number.
        walk = new(WALK_PASS2, generation);
        outcome.walks.push_back(walk);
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
            walk.add(0, addr);
            verdict = trailer_check(beats, cfg, words);
            if (verdict == TR_ERASED) break;
            if (verdict != TR_ACCEPTED || words[1][23:16] == PT_SEAL) continue;
            seq = words[1][11:0];
            if (seq >= n || words[0][63:32] != link_generation[link_of[seq]]) continue;
            if (unplaced[seq]) continue;
            walk.add(1, addr);
            if (!page_decode(beats, bad_chunks)) begin
              for (int chunk = 0; chunk < bad_chunks; chunk++) outcome.count(RC_CHUNK_BAD);
              outcome.count(RC_DUPLICATE);
              continue;
            end
            if (corrected_payload_crc(beats) != crc_list[seq]) begin
              outcome.count(RC_DUPLICATE);
              continue;
            end
            if (found[seq]) continue;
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
        outcome.earlier = new[n + 1];
        outcome.addr = new[n + 1];
        for (int page = 0; page < n; page++) begin
          outcome.valid[page] = found[page];
          outcome.ptype[page] = found[page] ? found_type[page] : 8'h0;
          outcome.earlier[page] = found[page] && link_of[page] != link_first.size() - 1;
          outcome.addr[page] = found[page] ? found_addr[page] : 27'h0;
        end
        outcome.valid[n] = 1;
        outcome.ptype[n] = PT_SEAL;
        outcome.earlier[n] = 0;
        outcome.addr[n] = seal_addr;
        break;
      end
      if (outcome.result == 2) outcome.seal_copies = 0;
      return outcome;
    endfunction
