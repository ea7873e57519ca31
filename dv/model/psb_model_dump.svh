    // Dump prediction, included in class psb_model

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

    static function int tag_pages_of(model_cfg_t cfg);
      return cfg.entries / TAG_PAGE_ENTRIES;
    endfunction

    static function int max_pages_of(model_cfg_t cfg);
      return (cfg.max_pages != 0) ? cfg.max_pages : cfg.entries / SLOTS + 256;
    endfunction

    // Pool check of ARM over the enabled channels and the first dies. The
    // reserve words are those of the pool window, and two valid ones must
    // lie on different dies.
    static function bit arm_pool_ok(model_cfg_t cfg, int pool_counts[MAX_CHANNELS][MAX_DIES],
                                    bit [31:0] reserves[4], bit [MAX_CHANNELS-1:0] chan_enable,
                                    int dies, int pages_per_block);
      longint pages;
      bit reserve_die[int];
      pages = 0;
      for (int chan = 0; chan < MAX_CHANNELS; chan++) begin
        for (int die = 0; die < dies && die < MAX_DIES; die++) begin
          if (chan_enable[chan]) pages += longint'(pool_counts[chan][die]) * pages_per_block;
        end
      end
      foreach (reserves[index]) begin
        int chan;
        int die;
        chan = reserves[index][19:16];
        die  = reserves[index][13:12];
        if (reserves[index][31] && chan_enable[chan] && die < dies) reserve_die[4*chan+die] = 1;
      end
      return pages >= tag_pages_of(cfg) + (cfg.bitmap_len + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES + 1 &&
          reserve_die.num() >= 2;
    endfunction

    // R = ENERGY_RESERVE + 4 * TAG_PAGES * e
    static function longint reserve_of(model_cfg_t cfg);
      return longint'(cfg.energy_reserve) + 4 * tag_pages_of(cfg) * longint'(cfg.energy_per_entry);
    endfunction

    // Entries that the energy rule lets through for a constant estimate. With
    // a constant estimate the live check is never tighter than the running
    // budget, so the count is the budget over the per-entry energy.
    static function longint energy_count(model_cfg_t cfg);
      longint budget;
      if (cfg.energy_per_entry == 0) return longint'(1) << 40;
      budget = 0;
      if (cfg.energy_valid && longint'(cfg.energy) > reserve_of(cfg))
        budget = longint'(cfg.energy) - reserve_of(cfg);
      return budget / cfg.energy_per_entry;
    endfunction

    // Journal tail at the freeze, widened outward to whole KiB. An end just
    // behind the start in the same KiB gives the whole ring.
    static function void journal_tail(model_cfg_t cfg, output bit [31:0] start,
                                      output bit [31:0] length, output bit truncated);
      longint unsigned size;
      longint unsigned span;
      longint unsigned widened;
      longint unsigned finish;
      size = cfg.journal_size;
      truncated = 0;
      start = cfg.journal_start & ~32'd1023;
      if (cfg.journal_start == cfg.journal_end) span = cfg.journal_full ? size : 0;
      else span = (longint'(cfg.journal_end) + size - cfg.journal_start) % size;
      if (span == 0) begin
        length = 0;
        return;
      end
      widened = ((cfg.journal_start % 1024) + span + 1023) / 1024 * 1024;
      if (widened > size) widened = size;
      length = 32'(widened);

      // Newest 2 MiB, up to the end rounded up as a ring offset
      if (length > JOURNAL_TAIL_MAX) begin
        finish = round_up_kib(cfg.journal_end) % size;
        start = 32'((finish + size - JOURNAL_TAIL_MAX) % size);
        length = JOURNAL_TAIL_MAX;
        truncated = 1;
      end
    endfunction

    static function model_page new_page(bit [31:0] generation, int seq, bit [7:0] ptype);
      model_page page;
      page = new();
      page.generation = generation;
      page.seq = seq;
      page.ptype = ptype;
      return page;
    endfunction

    // First dump after ARM
    static function model_dump predict_dump(model_cfg_t cfg, model_entry_t entries[$],
                                            dram_range_t errors[$]);
      return build_dump(cfg, entries, errors, null);
    endfunction

    // What a fault qualified in SEALED or IDLE after this dump starts
    static function repeat_e repeat_on_fault(model_dump previous);
      if (!previous.incomplete()) return RP_NOTHING;
      if (previous.seal_failed && previous.earlier_sealed) return RP_REFUSED;
      if (previous.generation == 32'hFFFF_FFFF) return RP_REFUSED;
      if (previous.link_first.size() == CHAIN_LINKS &&
          previous.link_first[CHAIN_LINKS-1] != previous.data_end)
        return RP_REFUSED;
      return RP_REPEAT;
    endfunction

    // Repeat dump that extends previous, with generation previous + 1. The
    // entries are those listed at its own freeze and cfg holds the journal
    // pointers and energy of that moment. A dump that fails the room check
    // comes back with refused set and no pages of its own.
    static function model_dump predict_repeat(model_dump previous, model_cfg_t cfg,
                                              model_entry_t entries[$], dram_range_t errors[$]);
      cfg.generation = previous.generation + 1;
      return build_dump(cfg, entries, errors, previous);
    endfunction

    static function model_dump build_dump(model_cfg_t cfg, model_entry_t entries[$],
                                          dram_range_t errors[$], model_dump previous);
      model_dump dump;
      model_entry_t order[$];
      model_entry_t by_class[CLASSES][$];
      bit inherit[int];
      longint allowed;
      longint energy_allowed;
      longint space_pages;
      longint room;
      bit [31:0] start;
      bit [31:0] length;
      bit cut_by_size;
      int journal_pages;
      int journal_issued;
      int bitmap_pages;
      int tag_pages;
      int tail_pages;
      int max_pages;
      int candidates;
      int decided;
      int slot;
      model_page page;

      model_init();
      dump = new();
      dump.generation = cfg.generation;
      dump.status = new[cfg.entries];
      foreach (dump.status[index]) dump.status[index] = ST_NOT_ACKED;
      dump.repeat_dump = previous != null;
      dump.cut_entry = -1;
      dump.cut_class = -1;
      dump.first_seq = (previous != null) ? previous.data_end : 0;
      dump.earlier_sealed = (previous != null) && (!previous.seal_failed || previous.earlier_sealed);
      if (previous != null) dump.pool_left = previous.pool_left;
      else dump.pool_left = (cfg.pool_pages > 0) ? cfg.pool_pages : -1;

      journal_tail(cfg, start, length, cut_by_size);
      journal_pages = (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
      bitmap_pages = (cfg.bitmap_len + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
      tag_pages = tag_pages_of(cfg);
      tail_pages = journal_pages + bitmap_pages + tag_pages + 1;
      max_pages = max_pages_of(cfg);

      // Room check at the freeze of a repeat dump
      if (previous != null) begin
        if ((dump.pool_left >= 0 && dump.pool_left < tail_pages) ||
            dump.first_seq + tail_pages > max_pages) begin
          dump.refused = 1;
          return dump;
        end
      end

      // Links: the sealing dump's own link starts at its first sequence
      // number and replaces a previous link that has no sequence numbers
      if (previous != null) begin
        dump.link_first = previous.link_first;
        dump.link_generation = previous.link_generation;
        if (dump.link_first[$] == dump.first_seq) begin
          dump.link_generation[dump.link_generation.size()-1] = cfg.generation;
        end else begin
          dump.link_first.push_back(dump.first_seq);
          dump.link_generation.push_back(cfg.generation);
        end
        for (int seq = 0; seq < dump.first_seq; seq++) dump.pages.push_back(previous.pages[seq]);
      end else begin
        dump.link_first.push_back(0);
        dump.link_generation.push_back(cfg.generation);
      end

      // Drain order: class by class, oldest acknowledgment first
      foreach (entries[index]) by_class[entries[index].class_id].push_back(entries[index]);
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        by_class[class_id].sort() with (item.stamp);
        foreach (by_class[class_id][index]) order.push_back(by_class[class_id][index]);
      end
      dump.listed = order.size();

      // Inherited entries keep the code the previous dump gave them
      candidates = 0;
      foreach (order[index]) begin
        int entry;
        entry = order[index].entry;
        if (previous != null &&
            (previous.status[entry] == ST_PERSISTED || previous.status[entry] == ST_POISONED)) begin
          inherit[entry] = 1;
          dump.inherited++;
        end else begin
          candidates++;
        end
      end

      // Energy first, then the space and sequence numbers left for data pages
      allowed = cfg.force_count ? longint'(cfg.forced_count) : energy_count(cfg);
      if (allowed < candidates) dump.class_cut = 1;
      energy_allowed = allowed;
      space_pages = max_pages - dump.first_seq - tail_pages;
      if (dump.pool_left >= 0) begin
        room = dump.pool_left - tail_pages;
        if (room < space_pages) space_pages = room;
      end
      if (space_pages < 0) space_pages = 0;
      if (allowed > 4 * space_pages) begin
        if (candidates > 4 * space_pages) dump.pool_exhausted = 1;
        allowed = 4 * space_pages;
      end
      dump.dumped = (allowed < candidates) ? int'(allowed) : candidates;

      // Data pages
      slot = SLOTS;
      decided = 0;
      foreach (order[index]) begin
        bit [39:0] base;
        int entry;
        entry = order[index].entry;
        if (inherit.exists(entry)) begin
          dump.status[entry] = previous.status[entry];
          continue;
        end
        decided++;
        if (decided > dump.dumped) begin
          if (dump.cut_entry < 0 && decided > energy_allowed) begin
            dump.cut_entry = entry;
            dump.cut_class = order[index].class_id;
          end
          dump.status[entry] = ST_SKIPPED;
          continue;
        end
        if (slot == SLOTS) begin
          page = new_page(cfg.generation, dump.pages.size(), PT_DATA);
          dump.pages.push_back(page);
          slot = 0;
        end
        base = cfg.cache_base + 40'(entry) * SLOT_BYTES;
        for (int beat = 0; beat < SLOT_BEATS; beat++) begin
          page.payload[slot*SLOT_BEATS+beat] = dram_word(cfg.dram_seed, base + 40'(8 * beat));
        end
        page.slot_valid[slot] = 1;
        page.poison[slot] = dram_error(errors, base, base + SLOT_BYTES - 1);
        page.host_tag[slot] = order[index].host_tag;
        page.entry[slot] = entry;
        page.stamp[slot] = order[index].stamp;
        page.valid_len += SLOT_BYTES;
        dump.status[entry] = page.poison[slot] ? ST_POISONED : ST_PERSISTED;
        slot++;
      end
      dump.data_end = dump.pages.size();
      dump.data_pages = dump.data_end - dump.first_seq;

      // Journal pages while the bitmap and tag pages and the seal keep their
      // room. Bytes past the valid length are zero.
      journal_issued = journal_pages;
      if (dump.pool_left >= 0) begin
        room = dump.pool_left - dump.data_pages - (tail_pages - journal_pages);
        if (room < journal_issued) journal_issued = (room < 0) ? 0 : int'(room);
      end

      // A JOURNAL budget that runs out stops the journal pages only, so the
      // bitmap and tag pages follow as usual
      if (cfg.force_journal && cfg.forced_journal < journal_issued) begin
        journal_issued = (cfg.forced_journal < 0) ? 0 : cfg.forced_journal;
        dump.journal_expired = 1;
      end
      if (cfg.limit_journal && cfg.journal_limit < journal_issued)
        journal_issued = (cfg.journal_limit < 0) ? 0 : cfg.journal_limit;
      dump.journal_truncated = cut_by_size || journal_issued < journal_pages;
      dump.journal_bytes = 0;
      for (int journal = 0; journal < journal_issued; journal++) begin
        bit [31:0] offset;
        bit [31:0] valid;
        page = new_page(cfg.generation, dump.pages.size(), PT_JOURNAL);
        offset = journal * PAYLOAD_BYTES;
        valid = (length - offset < PAYLOAD_BYTES) ? length - offset : PAYLOAD_BYTES;
        page.offset = offset;
        page.valid_len = valid;
        for (int beat = 0; beat < valid / 8; beat++) begin
          bit [39:0] addr;
          addr = cfg.journal_base +
              40'((longint'(start) + offset + 8 * beat) % cfg.journal_size);
          page.payload[beat] = dram_word(cfg.dram_seed, addr);
          if (dram_error(errors, addr, addr + 7)) page.poison[beat/SLOT_BEATS] = 1;
        end
        dump.journal_bytes += valid;
        dump.pages.push_back(page);
      end

      // Bitmap pages
      for (int bitmap = 0; bitmap < bitmap_pages; bitmap++) begin
        bit [31:0] offset;
        bit [31:0] valid;
        page = new_page(cfg.generation, dump.pages.size(), PT_BITMAP);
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

      // Tag pages: host tag and stamp of every entry listed at the freeze
      for (int tag = 0; tag < tag_pages; tag++) begin
        page = new_page(cfg.generation, dump.pages.size(), PT_TAG);
        page.offset = tag * PAYLOAD_BYTES;
        page.valid_len = PAYLOAD_BYTES;
        dump.pages.push_back(page);
      end
      foreach (order[index]) begin
        int entry;
        entry = order[index].entry;
        page = dump.pages[dump.pages.size()-tag_pages+entry/TAG_PAGE_ENTRIES];
        page.payload[2*(entry%TAG_PAGE_ENTRIES)] = order[index].host_tag;
        page.payload[2*(entry%TAG_PAGE_ENTRIES)+1] = {31'h0, 1'b1, order[index].stamp};
      end

      dump.journal_pages = journal_issued;
      dump.bitmap_pages = bitmap_pages;
      dump.tag_pages = tag_pages;
      dump.bitmap_bytes = cfg.bitmap_len;
      dump.n = dump.pages.size();
      if (dump.pool_left >= 0) begin
        dump.pool_left -= dump.n - dump.first_seq + 1;
        if (dump.pool_left < 0) dump.pool_left = 0;
      end

      page = new_page(cfg.generation, dump.n, PT_SEAL);
      page.valid_len = PAYLOAD_BYTES;
      dump.pages.push_back(page);
      build_seal(dump);
      return dump;
    endfunction

    // CLASS_CUT argument: entry index and class of the first entry that the
    // energy rule or an expired DRAIN budget skipped, or -1 for no cut
    static function longint class_cut_arg(model_dump dump);
      if (dump.cut_entry < 0) return -1;
      return (longint'(dump.cut_class) << 16) | longint'(dump.cut_entry);
    endfunction

    // Phase budgets. Cycle 0 is the first cycle of the phase. A phase whose
    // own end falls in cycle last times out under a budget of B only when
    // last is past B, and the time-out pulses in cycle B + 1.
    static function bit budget_times_out(longint budget, longint last);
      return last > budget;
    endfunction

    static function longint budget_pulse(longint budget);
      return budget + 1;
    endfunction

    // JOURNAL_TIMEOUT argument after a cut in the journal pages, and that of
    // the JOURNAL_TRUNC beside it: the sequence number of the first bitmap
    // or tag page
    static function int journal_cut_arg(model_dump dump);
      return dump.data_end + dump.journal_pages;
    endfunction

    // JOURNAL_TRUNC comes from the budget only when the budget left out a
    // journal page of a journal that nothing had truncated before
    static function bit journal_trunc_from_budget(model_cfg_t cfg, model_dump dump);
      bit [31:0] start;
      bit [31:0] length;
      bit by_size;
      journal_tail(cfg, start, length, by_size);
      return dump.journal_expired && !by_size;
    endfunction

    // Journal pages that a dump would issue with no JOURNAL budget
    static function int journal_pages_of(model_cfg_t cfg);
      bit [31:0] start;
      bit [31:0] length;
      bit truncated;
      journal_tail(cfg, start, length, truncated);
      return (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
    endfunction

    // Seal payload from the pages, codes and links of a dump
    static function void build_seal(model_dump dump);
      bit unplaced;
      dump.persisted = 0;
      dump.skipped = 0;
      dump.poisoned = 0;
      foreach (dump.status[index]) begin
        if (dump.status[index] == ST_PERSISTED) dump.persisted++;
        if (dump.status[index] == ST_SKIPPED) dump.skipped++;
        if (dump.status[index] == ST_POISONED) dump.poisoned++;
      end
      unplaced = 0;
      for (int seq = 0; seq < dump.n; seq++) if (dump.pages[seq].unplaced) unplaced = 1;
      dump.seal = new[SEAL_WORDS];
      foreach (dump.seal[index]) dump.seal[index] = '0;
      dump.seal[0] = {dump.generation, SEAL_MAGIC};
      dump.seal[1] = {
        26'h0,
        3'(dump.link_first.size()),
        unplaced,
        dump.repeat_dump,
        dump.journal_truncated,
        32'(dump.n)
      };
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
      foreach (dump.link_first[link]) begin
        dump.seal[SEAL_LINK_FIRST+link] = {dump.link_generation[link], 32'(dump.link_first[link])};
      end
      dump.pages[dump.n].payload = dump.seal;
    endfunction

    // A page of this dump that could not be placed. Its data entries become
    // skipped and a journal page marks the journal truncated.
    static function void mark_unplaced(model_dump dump, int seq);
      model_page page;
      page = dump.pages[seq];
      page.unplaced = 1;
      if (page.ptype == PT_DATA) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (page.slot_valid[slot]) dump.status[page.entry[slot]] = ST_SKIPPED;
        end
      end else if (page.ptype == PT_JOURNAL) begin
        dump.journal_truncated = 1;
      end
      build_seal(dump);
    endfunction
