// Reference model check against galois vectors
module tb_psb_model;

  import psb_pkg::*;
  import psb_model_pkg::*;

  int errors;
  int checked;

  function automatic void fail_case(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s", message);
  endfunction

  task automatic read_beats(int file, int count, ref beat_t beats[], input int first);
    beat_t value;
    for (int index = 0; index < count; index++) begin
      if ($fscanf(file, "%h\n", value) != 1) $fatal(1, "model_check: FAIL short vector file");
      beats[first+index] = value;
    end
  endtask

  function automatic void expect_value(string what, longint seen, longint expected);
    if (seen != expected) fail_case($sformatf("%s: %0d, expected %0d", what, seen, expected));
    else checked++;
  endfunction

  function automatic model_cfg_t chain_config();
    model_cfg_t cfg;
    cfg = '{default: 0};
    cfg.entries = 2048;
    cfg.generation = 3;
    cfg.cache_base = 40'h10_0000;
    cfg.journal_base = 40'h1_0000_0000;
    cfg.journal_size = 65536;
    cfg.journal_start = 1024;
    cfg.journal_end = 3072;
    cfg.bitmap_base = 40'h1_0010_0000;
    cfg.bitmap_len = 1024;
    cfg.dram_seed = 32'h77;
    return cfg;
  endfunction

  // Entries first to last in class 0, stamps in entry order
  function automatic void entry_range(int first, int last, inout model_entry_t entries[$]);
    for (int entry = first; entry <= last; entry++) begin
      entries.push_back('{entry, 0, 64'hA000_0000_0000_0000 | entry, entry});
    end
  endfunction

  function automatic int count_code(model_dump dump, int first, int last, bit [1:0] code);
    int count;
    count = 0;
    for (int entry = first; entry <= last; entry++) if (dump.status[entry] == code) count++;
    return count;
  endfunction

  function automatic void expect_tail(string what, model_cfg_t cfg, bit [31:0] start,
                                       bit [31:0] length, bit truncated);
    bit [31:0] seen_start;
    bit [31:0] seen_length;
    bit seen_truncated;
    psb_model::journal_tail(cfg, seen_start, seen_length, seen_truncated);
    expect_value({what, ", tail start"}, seen_start, start);
    expect_value({what, ", tail length"}, seen_length, length);
    expect_value({what, ", truncated"}, seen_truncated, truncated);
  endfunction

  // Journal tails worked by hand from the pointers
  function automatic void journal_cases();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dump;

    // L = 65,136 from 5,720, widened to 66,560 and cut to the ring
    cfg = chain_config();
    cfg.journal_start = 5720;
    cfg.journal_end = 5320;
    expect_tail("end behind the start in its KiB", cfg, 5120, 65536, 0);
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("end behind the start, journal pages", dump.journal_pages, 4);
    expect_value("end behind the start, seal word 2", dump.seal[2], {32'd1024, 32'd65536});
    expect_value("end behind the start, page 3 offset", dump.pages[3].offset, 49152);
    expect_value("end behind the start, page 3 length", dump.pages[3].valid_len, 16384);

    // 407 + 108,388 bytes round up past the ring of 106 KiB
    cfg.journal_size = 108544;
    cfg.journal_start = 107927;
    cfg.journal_end = 107771;
    expect_tail("ring of 106 KiB", cfg, 107520, 108544, 0);
    expect_value("ring of 106 KiB, journal pages", psb_model::journal_pages_of(cfg), 7);

    // Start in the first KiB and end in the last, no wrap
    cfg.journal_size = 65536;
    cfg.journal_start = 300;
    cfg.journal_end = 65000;
    expect_tail("first KiB to last KiB", cfg, 0, 65536, 0);

    // Ends in different KiB round outward
    cfg.journal_start = 5720;
    cfg.journal_end = 4000;
    expect_tail("end a KiB behind the start", cfg, 5120, 64512, 0);
    cfg.journal_start = 32'h2400;
    cfg.journal_end = 32'h7401;
    expect_tail("end just past a KiB", cfg, 32'h2400, 32'h5400, 0);

    // Equal pointers
    cfg.journal_start = 5720;
    cfg.journal_end = 5720;
    expect_tail("equal pointers", cfg, 5120, 0, 0);
    expect_value("equal pointers, journal pages", psb_model::journal_pages_of(cfg), 0);
    cfg.journal_full = 1;
    expect_tail("equal pointers, full", cfg, 5120, 65536, 0);

    // A ring of 2 MiB + 64 KiB with the end 300 bytes behind the start keeps
    // the 2 MiB that end at 1,050,624
    cfg.journal_full = 0;
    cfg.journal_size = 2162688;
    cfg.journal_start = 1050000;
    cfg.journal_end = 1049700;
    expect_tail("end behind the start, ring over 2 MiB", cfg, 1116160, 2097152, 1);
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("ring over 2 MiB, journal pages", dump.journal_pages, 128);
    expect_value("ring over 2 MiB, seal word 1 truncated", dump.seal[1][32], 1);

    // A ring of 3 MiB with the end just behind the start dumps the 2 MiB
    // from 6,144 + 1 MiB to 6,144
    cfg.journal_size = 32'h0030_0000;
    cfg.journal_start = 5720;
    cfg.journal_end = 5320;
    expect_tail("end behind the start, ring of 3 MiB", cfg, 6144 + 32'h0010_0000, 2097152, 1);

    // Exactly 2 MiB from 1 byte into a KiB widen to 2 MiB + 1 KiB and lose
    // their first KiB
    cfg.journal_size = 32'h0040_0000;
    cfg.journal_start = 1025;
    cfg.journal_end = 1025 + 2097152;
    expect_tail("2 MiB from 1 byte into a KiB", cfg, 2048, 2097152, 1);

    // A tail of 3 MiB keeps its newest 2 MiB
    cfg.journal_size = 32'h0040_0000;
    cfg.journal_start = 32'h0000_1000;
    cfg.journal_end = 32'h0031_0400;
    expect_tail("tail of 3 MiB", cfg, 32'h0011_0400, 2097152, 1);
  endfunction

  // ARM's pool check for the small build: two tag pages, the bitmap pages
  // and the seal, and reserve blocks on two different enabled dies
  function automatic void arm_pool_cases();
    model_cfg_t cfg;
    int counts[MAX_CHANNELS][MAX_DIES];
    bit [31:0] reserves[4];
    bit [MAX_CHANNELS-1:0] all;

    cfg = chain_config();
    cfg.bitmap_len = 0;
    all = 16'h00FF;
    foreach (counts[chan, die]) counts[chan][die] = 0;
    counts[0][0] = 2;
    counts[1][0] = 1;
    reserves = '{32'h8000_1384, 32'h8002_0385, 0, 0};
    expect_value("three pages", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 1);
    expect_value("channel 1 off", psb_model::arm_pool_ok(cfg, counts, reserves, all & ~16'h2, 4, 1),
                 0);
    expect_value("two pages a block", psb_model::arm_pool_ok(cfg, counts, reserves, all & ~16'h2,
                                                             4, 2), 1);
    cfg.bitmap_len = 1024;
    expect_value("a bitmap page", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 0);
    cfg.bitmap_len = 0;
    counts[1][0] = 0;
    counts[1][3] = 1;
    expect_value("block on die 3", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 1);
    expect_value("three dies", psb_model::arm_pool_ok(cfg, counts, reserves, all, 3, 1), 0);
    counts[1][0] = 1;
    expect_value("reserve channel off", psb_model::arm_pool_ok(cfg, counts, reserves, all & ~16'h4,
                                                               4, 1), 0);
    reserves[1] = 32'h8000_1385;
    expect_value("reserves on one die", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 0);
    reserves[1] = 32'h0002_0385;
    expect_value("reserve not valid", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 0);
    reserves[1] = 32'h8003_2386;
    expect_value("reserve on die 2", psb_model::arm_pool_ok(cfg, counts, reserves, all, 4, 1), 1);
    expect_value("reserve on die 2 of two", psb_model::arm_pool_ok(cfg, counts, reserves, all, 2, 1),
                 0);
  endfunction

  // Reserve, space and journal rules worked by hand for the small build
  // (two tag pages)
  function automatic void space_cases();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dump;

    // R = 4,000,000 + 4 * 2 * 100,000, and (7,951,424 - 4,800,000) / 100,000 = 31
    cfg = chain_config();
    cfg.energy_per_entry = 100000;
    cfg.energy_reserve = 4000000;
    cfg.energy = psb_model::energy_of(3000, 1024, 256);
    cfg.energy_valid = 1;
    expect_value("energy at 3,000 codes", cfg.energy, 7951424);
    expect_value("reserve", psb_model::reserve_of(cfg), 4800000);
    expect_value("entries the energy rule lets through", psb_model::energy_count(cfg), 31);

    // Pool of 8 pages: 2 journal, 1 bitmap, 2 tag pages and the seal leave
    // 2 data pages, so 8 of 20 entries are dumped
    cfg = chain_config();
    cfg.journal_start = 32'h2400;
    cfg.journal_end = 32'h7400;
    cfg.bitmap_len = 2048;
    cfg.pool_pages = 8;
    entry_range(0, 19, entries);
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("minimal pool, data pages", dump.data_pages, 2);
    expect_value("minimal pool, skipped", dump.skipped, 12);
    expect_value("minimal pool, N", dump.n, 7);
    expect_value("minimal pool, pool exhausted", dump.pool_exhausted, 1);
    expect_value("minimal pool, journal pages", dump.journal_pages, 2);
    expect_value("minimal pool, seal word 5", dump.seal[5], {32'd1, 32'd2});
    expect_value("minimal pool, tag page 0 type", dump.pages[5].ptype, PT_TAG);
    expect_value("minimal pool, tag page 1 offset", dump.pages[6].offset, 16384);

    // Pool of 5 pages: no data page, one journal page of two, then the
    // bitmap, tag pages and seal
    cfg.pool_pages = 5;
    entries.delete();
    entry_range(0, 3, entries);
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("five pages, data pages", dump.data_pages, 0);
    expect_value("five pages, journal pages", dump.journal_pages, 1);
    expect_value("five pages, journal truncated", dump.journal_truncated, 1);
    expect_value("five pages, journal bytes", dump.journal_bytes, 16384);
    expect_value("five pages, N", dump.n, 4);
    expect_value("five pages, skipped", dump.skipped, 4);
    expect_value("five pages, incomplete", dump.incomplete(), 1);

    // Tag page contents: entry 1,030 sits in tag page 1 at beats 12 and 13
    cfg = chain_config();
    entries.delete();
    entries.push_back('{1030, 2, 64'h1234_5678_9ABC_DEF0, 32'h55});
    entries.push_back('{3, 1, 64'h77, 32'h56});
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("tag pages, N", dump.n, 5);
    expect_value("tag page 1, host tag", dump.pages[4].payload[12], 64'h1234_5678_9ABC_DEF0);
    expect_value("tag page 1, stamp", dump.pages[4].payload[13], 64'h1_0000_0055);
    expect_value("tag page 0, entry 3", dump.pages[3].payload[7], 64'h1_0000_0056);
    expect_value("tag page 0, entry 4", dump.pages[3].payload[9], 0);
  endfunction

  // Budgets that run out: the DRAIN budget after 10 of 20 entries in two
  // classes, and the JOURNAL budget after 3 of 5 journal pages
  function automatic void budget_cases();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dump;

    cfg = chain_config();
    cfg.force_count = 1;
    cfg.forced_count = 10;
    for (int entry = 0; entry < 20; entry++) begin
      entries.push_back('{100 + entry, (entry < 8) ? 1 : 2, 64'hB000 | entry, 19 - entry});
    end
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("DRAIN expiry, persisted", dump.persisted, 10);
    expect_value("DRAIN expiry, skipped", dump.skipped, 10);
    expect_value("DRAIN expiry, data pages", dump.data_pages, 3);
    expect_value("DRAIN expiry, last data page slots", dump.pages[2].slot_valid, 4'b0011);
    expect_value("DRAIN expiry, first skipped entry", dump.cut_entry, 117);
    expect_value("DRAIN expiry, class-cut argument", psb_model::class_cut_arg(dump),
                 (2 << 16) | 117);
    expect_value("DRAIN expiry, incomplete", dump.incomplete(), 1);
    cfg.forced_count = 20;
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("no expiry, no class cut", psb_model::class_cut_arg(dump), -1);

    cfg = chain_config();
    cfg.journal_size = 32'h0004_0000;
    cfg.journal_start = 32'h0000_0400;
    cfg.journal_end = 32'h0001_2000;
    cfg.force_journal = 1;
    cfg.forced_journal = 3;
    entries.delete();
    entry_range(0, 5, entries);
    expect_value("JOURNAL expiry, pages without a budget", psb_model::journal_pages_of(cfg), 5);
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("JOURNAL expiry, journal pages", dump.journal_pages, 3);
    expect_value("JOURNAL expiry, journal bytes", dump.journal_bytes, 3 * 16384);
    expect_value("JOURNAL expiry, truncated", dump.journal_truncated, 1);
    expect_value("JOURNAL expiry, bitmap page follows", dump.pages[5].ptype, PT_BITMAP);
    expect_value("JOURNAL expiry, tag pages follow", dump.pages[6].ptype, PT_TAG);
    expect_value("JOURNAL expiry, N", dump.n, 8);
    expect_value("JOURNAL expiry, seal word 1", dump.seal[1], {26'h0, 3'd1, 3'b001, 32'd8});
    expect_value("JOURNAL expiry, seal word 5", dump.seal[5], {32'd1, 32'd3});
    expect_value("JOURNAL expiry, incomplete", dump.incomplete(), 1);
    cfg.forced_journal = 5;
    dump = psb_model::predict_dump(cfg, entries, errors);
    expect_value("JOURNAL budget at the last page, truncated", dump.journal_truncated, 0);
    repeat_budget_case();
  endfunction

  // A DRAIN budget that runs out in a repeat dump among inherited entries.
  // G loses data pages 2 and 3, so entries 8 to 15 come back to G + 1
  // between inherited ones, and G + 1 dumps 3 of them before the expiry.
  function automatic void repeat_budget_case();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump first;
    model_dump second;

    cfg = chain_config();
    cfg.generation = 60;
    entry_range(0, 39, entries);
    first = psb_model::predict_dump(cfg, entries, errors);
    psb_model::mark_unplaced(first, 2);
    psb_model::mark_unplaced(first, 3);
    expect_value("G with pages 2 and 3 not placed, skipped", first.skipped, 8);
    expect_value("G with pages 2 and 3 not placed, a fault starts a repeat",
                 psb_model::repeat_on_fault(first), RP_REPEAT);

    cfg.force_count = 1;
    cfg.forced_count = 3;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("G + 1, inherited", second.inherited, 32);
    expect_value("G + 1, own entries dumped", count_code(second, 8, 10, ST_PERSISTED), 3);
    expect_value("G + 1, own entries skipped", count_code(second, 11, 15, ST_SKIPPED), 5);
    expect_value("G + 1, inherited after the cut", count_code(second, 16, 39, ST_PERSISTED), 24);
    expect_value("G + 1, first skipped entry", psb_model::class_cut_arg(second), 11);
    expect_value("G + 1, D", second.first_seq, first.data_end);
    expect_value("G + 1, data pages", second.data_pages, 1);
    expect_value("G + 1, persisted", second.persisted, 35);
    expect_value("G + 1, skipped", second.skipped, 5);

    cfg.forced_count = 0;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("G + 1 cut at its first own entry, skipped", second.skipped, 8);
    expect_value("G + 1 cut at its first own entry, class cut", psb_model::class_cut_arg(second),
                 8);
    expect_value("G + 1 cut at its first own entry, data pages", second.data_pages, 0);
    expect_value("G + 1 cut at its first own entry, inherited kept",
                 count_code(second, 16, 39, ST_PERSISTED), 24);
  endfunction

  // The example of the specification: G persists entries 0 to 899 in pages
  // 0 to 224 and seals with N = 260, G + 1 dumps 900 to 1,299 in pages 225
  // to 324, and G + 2 starts at 325 with three links
  function automatic void example_chain();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump first;
    model_dump second;
    model_dump third;

    cfg = chain_config();
    cfg.generation = 40;
    cfg.journal_size = 32'h0010_0000;
    cfg.journal_start = 0;
    cfg.journal_end = 32'h0008_0000;
    cfg.bitmap_len = 16384;
    cfg.force_count = 1;
    cfg.forced_count = 900;
    entry_range(0, 1999, entries);
    first = psb_model::predict_dump(cfg, entries, errors);
    expect_value("G, data pages", first.data_pages, 225);
    expect_value("G, N", first.n, 260);
    expect_value("G, persisted 0 to 899", count_code(first, 0, 899, ST_PERSISTED), 900);
    expect_value("G, skipped 900 to 1,999", count_code(first, 900, 1999, ST_SKIPPED), 1100);
    expect_value("G, not acknowledged 2,000 to 2,047", count_code(first, 2000, 2047, ST_NOT_ACKED),
                 48);
    expect_value("G, seal word 1", first.seal[1], {26'h0, 3'd1, 3'b000, 32'd260});
    expect_value("G, link 0", first.seal[SEAL_LINK_FIRST], {32'd40, 32'd0});
    expect_value("G, incomplete", first.incomplete(), 1);
    expect_value("G, a fault starts a repeat", psb_model::repeat_on_fault(first), RP_REPEAT);

    cfg.forced_count = 400;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("G + 1, generation", second.generation, 41);
    expect_value("G + 1, D", second.first_seq, 225);
    expect_value("G + 1, inherited", second.inherited, 900);
    expect_value("G + 1, first own data page", second.pages[225].generation, 41);
    expect_value("G + 1, last inherited page", second.pages[224].generation, 40);
    expect_value("G + 1, first slot of page 225", second.pages[225].entry[0], 900);
    expect_value("G + 1, data end", second.data_end, 325);
    expect_value("G + 1, first journal page", second.pages[325].ptype, PT_JOURNAL);
    expect_value("G + 1, N", second.n, 360);
    expect_value("G + 1, persisted", second.persisted, 1300);
    expect_value("G + 1, skipped", second.skipped, 700);
    expect_value("G + 1, seal word 1", second.seal[1], {26'h0, 3'd2, 3'b010, 32'd360});
    expect_value("G + 1, seal word 3", second.seal[3], {32'd1300, 32'd2048});
    expect_value("G + 1, link 0", second.seal[SEAL_LINK_FIRST], {32'd40, 32'd0});
    expect_value("G + 1, link 1", second.seal[SEAL_LINK_FIRST+1], {32'd41, 32'd225});
    expect_value("G + 1, link 2", second.seal[SEAL_LINK_FIRST+2], 0);
    expect_value("G + 1, CRC of page 0", second.seal[SEAL_WORD_CRC][31:0],
                 first.seal[SEAL_WORD_CRC][31:0]);
    expect_value("G + 1, DUMP_LINKS", second.dump_links_word(), 32'h00E1_0002);
    expect_value("G + 1, generation of page 224", second.generation_of(224), 40);
    expect_value("G + 1, generation of page 225", second.generation_of(225), 41);

    cfg.forced_count = 100;
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("G + 2, D", third.first_seq, 325);
    expect_value("G + 2, N", third.n, 385);
    expect_value("G + 2, links", third.link_first.size(), 3);
    expect_value("G + 2, link 2", third.seal[SEAL_LINK_FIRST+2], {32'd42, 32'd325});
    expect_value("G + 2, persisted", third.persisted, 1400);

    // A dump without data pages gives its link to the next one
    cfg.forced_count = 0;
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("G + 2 without data, D", third.first_seq, 325);
    expect_value("G + 2 without data, data end", third.data_end, 325);
    second = psb_model::predict_repeat(third, cfg, entries, errors);
    expect_value("G + 3 after an empty link, links", second.link_first.size(), 3);
    expect_value("G + 3 after an empty link, link 2", second.seal[SEAL_LINK_FIRST+2],
                 {32'd43, 32'd325});
    first = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("G + 4, links still 3", first.link_first.size(), 3);

    // G + 5 takes over the empty link, G + 6 adds the fourth, and a fifth
    // is refused unless the fourth has no data pages
    cfg.forced_count = 10;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("G + 5, links", second.link_first.size(), 3);
    expect_value("G + 5, link 2", second.seal[SEAL_LINK_FIRST+2], {32'd45, 32'd325});
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("G + 6, D", third.first_seq, 328);
    expect_value("G + 6, links", third.link_first.size(), 4);
    expect_value("G + 6, a fifth link is refused", psb_model::repeat_on_fault(third), RP_REFUSED);
    cfg.forced_count = 0;
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("G + 6 without data, links", third.link_first.size(), 4);
    expect_value("G + 6 without data, a repeat replaces its link",
                 psb_model::repeat_on_fault(third), RP_REPEAT);

    // Sequence numbers: with MAX_PAGES = 500 and 5 tail pages, G + 1 stops
    // at page 494, and G + 2 with a journal of two pages does not fit
    cfg = chain_config();
    cfg.max_pages = 500;
    cfg.force_count = 1;
    cfg.forced_count = 1000;
    entries.delete();
    entry_range(0, 2047, entries);
    first = psb_model::predict_dump(cfg, entries, errors);
    expect_value("500 numbers, G N", first.n, 254);
    cfg.forced_count = 2000;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("500 numbers, G + 1 data pages", second.data_pages, 245);
    expect_value("500 numbers, G + 1 N", second.n, 499);
    expect_value("500 numbers, G + 1 space cut", second.pool_exhausted, 1);
    cfg.journal_end = 18432;
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("500 numbers, D + 6 above 500 is refused", third.refused, 1);
    cfg.journal_end = 3072;
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("500 numbers, D + 5 fits", third.refused, 0);
    expect_value("500 numbers, no data page left", third.data_pages, 0);

    // Room: the pool left after G covers the tail pages and one data page
    cfg = chain_config();
    cfg.pool_pages = 20;
    cfg.force_count = 1;
    cfg.forced_count = 24;
    first = psb_model::predict_dump(cfg, entries, errors);
    expect_value("pool of 20, G pages", first.n + 1, 11);
    expect_value("pool of 20, left", first.pool_left, 9);
    cfg.forced_count = 100;
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("pool of 9, data pages", second.data_pages, 4);
    expect_value("pool of 9, pool exhausted", second.pool_exhausted, 1);
    expect_value("pool of 9, left", second.pool_left, 0);
    third = psb_model::predict_repeat(second, cfg, entries, errors);
    expect_value("empty pool, refused", third.refused, 1);

    // A data page of G not placed: G + 1 dumps its entries again, carries
    // the not-placed bit and is complete
    cfg = chain_config();
    cfg.force_count = 1;
    cfg.forced_count = 12;
    entries.delete();
    entry_range(0, 11, entries);
    first = psb_model::predict_dump(cfg, entries, errors);
    psb_model::mark_unplaced(first, 1);
    expect_value("G with page 1 not placed, skipped", first.skipped, 4);
    expect_value("G with page 1 not placed, repeat", psb_model::repeat_on_fault(first), RP_REPEAT);
    second = psb_model::predict_repeat(first, cfg, entries, errors);
    expect_value("G + 1, entries 4 to 7 in page 3", second.pages[3].entry[0], 4);
    expect_value("G + 1, not-placed bit of page 1", second.seal[SEAL_UNPLACED_FIRST][1], 1);
    expect_value("G + 1, seal word 1 not-placed flag", second.seal[1][34], 1);
    expect_value("G + 1, complete", second.incomplete(), 0);
    expect_value("G + 1, a fault starts nothing", psb_model::repeat_on_fault(second), RP_NOTHING);

    // A repeat whose seal is not placed ends the chain
    second.seal_failed = 1;
    expect_value("G + 1 seal not placed", psb_model::repeat_on_fault(second), RP_REFUSED);
    first.seal_failed = 1;
    expect_value("G seal not placed, first of the chain", psb_model::repeat_on_fault(first),
                 RP_REPEAT);
  endfunction

  function automatic resume_cfg_t plain_resume_config();
    resume_cfg_t rcfg;
    rcfg = '{pages_per_block: 16, gen_min: 0, gen_max: 32'hFFFF_FFFF, max_pages: 768,
             retry_count: 0, retry_offset: '0};
    return rcfg;
  endfunction

  // Offsets commanded on one die of a walk, as text
  function automatic string walk_offsets(model_walk walk, int place);
    string text;
    text = "";
    if (!walk.reads.exists(place)) return text;
    foreach (walk.reads[place][index])
      text = $sformatf("%s %0d:%0d%s", text, walk.reads[place][index].addr[8:0],
                       int'($signed(walk.reads[place][index].offset)),
                       walk.reads[place][index].full ? "F" : "T");
    return text.substr(1, text.len() - 1);
  endfunction

  // The examples of the read retry specification with the table -6, +6, -12
  function automatic void retry_cases();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dump;
    flash_image image;
    scan_block_t scan[$];
    resume_cfg_t rcfg;
    model_resume outcome;
    int order[$];
    string text;
    beat_t beats[];

    rcfg = plain_resume_config();
    rcfg.retry_count = 3;
    rcfg.retry_offset[1] = 8'hFA;
    rcfg.retry_offset[2] = 8'h06;
    rcfg.retry_offset[3] = 8'hF4;

    // orders of levels from levels 0 and 2
    psb_model::level_order(rcfg, 0, order);
    text = "";
    foreach (order[index])
      text = {text, $sformatf(" %0d", int'($signed(psb_model::level_offset(rcfg, order[index]))))};
    if (text != " 0 -6 6 -12") fail_case($sformatf("order from level 0:%s", text));
    else checked++;
    psb_model::level_order(rcfg, 2, order);
    text = "";
    foreach (order[index])
      text = {text, $sformatf(" %0d", int'($signed(psb_model::level_offset(rcfg, order[index]))))};
    if (text != " 6 0 -6 -12") fail_case($sformatf("order from level 2:%s", text));
    else checked++;

    // page table preference: X (entry 3, page 7) against Y (entry 9, page 1)
    expect_value("X at level 2 against Y at 0", psb_model::better_copy(2, 3 * 512 + 7, 0, 9 * 512 + 1), 0);
    expect_value("Y at level 0 against X at 2", psb_model::better_copy(0, 9 * 512 + 1, 2, 3 * 512 + 7), 1);
    expect_value("X against Y, both at 0", psb_model::better_copy(0, 3 * 512 + 7, 0, 9 * 512 + 1), 1);
    expect_value("X at 2 against Y at 1", psb_model::better_copy(2, 3 * 512 + 7, 1, 9 * 512 + 1), 1);

    // The entry of the remembered level example: pages 0 and 2 decode only
    // at +6, page 1 only at the default and page 3 is erased. The dump is
    // two tag pages and the seal.
    cfg = chain_config();
    cfg.journal_start = 0;
    cfg.journal_end = 0;
    cfg.bitmap_len = 0;
    dump  = psb_model::predict_dump(cfg, entries, errors);
    expect_value("retry dump pages", dump.n + 1, 3);
    image = new();
    for (int seq = 0; seq <= dump.n; seq++) begin
      dump.pages[seq].encode(beats);
      image.pages[image.addr_of(1, 2, 40, seq)] = beats;
    end
    image.set_drift(image.addr_of(1, 2, 40, 0), 6, 2);
    image.set_drift(image.addr_of(1, 2, 40, 1), 0, 2);
    image.set_drift(image.addr_of(1, 2, 40, 2), 6, 2);
    scan.push_back('{1, 2, 40});
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("retry entry, result", outcome.result, 1);
    expect_value("retry entry, walks", outcome.walks.size(), 3);
    if (outcome.walks.size() == 3) begin
      text = walk_offsets(outcome.walks[0], 6);
      if (text != "0:0T 0:-6T 0:6T 1:6T 1:0T 2:0T 2:-6T 2:6T 3:6T 3:0T")
        fail_case($sformatf("retry entry, pass 1 reads %s", text));
      else checked++;
      text = walk_offsets(outcome.walks[1], 6);
      if (text != "2:6F") fail_case($sformatf("retry entry, seal check reads %s", text));
      else checked++;
      text = walk_offsets(outcome.walks[2], 6);
      if (text != "0:6T 0:6F 1:6T 1:0T 1:0F 2:0T 2:-6T 2:6T 3:6T 3:0T")
        fail_case($sformatf("retry entry, pass 2 reads %s", text));
      else checked++;
    end
    expect_value("retry entry, erased", outcome.counter[RC_ERASED], 1);
    expect_value("retry entry, retried", outcome.counter[RC_RETRIED], 5);
    expect_value("retry entry, recovered", outcome.counter[RC_RECOVERED], 5);
    expect_value("retry entry, RETRY_FAIL", outcome.retry_fail, 0);
    if (outcome.result == 1) begin
      expect_value("retry entry, level word 0", outcome.level_word(0), 32'h0602);
      expect_value("retry entry, level word 1", outcome.level_word(1), 32'h0000);
      expect_value("retry entry, level word of the seal", outcome.level_word(2), 32'h0602);
      expect_value("retry entry, level word past the seal", outcome.level_word(3), 0);
    end

    // Seal copies A (start level 2) and B (start level 0): A passes only at
    // level 2 and B at the default, so A is read and kept, then B is used.
    // Page 0 has a copy at level 2 in A's block, ahead of the one at the
    // default level, which the page table takes.
    image.set_drift(image.addr_of(1, 2, 40, 0), 0, 2);
    image.pages[image.addr_of(3, 0, 41, 0)] = image.pages[image.addr_of(1, 2, 40, 2)];
    image.set_drift(image.addr_of(1, 2, 40, 2), 0, 2);
    image.set_drift(image.addr_of(3, 0, 41, 0), 6, 2);
    image.pages[image.addr_of(3, 0, 41, 1)] = image.pages[image.addr_of(1, 2, 40, 0)];
    image.set_drift(image.addr_of(3, 0, 41, 1), 6, 2);
    scan.push_front('{3, 0, 41});
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("seal example, result", outcome.result, 1);
    expect_value("seal example, copies read", outcome.seal_copies, 2);
    expect_value("seal example, failed copies", outcome.counter[RC_SEAL_BAD], 0);
    if (outcome.result == 1) begin
      expect_value("seal example, seal used", outcome.addr[2], image.addr_of(1, 2, 40, 2));
      expect_value("seal example, page 0 from the default level", outcome.addr[0],
                   image.addr_of(1, 2, 40, 0));
    end

    // Without a retry the two pages drifted to +6 are uncorrectable
    rcfg.retry_count = 0;
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("no retry, result", outcome.result, 1);
    expect_value("no retry, retried", outcome.counter[RC_RETRIED], 0);
    expect_value("no retry, uncorrectable", outcome.counter[RC_UNCORRECTABLE], 2);
    expect_value("no retry, seal copies", outcome.seal_copies, 1);
  endfunction

  // Pages of a chain on flash, three per block, block 20 + generation
  function automatic void place_pages(flash_image image, model_dump dump,
                                      inout scan_block_t scan[$], output bit [26:0] seal_addr);
    beat_t beats[];
    for (int seq = dump.first_seq; seq <= dump.n; seq++) begin
      bit [26:0] addr;
      int index;
      index = seq - dump.first_seq;
      addr  = image.addr_of(index % 3, 0, 20 + dump.generation, index / 3);
      dump.pages[seq].encode(beats);
      image.pages[addr] = beats;
      if (seq == dump.n) seal_addr = addr;
    end
    for (int chan = 0; chan < 3; chan++) scan.push_back('{chan, 0, 20 + dump.generation});
  endfunction

  function automatic void damage_seal(flash_image image, bit [26:0] addr);
    beat_t beats[];
    beats = image.pages[addr];
    for (int flip = 0; flip < 40; flip++) beats[flip*3][flip] ^= 1'b1;
    image.pages[addr] = beats;
  endfunction

  function automatic void damage_chunk(flash_image image, bit [26:0] addr, int chunk);
    beat_t beats[];
    beats = image.pages[addr];
    for (int flip = 0; flip < 40; flip++) beats[chunk*CODEWORD_BEATS+flip*3][flip] ^= 1'b1;
    image.pages[addr] = beats;
  endfunction

  // Copies of one page at several scan positions. Every wanted copy is read
  // in full, a failing one counts as a duplicate also after a passing one,
  // and the manifest holds the lowest passing position.
  function automatic void resume_copies();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dump;
    flash_image image;
    scan_block_t base[$];
    scan_block_t scan[$];
    resume_cfg_t rcfg;
    model_resume outcome;
    bit [26:0] seal_addr;
    int block_pages;
    int full_reads;

    cfg = chain_config();
    entry_range(0, 8, entries);
    dump  = psb_model::predict_dump(cfg, entries, errors);
    image = new();
    place_pages(image, dump, base, seal_addr);
    rcfg = plain_resume_config();
    outcome = psb_model::predict_resume(image, base, rcfg);
    expect_value("copies, plain result", outcome.result, 1);
    expect_value("copies, plain walks", outcome.walks.size(), 3);
    expect_value("copies, plain pass 2 reads", outcome.walks[2].total, 2 * dump.n + 4);

    // block of channel 0 listed twice: its second copies pass and are no
    // conflict
    block_pages = (dump.n + 3) / 3;
    scan = base;
    scan.push_back(base[0]);
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("listed twice, result", outcome.result, 1);
    expect_value("listed twice, duplicates", outcome.counter[RC_DUPLICATE], 0);
    expect_value("listed twice, erased", outcome.counter[RC_ERASED], 4);
    expect_value("listed twice, page 0 address", outcome.addr[0], image.addr_of(0, 0, 23, 0));
    full_reads = 0;
    foreach (outcome.walks[2].reads[place])
    foreach (outcome.walks[2].reads[place][index])
    full_reads += outcome.walks[2].reads[place][index].full;
    expect_value("listed twice, pass 2 full reads", full_reads,
                 dump.n + block_pages - (seal_addr[26:23] == 0 ? 1 : 0));
    expect_value("listed twice, channel 0 trailer reads", outcome.walks[2].count(0, 0),
                 2 * (block_pages + 1));

    // a failing copy of page 1 after the passing one
    image.pages[image.addr_of(3, 0, 40, 0)] = image.pages[image.addr_of(1, 0, 23, 0)];
    damage_chunk(image, image.addr_of(3, 0, 40, 0), 2);
    scan = base;
    scan.push_back('{3, 0, 40});
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("late failing copy, result", outcome.result, 1);
    expect_value("late failing copy, duplicates", outcome.counter[RC_DUPLICATE], 1);
    expect_value("late failing copy, chunks", outcome.counter[RC_CHUNK_BAD], 1);
    expect_value("late failing copy, page 1 address", outcome.addr[1], image.addr_of(1, 0, 23, 0));

    // a passing copy of page 2 ahead of the original
    image.pages[image.addr_of(3, 0, 41, 0)] = image.pages[image.addr_of(2, 0, 23, 0)];
    scan = base;
    scan.push_front('{3, 0, 41});
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("early passing copy, duplicates", outcome.counter[RC_DUPLICATE], 0);
    expect_value("early passing copy, page 2 address", outcome.addr[2], image.addr_of(3, 0, 41, 0));

    // failed seal copies in blocks A, B and C, A listed twice, and the good
    // seal after them: the four copies are four pages
    for (int copy = 0; copy < 3; copy++) begin
      image.pages[image.addr_of(4+copy, 0, 50, 0)] = image.pages[seal_addr];
      damage_chunk(image, image.addr_of(4 + copy, 0, 50, 0), 1);
    end
    scan.delete();
    scan.push_back('{4, 0, 50});
    scan.push_back('{4, 0, 50});
    scan.push_back('{5, 0, 50});
    scan.push_back('{6, 0, 50});
    foreach (base[index]) scan.push_back(base[index]);
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("seal listed twice, result", outcome.result, 1);
    expect_value("seal listed twice, copies", outcome.seal_copies, 4);
    expect_value("seal listed twice, failed copies", outcome.counter[RC_SEAL_BAD], 3);
    expect_value("seal listed twice, seal address", outcome.addr[dump.n], seal_addr);
  endfunction

  // Resume of a three-link chain: G = 3 with 9 entries cut at 5, G + 1
  // dumps 5 to 8, G + 2 writes no data
  function automatic void resume_chain();
    model_cfg_t cfg;
    model_entry_t entries[$];
    dram_range_t errors[$];
    model_dump dumps[3];
    flash_image image;
    scan_block_t scan[$];
    resume_cfg_t rcfg;
    model_resume outcome;
    bit [26:0] seal_addr[3];
    beat_t saved[];

    cfg = chain_config();
    cfg.force_count = 1;
    cfg.forced_count = 5;
    entry_range(0, 8, entries);
    dumps[0] = psb_model::predict_dump(cfg, entries, errors);
    cfg.forced_count = 10;
    dumps[1] = psb_model::predict_repeat(dumps[0], cfg, entries, errors);
    image = new();
    rcfg = plain_resume_config();
    place_pages(image, dumps[0], scan, seal_addr[0]);
    place_pages(image, dumps[1], scan, seal_addr[1]);
    expect_value("G pages", dumps[0].n + 1, 7);
    expect_value("G + 1 D", dumps[1].first_seq, 2);
    expect_value("G + 1 N", dumps[1].n, 7);

    // G + 1 takes pages 0 and 1 from G, and skips G's own pages 2 to 6
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("chain, result", outcome.result, 1);
    expect_value("chain, generation", outcome.generation, 4);
    expect_value("chain, newest", outcome.newest, 4);
    expect_value("chain, pages", outcome.pages, 8);
    expect_value("chain, stale", outcome.counter[RC_STALE], 0);
    expect_value("chain, duplicates", outcome.counter[RC_DUPLICATE], 0);
    expect_value("chain, page 1 earlier", outcome.earlier[1], 1);
    expect_value("chain, page 1 address", outcome.addr[1], image.addr_of(1, 0, 23, 0));
    expect_value("chain, page 2 earlier", outcome.earlier[2], 0);
    expect_value("chain, page 2 address", outcome.addr[2], image.addr_of(0, 0, 24, 0));
    expect_value("chain, manifest word 0", outcome.manifest_word(0),
                 {1'b1, 3'd1, 1'b1, image.addr_of(0, 0, 23, 0)});
    expect_value("chain, manifest word 7", outcome.manifest_word(7),
                 {1'b1, 3'd4, 1'b0, seal_addr[1]});

    // G + 2 adds the third link, and pages of G now count as stale
    cfg.forced_count = 0;
    dumps[2] = psb_model::predict_repeat(dumps[1], cfg, entries, errors);
    place_pages(image, dumps[2], scan, seal_addr[2]);
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("three links, result", outcome.result, 1);
    expect_value("three links, generation", outcome.generation, 5);
    expect_value("three links, pages", outcome.pages, dumps[2].n + 1);
    expect_value("three links, stale", outcome.counter[RC_STALE], 7);
    expect_value("three links, page 2 earlier", outcome.earlier[2], 1);

    // The newest seal damaged: G + 1 is a chain of its own
    saved = image.pages[seal_addr[2]];
    damage_seal(image, seal_addr[2]);
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("newest seal damaged, result", outcome.result, 1);
    expect_value("newest seal damaged, generation", outcome.generation, 4);
    expect_value("newest seal damaged, fell back", outcome.fell_back, 1);
    expect_value("newest seal damaged, page 0 earlier", outcome.earlier[0], 1);
    expect_value("newest seal damaged, failed copies", outcome.counter[RC_SEAL_BAD], 1);

    // Both newest seals damaged: resume falls back once only, so G is not
    // reached
    damage_seal(image, seal_addr[1]);
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("two seals damaged, result", outcome.result, 2);
    expect_value("two seals damaged, newest", outcome.newest, 5);
    expect_value("two seals damaged, failed copies", outcome.counter[RC_SEAL_BAD], 2);
    image.pages[seal_addr[2]] = saved;

    // A seal with five links is refused
    dumps[2].seal[1][37:35] = 3'd5;
    dumps[2].pages[dumps[2].n].payload = dumps[2].seal;
    dumps[2].pages[dumps[2].n].encode(saved);
    image.pages[seal_addr[2]] = saved;
    outcome = psb_model::predict_resume(image, scan, rcfg);
    expect_value("five links, failed copies", outcome.counter[RC_SEAL_BAD], 2);
    expect_value("five links, result", outcome.result, 2);
  endfunction

  initial begin
    string path;
    string kind;
    int file;
    bit [PARITY:0] expected_gen;
    bit [PARITY:0] package_gen;
    byte unsigned check_bytes[];

    psb_model::model_init();
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "model_check: FAIL no +vectors");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "model_check: FAIL cannot open %s", path);

    // CRC-32C check value
    check_bytes = new[9];
    foreach (check_bytes[index]) check_bytes[index] = 8'h31 + index;
    if (psb_model::crc32c_bytes(check_bytes) != 32'hE306_9283)
      fail_case($sformatf("crc check value %08h", psb_model::crc32c_bytes(check_bytes)));

    // Generator against galois and against the field package
    if ($fscanf(file, "G %h\n", expected_gen) != 1)
      $fatal(1, "model_check: FAIL no generator line");
    if (gen_poly != expected_gen) fail_case("generator differs from galois");
    package_gen = psb_gf_pkg::bch_gen_poly(BCH_M, BCH_T, BCH_FIELD_POLY);
    if (gen_poly != package_gen[PARITY:0]) fail_case("generator differs from psb_gf_pkg");

    forever begin
      if ($fscanf(file, "%s", kind) != 1) $fatal(1, "model_check: FAIL unparsed vector file");
      if (kind == "X") break;
      if (kind == "E") begin
        int code;
        int msg_beats;
        beat_t beats[];
        beat_t expected[];
        bit [31:0] crc;
        void'($fscanf(file, " %d %d\n", code, msg_beats));
        beats = new[msg_beats + PARITY_BEATS];
        expected = new[msg_beats + PARITY_BEATS];
        read_beats(file, msg_beats + PARITY_BEATS, expected, 0);
        if ($fscanf(file, "C %h\n", crc) != 1) $fatal(1, "model_check: FAIL no CRC line");
        foreach (beats[index]) beats[index] = (index < msg_beats) ? expected[index] : 64'h0;
        psb_model::bch_encode(beats, 0, msg_beats * 64);
        foreach (beats[index]) begin
          if (beats[index] !== expected[index])
            fail_case($sformatf(
                      "encode %0d kind %0d beat %0d: %h, galois %h",
                      checked,
                      code,
                      index,
                      beats[index],
                      expected[index]
                      ));
        end
        if (psb_model::crc32c(beats, 0, msg_beats) != crc)
          fail_case(
              $sformatf(
              "crc %0d: %08h, expected %08h", checked, psb_model::crc32c(beats, 0, msg_beats), crc
              ));
        checked++;
      end else if (kind == "D") begin
        int code;
        int status;
        int injected;
        int msg_beats;
        int corrected;
        bit good;
        beat_t beats[];
        beat_t expected[];
        void'($fscanf(file, " %d %d %d\n", code, status, injected));
        msg_beats = (code == 0) ? CHUNK_BEATS : TRAILER_MSG_BEATS;
        beats = new[msg_beats + PARITY_BEATS];
        expected = new[msg_beats];
        read_beats(file, msg_beats + PARITY_BEATS, beats, 0);
        read_beats(file, msg_beats, expected, 0);
        good = psb_model::bch_decode(beats, 0, msg_beats * 64, corrected);
        if (good != (status == 0))
          fail_case($sformatf(
                    "decode %0d kind %0d with %0d errors: model %s, galois %s",
                    checked,
                    code,
                    injected,
                    good ? "corrects" : "fails",
                    status == 0 ? "corrects" : "fails"
                    ));
        else if (good)
          for (int index = 0; index < msg_beats; index++) begin
            if (beats[index] !== expected[index])
              fail_case($sformatf(
                        "decode %0d beat %0d: %h, galois %h",
                        checked,
                        index,
                        beats[index],
                        expected[index]
                        ));
          end
        checked++;
      end else begin
        $fatal(1, "model_check: FAIL unknown vector line %s", kind);
      end
    end

    // Resume model against dumps the dump model wrote: the newest good
    // generation wins, a damaged seal falls back, two damaged seals leave none
    begin
      model_cfg_t cfg;
      model_entry_t entries[$];
      dram_range_t errors[$];
      model_dump dumps[2];
      flash_image image;
      scan_block_t scan[$];
      resume_cfg_t rcfg;
      model_resume outcome;
      beat_t beats[];
      bit [26:0] seal_addr[2];

      cfg = '{default: 0};
      cfg.entries = 2048;
      cfg.cache_base = 40'h10_0000;
      cfg.journal_base = 40'h1_0000_0000;
      cfg.journal_size = 65536;
      cfg.journal_start = 1024;
      cfg.journal_end = 3072;
      cfg.bitmap_base = 40'h1_0010_0000;
      cfg.bitmap_len = 1024;
      cfg.dram_seed = 32'h77;
      for (int index = 0; index < 9; index++) begin
        entries.push_back('{index * 7, index % 4, 64'(index), index});
      end
      image = new();
      for (int dump = 0; dump < 2; dump++) begin
        cfg.generation = 3 + dump;
        dumps[dump] = psb_model::predict_dump(cfg, entries, errors);
        foreach (dumps[dump].pages[seq]) begin
          bit [26:0] addr;
          addr = image.addr_of(seq % 3, dump, 10, seq / 3);
          dumps[dump].pages[seq].encode(beats);
          image.pages[addr] = beats;
          if (seq == dumps[dump].n) seal_addr[dump] = addr;
        end
        for (int chan = 0; chan < 3; chan++) scan.push_back('{chan, dump, 10});
      end
      rcfg = plain_resume_config();

      outcome = psb_model::predict_resume(image, scan, rcfg);
      if (outcome.result != 1 || outcome.generation != 4 || outcome.fell_back ||
          outcome.pages != dumps[1].n + 1)
        fail_case($sformatf(
                  "resume of two good dumps: result %0d generation %0d",
                  outcome.result,
                  outcome.generation
                  ));
      else checked++;

      beats = image.pages[seal_addr[1]];
      for (int flip = 0; flip < 40; flip++) beats[flip*3][flip] ^= 1'b1;
      image.pages[seal_addr[1]] = beats;
      outcome = psb_model::predict_resume(image, scan, rcfg);
      if (outcome.result != 1 || outcome.generation != 3 || !outcome.fell_back ||
          outcome.counter[RC_SEAL_BAD] != 1)
        fail_case($sformatf(
                  "resume with a damaged newest seal: result %0d generation %0d",
                  outcome.result,
                  outcome.generation
                  ));
      else checked++;

      beats = image.pages[seal_addr[0]];
      for (int flip = 0; flip < 40; flip++) beats[flip*5][flip] ^= 1'b1;
      image.pages[seal_addr[0]] = beats;
      outcome = psb_model::predict_resume(image, scan, rcfg);
      if (outcome.result != 2)
        fail_case($sformatf("resume with both seals damaged: result %0d", outcome.result));
      else checked++;
    end

    space_cases();
    journal_cases();
    arm_pool_cases();
    budget_cases();
    example_chain();
    resume_chain();
    resume_copies();
    retry_cases();

    if (checked == 0) fail_case("no vectors");
    if (errors == 0) $display("model_check: PASS (%0d vectors)", checked);
    else begin
      $display("model_check: FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
