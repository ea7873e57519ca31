// Journal tail, ARM and reset cases at the ports, included in tb_psb_top

// Journal tail

// The log as firmware drains it after a sealed first dump
task automatic expect_log(string label, log_expect_t expect_list);
  log_record_t seen[$];
  drain_log(seen);
  if (seen.size() != expect_list.expected.size())
    tb_error($sformatf("%s: %0d entries logged, expected %0d", label, seen.size(),
                       expect_list.expected.size()));
  foreach (seen[index]) begin
    log_record_t want;
    $display("%s: log %0d: %s", label, index, entry_text(seen[index]));
    if (index >= expect_list.expected.size()) continue;
    want = expect_list.expected[index];
    if (seen[index].code != want.code ||
        seen[index].mode != want.mode && seen[index].mode != expect_list.alternate[index] ||
        (seen[index].arg & expect_list.arg_mask[index]) != (want.arg & expect_list.arg_mask[index]))
      tb_error($sformatf("%s: log entry %0d: %s, expected %s", label, index,
                         entry_text(seen[index]), entry_text(want)));
  end
endtask

// One first dump with the given ring and pointers. The journal pages, the
// DRAM reads they made, the seal words and the log go against the model,
// and the model against the page count and cut worked by hand. A nonzero
// budget must run out after the first journal page and before the last,
// and the model takes the pages issued from the seal.
task automatic journal_tail_run(string label, bit [31:0] generation, bit [31:0] size,
                                bit [31:0] start, bit [31:0] finish, int pages, bit truncated,
                                input int budget = 0);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  log_expect_t expect_list;
  bit [26:0] by_seq[int][$];
  bit [39:0] expected_reads[$];
  bit [39:0] seen_reads[$];
  beat_t seal[];
  longint unsigned cycles;
  bit [31:0] tail_start;
  bit [31:0] tail_length;
  bit cut;
  int found;
  int count;
  int issued;

  dump_knobs();
  default_config();
  cfg.generation = generation;
  cfg.journal_size = size;
  cfg.journal_start = start;
  cfg.journal_end = finish;
  cfg.bitmap_base = 40'h02_0000_0000;
  u_pmic.voltage(3000);
  bring_up();
  write_config();
  load_pool();
  if (budget != 0) u_apb.write(REG_JOURNAL_BUDGET, budget);
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(12, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  u_dram.start_ar_records();
  fault_until_sealed(1500000, cycles);
  u_dram.ar_record_on = 0;
  wait_cycles(80);

  psb_model::journal_tail(cfg, tail_start, tail_length, cut);
  $display("[%0d] %s: ring %0d, pointers %0d to %0d, tail of %0d bytes from %0d%s, sealed after %0d cycles",
           cycle, label, size, start, finish, tail_length, tail_start,
           either(cut, ", truncated", ""), cycles);
  if (psb_model::journal_pages_of(cfg) != pages || cut != truncated)
    tb_error($sformatf("%s: the model gives %0d journal pages, truncated %0d, worked by hand %0d and %0d",
                       label, psb_model::journal_pages_of(cfg), cut, pages, truncated));
  if (!budget_seal(generation, seal)) tb_fail($sformatf("%s: no seal on flash", label));
  if (budget != 0) begin
    issued = payload_word(seal, 5) [31:0];
    $display("[%0d] %s: JOURNAL budget of %0d cycles, %0d of %0d journal pages issued", cycle,
             label, budget, issued, pages);
    if (issued == 0 || issued >= pages)
      tb_error($sformatf("%s: the budget left %0d of %0d journal pages, the case needs a cut after the first",
                         label, issued, pages));
    cfg.force_journal = 1;
    cfg.forced_journal = issued;
  end
  dump = psb_model::predict_dump(cfg, entries, dram_errors);

  // Journal pages on flash and seal words 1, 2 and 5, shown before the
  // page checks so that each case prints them
  find_pages(generation, by_seq);
  found = 0;
  foreach (by_seq[seq]) if (store.pages[by_seq[seq][0]][2113][23:16] == PT_JOURNAL) found++;
  read_event_count(EV_JOURNAL_TRUNC, count);
  $display("[%0d] %s: %0d journal pages on flash, seal gives %0d pages, %0d bytes, truncated %0d, JOURNAL_TRUNC counted %0d",
           cycle, label, found, payload_word(seal, 5) [31:0], payload_word(seal, 2) [31:0],
           payload_word(seal, 1) [32], count);
  if (found != dump.journal_pages)
    tb_error($sformatf("%s: %0d journal pages on flash, expected %0d", label, found,
                       dump.journal_pages));
  if (payload_word(seal, 1) [32] != dump.seal[1][32])
    tb_error($sformatf("%s: seal marks the journal truncated %0d, expected %0d", label,
                       payload_word(seal, 1) [32], dump.seal[1][32]));
  if (payload_word(seal, 2) [31:0] != dump.seal[2][31:0])
    tb_error($sformatf("%s: seal word 2 gives %0d journal bytes, expected %0d", label,
                       payload_word(seal, 2) [31:0], dump.seal[2][31:0]));
  if (payload_word(seal, 5) [31:0] != dump.seal[5][31:0])
    tb_error($sformatf("%s: seal word 5 gives %0d journal pages, expected %0d", label,
                       payload_word(seal, 5) [31:0], dump.seal[5][31:0]));
  if (count != int'(dump.journal_truncated))
    tb_error($sformatf("%s: JOURNAL_TRUNC counted %0d times, expected %0d", label, count,
                       dump.journal_truncated));

  // Each journal page reads its KiB units from the ring offset of its
  // place in the tail
  foreach (dump.pages[seq]) begin
    if (dump.pages[seq].ptype != PT_JOURNAL) continue;
    for (int burst = 0; burst < (dump.pages[seq].valid_len + BURST_BYTES - 1) / BURST_BYTES; burst++)
      expected_reads.push_back(cfg.journal_base + 40'((longint'(tail_start) +
          dump.pages[seq].offset + burst * BURST_BYTES) % size));
  end
  foreach (u_dram.ar_records[index]) begin
    bit [39:0] addr;
    addr = u_dram.ar_records[index].addr;
    if (addr >= cfg.journal_base && addr < cfg.journal_base + 40'(size)) seen_reads.push_back(addr);
  end
  expected_reads.sort();
  seen_reads.sort();
  if (seen_reads.size() != expected_reads.size())
    tb_error($sformatf("%s: %0d journal reads at the DRAM port, expected %0d", label,
                       seen_reads.size(), expected_reads.size()));
  count = 0;
  foreach (expected_reads[index]) begin
    if (index >= seen_reads.size() || seen_reads[index] == expected_reads[index]) continue;
    if (count++ < 4)
      tb_error($sformatf("%s: journal read %0d of the sorted list at ring offset %0d, expected %0d",
                         label, index, seen_reads[index] - cfg.journal_base,
                         expected_reads[index] - cfg.journal_base));
  end

  // JOURNAL_TRUNC at the freeze, while DUMP_PAGES still reads zero, or
  // beside an expiry that cut a tail that was whole
  expect_event(expect_list, EV_FAULT, MODE_ARMED, 4'hF, 0, 0);
  if (cut) expect_event(expect_list, EV_JOURNAL_TRUNC, MODE_QUIESCE, 4'hF, 0);
  if (dump.journal_expired) begin
    expect_event(expect_list, EV_JOURNAL_TIMEOUT, MODE_JOURNAL, 4'hF,
                 32'(psb_model::journal_cut_arg(dump)));
    if (!cut)
      expect_event(expect_list, EV_JOURNAL_TRUNC, MODE_JOURNAL, 4'hF,
                   32'(psb_model::journal_cut_arg(dump)));
  end
  expect_event(expect_list, EV_SEALED, MODE_SEALED, 4'hF, 32'(dump.n));
  expect_log(label, expect_list);

  tb_check::check_dump(dump);
  check_dump_registers(dump);
endtask

// End just behind the start in its own KiB, in a ring of 64 KiB, in one of
// 106 KiB and in one above 2 MiB, a tail from the first KiB to the last,
// equal pointers, and 2 MiB from 1 byte into a KiB, which widen past 2 MiB.
// The last one runs out its JOURNAL budget after a few of its 128 pages to
// keep the run short, and its first page still shows where the cut tail
// starts.
task automatic test_journal_tail();
  journal_tail_run("end 400 bytes behind the start", 701, 65536, 5720, 5320, 4, 0);
  journal_tail_run("ring of 106 KiB", 702, 108544, 107927, 107771, 7, 0);
  journal_tail_run("ring over 2 MiB", 703, 2162688, 1050000, 1049700, 128, 1);
  journal_tail_run("first KiB to last KiB", 704, 65536, 300, 65000, 4, 0);
  journal_tail_run("equal pointers", 705, 65536, 5720, 5720, 0, 0);
  journal_tail_run("2 MiB from 1 byte into a KiB", 706, 32'h0040_0000, 1025, 1025 + 2097152, 128,
                   1, 20000);
endtask

// ARM right behind a configuration write

// What ARM decides the pool on, as the writes of a case leave it
typedef struct {
  bit [MAX_CHANNELS-1:0] chan_enable;
  int dies;
  int pages_per_block;
  bit [31:0] bitmap_len;
  int counts[MAX_CHANNELS][MAX_DIES];
  bit [31:0] reserves[4];
} arm_pool_t;

typedef struct {
  bit [15:0] addr;
  bit [31:0] value;
} arm_write_t;

typedef struct {
  int chan;
  int die;
  int count;
} arm_blocks_t;

function automatic arm_write_t arm_write(bit [15:0] addr, bit [31:0] value);
  return '{addr, value};
endfunction

function automatic void arm_apply(ref arm_pool_t pool, input arm_write_t write);
  int word;
  case (write.addr)
    REG_CHAN_ENABLE: pool.chan_enable = MAX_CHANNELS'(write.value);
    REG_DIES: pool.dies = int'(write.value);
    REG_PAGES_PER_BLOCK: pool.pages_per_block = int'(write.value);
    REG_BITMAP_LEN: pool.bitmap_len = write.value;
    default: begin
      word = (int'(write.addr) - int'(POOL_BASE)) / 4;
      if (write.addr >= POOL_BASE && word >= 1024 && word < 1024 + 4 * MAX_CHANNELS)
        pool.counts[(word-1024)/4][(word-1024)%4] = int'(write.value);
      if (write.addr >= POOL_BASE && word >= 1088 && word < 1092)
        pool.reserves[word-1088] = write.value;
    end
  endcase
endfunction

function automatic bit arm_pool_expected(arm_pool_t pool);
  model_cfg_t check;
  check = cfg;
  check.bitmap_len = pool.bitmap_len;
  return psb_model::arm_pool_ok(check, pool.counts, pool.reserves, pool.chan_enable, pool.dies,
                                pool.pages_per_block);
endfunction

// From a reset: one page per block, no bitmap, the blocks listed, every
// other die empty and reserve blocks on channel 0 die 1, channel 2 die 0
// and channel 3 die 2. The earlier
// writes settle before the ARM. The last writes and the CMD write then go
// out back to back, each setup cycle right after the cycle that completed
// the transfer before it.
task automatic arm_case(string label, arm_blocks_t blocks[$], arm_write_t earlier[$],
                        arm_write_t last[$], bit check_earlier = 0);
  arm_pool_t pool;
  bit [15:0] addrs[$];
  bit [31:0] values[$];
  bit errors[$];
  longint unsigned setups[$];
  int waits[$];
  bit [31:0] value;
  int polls;
  bit [2:0] expected;

  cfg.bitmap_len = 0;
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);

  pool = '{default: 0};
  pool.chan_enable = MAX_CHANNELS'((1 << CHANNELS) - 1);
  pool.dies = MAX_DIES;
  pool.pages_per_block = 1;
  u_apb.write(REG_PAGES_PER_BLOCK, 1);
  u_apb.write(REG_BITMAP_LEN, 0);
  for (int chan = 0; chan < CHANNELS; chan++)
    for (int die = 0; die < MAX_DIES; die++) u_apb.write(pool_count_addr(chan, die), 0);
  foreach (blocks[index]) begin
    int chan;
    int die;
    chan = blocks[index].chan;
    die = blocks[index].die;
    for (int k = 0; k < blocks[index].count; k++)
      u_apb.write(pool_block_addr(chan, die, k), 100 + k);
    u_apb.write(pool_count_addr(chan, die), blocks[index].count);
    pool.counts[chan][die] = blocks[index].count;
  end
  pool.reserves = '{
      32'h8000_0000 | (0 << 16) | (1 << 12) | 900,
      32'h8000_0000 | (2 << 16) | (0 << 12) | 901,
      32'h8000_0000 | (3 << 16) | (2 << 12) | 902,
      0
  };
  foreach (pool.reserves[reserve]) u_apb.write(pool_reserve_addr(reserve), pool.reserves[reserve]);
  foreach (earlier[index]) begin
    u_apb.write(earlier[index].addr, earlier[index].value);
    arm_apply(pool, earlier[index]);
  end
  wait_sweep();
  wait_cycles(20);

  // The state before the last writes, when ARM may be refused there
  if (check_earlier) begin
    expected = arm_pool_expected(pool) ? CMD_OK : CMD_EMPTY_POOL;
    if (expected == CMD_OK) tb_fail($sformatf("%s: the earlier state would arm", label));
    arm(expected);
  end

  foreach (last[index]) begin
    addrs.push_back(last[index].addr);
    values.push_back(last[index].value);
    arm_apply(pool, last[index]);
  end
  addrs.push_back(REG_CMD);
  values.push_back(CMD_ARM);
  expected = arm_pool_expected(pool) ? CMD_OK : CMD_EMPTY_POOL;
  u_apb.write_burst(addrs, values, errors, setups, waits);
  foreach (addrs[index]) begin
    if (errors[index]) tb_error($sformatf("%s: write of %h refused", label, addrs[index]));
    if (index > 0 && setups[index] != setups[index-1] + 2 + longint'(waits[index-1]))
      tb_error($sformatf("%s: setup of the write to %h in cycle %0d, %0d cycles after the one before",
                         label, addrs[index], setups[index], setups[index] - setups[index-1]));
  end

  polls = 0;
  do begin
    u_apb.read(REG_CMD_STATUS, value);
    if (++polls > 1000) tb_fail($sformatf("%s: ARM stays busy", label));
  end while (value[31]);
  $display("[%0d] %s: writes set up in cycles %0d to %0d, ARM set up in %0d, answered %0d, expected %0d",
           cycle, label, setups[0], setups[setups.size()-2], setups[$], value[2:0], expected);
  if (value[5:4] != CMD_ARM || value[2:0] != expected)
    tb_error($sformatf("%s: CMD_STATUS %h after ARM set up in cycle %0d, expected status %0d",
                       label, value, setups[$], expected));
  u_apb.expect_read(REG_STATUS, (expected == CMD_OK) ? MODE_ARMED : MODE_IDLE, 32'hF);
endtask

// Pool pages of two blocks on channel 0 die 0 and one elsewhere cover the
// tag pages and the seal, and two blocks alone do not. Each write just
// before the ARM flips the answer, and so does each write that leaves fewer
// than two reserve blocks on enabled dies.
task automatic test_arm_after_write();
  arm_blocks_t blocks[$];
  arm_write_t none[$];
  bit [31:0] all;
  int tag;

  tag = ENTRIES / TAG_PAGE_ENTRIES;
  all = (1 << CHANNELS) - 1;
  default_config();
  bring_up();
  none = '{};

  blocks = '{'{0, 0, tag}, '{1, 0, 1}};
  arm_case("channel 1 disabled at once", blocks, none, '{arm_write(REG_CHAN_ENABLE, all & ~32'h2)});
  arm_case("channel 1 enabled at once", blocks, '{arm_write(REG_CHAN_ENABLE, all & ~32'h2)},
           '{arm_write(REG_CHAN_ENABLE, all)}, 1);
  arm_case("bitmap page added at once", blocks, none, '{arm_write(REG_BITMAP_LEN, 1024)});
  arm_case("pool count cleared at once", blocks, none, '{arm_write(pool_count_addr(1, 0), 0)});

  // Reserve blocks left on channels 0 and 2 only
  arm_case("reserve channel disabled at once", blocks, '{arm_write(pool_reserve_addr(2), 0)},
           '{arm_write(REG_CHAN_ENABLE, all & ~32'h4)});
  arm_case("reserve channel enabled at once", blocks,
           '{arm_write(pool_reserve_addr(2), 0), arm_write(REG_CHAN_ENABLE, all & ~32'h4)},
           '{arm_write(REG_CHAN_ENABLE, all)}, 1);
  arm_case("reserve cleared at once", blocks, '{arm_write(pool_reserve_addr(2), 0)},
           '{arm_write(pool_reserve_addr(1), 0)});

  blocks = '{'{0, 0, tag}, '{1, 3, 1}};
  arm_case("die 3 dropped at once", blocks, none, '{arm_write(REG_DIES, 3)});
  arm_case("die 3 restored at once", blocks, '{arm_write(REG_DIES, 3)}, '{arm_write(REG_DIES, 4)},
           1);

  blocks = '{'{0, 0, tag}};
  arm_case("pool count added at once", blocks, none,
           '{arm_write(pool_block_addr(1, 0, 0), 100), arm_write(pool_count_addr(1, 0), 1)}, 1);
  arm_case("pages per block lowered at once", blocks, '{arm_write(REG_PAGES_PER_BLOCK, 2)},
           '{arm_write(REG_PAGES_PER_BLOCK, 1)});
endtask

task automatic test_large_arm_after_write();
  test_arm_after_write();
endtask

// Outputs in the cycle the reset falls

// The reset falls at the next rising edge, and the outputs are read late
// in that first reset cycle. It ends after eight cycles with a STATUS read
// set up in the first cycle after it.
task automatic reset_in_traffic(string label);
  longint unsigned first;
  logic [17:0] high;
  bit [31:0] value;
  bit error;

  u_host.drop_queues();
  @(posedge clk);
  rst_n <= 0;
  first = cycle + 1;
  #(PERIOD * 0.75);
  high = reset_quiet_high;
  $display("[%0d] %s: i_rst_n low from cycle %0d", first, label, first);
  if (high != 0)
    tb_error($sformatf("%s: %s high in cycle %0d, the first cycle with i_rst_n low", label,
                       reset_quiet_text(high), first));
  flash_cmd_hold = 0;
  repeat (7) @(posedge clk);

  fork
    begin
      @(posedge clk);
      rst_n <= 1;
      reset_end_cycle = cycle + 1;
      fault_seen = 0;
      fence_reopen = 1;
      u_host.host_protocol_expected = 0;
      u_host.flush_protocol_expected = 0;
    end
    u_apb.access(0, REG_STATUS, 0, 0, value, error, cycle + 1);
  join
  if (u_apb.setup_cycle != reset_end_cycle || error || value != STATUS_CFG_OK ||
      u_apb.wait_states != 0)
    tb_error($sformatf(
             "%s: STATUS set up in cycle %0d, the reset ended before cycle %0d: %h, error %0d, %0d wait states",
             label, u_apb.setup_cycle, reset_end_cycle, value, error, u_apb.wait_states));
endtask

// A first dump after the reset, against the model
task automatic dump_after_reset(string label, bit [31:0] generation);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned cycles;

  u_pmic.power_up();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  cfg.generation = generation;
  pool_first_block = 300;
  write_config();
  load_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  fault_until_sealed(600000, cycles);
  check_against_model(entries, dump);
  $display("[%0d] %s: dump after the reset sealed after %0d cycles", cycle, label, cycles);
endtask

// Eight cycles in a row, each read in its middle, with the request of the
// case waiting
task automatic wait_request_held(bit on_channel, string label);
  longint unsigned start;
  int held;
  bit waiting;
  start = cycle;
  held = 0;
  while (held < 8) begin
    @(negedge clk);
    if (on_channel) waiting = fc_cmd_valid[0] && !fc_cmd_ready[0];
    else waiting = top_mode == MODE_DRAIN && axi_arvalid && !axi_arready;
    held = waiting ? held + 1 : 0;
    if (cycle - start > 200000) tb_fail($sformatf("%s: the request never waited", label));
  end
endtask

// The reset falls once while ARVALID waits for a held ARREADY in DRAIN, and
// once while a program command waits on a channel whose ready is held low
task automatic test_reset_outputs();
  int used[$];

  default_config();
  cfg.generation = 30;
  u_pmic.voltage(3000);
  start_armed();
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_dram.ar_hold_first = cycle + 1;
  u_dram.ar_hold_last = '1;
  u_pmic.power_fail(2'b01);
  wait_request_held(0, "ARVALID waiting");
  reset_in_traffic("ARVALID waiting");
  dump_after_reset("ARVALID waiting", 31);

  default_config();
  cfg.generation = 40;
  start_armed();
  used.delete();
  write_entries(40, -1, used);
  u_host.wait_idle();
  flash_cmd_hold[0] = 1;
  u_pmic.power_fail(2'b01);
  wait_request_held(1, "command waiting on channel 0");
  reset_in_traffic("command waiting on channel 0");
  dump_after_reset("command waiting on channel 0", 41);
endtask
