// Repeat-dump chain that runs into the sequence number limit

// A dump with many pages not placed. The seal is built once at the end,
// because every rebuild takes the CRC of every page.
function automatic void mark_unplaced_run(model_dump dump, int first, int count);
  for (int seq = first; seq < first + count; seq++) begin
    model_page page;
    page = dump.pages[seq];
    page.unplaced = 1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (page.slot_valid[slot]) dump.status[page.entry[slot]] = ST_SKIPPED;
    end
  end
  psb_model::build_seal(dump);
endfunction

// Pool and reserve blocks whose page 0 holds something, in pool order. A
// block that a failed program abandoned at page 0 holds nothing, so we
// leave it out as firmware would after reading page 0, and the list fits
// the 256 entries of the scan window.
function automatic void written_blocks(ref scan_block_t list[$]);
  scan_block_t every[$];
  pool_scan(every);
  foreach (every[index]) begin
    if (store.pages.exists(flash_addr(every[index].chan, every[index].die, every[index].block, 0)))
      list.push_back(every[index]);
  end
endfunction

// Blocks that took a program, failed or not
function automatic int blocks_programmed();
  bit used[bit [17:0]];
  foreach (progs[index]) used[progs[index].addr[26:9]] = 1;
  return used.num();
endfunction

// The first data pages of G fail every program, so G + 1 has more entries
// left than sequence numbers and stops at N = MAX_PAGES - 1. G + 2 starts
// exactly at the room limit with no data page of its own. One more journal
// page puts the next repeat dump one page past the limit.
task automatic test_full_chain();
  int used[$];
  model_entry_t entries[$];
  model_dump dumps[3];
  model_dump beyond;
  model_resume expected;
  int tail;
  int unplaced;
  int count;
  longint unsigned start;
  longint unsigned sealed_at[3];
  string labels[3];

  labels = '{"G", "G + 1", "G + 2"};

  // 4 MiB journal ring holding a 127-page tail, and a 64 KiB bitmap
  default_config();
  cfg.generation = 300;
  cfg.journal_size = 32'h0040_0000;
  cfg.journal_start = 32'h0;
  cfg.journal_end = 127 * PAYLOAD_BYTES;
  cfg.bitmap_base = 40'h01_0080_0000;
  cfg.bitmap_len = 65536;
  pages_per_block = 64;
  pool_blocks = 16;
  start_armed();
  fill_cache(used);
  u_host.listed(entries);
  if (entries.size() != ENTRIES)
    tb_fail($sformatf("%0d of %0d entries listed", entries.size(), ENTRIES));

  // Pages not placed take sequence numbers and give their entries back to
  // the next link, which is the only way past ENTRIES / 4 data pages
  dumps[0] = psb_model::predict_dump(cfg, entries, dram_errors);
  tail = dumps[0].n + 1 - dumps[0].data_end;
  unplaced = BUILD_MAX_PAGES - dumps[0].data_end - tail + 1;
  if (dumps[0].data_end != ENTRIES / SLOTS || unplaced < 1 || unplaced > dumps[0].data_end)
    tb_fail($sformatf(
            "the model gives %0d data pages and %0d tail pages, no room to plan the chain",
            dumps[0].data_end,
            tail
            ));
  $display("full_chain: %0d data pages and %0d tail pages a dump, %0d data pages of G not placed",
           dumps[0].data_end, tail, unplaced);
  for (int seq = 0; seq < unplaced; seq++)
    fail_rules.push_back('{cfg.generation, seq, PT_DATA, 4, FAIL_ERASED});

  // G
  start = cycle;
  u_pmic.power_fail(2'b01);
  wait_sealed(12000000, 0, "G");
  sealed_at[0] = cycle - start;
  foreach (fail_rules[index]) begin
    if (fail_rules[index].count != 0) begin
      tb_error(
          $sformatf(
          "G: page %0d failed %0d times too few", fail_rules[index].seq, fail_rules[index].count));
      break;
    end
  end
  fail_rules.delete();
  mark_unplaced_run(dumps[0], 0, unplaced);
  check_chain_dump(dumps[0], "G");
  expect_event_count(EV_PROG_FAIL, 4 * unplaced, "G");
  expect_event_count(EV_PAGE_UNPLACED, unplaced, "G");
  read_event_count(EV_DIE_RETIRED, count);
  $display("[%0d] G: %0d failed programs, %0d dies retired", cycle, 4 * unplaced, count);

  // G + 1 runs out of sequence numbers, G + 2 has none left for data
  for (int link = 1; link < 3; link++) begin
    power_return();
    start = cycle;
    u_pmic.power_fail(2'b01);
    wait_sealed(6000000, 0, labels[link]);
    sealed_at[link] = cycle - start;
    dumps[link] = psb_model::predict_repeat(dumps[link-1], cfg, entries, dram_errors);
    check_chain_dump(dumps[link], labels[link]);
    expect_event_count(EV_REPEAT_DUMP, link, labels[link]);
    expect_event_count(EV_POOL_EXHAUSTED, link, labels[link]);
    expect_kept(dumps[link-1], dumps[link], labels[link]);
    if (dumps[link].n != BUILD_MAX_PAGES - 1 || !dumps[link].pool_exhausted ||
        dumps[link].link_first.size() != link + 1)
      tb_error($sformatf(
               "%s: the model gives N = %0d and %0d links, the test meant %0d and %0d",
               labels[link],
               dumps[link].n,
               dumps[link].link_first.size(),
               BUILD_MAX_PAGES - 1,
               link + 1
               ));
  end
  if (dumps[2].first_seq + tail != BUILD_MAX_PAGES || dumps[2].data_pages != 0)
    tb_error($sformatf(
             "G + 2 starts at %0d with %0d data pages, the test meant %0d and none",
             dumps[2].first_seq,
             dumps[2].data_pages,
             BUILD_MAX_PAGES - tail
             ));
  foreach (dumps[link])
    $display(
        "full_chain: %s sealed %0d cycles after its line drop, %0d data pages from %0d, N = %0d",
        labels[link],
        sealed_at[link],
        dumps[link].data_pages,
        dumps[link].first_seq,
        dumps[link].n
    );

  // One more journal page, written in IDLE, keeps the chain and puts the
  // next repeat dump one page past the limit
  power_return();
  release_block();
  reopen_checks();
  cfg.journal_end = 128 * PAYLOAD_BYTES;
  u_apb.write(REG_JOURNAL_END, cfg.journal_end);
  beyond = psb_model::predict_repeat(dumps[2], cfg, entries, dram_errors);
  if (psb_model::repeat_on_fault(dumps[2]) != RP_REPEAT || !beyond.refused)
    tb_fail("the model does not refuse G + 3 for room");
  drain_log_quiet();
  u_host.open = 0;
  u_pmic.power_fail(2'b01);
  wait_event_count(EV_REPEAT_REFUSED, 1, 400000, "G + 3");
  wait_cycles(2000);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  expect_event_count(EV_REPEAT_DUMP, 3, "G + 3");
  expect_refused_logged(MODE_IDLE, "G + 3");
  expect_incomplete(1, "after G + 3");
  check_dump_registers(dumps[2]);
  expect_no_pages(dumps[2].generation + 1, "G + 3");
  if (shed_req != 0 || quiesce_req)
    tb_error($sformatf(
             "G + 3: shed %h or quiesce %0d still requested in IDLE", shed_req, quiesce_req));
  $display("[%0d] full_chain: G + 3 needs %0d pages from %0d, refused", cycle, tail + 1,
           dumps[2].first_seq);

  // Resume of the chain, every page of it below MAX_PAGES
  scan.delete();
  written_blocks(scan);
  $display("full_chain: %0d blocks programmed, %0d of them hold a page", blocks_programmed(),
           scan.size());
  if (scan.size() > 256)
    tb_fail($sformatf("%0d blocks to scan, the scan window holds 256", scan.size()));
  restart_for_resume(scan);
  expected = psb_model::predict_resume(store, scan, resume_config());
  if (expected.result != 1 || expected.generation != dumps[2].generation ||
      expected.pages != BUILD_MAX_PAGES)
    tb_error($sformatf(
             "the model resumes generation %0d with %0d pages (result %0d)",
             expected.generation,
             expected.pages,
             expected.result
             ));
  start = cycle;
  start_resume();
  wait_resume_end(30000000);
  $display("[%0d] full_chain: resume took %0d cycles", cycle, cycle - start);
  check_resume(expected);
  u_apb.expect_read(REG_RESUME_STATUS, {expected.fell_back, 2'(expected.result)}, 32'h7);
  check_resumed_entries(dumps[2], expected, "resume of G + 2");
  check_tag_table(dumps[2], expected, "resume of G + 2");
endtask
