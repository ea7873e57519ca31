// Register checks, repeat dump, small pools, power cuts and the dump time

// Two writes queued together, so the second setup cycle follows the first
// transfer at once
task automatic back_to_back(bit [15:0] first_addr, bit [31:0] first_data, bit [15:0] second_addr,
                            bit [31:0] second_data, output bit first_error,
                            output bit second_error);
  bit [31:0] rdata;
  fork
    u_apb.access(1, first_addr, first_data, 4'hF, rdata, first_error);
    begin
      #0;
      u_apb.access(1, second_addr, second_data, 4'hF, rdata, second_error);
    end
  join
endtask

task automatic window_range(bit [15:0] addr);
  u_apb.expect_read(addr, 32);
  u_apb.expect_error(1, addr, 0);
  u_apb.expect_read(addr, 32);
  u_apb.expect_error(1, addr, 32'h0001_0000);
  u_apb.expect_read(addr, 32);
  u_apb.write(addr, 32'hFFFF);
  u_apb.expect_read(addr, 32'hFFFF);
  u_apb.write(addr, 1);
  u_apb.expect_read(addr, 1);
  u_apb.write(addr, 32);
endtask

task automatic test_regs_cases();
  bit first_error;
  bit second_error;
  bit [31:0] value;

  default_config();
  bring_up();
  wait_sweep();

  // PAGES_PER_BLOCK range
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 0);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 513);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 1023);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 32'h400);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 64);
  u_apb.write(REG_PAGES_PER_BLOCK, 512);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 512);
  u_apb.write(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 0);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, 1);
  u_apb.expect_read(REG_STATUS, STATUS_CFG_OK, STATUS_CFG_OK);

  // qualification windows
  window_range(REG_FAULT_WINDOW);
  window_range(REG_DEBOUNCE_WINDOW);

  // other range checks
  u_apb.expect_error(1, REG_DIES, 0);
  u_apb.expect_error(1, REG_DIES, 5);
  u_apb.expect_read(REG_DIES, 4);
  u_apb.expect_error(1, REG_CHAN_ENABLE, 32'h1 << CHANNELS);
  u_apb.expect_read(REG_CHAN_ENABLE, (32'h1 << CHANNELS) - 1);
  u_apb.expect_error(1, REG_JOURNAL_SIZE, 32'h0001_0100);
  u_apb.expect_read(REG_JOURNAL_SIZE, 32'h0010_0000);
  u_apb.expect_error(1, REG_BITMAP_LEN, 65536 + 1024);
  u_apb.expect_error(1, REG_BITMAP_LEN, 1000);
  u_apb.expect_read(REG_BITMAP_LEN, 0);
  u_apb.write(REG_BITMAP_LEN, 65536);
  u_apb.expect_read(REG_BITMAP_LEN, 65536);
  u_apb.expect_error(1, REG_SHED_MASK, 32'h100);
  u_apb.expect_read(REG_SHED_MASK, 32'hFF);
  u_apb.expect_error(1, REG_CACHE_BASE_HI, 32'h100);

  // access errors
  u_apb.expect_error(1, REG_ID, 0);
  u_apb.expect_error(0, REG_FAULT_WINDOW + 16'h1);
  u_apb.expect_error(1, REG_FAULT_WINDOW, 7, 4'h3);
  u_apb.expect_read(REG_FAULT_WINDOW, 32);
  u_apb.expect_error(0, 16'h1000);
  u_apb.expect_error(0, 16'h0CC);
  u_apb.expect_error(1, REG_CMD, 3);
  u_apb.expect_read(REG_CMD_STATUS, 0);

  // W1C and WC on the event registers, CMD_REFUSED from RELEASE in IDLE
  release_block(CMD_BAD_MODE);
  u_apb.expect_read(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED, 32'hFFFF_FFFF);
  u_apb.write(REG_EVENT_STATUS, 0);
  u_apb.write(REG_EVENT_STATUS, ~(32'h1 << EV_CMD_REFUSED));
  u_apb.expect_read(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED, 32'h1 << EV_CMD_REFUSED);
  u_apb.write(REG_EVENT_STATUS, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_EVENT_STATUS, 0, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 1);
  u_apb.write(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 32'h1234);
  u_apb.expect_read(REG_EVENT_COUNT0 + 16'(4 * EV_CMD_REFUSED), 0);
  if (irq) tb_error("interrupt raised with IRQ_ENABLE zero");
  u_apb.write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'h1FFF_FFFF);
  wait_cycles(3);
  if (!irq) tb_error("interrupt low with CMD_REFUSED pending and enabled");
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF & ~(32'h1 << EV_CMD_REFUSED));
  u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED, 32'hFFFF_FFFF);
  u_apb.write(REG_IRQ_STATUS, 32'h1 << EV_CMD_REFUSED);
  u_apb.expect_read(REG_IRQ_STATUS, 0);
  wait_cycles(3);
  if (irq) tb_error("interrupt still high after its IRQ_STATUS bit was cleared");
  u_apb.write(REG_IRQ_ENABLE, 0);

  // A command answer is registered in the sequencer and BUSY clears a cycle
  // later, so the setup cycle two cycles after the CMD write still sees BUSY.
  write_config();
  load_pool();
  back_to_back(REG_CMD, CMD_RELEASE, REG_CMD, CMD_ARM, first_error, second_error);
  if (first_error) tb_error("RELEASE write to CMD refused");
  if (!second_error) tb_error("CMD write while the previous command is busy not refused");
  do u_apb.read(REG_CMD_STATUS, value); while (value[31]);
  if (value[5:4] != CMD_RELEASE || value[2:0] != CMD_BAD_MODE)
    tb_error($sformatf(
             "CMD_STATUS %h after a refused second command, expected RELEASE answered %0d",
             value,
             CMD_BAD_MODE
             ));
  u_apb.expect_read(REG_CMD, CMD_RELEASE);
  u_apb.expect_read(REG_STATUS, MODE_IDLE, 32'hF);
  back_to_back(REG_CMD, CMD_RELEASE, REG_GENERATION, 77, first_error, second_error);
  if (!second_error) tb_error("configuration write while a command is busy not refused");
  u_apb.expect_read(REG_GENERATION, cfg.generation);
  back_to_back(REG_CMD, CMD_RELEASE, pool_block_addr(0, 0, 0), 5, first_error, second_error);
  if (!second_error) tb_error("pool window write while a command is busy not refused");
  u_apb.expect_read(pool_block_addr(0, 0, 0), pool_first_block);

  // configuration writes outside IDLE
  arm();
  u_apb.expect_error(1, REG_GENERATION, 99);
  u_apb.expect_read(REG_GENERATION, cfg.generation);
  u_apb.expect_error(1, REG_PAGES_PER_BLOCK, 32);
  u_apb.expect_read(REG_PAGES_PER_BLOCK, pages_per_block);
  u_apb.expect_error(1, REG_FAULT_WINDOW, 40);
  u_apb.expect_read(REG_FAULT_WINDOW, 32);
  u_apb.expect_error(1, pool_count_addr(0, 0), 1);
  u_apb.expect_read(pool_count_addr(0, 0), pool_blocks);
  u_apb.write(REG_JOURNAL_START, 32'h0000_2800);
  u_apb.expect_read(REG_JOURNAL_START, 32'h0000_2800);
  u_apb.write(REG_JOURNAL_END, 32'h0000_7000);
  u_apb.expect_read(REG_JOURNAL_END, 32'h0000_7000);
  arm(CMD_BAD_MODE);
  u_apb.expect_read(REG_STATUS, MODE_ARMED, 32'hF);
endtask

// Energy-limited dump with a power return, then a second fault in SEALED
task automatic test_repeat_dump();
  int used[$];
  model_entry_t entries[$];
  model_dump first;
  model_dump second;
  longint unsigned cycles;
  bit [31:0] filtered;
  bit [31:0] previous;
  int count;
  int polls;

  default_config();
  cfg.energy_per_entry = 100000;
  cfg.energy_reserve = 4000000;
  cfg.energy = psb_model::energy_of(3000, 1024, 256);
  cfg.energy_valid = 1;
  u_pmic.voltage(3000);
  start_armed();
  wait_status(STATUS_ENERGY_VALID, STATUS_ENERGY_VALID, 2000);
  u_apb.expect_read(REG_ENERGY, cfg.energy);
  write_entries(100, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  // first dump, power back during DRAIN
  u_pmic.power_fail(2'b01);
  wait_mode(MODE_DRAIN, 100000);
  u_pmic.power_up();
  wait_irq(600000);
  u_apb.expect_read(REG_STATUS, 32'h19 | STATUS_INCOMPLETE, 32'h1F | STATUS_INCOMPLETE);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  wait_cycles(4);
  check_against_model(entries, first);
  if (first.skipped == 0) tb_error("first dump skipped nothing, the repeat has nothing to add");
  $display("[%0d] first dump: %0d of %0d entries, %0d pages", cycle, first.dumped, entries.size(),
           first.n + 1);

  // recharged capacitors, then a second fault. The repeat dump extends the
  // first into a chain of two links.
  u_pmic.voltage(3600);

  // The filter truncates, so it settles a few codes under the input. The
  // model takes the estimate from the settled VFILT.
  polls = 0;
  filtered = 0;
  do begin
    previous = filtered;
    wait_cycles(100);
    u_apb.read(REG_VFILT, filtered);
    if (++polls > 200) tb_fail($sformatf("VFILT reads %0d, never settles near 3600", filtered));
  end while (filtered != previous || filtered < 3590 || filtered > 3600);
  wait_cycles(20);
  cfg.energy = psb_model::energy_of(12'(filtered), 1024, 256);
  u_apb.expect_read(REG_ENERGY, cfg.energy);
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  fault_until_sealed(600000, cycles);
  read_event_count(EV_REPEAT_DUMP, count);
  if (count != 1) tb_error($sformatf("REPEAT_DUMP count %0d, expected 1", count));
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  tb_check::check_dump(second);
  check_dump_registers(second);
  $display(
      "[%0d] repeat dump of generation %0d: %0d more of %0d entries from page %0d, sealed %0d cycles after the line dropped",
      cycle, second.generation, second.dumped, entries.size(), second.first_seq, cycles);
  if (second.dumped == 0) tb_error("the repeat dump adds nothing to the first");
  if (second.persisted <= first.persisted) tb_error("the chain holds no more than the first dump");
  if (seals_checked != 2) tb_error($sformatf("%0d seals seen, expected 2", seals_checked));

  // resume takes the repeat dump and reaches the pages of both links
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  resume_and_check(scan, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, second.generation);
endtask

// Pool of one block on each of two dies, four pages a block, and the two
// reserve blocks
task automatic load_min_pool();
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      int count;
      count = (chan < 2 && die == 0) ? 1 : 0;
      if (count != 0) begin
        u_apb.write(pool_block_addr(chan, die, 0), pool_first_block);
        pool_allowed[{4'(chan), 2'(die), 12'(pool_first_block)}] = 1;
      end
      u_apb.write(pool_count_addr(chan, die), count);
    end
  end
  u_apb.write(pool_reserve_addr(0), 32'h8000_0000 | (0 << 16) | (1 << 12) | 900);
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (1 << 16) | (2 << 12) | 901);
  pool_allowed[{4'd0, 2'd1, 12'd900}] = 1;
  pool_allowed[{4'd1, 2'd2, 12'd901}] = 1;
  cfg.pool_pages = 2 * pages_per_block;
endtask

// One minimal-pool run, 20 entries: with 4 pages a block, 8 fit next to 2
// journal pages, a bitmap page, 2 tag pages and the seal. With 2 pages a
// block the pool holds only the bitmap, tag and seal pages, so every entry
// is skipped and no journal page is issued.
task automatic min_pool_run(string label, int journal_fails, int seal_fails, int expect_failed,
                            int block_pages = 4, int expect_skipped = 12);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  bit [31:0] value;
  bit [31:0] irq_status;
  int count;
  longint unsigned start;

  default_config();
  cfg.generation  = 30 + journal_fails * 5 + seal_fails + (block_pages == 4 ? 0 : 60);
  pages_per_block = block_pages;
  fail_rules.delete();
  if (journal_fails != 0)
    fail_rules.push_back('{cfg.generation, -1, PT_JOURNAL, journal_fails, FAIL_DAMAGED});
  if (seal_fails != 0)
    fail_rules.push_back('{cfg.generation, -1, PT_SEAL, seal_fails, FAIL_DAMAGED});
  bring_up();
  write_config();
  load_min_pool();
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  wait_sweep();
  arm();
  write_entries(20, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);

  start = cycle;
  u_pmic.power_fail(2'b01);
  wait_irq(1500000);
  u_apb.read(REG_STATUS, value);
  u_apb.read(REG_IRQ_STATUS, irq_status);
  read_event_count(EV_PROG_FAIL, count);
  $display(
      "[%0d] %s: ended %0d cycles after the fault, STATUS %h, IRQ_STATUS %h, %0d program failures",
      cycle, label, cycle - start, value, irq_status, count);
  if (value[3:0] != MODE_SEALED)
    tb_error($sformatf("%s: mode %0d at the interrupt", label, value[3:0]));
  if (irq_status[11:10] == 2'b11 || irq_status[11:10] == 2'b00)
    tb_error($sformatf(
             "%s: IRQ_STATUS %h, expected exactly one of SEALED and SEAL_FAIL", label, irq_status));
  if (value[9] != irq_status[11])
    tb_error($sformatf(
             "%s: STATUS.SEAL_FAILED %0d disagrees with IRQ_STATUS %h", label, value[9], irq_status
             ));
  if (expect_failed >= 0 && value[9] != expect_failed[0])
    tb_error($sformatf("%s: SEAL_FAILED %0d, expected %0d", label, value[9], expect_failed));
  if ((journal_fails != 0 || seal_fails != 0) && count == 0)
    tb_error($sformatf("%s: no PROG_FAIL event", label));
  if (seal_fails >= 4 && !value[10])
    tb_error($sformatf("%s: failed seal not reported incomplete", label));
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);

  // a journal page that lands on its first retarget changes nothing the
  // model sees
  if (expect_failed == 0 && journal_fails <= 1) begin
    check_against_model(entries, dump);
    if (dump.skipped != expect_skipped)
      tb_error($sformatf("%s: the model skips %0d entries, the test meant %0d", label, dump.skipped,
                         expect_skipped));
    read_event_count(EV_JOURNAL_TRUNC, count);
    if ((count != 0) != dump.journal_truncated)
      tb_error($sformatf("%s: JOURNAL_TRUNC counted %0d times, the model truncates %0d", label,
                         count, dump.journal_truncated));
  end
  fail_rules.delete();
endtask

task automatic test_min_pool();
  min_pool_run("no failure", 0, 0, 0);
  min_pool_run("journal fails once, seal once", 1, 1, 0);
  min_pool_run("seal fails every time", 0, 8, 1);
  min_pool_run("journal fails every time", 8, 0, -1);
  min_pool_run("journal and seal fail every time", 8, 8, 1);
  min_pool_run("no room for the journal", 0, 0, 0, 2, 20);
endtask

// Directed cases of the dump ordering model, each with the generation
// before it on flash as the fallback. Besides the usual pool, a case can
// run on one die, or on four pool blocks of two pages with four reserve
// blocks, and it can hold every flash status back for a while.
typedef enum int {
  ORDER_POOL,
  ORDER_ONE_DIE,
  ORDER_SMALL_POOL
} order_layout_e;

localparam int ORDER_RESERVES = 4;

// Pool and reserve blocks of a layout other than the usual one. One die
// takes every page in issue order, so data page 3 is the last page of its
// first block. In the small pool every die holds a single block, so a
// program that fails on page 0 costs its die the other page.
function automatic void order_blocks(order_layout_e layout, ref scan_block_t blocks[$],
                                     ref scan_block_t reserves[$]);
  blocks.delete();
  reserves.delete();
  if (layout == ORDER_ONE_DIE) begin
    for (int k = 0; k < 5; k++) blocks.push_back('{0, 0, pool_first_block + k});
    reserves = '{'{0, 1, 900}, '{1, 2, 901}};
  end else if (layout == ORDER_SMALL_POOL) begin
    for (int chan = 0; chan < 4; chan++) blocks.push_back('{chan, 0, pool_first_block});
    for (int reserve = 0; reserve < ORDER_RESERVES; reserve++)
    reserves.push_back('{4 + reserve, 0, 900 + reserve});
  end
endfunction

// Pool of the listed blocks, each die using its own in list order, and the
// listed reserve blocks. Every other die has an empty pool.
task automatic load_order_pool(scan_block_t blocks[$], scan_block_t reserves[$]);
  int count[CHANNELS][MAX_DIES];
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++)
    for (int die = 0; die < MAX_DIES; die++) count[chan][die] = 0;
  foreach (blocks[index]) begin
    int chan;
    int die;
    chan = blocks[index].chan;
    die  = blocks[index].die;
    u_apb.write(pool_block_addr(chan, die, count[chan][die]), blocks[index].block);
    pool_allowed[{4'(chan), 2'(die), 12'(blocks[index].block)}] = 1;
    count[chan][die]++;
  end
  for (int chan = 0; chan < CHANNELS; chan++)
    for (int die = 0; die < MAX_DIES; die++)
      u_apb.write(pool_count_addr(chan, die), count[chan][die]);
  for (int reserve = 0; reserve < ORDER_RESERVES; reserve++) begin
    if (reserve < reserves.size()) begin
      u_apb.write(pool_reserve_addr(reserve),
                  32'h8000_0000 | (reserves[reserve].chan << 16) | (reserves[reserve].die << 12) |
                      reserves[reserve].block);
      pool_allowed[{
        4'(reserves[reserve].chan), 2'(reserves[reserve].die), 12'(reserves[reserve].block)
      }] = 1;
    end else begin
      u_apb.write(pool_reserve_addr(reserve), 0);
    end
  end
  cfg.pool_pages = longint'(blocks.size()) * pages_per_block;
endtask

function automatic bit [17:0] block_key(scan_block_t block);
  return {4'(block.chan), 2'(block.die), 12'(block.block)};
endfunction

function automatic bit in_blocks(bit [26:0] addr, scan_block_t blocks[$]);
  foreach (blocks[index]) if (addr[26:9] == block_key(blocks[index])) return 1;
  return 0;
endfunction

// Every flash status held back from the fault until status_hold cycles
// after the program of data page seq can have ended. A die stays busy
// until its status is taken, so only a pool with a die for each page up to
// seq gets that far.
task automatic hold_statuses(string label, bit [31:0] generation, int seq, int status_hold,
                             int first_prog, output longint unsigned released);
  longint unsigned start;
  longint unsigned release_at;
  int idle;
  int failing;

  idle = flash_sts_idle_pct;
  flash_sts_idle_pct = 100;
  start = cycle;
  failing = -1;
  while (failing < 0) begin
    @(posedge clk);
    for (int index = first_prog; index < progs.size(); index++) begin
      if (progs[index].has_data && progs[index].magic && progs[index].generation == generation &&
          progs[index].ptype == PT_DATA && progs[index].seq == seq)
        failing = index;
    end
    if (cycle > start + 400000)
      tb_fail($sformatf("%s: data page %0d never programmed", label, seq));
  end
  release_at = progs[failing].data_cycle + longint'(flash_prog_time + flash_prog_jitter) +
      longint'(status_hold);
  while (cycle < release_at) @(posedge clk);
  flash_sts_idle_pct = idle;
  released = cycle;
endtask

// The failed program's status was among those held back and waited at
// least status_hold cycles, and the seal was commanded only once its
// retarget had completed
task automatic check_held(string label, bit [31:0] generation, int seq, int status_hold,
                          int first_prog, longint unsigned released);
  int failed;
  int retarget;
  int seal;
  int held;
  longint unsigned ended;

  failed = -1;
  retarget = -1;
  seal = -1;
  held = 0;
  for (int index = first_prog; index < progs.size(); index++) begin
    if (progs[index].cmd_cycle < released && progs[index].done && progs[index].sts_cycle > released)
      held++;
    if (!progs[index].magic || progs[index].generation != generation) continue;
    if (progs[index].ptype == PT_SEAL && seal < 0) seal = index;
    if (progs[index].ptype != PT_DATA || progs[index].seq != seq) continue;
    if (progs[index].fail && failed < 0) failed = index;
    else if (!progs[index].fail && progs[index].done) retarget = index;
  end
  if (failed < 0 || retarget < 0 || seal < 0) begin
    tb_error(
        $sformatf(
        "%s: failed program %0d, retarget %0d, seal %0d not all seen", label, failed, retarget, seal
        ));
    return;
  end
  ended = progs[failed].data_cycle + longint'(flash_prog_time + flash_prog_jitter);
  $display(
      "[%0d] %s: %0d statuses held until cycle %0d, the failed one %0d cycles after its program, retarget done in %0d, seal commanded in %0d",
      cycle, label, held, released, progs[failed].sts_cycle - ended, progs[retarget].sts_cycle,
      progs[seal].cmd_cycle);
  if (progs[failed].sts_cycle < released || progs[failed].sts_cycle < ended + status_hold)
    tb_error(
        $sformatf(
        "%s: the failed status was taken in cycle %0d, not held", label, progs[failed].sts_cycle));
  if (held < 2) tb_error($sformatf("%s: only %0d statuses held back", label, held));
  if (progs[seal].cmd_cycle <= progs[retarget].sts_cycle)
    tb_error($sformatf(
             "%s: seal commanded in cycle %0d, before the retarget completed in %0d",
             label,
             progs[seal].cmd_cycle,
             progs[retarget].sts_cycle
             ));
endtask

// Data page seq failed on the last page of its block, and the die went on
// in its next pool block after the failure
task automatic check_last_page(string label, bit [31:0] generation, int seq, int first_prog,
                               scan_block_t blocks[$]);
  int failed;
  int after;
  bit [17:0] next;
  string where;

  failed = -1;
  for (int index = first_prog; index < progs.size() && failed < 0; index++) begin
    if (progs[index].magic && progs[index].generation == generation &&
        progs[index].ptype == PT_DATA && progs[index].seq == seq && progs[index].fail)
      failed = index;
  end
  if (failed < 0) begin
    tb_error($sformatf("%s: no failed program of data page %0d", label, seq));
    return;
  end
  where = addr_text(progs[failed].addr);
  if (progs[failed].addr[8:0] != 9'(pages_per_block - 1))
    tb_error($sformatf("%s: data page %0d failed at %s, not on the last page of its block", label,
                       seq, where));

  // programs in the die's next pool block after the failure
  next = '1;
  for (int index = 0; index + 1 < blocks.size(); index++)
    if (progs[failed].addr[26:9] == block_key(blocks[index])) next = block_key(blocks[index+1]);
  after = 0;
  for (int index = first_prog; index < progs.size(); index++) begin
    if (progs[index].addr[26:9] == next && progs[index].cmd_cycle > progs[failed].sts_cycle)
      after++;
  end
  $display("[%0d] %s: data page %0d failed at %s, %0d programs in the next block after it", cycle,
           label, seq, where, after);
  if (after == 0)
    tb_error($sformatf("%s: the die's next pool block took no program after the failure", label));
endtask

// Data page seq failed on page 0 of its pool block and on every retarget,
// later data pages were skipped for space, and the seal was placed on a
// reserve block
task automatic check_reserve_seal(string label, bit [31:0] generation, int seq, int first_prog,
                                  scan_block_t blocks[$], scan_block_t reserves[$],
                                  model_dump dump);
  int attempts;
  int seal;
  int count;

  attempts = 0;
  seal = -1;
  for (int index = first_prog; index < progs.size(); index++) begin
    if (!progs[index].magic || progs[index].generation != generation) continue;
    if (progs[index].ptype == PT_SEAL && progs[index].done && !progs[index].fail) seal = index;
    if (progs[index].ptype != PT_DATA || progs[index].seq != seq) continue;
    if (attempts == 0 && (!in_blocks(progs[index].addr, blocks) || progs[index].addr[8:0] != 0))
      tb_error($sformatf(
               "%s: first attempt of data page %0d at %s, not page 0 of a pool block",
               label,
               seq,
               addr_text(
                   progs[index].addr
               )
               ));
    attempts++;
  end
  if (attempts != 4)
    tb_error($sformatf("%s: data page %0d programmed %0d times, expected 4", label, seq, attempts));
  if (seal < 0) tb_error($sformatf("%s: no seal placed", label));
  else if (!in_blocks(progs[seal].addr, reserves))
    tb_error($sformatf(
             "%s: seal placed at %s, not on a reserve block", label, addr_text(progs[seal].addr)));
  else $display("[%0d] %s: seal placed at %s", cycle, label, addr_text(progs[seal].addr));
  read_event_count(EV_POOL_EXHAUSTED, count);
  if (!dump.pool_exhausted || count != 1)
    tb_error($sformatf(
             "%s: POOL_EXHAUSTED counted %0d times, the model exhausts the pool %0d",
             label,
             count,
             dump.pool_exhausted
             ));
endtask

// The seal copy in the manifest marks every entry of data page seq skipped
task automatic check_seal_skipped(string label, model_dump dump, int seq);
  bit [31:0] value;
  beat_t beats[];

  u_apb.read(SCAN_BASE + 16'(4 * (4096 + seq)), value);
  if (value != 0)
    tb_error($sformatf("%s: manifest entry %0d reads %h for a page not placed", label, seq, value));
  u_apb.read(SCAN_BASE + 16'(4 * (4096 + dump.n)), value);
  store.read(value[26:0], beats);
  for (int slot = 0; slot < SLOTS; slot++) begin
    int entry;
    bit [1:0] code;
    if (!dump.pages[seq].slot_valid[slot]) continue;
    entry = dump.pages[seq].entry[slot];
    code  = payload_word(beats, SEAL_STATUS_FIRST + entry / 32) [2*(entry%32)+:2];
    if (code != ST_SKIPPED)
      tb_error($sformatf(
               "%s: entry %0d of data page %0d has status %0d in the seal at %s",
               label,
               entry,
               seq,
               code,
               addr_text(
                   value[26:0]
               )
               ));
  end
endtask

task automatic order_run(string label, bit [31:0] generation, int seal_fails, int data_seq,
                         int data_fails, fail_mode_e data_mode, bit expect_failed,
                         order_layout_e layout = ORDER_POOL, int status_hold = 0);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  scan_block_t blocks[$];
  scan_block_t reserves[$];
  bit [26:0] previous[int];
  bit [31:0] value;
  longint unsigned released;
  int first_prog;
  int count;

  default_config();
  cfg.generation = generation;
  if (layout == ORDER_ONE_DIE) pages_per_block = 4;
  if (layout == ORDER_SMALL_POOL) begin
    pages_per_block = 2;
    cfg.journal_end = cfg.journal_start;
    cfg.bitmap_len  = 0;
  end
  fail_rules.delete();
  if (seal_fails != 0) fail_rules.push_back('{generation, -1, PT_SEAL, seal_fails, FAIL_DAMAGED});
  if (data_fails != 0)
    fail_rules.push_back('{generation, data_seq, PT_DATA, data_fails, data_mode});
  if (layout == ORDER_POOL) begin
    start_armed();
  end else begin
    order_blocks(layout, blocks, reserves);
    bring_up();
    write_config();
    load_order_pool(blocks, reserves);
    u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
    wait_sweep();
    arm();
  end
  write_entries(40, -1, used);
  u_host.wait_idle();
  u_host.listed(entries);
  first_prog = progs.size();
  u_pmic.power_fail(2'b01);
  if (status_hold != 0)
    hold_statuses(label, generation, data_seq, status_hold, first_prog, released);
  wait_irq(600000);
  u_apb.read(REG_STATUS, value);
  if (value[3:0] != MODE_SEALED || value[9] != expect_failed)
    tb_error($sformatf(
             "%s: STATUS %h, expected SEALED with SEAL_FAILED %0d", label, value, expect_failed));
  u_apb.expect_read(REG_IRQ_STATUS, expect_failed ? 32'h800 : 32'h400, 32'hC00);
  u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
  read_event_count(EV_PROG_FAIL, count);
  if (count != (seal_fails < 4 ? seal_fails : 4) + data_fails)
    tb_error($sformatf(
             "%s: PROG_FAIL count %0d, expected %0d",
             label,
             count,
             (seal_fails < 4 ? seal_fails : 4) + data_fails
             ));
  if (!expect_failed) begin
    dump = psb_model::predict_dump(cfg, entries, dram_errors);
    if (data_fails >= 4) psb_model::mark_unplaced(dump, data_seq);
    tb_check::check_dump(dump);
    check_dump_registers(dump);
  end
  fail_rules.delete();

  // the case set up what it meant to
  if (layout == ORDER_ONE_DIE) check_last_page(label, generation, data_seq, first_prog, blocks);
  if (layout == ORDER_SMALL_POOL)
    check_reserve_seal(label, generation, data_seq, first_prog, blocks, reserves, dump);
  if (status_hold != 0) check_held(label, generation, data_seq, status_hold, first_prog, released);

  scan.delete();
  preload_previous(generation - 1, scan, previous);
  if (layout == ORDER_POOL) begin
    pool_scan(scan);
  end else begin
    foreach (blocks[index]) scan.push_back(blocks[index]);
    foreach (reserves[index]) scan.push_back(reserves[index]);
  end
  restart_for_resume(scan);
  resume_and_check(scan, 1);
  u_apb.expect_read(REG_RESUME_GENERATION, expect_failed ? generation - 1 : generation);
  if (layout == ORDER_SMALL_POOL) check_seal_skipped(label, dump, data_seq);
  u_apb.read(REG_RESUME_STATUS, value);
  $display("[%0d] %s: RESUME_STATUS %h", cycle, label, value);
endtask

task automatic test_order_cases();
  order_run("seal fails once", 5, 1, 0, 0, FAIL_ERASED, 0);
  order_run("seal fails three times", 15, 3, 0, 0, FAIL_ERASED, 0);
  order_run("seal fails four times", 25, 4, 0, 0, FAIL_ERASED, 1);
  order_run("data page 0 fails and reads erased", 35, 0, 0, 1, FAIL_ERASED, 0);
  order_run("data page 1 fails four times", 45, 0, 1, 4, FAIL_DAMAGED, 0);
  order_run("data page 3 fails on the last page of its block", 55, 0, 3, 1, FAIL_DAMAGED, 0,
            ORDER_ONE_DIE);
  order_run("data page 0 fails four times, seal on a reserve block", 65, 0, 0, 4, FAIL_DAMAGED, 0,
            ORDER_SMALL_POOL);
  order_run("data page 6 fails under held statuses", 75, 0, 6, 1, FAIL_DAMAGED, 0, ORDER_POOL,
            20000);
endtask

// Power cuts: a dump of a few pages over a preloaded generation before it,
// cut at a random cycle by tearing the flash and resetting the block, then
// RESUME against the model's answer for the torn store. A repeat trial
// seals an incomplete dump G first, lets power return and cuts inside the
// repeat dump G + 1 that a second fault starts.

// What leaves G of a repeat trial incomplete: an energy cut, a seal that
// fails four times, or a data or tag page that fails four times and is
// never placed
typedef enum int {
  FIRST_ENERGY,
  FIRST_SEAL,
  FIRST_DATA,
  FIRST_TAG
} first_incomplete_e;

// What a trial dumps. The generation before it holds previous_entries
// entries, and fail_count programs of type fail_ptype fail. The energy rule
// lets dumped entries through (every entry at -1). A repeat trial has
// energy for repeat_dumped entries in G + 1, and may release the block to
// IDLE, and flush one entry there, before the second fault. When G is left
// incomplete by a program failure, first_pick chooses its page.
typedef struct {
  bit [31:0]  generation;
  int         entries;
  bit [31:0]  journal_start;
  bit [31:0]  journal_end;
  bit [31:0]  bitmap_len;
  int         previous_entries;
  int         fail_ptype;
  int         fail_count;
  fail_mode_e fail_mode;
  int         dumped;
  bit         poison;
  bit         repeat_dump;
  int         repeat_dumped;
  bit         through_idle;
  bit         flush_in_idle;
  first_incomplete_e first_incomplete;
  int         first_pick;
  fail_mode_e first_mode;
} cut_setup_t;

typedef enum {
  CUT_AFTER_DROP,
  CUT_AFTER_SEAL
} cut_anchor_e;

// Cycles after the power-good line drops, or after the seal interrupt
typedef struct {
  cut_anchor_e     anchor;
  longint unsigned cycles;
} cut_point_t;

typedef struct {
  int              misses;
  longint unsigned sealed_after;
  longint unsigned first_beat_after;
  int              programs;
} cut_result_t;

localparam int CUT_LEVEL = 1800;
localparam int CUT_ENERGY_PER_ENTRY = 20000;

// Trials per part of the dump that their cut fell in, and per setup
int cut_regions[string];
int cut_kinds[string];
bit cut_block_up;
int cut_seed;

// With +retry_drift the trials resume with retry on and drifted blocks
bit cut_drift;

function automatic string page_type_name(int ptype);
  case (ptype)
    PT_DATA: return "data";
    PT_JOURNAL: return "journal";
    PT_BITMAP: return "bitmap";
    PT_SEAL: return "seal";
    PT_TAG: return "tag";
    default: return "unknown";
  endcase
endfunction

function automatic string cut_setup_text(cut_setup_t setup);
  string text;
  text = $sformatf(
      "generation %0d, %0d entries, journal %h to %h, bitmap %0d bytes, %0d entries in the one before",
      setup.generation,
      setup.entries,
      setup.journal_start,
      setup.journal_end,
      setup.bitmap_len,
      setup.previous_entries
  );
  if (setup.dumped >= 0) text = $sformatf("%s, energy for %0d entries", text, setup.dumped);
  if (setup.poison) text = {text, ", one entry poisoned"};
  if (setup.repeat_dump && setup.first_incomplete != FIRST_ENERGY) begin
    string failing;
    case (setup.first_incomplete)
      FIRST_SEAL: failing = "the seal";
      FIRST_DATA: failing = "a data page";
      default: failing = "a tag page";
    endcase
    text = $sformatf("%s, %s of G fails 4 times (%s)", text, failing, setup.first_mode.name());
  end
  if (setup.repeat_dump)
    text = $sformatf(
        "%s, repeat dump %0d%s with energy for %0d entries",
        text,
        setup.generation + 1,
        setup.through_idle ? (setup.flush_in_idle ? " from IDLE after a flush" : " from IDLE") :
            " from SEALED",
        setup.repeat_dumped
    );
  if (setup.fail_count != 0)
    text = $sformatf(
        "%s, %s programs fail %0d times (%s)",
        text,
        page_type_name(
            setup.fail_ptype
        ),
        setup.fail_count,
        setup.fail_mode.name()
    );
  return text;
endfunction

task automatic cut_config(cut_setup_t setup);
  default_config();
  cfg.generation = setup.generation;
  cfg.journal_start = setup.journal_start;
  cfg.journal_end = setup.journal_end;
  cfg.bitmap_len = setup.bitmap_len;
  pages_per_block = 8;
endtask

// Up to two data pages, a journal and a bitmap page each half the time, a
// generation before with a data page one time in three, an energy cut and
// a poisoned entry one time in four each, and a program failure in two
// trials of five. A repeat trial leaves G incomplete through an energy cut,
// a failed seal or a page not placed, a third of the time each. After an
// energy cut G + 1 gets the same energy or more, and after a failure there
// is no energy rule.
function automatic cut_setup_t random_cut_setup(bit [31:0] generation, bit [31:0] ring,
                                                bit repeat_dump);
  cut_setup_t setup;
  int types[$];
  int pick;
  setup.generation = generation;
  setup.repeat_dump = repeat_dump;
  setup.entries = repeat_dump ? test_stream.range(8, 1) : test_stream.range(8, 0);
  setup.journal_start = 0;
  setup.journal_end = 0;
  setup.bitmap_len = 0;
  setup.fail_ptype = 0;
  setup.fail_count = 0;
  setup.fail_mode = FAIL_ERASED;
  setup.dumped = -1;
  setup.poison = 0;
  setup.repeat_dumped = -1;
  setup.through_idle = 0;
  setup.flush_in_idle = 0;
  setup.first_incomplete = FIRST_ENERGY;
  setup.first_pick = 0;
  setup.first_mode = FAIL_ERASED;
  if (test_stream.range(1, 0) == 1) begin
    setup.journal_start = 1024 * test_stream.range(ring / 1024 - 1, 0);
    setup.journal_end = (setup.journal_start + 1024 * test_stream.range(16, 1) -
                         test_stream.range(1023, 0)) % ring;
  end
  if (test_stream.range(1, 0) == 1) setup.bitmap_len = 1024 * test_stream.range(16, 1);
  setup.previous_entries = (test_stream.range(2, 0) == 0) ? test_stream.range(4, 1) : 0;

  if (repeat_dump) begin
    pick = test_stream.range(5, 0);
    if (pick < 2) begin
      setup.dumped = test_stream.range(setup.entries - 1, 0);
      setup.repeat_dumped = test_stream.range(setup.entries, setup.dumped);
    end else begin
      setup.first_incomplete = (pick < 4) ? FIRST_SEAL : (pick == 4) ? FIRST_DATA : FIRST_TAG;
      setup.first_pick = test_stream.range(1, 0);
      setup.first_mode = fail_mode_e'(test_stream.range(2, 0));
    end
    setup.through_idle = test_stream.range(1, 0);
    setup.flush_in_idle = setup.through_idle && test_stream.range(1, 0) == 1;
  end else if (setup.entries != 0 && test_stream.range(3, 0) == 0) begin
    setup.dumped = test_stream.range(setup.entries - 1, 0);
  end
  if (setup.entries != 0 && test_stream.range(3, 0) == 0) setup.poison = 1;

  // failures hit the dump that is cut, so G + 1 in a repeat trial
  if (test_stream.range(4, 0) < 2) begin
    types = '{PT_SEAL, PT_SEAL, PT_TAG};
    if (!repeat_dump ? setup.entries != 0 :
        setup.first_incomplete == FIRST_ENERGY ? setup.repeat_dumped > setup.dumped :
        setup.first_incomplete == FIRST_DATA)
      types.push_back(PT_DATA);
    if (setup.journal_start != setup.journal_end) types.push_back(PT_JOURNAL);
    if (setup.bitmap_len != 0) types.push_back(PT_BITMAP);
    setup.fail_ptype = types[test_stream.range(types.size()-1, 0)];
    pick = test_stream.range(9, 0);
    setup.fail_count = (pick < 6) ? 1 : (pick < 9) ? test_stream.range(3, 2) : 4;
    setup.fail_mode = fail_mode_e'(test_stream.range(2, 0));
  end
  return setup;
endfunction

// The page of G that a failure leaves unplaced, or -1 for the seal
function automatic int first_failure_seq(cut_setup_t setup, model_dump first);
  case (setup.first_incomplete)
    FIRST_DATA: return first.first_seq + setup.first_pick % first.data_pages;
    FIRST_TAG: return first.n - first.tag_pages + setup.first_pick % first.tag_pages;
    default: return -1;
  endcase
endfunction

function automatic void mark_first_failure(cut_setup_t setup, model_dump first);
  if (setup.first_incomplete == FIRST_SEAL) first.seal_failed = 1;
  else if (setup.first_incomplete != FIRST_ENERGY)
    psb_model::mark_unplaced(first, first_failure_seq(setup, first));
endfunction

// Programs of the dump that a setup cuts: the model's pages and the failed
// attempts, of which at most three are retargeted
task automatic cut_programs(cut_setup_t setup, output int programs);
  model_entry_t entries[$];
  model_dump dump;
  cut_config(setup);
  for (int index = 0; index < setup.entries; index++)
    entries.push_back('{index, 0, 64'(index), index});
  cfg.force_count = setup.dumped >= 0;
  cfg.forced_count = setup.dumped;
  dump = psb_model::predict_dump(cfg, entries, dram_errors);
  if (setup.repeat_dump) begin
    mark_first_failure(setup, dump);
    cfg.forced_count = setup.repeat_dumped;
    dump = psb_model::predict_repeat(dump, cfg, entries, dram_errors);
  end
  programs = dump.n - dump.first_seq + 1 + ((setup.fail_count < 3) ? setup.fail_count : 3);
endtask

// One block of 8 pages on die 0 of every channel, for trials whose G loses
// blocks to four failed programs
task automatic load_wide_pool();
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      if (die == 0) begin
        u_apb.write(pool_block_addr(chan, die, 0), pool_first_block);
        pool_allowed[{4'(chan), 2'(die), 12'(pool_first_block)}] = 1;
      end
      u_apb.write(pool_count_addr(chan, die), (die == 0) ? 1 : 0);
    end
  end
  u_apb.write(pool_reserve_addr(0), 32'h8000_0000 | (0 << 16) | (1 << 12) | 900);
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (1 << 16) | (2 << 12) | 901);
  pool_allowed[{4'd0, 2'd1, 12'd900}] = 1;
  pool_allowed[{4'd1, 2'd2, 12'd901}] = 1;
  cfg.pool_pages = CHANNELS * pages_per_block;
endtask

// The generation before, complete, in blocks outside the pool
task automatic preload_cut_previous(int entries, ref scan_block_t list[$]);
  model_cfg_t previous;
  model_entry_t items[$];
  model_dump dump;
  previous = cfg;
  previous.generation = cfg.generation - 1;
  previous.journal_start = 0;
  previous.journal_end = 0;
  previous.journal_full = 0;
  previous.bitmap_len = 0;
  previous.energy_per_entry = 0;
  for (int index = 0; index < entries; index++)
    items.push_back('{index * 7 + 1, index % CLASSES, 64'(index) << 16, index});
  dump = psb_model::predict_dump(previous, items, dram_errors);
  foreach (dump.pages[seq]) begin
    beat_t beats[];
    bit [26:0] addr;
    addr = flash_addr(2, 3, 700 + seq / pages_per_block, seq % pages_per_block);
    dump.pages[seq].encode(beats);
    store.pages[addr] = beats;
    store_state[addr] = PS_PRELOADED;
    if (seq % pages_per_block == 0) list.push_back('{2, 3, 700 + seq / pages_per_block});
  end
endtask

function automatic void add_label(ref string labels[$], input string label);
  foreach (labels[index]) if (labels[index] == label) return;
  labels.push_back(label);
endfunction

function automatic void count_kind(string kind);
  cut_kinds[kind] = cut_kinds.exists(kind) ? cut_kinds[kind] + 1 : 1;
endfunction

// A page still in transfer has no header yet, so its type comes from its
// first beat, which differs between every page of the model's dump
function automatic string cut_page_type(model_dump dump, int prog);
  if (progs[prog].has_data && progs[prog].magic) return page_type_name(progs[prog].ptype);
  foreach (dump.pages[seq])
  if (seq >= dump.first_seq && dump.pages[seq].payload[0] == progs[prog].first_beat)
    return page_type_name(dump.pages[seq].ptype);
  return "unknown";
endfunction

function automatic bit cut_retarget_done(int prog, longint unsigned at, output int failures);
  bit done;
  done = 0;
  failures = 0;
  foreach (progs[index]) begin
    if (!progs[index].has_data || !progs[index].magic || progs[index].seq != progs[prog].seq ||
        progs[index].generation != progs[prog].generation)
      continue;
    if (!progs[index].done || progs[index].sts_cycle > at) continue;
    if (progs[index].fail) failures++;
    else done = 1;
  end
  return done;
endfunction

// Parts of the dump the cut at cycle at falls in, from the programs issued
// since the fault at cycle from and whether the seal interrupt came before
// the cut. Labels of a repeat dump carry the prefix.
function automatic string classify_cut(model_dump dump, longint unsigned at, bit interrupt,
                                       longint unsigned from, string prefix);
  string labels[$];
  string text;
  bit seen_page;
  bit sealed;
  int seal_fails;

  seen_page = 0;
  sealed = 0;
  seal_fails = 0;
  foreach (progs[index]) begin
    string kind;
    bit completed;
    bit streaming;
    int failures;
    if (progs[index].cmd_cycle < from) continue;
    if (progs[index].first_beat_cycle == 0 || progs[index].first_beat_cycle > at) continue;
    seen_page = 1;
    kind = cut_page_type(dump, index);
    completed = progs[index].done && progs[index].sts_cycle <= at;
    streaming = !progs[index].has_data || progs[index].data_cycle > at;
    if (streaming) add_label(labels, {prefix, kind, " page in transfer"});
    else if (!completed) add_label(labels, {prefix, kind, " page programming"});
    if (kind == "seal") begin
      if (completed && !progs[index].fail) sealed = 1;
      if (completed && progs[index].fail) seal_fails++;
    end else if (completed && progs[index].fail) begin
      if (!cut_retarget_done(index, at, failures) && failures < 4)
        add_label(labels, {prefix, "retarget pending"});
    end
  end

  if (!seen_page) add_label(labels, {prefix, "fault to the first page"});
  if (sealed) add_label(labels, {prefix, "after the seal"});
  else if (seal_fails >= 4 || interrupt) add_label(labels, {prefix, "after the seal failed"});
  else if (seal_fails > 0) add_label(labels, {prefix, "between seal copies"});
  if (labels.size() == 0) add_label(labels, {prefix, "between pages"});
  text = "";
  foreach (labels[index]) begin
    cut_regions[labels[index]] = cut_regions.exists(labels[index]) ?
        cut_regions[labels[index]] + 1 : 1;
    text = (index == 0) ? labels[index] : {text, ", ", labels[index]};
  end
  return text;
endfunction

// Pages of the cut dump that were programmed in full, against the model
function automatic void compare_cut_pages(model_dump dump);
  bit [26:0] by_seq[int][$];
  find_pages(dump.generation, by_seq);
  foreach (by_seq[seq]) begin
    if (seq < dump.first_seq || seq > dump.n) begin
      tb_error($sformatf("page %0d of generation %0d outside its own pages %0d to %0d", seq,
                         dump.generation, dump.first_seq, dump.n));
      continue;
    end
    foreach (by_seq[seq][copy]) begin
      if (seq == dump.n) begin
        tb_check::unplaced_crcs_from_flash(dump, by_seq[seq][copy]);
        tb_check::check_seal_entries(dump, by_seq[seq][copy]);
      end else begin
        void'(tb_check::compare_page(dump.pages[seq], by_seq[seq][copy]));
      end
    end
  end
endfunction

// The dump that a trial with program failures should have written. A
// failed program abandons its block, and on the small pool of the trials
// that can leave no room for a data or journal page that the model, which
// counts pool pages without failures, still issues. The page headers on
// the channels show how many were issued (the first journal, bitmap, tag
// or seal page follows the last data page, and so on), and the model
// predicts the dump again with that many. Once the seal is on flash every
// page below it has completed or was given up, so an own page with no
// good copy was not placed.
function automatic model_dump cut_expected(model_dump dump, model_dump first,
                                           ref model_entry_t entries[$], input model_cfg_t used,
                                           input longint unsigned from);
  model_dump expected;
  bit [26:0] by_seq[int][$];
  int first_tail;
  int first_after_journal;
  int data_pages;
  int journal_pages;

  first_tail = -1;
  first_after_journal = -1;
  foreach (progs[index]) begin
    int seq;
    if (progs[index].cmd_cycle < from || !progs[index].has_data || !progs[index].magic ||
        progs[index].generation != dump.generation)
      continue;
    seq = progs[index].seq;
    if (progs[index].ptype != PT_DATA && (first_tail < 0 || seq < first_tail)) first_tail = seq;
    if (progs[index].ptype inside {PT_BITMAP, PT_TAG, PT_SEAL} &&
        (first_after_journal < 0 || seq < first_after_journal))
      first_after_journal = seq;
  end
  data_pages = dump.data_pages;
  journal_pages = dump.journal_pages;
  if (first_tail >= 0 && first_tail - dump.first_seq < data_pages)
    data_pages = first_tail - dump.first_seq;
  if (first_after_journal >= 0 && first_after_journal - dump.first_seq - data_pages < journal_pages)
    journal_pages = first_after_journal - dump.first_seq - data_pages;
  if (data_pages < 0) data_pages = 0;
  if (journal_pages < 0) journal_pages = 0;

  expected = dump;
  if (data_pages != dump.data_pages || journal_pages != dump.journal_pages) begin
    if (data_pages != dump.data_pages) begin
      used.force_count = 1;
      used.forced_count = SLOTS * data_pages;
    end
    used.limit_journal = 1;
    used.journal_limit = journal_pages;
    expected = (first == null) ? psb_model::predict_dump(used, entries, dram_errors) :
        psb_model::predict_repeat(first, used, entries, dram_errors);
    count_kind("program failures that left no room for a data or journal page");
    $display("[%0d] %0d of %0d data pages and %0d of %0d journal pages issued", cycle,
             data_pages, dump.data_pages, journal_pages, dump.journal_pages);
  end

  find_pages(expected.generation, by_seq);
  if (by_seq.exists(expected.n)) begin
    bit unplaced;
    unplaced = 0;
    for (int seq = expected.first_seq; seq < expected.n; seq++) begin
      if (by_seq.exists(seq)) continue;
      psb_model::mark_unplaced(expected, seq);
      unplaced = 1;
    end
    if (unplaced) count_kind("program failures that left a page not placed before the seal");
  end
  return expected;
endfunction

// Resume's result, generation, pages, counters, manifest and RETRY_FAIL
// against the model. The block was reset before the RESUME, so the event
// count holds this RESUME's pulses only.
task automatic compare_resume(model_resume expected, output int misses, output string seen);
  bit [31:0] value;
  bit [31:0] word;
  misses = 0;
  seen   = "";
  u_apb.read(REG_EVENT_COUNT0 + 16'(4 * EV_RETRY_FAIL), value);
  if (value != 32'(expected.retry_fail)) begin
    misses++;
    seen = $sformatf("%s RETRY_FAIL count %0d (model %0d)", seen, value, expected.retry_fail);
  end
  u_apb.read(REG_RESUME_STATUS, value);
  if (value[1:0] != 2'(expected.result) || value[2] != expected.fell_back ||
      (expected.result == 1 && value[7:4] != 4'(expected.seal_copies))) begin
    misses++;
    seen = $sformatf(
        "%s status %h (model result %0d, fell back %0d, %0d copies)",
        seen,
        value,
        expected.result,
        expected.fell_back,
        expected.seal_copies
    );
  end
  if (expected.result == 1) begin
    u_apb.read(REG_RESUME_GENERATION, value);
    if (value != expected.generation) begin
      misses++;
      seen = $sformatf("%s generation %0d (model %0d)", seen, value, expected.generation);
    end
  end
  u_apb.read(REG_RESUME_NEWEST, value);
  if (value != expected.newest) begin
    misses++;
    seen = $sformatf("%s newest generation %0d (model %0d)", seen, value, expected.newest);
  end
  u_apb.read(REG_RESUME_PAGES, value);
  if (value != (expected.result == 1 ? expected.pages : 0)) begin
    misses++;
    seen = $sformatf("%s pages %0d (model %0d)", seen, value, expected.pages);
  end
  for (int counter = 0; counter < checked_counters(); counter++) begin
    u_apb.read(resume_counter_addr(counter), value);
    if (value != expected.counter[counter]) begin
      misses++;
      seen = $sformatf("%s counter %0d %0d (model %0d)", seen, counter, value,
                       expected.counter[counter]);
    end
  end
  for (int page = 0; page < expected.pages + 2; page++) begin
    word = expected.manifest_word(page);
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_MANIFEST + page)), value);
    if (value != word) begin
      misses++;
      seen = $sformatf("%s manifest %0d %h (model %h)", seen, page, value, word);
    end
    word = expected.level_word(page);
    u_apb.read(SCAN_BASE + 16'(4 * (WINDOW_LEVEL + page)), value);
    if (value != word) begin
      misses++;
      seen = $sformatf("%s level word %0d %h (model %h)", seen, page, value, word);
    end
  end
endtask

// G of a repeat trial: its own dump to the seal, checked against the model,
// then power back, the move to IDLE when the setup asks for it and the
// energy for G + 1. Returns the model's G + 1 for the entries listed then.
task automatic repeat_first_dump(cut_setup_t setup, model_dump first, ref model_entry_t entries[$],
                                 output model_dump second, inout string stalled);
  longint unsigned start;
  bit [31:0] value;
  bit [31:0] energy;

  start = cycle;
  u_pmic.power_fail(2'b01);
  while (!irq && cycle - start < 400000) @(posedge clk);
  if (!irq) begin
    stalled = {stalled, " G not sealed in 400000 cycles"};
  end else begin
    u_apb.read(REG_IRQ_STATUS, value);
    if (value[11:10] != (first.seal_failed ? 2'b10 : 2'b01))
      stalled = {stalled, $sformatf(" G gave IRQ_STATUS %h", value)};
    u_apb.write(REG_IRQ_STATUS, 32'h0000_0C00);
    wait_cycles(4);
    tb_check::check_dump(first);
    check_dump_registers(first);
    expect_incomplete(1, "G of the repeat trial");
  end

  power_return();
  if (setup.through_idle) begin
    release_block();
    reopen_checks();
    if (setup.flush_in_idle) begin
      int entry;
      entry = entries[test_stream.range(entries.size() - 1, 0)].entry;
      u_host.flush(FLUSH_START, entry);
      u_host.flush(FLUSH_DONE, entry);
      u_host.wait_idle();
    end
  end

  // The filter would settle from above on a lower level, so G + 1 gets a
  // higher level or keeps the one of G
  if (setup.repeat_dumped > setup.dumped) begin
    settle_energy(level_for_count(setup.repeat_dumped), energy);
    cfg.energy = energy;
  end
  u_host.listed(entries);
  second = psb_model::predict_repeat(first, cfg, entries, dram_errors);
  if (psb_model::repeat_on_fault(first) != RP_REPEAT || second.refused)
    stalled = {stalled, " the model starts no repeat dump after G"};
endtask

// One trial. The block stays up from the RESUME of the trial before, so
// only the first trial of a run waits for a reset and the wcq sweep.
task automatic power_cut_trial(int trial, cut_setup_t setup, cut_point_t cut,
                               output cut_result_t result);
  int used[$];
  model_entry_t entries[$];
  model_dump dump;
  model_dump first;
  model_cfg_t used_cfg;
  model_resume expected;
  scan_block_t list[$];
  longint unsigned start;
  longint unsigned fault_start;
  longint unsigned cut_cycle;
  string regions;
  string seen;
  string stalled;
  string prefix;
  bit [31:0] value;
  bit [31:0] energy;
  int errors_before;

  // fresh flash, program records and DRAM
  erase_all();
  progs.delete();
  seal_progs.delete();
  seal_data.delete();
  programs_outstanding = 0;
  fail_rules.delete();
  dram_errors.delete();
  cut_config(setup);
  if (!cut_block_up) begin
    bring_up();
    cut_block_up = 1;
  end
  if (setup.dumped >= 0) begin
    settle_energy(CUT_LEVEL, energy);
    reserve_for(setup.dumped, energy, CUT_ENERGY_PER_ENTRY);
  end
  write_config();
  if (setup.repeat_dump && setup.first_incomplete != FIRST_ENERGY) load_wide_pool();
  else load_min_pool();
  u_apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  preload_cut_previous(setup.previous_entries, list);
  foreach (pool_allowed[key])
    list.push_back('{int'(key[17:14]), int'(key[13:12]), int'(key[11:0])});
  for (int index = list.size() - 1; index > 0; index--) begin
    int other;
    scan_block_t swap;
    other = int'(test_stream.range(index, 0));
    swap = list[index];
    list[index] = list[other];
    list[other] = swap;
  end
  wait_sweep();
  arm();

  write_entries(setup.entries, -1, used);
  u_host.wait_idle();
  if (setup.poison) begin
    bit [39:0] base;
    base = cfg.cache_base + 40'(used[test_stream.range(used.size() - 1, 0)]) * SLOT_BYTES +
        40'(8 * test_stream.range(SLOT_BEATS - 1, 0));
    dram_errors.push_back('{base, base + 7});
  end
  u_host.listed(entries);
  dump = psb_model::predict_dump(cfg, entries, dram_errors);

  // A dump or a scan that never ends is a miss, and after a scan that
  // never ends the next trial starts from a reset. So is a check of G or
  // of a page programmed before the cut that fails.
  result = '{default: 0};
  stalled = "";
  prefix = "";
  errors_before = errors;
  first = null;
  if (setup.repeat_dump) begin
    first = dump;
    prefix = "repeat ";
    mark_first_failure(setup, first);
    if (setup.first_incomplete != FIRST_ENERGY)
      fail_rules.push_back('{first.generation, first_failure_seq(setup, first),
                             setup.first_incomplete == FIRST_SEAL ? PT_SEAL :
                             setup.first_incomplete == FIRST_DATA ? PT_DATA : PT_TAG, 4,
                             setup.first_mode});
    repeat_first_dump(setup, first, entries, dump, stalled);
    fail_rules.delete();
  end
  used_cfg = cfg;
  if (setup.fail_count != 0)
    fail_rules.push_back('{dump.generation, -1, setup.fail_ptype, setup.fail_count, setup.fail_mode
                         });

  start = cycle;
  fault_start = start;
  u_pmic.power_fail(2'b01);
  if (cut.anchor == CUT_AFTER_SEAL) begin
    while (!irq && cycle - start < 400000) @(posedge clk);
    if (irq) result.sealed_after = cycle - start;
    else stalled = {stalled, " no seal interrupt in 400000 cycles"};
    wait_cycles(int'(cut.cycles));
  end else begin
    while (cycle < start + cut.cycles) begin
      @(posedge clk);
      if (irq && result.sealed_after == 0) result.sealed_after = cycle - start;
    end
  end

  // Tear and reset at one edge. The voltage goes back to the level of
  // the next trial here, so that VFILT rises to it from its reset value.
  cut_cycle = cycle;
  u_host.drop_queues();
  tear_request = 1;
  rst_n <= 0;
  u_pmic.voltage(CUT_LEVEL);
  wait_cycles(3);
  tear_request = 0;
  foreach (tear_done[chan]) tear_done[chan] = 0;
  regions = classify_cut(dump, cut_cycle, result.sealed_after != 0, fault_start, prefix);
  foreach (progs[index]) begin
    if (progs[index].cmd_cycle < fault_start || progs[index].first_beat_cycle == 0) continue;
    if (result.programs == 0 || progs[index].first_beat_cycle - start < result.first_beat_after)
      result.first_beat_after = progs[index].first_beat_cycle - start;
    result.programs++;
  end
  if (setup.fail_count == 0) compare_cut_pages(dump);
  else compare_cut_pages(cut_expected(dump, first, entries, used_cfg, fault_start));

  // RESUME goes ahead during the wcq sweep, which only ARM waits for
  u_pmic.power_up();
  reset_block();
  wait_status(STATUS_PWR_OK, STATUS_PWR_OK, 1000);
  if (cut_drift) drift_cut_blocks(list);
  load_scan(list);
  expected = psb_model::predict_resume(store, list, resume_config());
  start_resume();
  start = cycle;
  do begin
    wait_cycles(20);
    u_apb.read(REG_STATUS, value);
  end while ((value & (32'hF | STATUS_RESUME_BUSY)) != 0 && cycle - start < 600000);
  if ((value & (32'hF | STATUS_RESUME_BUSY)) != 0) begin
    stalled = {stalled, $sformatf(" STATUS %h 600000 cycles after RESUME", value)};
    cut_block_up = 0;
  end
  compare_resume(expected, result.misses, seen);
  if (errors != errors_before) begin
    result.misses++;
    seen = $sformatf("%s %0d errors against the model before RESUME", seen, errors - errors_before);
  end
  if (stalled != "") begin
    result.misses++;
    seen = {stalled, seen};
  end
  if (result.misses != 0 || $test$plusargs("cut_trace")) begin
    foreach (progs[index]) begin
      if (progs[index].first_beat_cycle == 0) continue;
      $display("- program %0d: %s, %s page %0d of generation %0d, first beat %0d, last beat %0d, status %0d%s",
               index, addr_text(progs[index].addr), cut_page_type(dump, index), progs[index].seq,
               progs[index].generation, longint'(progs[index].first_beat_cycle - fault_start),
               progs[index].has_data ? longint'(progs[index].data_cycle - fault_start) : -1,
               progs[index].done ? longint'(progs[index].sts_cycle - fault_start) : -1,
               progs[index].fail ? ", failed" : "");
    end
  end
  u_apb.read(REG_RESUME_STATUS, value);
  $display("[%0d] trial %0d: %s, cut %0d cycles after the %s (%s), %s, resume status %h", cycle,
           trial, cut_setup_text(setup), cut.cycles,
           cut.anchor == CUT_AFTER_SEAL ? "seal" : "line dropped", regions,
           result.sealed_after != 0 ? $sformatf("interrupt %0d cycles after the line dropped",
                                                result.sealed_after) : "no interrupt", value);
  if (result.misses != 0)
    $display(
        "[%0d] miss: trial %0d, seed %0d, %s, cut %0d cycles after the %s (%s):%s",
        cycle,
        trial,
        cut_seed,
        cut_setup_text(
            setup
        ),
        cut.cycles,
        cut.anchor == CUT_AFTER_SEAL ? "seal" : "line dropped",
        regions,
        seen
    );
endtask

task automatic test_power_cut();
  int first;
  int trials;
  int max_misses;
  int agreed;
  int programs;
  int kind;
  cut_setup_t setup;
  cut_point_t cut;
  cut_result_t result;
  longint unsigned lead_cycles[2];
  int lead_runs[2];
  longint unsigned program_cycles[2];
  int sealed_programs[2];
  longint unsigned seal_cycles[int];
  int seal_runs[int];
  longint unsigned span;

  if (!$value$plusargs("first_trial=%d", first)) first = 0;
  if (!$value$plusargs("trials=%d", trials)) trials = 20;
  if (!$value$plusargs("max_misses=%d", max_misses)) max_misses = 0;
  cut_seed = run_seed();
  cut_drift = $test$plusargs("retry_drift");
  $display("power_cut: seed %0d, trials %0d on from %0d%s", cut_seed, trials, first,
           cut_drift ? ", retry on with drifted blocks" : "");
  flash_prog_time   = 400;
  flash_prog_jitter = 100;
  default_config();
  u_pmic.voltage(CUT_LEVEL);

  // The first trial of each kind runs to the seal. The cycles from the line
  // drop to the seal, kept by kind and program count, set the range of the
  // later cuts, which fall anywhere from the line drop to an eighth past
  // the seal, or one in twenty after the seal interrupt. A program count
  // not seen yet takes the cycles to the first page plus the mean cycles a
  // program. Every trial takes a new generation two above the last, because
  // ARM wants one above any that the last RESUME saw and a repeat trial
  // uses two. Trial numbers one above a multiple of three are repeat trials
  // (kind 1), so every run of three trials or more has some.
  agreed = 0;
  foreach (lead_cycles[index]) begin
    lead_cycles[index] = 0;
    lead_runs[index] = 0;
    program_cycles[index] = 0;
    sealed_programs[index] = 0;
  end
  for (int trial = first; trial < first + trials; trial++) begin
    kind = (trial % 3 == 1) ? 1 : 0;
    setup = random_cut_setup(10 + 2 * (trial - first), cfg.journal_size, kind == 1);
    cut_programs(setup, programs);
    if (sealed_programs[kind] == 0 || test_stream.range(19, 0) == 0) begin
      cut = '{CUT_AFTER_SEAL, test_stream.range(400, 0)};
    end else begin
      if (seal_runs.exists(1000 * kind + programs))
        span = seal_cycles[1000*kind+programs] / seal_runs[1000*kind+programs];
      else
        span = lead_cycles[kind] / lead_runs[kind] +
            longint'(programs) * program_cycles[kind] / sealed_programs[kind];
      cut = '{CUT_AFTER_DROP, 1 + test_stream.range(int'(span + span / 8), 0)};
    end
    if (setup.repeat_dump) count_kind(setup.through_idle ? "a repeat dump from IDLE" :
                                                           "a repeat dump from SEALED");
    if (setup.dumped >= 0 && !setup.repeat_dump) count_kind("an energy cut");
    if (setup.repeat_dump && setup.first_incomplete == FIRST_SEAL)
      count_kind("a repeat dump after a failed seal");
    if (setup.repeat_dump && setup.first_incomplete inside {FIRST_DATA, FIRST_TAG})
      count_kind("a repeat dump after a page not placed");
    if (setup.poison) count_kind("a poisoned entry");
    if (setup.fail_count != 0) count_kind($sformatf("%s program failures",
                                                    page_type_name(setup.fail_ptype)));
    power_cut_trial(trial, setup, cut, result);
    if (result.misses == 0) agreed++;
    if (result.programs != 0) begin
      lead_cycles[kind] += result.first_beat_after;
      lead_runs[kind]++;
    end
    if (result.sealed_after != 0 && result.programs != 0) begin
      seal_cycles[1000*kind+programs] =
          (seal_runs.exists(1000 * kind + programs) ? seal_cycles[1000*kind+programs] : 0) +
          result.sealed_after;
      seal_runs[1000*kind+programs] =
          (seal_runs.exists(1000 * kind + programs) ? seal_runs[1000*kind+programs] : 0) + 1;
      program_cycles[kind] += result.sealed_after - result.first_beat_after;
      sealed_programs[kind] += result.programs;
    end
  end

  foreach (seal_runs[key])
    $display(
        "power_cut: %s of %0d programs sealed %0d cycles after the line dropped (%0d runs)",
        key >= 1000 ? "repeat dumps" : "dumps",
        key % 1000,
        seal_cycles[key] / seal_runs[key],
        seal_runs[key]
    );
  foreach (cut_kinds[name]) $display("power_cut: setups with %s: %0d", name, cut_kinds[name]);
  foreach (cut_regions[name]) $display("power_cut: cuts in %s: %0d", name, cut_regions[name]);
  $display("power_cut: trials %0d to %0d, %0d of %0d agree with the model", first,
           first + trials - 1, agreed, trials);
  if (trials - agreed > max_misses)
    tb_error($sformatf("%0d misses, at most %0d allowed", trials - agreed, max_misses));
endtask
