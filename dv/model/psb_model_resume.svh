    // Resume prediction, included in class psb_model

    // One trailer attempt: the decode, the erased rule on an attempt at the
    // default level, then the header and range checks
    static function trailer_class_e trailer_attempt(ref beat_t beats[], input resume_cfg_t cfg,
                                                    input bit default_level,
                                                    output beat_t words[]);
      beat_t trailer[];
      int corrected;
      int zeros;
      bit [7:0] ptype;
      trailer = new[TRAILER_BEATS];
      foreach (trailer[index]) trailer[index] = beats[CHUNKS*CODEWORD_BEATS+index];
      words = new[TRAILER_MSG_BEATS];
      if (!bch_decode(trailer, 0, TRAILER_MSG_BITS, corrected)) begin
        if (!default_level) return TR_UNCORRECTABLE;
        zeros = trailer_zeros(beats);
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

    // Zero bits among the 1,024 raw message bits of the trailer
    static function int trailer_zeros(ref beat_t beats[]);
      int zeros;
      zeros = 0;
      for (int index = 0; index < TRAILER_MSG_BEATS; index++)
        zeros += $countones(~beats[CHUNKS*CODEWORD_BEATS+index]);
      return zeros;
    endfunction

    // Trailer codeword of a page read at the default level
    static function trailer_class_e trailer_check(ref beat_t beats[], input resume_cfg_t cfg,
                                                  output beat_t words[]);
      return trailer_attempt(beats, cfg, 1, words);
    endfunction

    // Read retry

    static function bit [OFFSET_W-1:0] level_offset(resume_cfg_t cfg, int level);
      return (level == 0) ? '0 : cfg.retry_offset[level];
    endfunction

    // Every level once: the start level, the default, then the table in
    // order without the start level
    static function void level_order(resume_cfg_t cfg, int start, ref int order[$]);
      order.delete();
      order.push_back(start);
      if (start != 0) order.push_back(0);
      for (int level = 1; level <= int'(cfg.retry_count); level++)
        if (level != start) order.push_back(level);
    endfunction

    // A trailer read from its entry's level. An erased attempt at the
    // default level ends the read. level is the level of the attempt that
    // decoded, or -1.
    static function trailer_class_e trailer_read(flash_image image, bit [26:0] addr, int start,
                                                 resume_cfg_t cfg, model_walk walk,
                                                 output beat_t words[], output int level,
                                                 output int attempts);
      int order[$];
      trailer_class_e verdict;
      level_order(cfg, start, order);
      level = -1;
      attempts = 0;
      foreach (order[index]) begin
        beat_t beats[];
        bit [OFFSET_W-1:0] offset;
        offset = level_offset(cfg, order[index]);
        image.read_at(addr, offset, beats);
        if (walk != null) walk.add(0, addr, offset);
        attempts++;
        verdict = trailer_attempt(beats, cfg, order[index] == 0, words);
        if (verdict == TR_ERASED) return verdict;
        if (verdict != TR_UNCORRECTABLE) begin
          level = order[index];
          return verdict;
        end
      end
      return TR_UNCORRECTABLE;
    endfunction

    // A full read from the level of its own trailer. beats and bad_chunks
    // are those of the last attempt.
    static function bit full_read(flash_image image, bit [26:0] addr, int start,
                                  resume_cfg_t cfg, model_walk walk, ref beat_t beats[],
                                  output int level, output int attempts, output int bad_chunks);
      int order[$];
      level_order(cfg, start, order);
      level = -1;
      attempts = 0;
      foreach (order[index]) begin
        bit [OFFSET_W-1:0] offset;
        offset = level_offset(cfg, order[index]);
        image.read_at(addr, offset, beats);
        walk.add(1, addr, offset);
        attempts++;
        if (page_decode(beats, bad_chunks)) begin
          level = order[index];
          return 1;
        end
      end
      return 0;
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

    // Seal copies of a generation: the four lowest scan positions of
    // different pages, a page listed twice keeping its lower position and
    // the level of the read there
    static function void seal_copies_of(ref seal_trailer_t found[$], input bit [31:0] generation,
                                        ref seal_trailer_t copies[$]);
      seal_trailer_t lowest[bit [26:0]];
      copies.delete();
      foreach (found[index]) begin
        if (found[index].generation != generation) continue;
        if (!lowest.exists(found[index].addr) ||
            found[index].position < lowest[found[index].addr].position)
          lowest[found[index].addr] = found[index];
      end
      foreach (lowest[addr]) begin
        int slot;
        slot = 0;
        while (slot < copies.size() && copies[slot].position < lowest[addr].position) slot++;
        copies.insert(slot, lowest[addr]);
      end
      while (copies.size() > 4) void'(copies.pop_back());
    endfunction

    // Checks of a seal copy whose codewords all decoded
    static function bit seal_passes(ref beat_t beats[], input bit [31:0] generation,
                                    output int link_first[$], output bit [31:0] link_generation[$]);
      beat_t words[];
      words = new[TRAILER_MSG_BEATS];
      foreach (words[word]) words[word] = beats[CHUNKS*CODEWORD_BEATS+word];
      if (words[0][31:0] != PAGE_MAGIC || crc32c(words, 0, 15) != words[15][31:0] ||
          words[1][23:16] != PT_SEAL || words[0][63:32] != generation ||
          corrected_payload_crc(beats) != words[15][63:32] ||
          beats[0] != {generation, SEAL_MAGIC} || beats[1][31:0] != words[1][11:0])
        return 0;
      return links_good(beats, generation, link_first, link_generation);
    endfunction

    // Page table preference: the default level first, then the lower position
    static function bit better_copy(int level, int position, int kept_level, int kept_position);
      if ((level == 0) != (kept_level == 0)) return level == 0;
      return position < kept_position;
    endfunction

    static function int scan_position(int entry, int page);
      return entry * 512 + page;
    endfunction

    static function model_resume predict_resume(flash_image image, scan_block_t scan[$],
                                                resume_cfg_t cfg);
      model_resume outcome;
      model_walk walk;
      bit have_gen;
      bit [31:0] newest;
      bit [31:0] generations[$];
      seal_trailer_t seal_trailers[$];
      int entry_level[];

      model_init();
      outcome = new();
      foreach (outcome.counter[index]) outcome.counter[index] = 0;
      outcome.retry_offset = cfg.retry_offset;
      outcome.retry_fail = 0;
      entry_level = new[scan.size()];
      foreach (entry_level[index]) entry_level[index] = 0;

      // Pass 1: trailers in scan order, an entry ends at its first erased
      // page, and each entry carries the level of its last decoded trailer
      walk = new(WALK_PASS1, 0);
      outcome.walks.push_back(walk);
      foreach (scan[index]) begin
        for (int page = 0; page < cfg.pages_per_block; page++) begin
          beat_t words[];
          trailer_class_e verdict;
          bit [26:0] addr;
          int level;
          int attempts;
          addr = image.addr_of(scan[index].chan, scan[index].die, scan[index].block, page);
          verdict = trailer_read(image, addr, entry_level[index], cfg, walk, words, level, attempts);
          if (verdict == TR_ERASED) begin
            outcome.count(RC_ERASED);
            break;
          end
          outcome.count_attempts(attempts, level >= 0);
          if (level >= 0) entry_level[index] = level;
          if (verdict == TR_UNCORRECTABLE) begin
            outcome.count(RC_UNCORRECTABLE);
            if (attempts > 1)
              outcome.failed_read(scan_position(index, page), 0, 0, addr, RK_TRAILER);
          end else if (verdict == TR_HEADER_BAD) outcome.count(RC_HEADER_BAD);
          else if (verdict == TR_OUT_OF_RANGE) outcome.count(RC_OUT_OF_RANGE);
          else begin
            bit [31:0] generation;
            generation = words[0][63:32];
            if (!have_gen || generation > newest) newest = generation;
            have_gen = 1;
            if (words[1][23:16] == PT_SEAL)
              seal_trailers.push_back('{generation, addr, scan_position(index, page), level});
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
        seal_trailer_t copies[$];
        int n;
        bit [31:0] crc_list[];
        bit unplaced[];
        int link_first[$];
        bit [31:0] link_generation[$];
        int link_of[];
        int used;
        int kept;
        int copy_state[4];
        int copy_level[4];
        int copy_attempts[4];
        beats_t copy_data[4];
        bit found[];
        bit [26:0] found_addr[];
        bit [7:0] found_type[];
        int found_level[];
        int found_position[];
        bit complete;
        int pass2_level[];
        generation = newest - candidate;
        seal_copies_of(seal_trailers, generation, copies);
        if (candidate == 1 && copies.size() == 0) break;

        // Seal check. Round 1 reads every copy at its start level, and a
        // pass at the default level ends the check. Round 2 retries the
        // copies that did not decode, at the rest of their levels. With no
        // pass at the default level the lowest copy kept is used. States:
        // 0 unread, 1 not decoded, 2 passed, 3 failed a check, 4 decoded
        // at no level.
        outcome.seal_copies = 0;
        if (copies.size() != 0) begin
          walk = new(WALK_SEAL, generation);
          outcome.walks.push_back(walk);
        end
        used = -1;
        kept = -1;
        foreach (copy_state[index]) begin
          copy_state[index] = 0;
          copy_level[index] = -1;
          copy_attempts[index] = 0;
        end
        for (int round = 1; round <= 2 && used < 0; round++) begin
          foreach (copies[index]) begin
            int order[$];
            if (used >= 0) break;
            if (round == 1 ? copy_state[index] != 0 : copy_state[index] != 1) continue;
            if (round == 1) outcome.seal_copies++;
            level_order(cfg, copies[index].level, order);
            copy_state[index] = 1;
            for (int step = (round == 1) ? 0 : 1; step < (round == 1 ? 1 : order.size());
                 step++) begin
              beat_t beats[];
              int bad_chunks;
              bit [OFFSET_W-1:0] offset;
              offset = level_offset(cfg, order[step]);
              image.read_at(copies[index].addr, offset, beats);
              walk.add(1, copies[index].addr, offset);
              copy_attempts[index]++;
              if (!page_decode(beats, bad_chunks)) continue;
              copy_level[index] = order[step];
              if (!seal_passes(beats, generation, link_first, link_generation)) begin
                copy_state[index] = 3;
                break;
              end
              copy_state[index] = 2;
              copy_data[index] = beats;
              if (order[step] == 0) used = index;
              else if (kept < 0 || index < kept) kept = index;
              break;
            end
            if (round == 2 && copy_state[index] == 1) copy_state[index] = 4;
          end
        end
        if (used < 0) used = kept;
        foreach (copies[index]) begin
          if (copy_state[index] == 0) continue;
          outcome.count_attempts(copy_attempts[index], copy_level[index] >= 0);
          if (copy_state[index] != 2) outcome.count(RC_SEAL_BAD);
          if (copy_attempts[index] > 1 && copy_level[index] < 0)
            outcome.failed_read(copies[index].position, 1 + 2 * candidate, 1, copies[index].addr,
                                RK_SEAL);
        end
        if (used < 0) continue;

        // The copy used gives the CRC list, the not-placed bits and the links
        begin
          beat_t beats[];
          beats = copy_data[used];
          void'(links_good(beats, generation, link_first, link_generation));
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
        end

        // Pass 2: a fresh page table for this candidate, each page taken
        // from the generation of its link. Every wanted copy is read in
        // full from the level of its trailer, and the table keeps the copy
        // that decoded at the default level, then the lowest position. A
        // fall-back starts every entry at the default level again.
        walk = new(WALK_PASS2, generation);
        outcome.walks.push_back(walk);
        pass2_level = new[scan.size()];
        foreach (pass2_level[index]) pass2_level[index] = (candidate == 0) ? entry_level[index] : 0;
        found = new[n];
        found_addr = new[n];
        found_type = new[n];
        found_level = new[n];
        found_position = new[n];
        foreach (found[index]) found[index] = 0;
        foreach (scan[index]) begin
          for (int page = 0; page < cfg.pages_per_block; page++) begin
            beat_t beats[];
            beat_t words[];
            trailer_class_e verdict;
            bit [26:0] addr;
            int seq;
            int bad_chunks;
            int level;
            int attempts;
            int page_level;
            int page_attempts;
            int position;
            bit decoded;
            addr = image.addr_of(scan[index].chan, scan[index].die, scan[index].block, page);
            position = scan_position(index, page);
            verdict = trailer_read(image, addr, pass2_level[index], cfg, walk, words, level,
                                   attempts);
            if (verdict == TR_ERASED) break;
            outcome.count_attempts(attempts, level >= 0);
            if (level >= 0) pass2_level[index] = level;
            if (verdict == TR_UNCORRECTABLE && attempts > 1)
              outcome.failed_read(position, 2 + 2 * candidate, 0, addr, RK_TRAILER);
            if (verdict != TR_ACCEPTED || words[1][23:16] == PT_SEAL) continue;
            seq = words[1][11:0];
            if (seq >= n || words[0][63:32] != link_generation[link_of[seq]]) continue;
            if (unplaced[seq]) continue;
            decoded = full_read(image, addr, level, cfg, walk, beats, page_level, page_attempts,
                                bad_chunks);
            outcome.count_attempts(page_attempts, decoded);
            if (!decoded) begin
              if (page_attempts > 1)
                outcome.failed_read(position, 2 + 2 * candidate, 1, addr, RK_PAGE);
              for (int chunk = 0; chunk < bad_chunks; chunk++) outcome.count(RC_CHUNK_BAD);
              outcome.count(RC_DUPLICATE);
              continue;
            end
            if (corrected_payload_crc(beats) != crc_list[seq]) begin
              outcome.count(RC_DUPLICATE);
              continue;
            end
            if (found[seq] &&
                !better_copy(page_level, position, found_level[seq], found_position[seq]))
              continue;
            found[seq] = 1;
            found_addr[seq] = addr;
            found_type[seq] = words[1][23:16];
            found_level[seq] = page_level;
            found_position[seq] = position;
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
        outcome.level = new[n + 1];
        for (int page = 0; page < n; page++) begin
          outcome.valid[page] = found[page];
          outcome.ptype[page] = found[page] ? found_type[page] : 8'h0;
          outcome.earlier[page] = found[page] && link_of[page] != link_first.size() - 1;
          outcome.addr[page] = found[page] ? found_addr[page] : 27'h0;
          outcome.level[page] = found[page] ? found_level[page] : 0;
        end
        outcome.valid[n] = 1;
        outcome.ptype[n] = PT_SEAL;
        outcome.earlier[n] = 0;
        outcome.addr[n] = copies[used].addr;
        outcome.level[n] = copy_level[used];
        break;
      end
      if (outcome.result == 2) outcome.seal_copies = 0;
      return outcome;
    endfunction
