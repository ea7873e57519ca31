// Full-size dump and its resume

// RESUME to RESUME_DONE target of the large build
localparam longint unsigned RESUME_TARGET = 6_400_000;

// Full cache and a 2 MiB journal tail on every channel and die, checked
// against the model. The large build at 5.12 GB/s must seal within 2.6
// million cycles of the qualified fault.
task automatic full_size_dump(output model_entry_t entries[$], output model_dump dump);
  int used[$];
  longint unsigned cycles;
  longint unsigned start;

  default_config();
  cfg.journal_size = 32'h0040_0000;
  cfg.journal_start = 32'h0010_0000;
  cfg.journal_end = 32'h0030_0000;
  cfg.bitmap_len = 65536;
  pages_per_block = 64;
  pool_blocks = 1;
  flash_prog_time = 66000;
  flash_prog_jitter = 200;
  flash_read_time = 40;
  dram_latency_min = 600;
  dram_latency_max = 600;
  backpressure(0);
  start_armed();

  for (int batch = 0; batch < ENTRIES / 256; batch++) begin
    write_entries(256, batch % CLASSES, used);
    u_host.wait_idle();
  end
  u_host.listed(entries);
  if (entries.size() != ENTRIES)
    tb_error($sformatf("%0d of %0d entries listed", entries.size(), ENTRIES));

  start = cycle;
  u_pmic.power_fail(2'b01);
  while (!fault_seen) @(posedge clk);
  start = fault_cycle;
  wait_irq(8000000);
  cycles = cycle - start;
  $display("%s: %0d entries and a %0d KiB journal tail sealed %0d cycles after the qualified fault",
           test_name, entries.size(), (cfg.journal_end - cfg.journal_start) / 1024, cycles);
`ifdef PSB_LARGE
  if (cycles > 2_600_000) tb_error($sformatf("dump took %0d cycles, above 2,600,000", cycles));
`endif
  u_apb.expect_read(REG_STATUS, 32'h9, 32'hF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'hC00);
  check_against_model(entries, dump);
endtask

task automatic test_measure_dump();
  model_entry_t entries[$];
  model_dump dump;
  full_size_dump(entries, dump);
endtask

// The full-size dump followed by a power cut after its seal
task automatic full_size_cut(output model_dump dump);
  model_entry_t entries[$];
  int torn;
  full_size_dump(entries, dump);
  u_host.drop_queues();
  tear_request = 1;
  rst_n <= 0;
  wait_cycles(3);
  tear_request = 0;
  foreach (tear_done[chan]) tear_done[chan] = 0;
  torn = 0;
  foreach (store_state[addr]) if (store_state[addr] != PS_PROGRAMMED) torn++;
  if (torn != 0) tb_error($sformatf("%0d pages torn or failed by a cut after the seal", torn));
endtask

// The pool die by die, then the two reserve blocks
function automatic void measure_scan(ref scan_block_t list[$]);
  list.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      for (int k = 0; k < pool_blocks; k++) list.push_back('{chan, die, pool_first_block + k});
    end
  end
  list.push_back('{0, 1, 900});
  list.push_back('{1, 2, 901});
endfunction

// One RESUME of the full-size dump: the model, the pass bounds and, in the
// large build, the RESUME to RESUME_DONE target
task automatic measure_run(model_dump dump, scan_block_t list[$], string label);
  model_resume expected;
  longint unsigned total;
  walk_load_scan(list);
  walk_resume(list, label, expected, 20_000_000);
  if (expected.result != 1 || expected.fell_back || expected.pages != dump.n + 1)
    tb_error($sformatf(
             "%s: the model gives result %0d, fell back %0d, %0d pages, where the dump has %0d",
             label,
             expected.result,
             expected.fell_back,
             expected.pages,
             dump.n + 1
             ));
  total = walk_done_at - walk_start_cycle;
  $display("%s: flash read time %0d cycles, %0d scan list entries of %0d pages", label,
           flash_read_time, list.size(), pages_per_block);
  $display("%s: seal check %s", label, cycles_ms(walk_end(1) - walk_begin(1)));
  walk_check_bounds(expected, label, 1);
`ifdef PSB_LARGE
  $display("%s: RESUME to RESUME_DONE %s, target %0d", label, cycles_ms(total), RESUME_TARGET);
  if (total > RESUME_TARGET)
    tb_error($sformatf("%s: resume took %0d cycles, above %0d", label, total, RESUME_TARGET));
`else
  $display("%s: RESUME to RESUME_DONE %s, one decoder", label, cycles_ms(total));
`endif
endtask

task automatic measure_resume(int read_time);
  model_dump   dump;
  scan_block_t list [$];
  full_size_cut(dump);
  flash_read_time = read_time;
  measure_scan(list);
  walk_restart(list);
  measure_run(dump, list, $sformatf("%s, read time %0d", test_name, read_time));
endtask

task automatic test_measure_resume();
  measure_resume(40);
endtask

task automatic test_measure_resume_slc();
  measure_resume(WALK_SLC_READ_TIME);
endtask

task automatic test_measure_resume_small();
  measure_resume(WALK_SLC_READ_TIME);
endtask

// The pool blocks die by die and then shuffled, at 8,000 cycles
task automatic test_measure_resume_order();
  model_dump dump;
  scan_block_t list[$];
  scan_block_t shuffled[$];
  int order[$];
  full_size_cut(dump);
  flash_read_time = WALK_SLC_READ_TIME;
  measure_scan(list);
  walk_restart(list);
  measure_run(dump, list, "die by die");
  foreach (list[index]) order.push_back(index);
  test_stream.shuffle(order);
  foreach (order[index]) shuffled.push_back(list[order[index]]);
  measure_run(dump, shuffled, "shuffled");
endtask
