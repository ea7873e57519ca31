// Full-size dump and its resume, large build

// Flash read time of the slower resume run: 8,000 cycles, 25 us at 320 MHz,
// close to an SLC page read
localparam int SLC_READ_TIME = 8000;
localparam real CLOCK_MHZ = 320.0;

// Full cache and a 2 MiB journal tail on 16 channels x 4 dies at 5.12 GB/s,
// sealed within 2.6 million cycles of the qualified fault and checked
// against the model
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
  wait_irq(4000000);
  cycles = cycle - start;
  $display(
      "%s: %0d entries and a %0d KiB journal tail sealed %0d cycles after the qualified fault (target 2600000)",
      test_name, entries.size(), (cfg.journal_end - cfg.journal_start) / 1024, cycles);
  if (cycles > 2_600_000) tb_error($sformatf("dump took %0d cycles, above 2,600,000", cycles));
  u_apb.expect_read(REG_STATUS, 32'h9, 32'hF);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h400, 32'hC00);
  check_against_model(entries, dump);
endtask

task automatic test_measure_dump();
  model_entry_t entries[$];
  model_dump dump;
  full_size_dump(entries, dump);
endtask

// Resume boundaries at the flash ports: the first read after RESUME (pass 1
// starts) and the first full read (the seal check starts). Pass 1 counts
// its trailer reads on the way.
bit resume_ports_on;
longint unsigned resume_first_read;
longint unsigned resume_first_full;
int pass1_trailer_reads;

always @(posedge clk) begin
  if (rst_n && resume_ports_on) begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (fc_cmd_valid[chan] && fc_cmd_ready[chan] && fc_cmd[chan].op != FOP_PROGRAM) begin
        if (resume_first_read == 0) resume_first_read = cycle;
        if (fc_cmd[chan].op == FOP_READ_PAGE && resume_first_full == 0) resume_first_full = cycle;
        if (fc_cmd[chan].op == FOP_READ_TRAILER && resume_first_full == 0) pass1_trailer_reads++;
      end
    end
  end
end

// Trailer reads of one walk over the scan list, which ends each block at
// its first erased page
function automatic int walk_trailer_reads(scan_block_t list[$]);
  int reads;
  reads = 0;
  foreach (list[index]) begin
    int page;
    page = 0;
    while (page < pages_per_block) begin
      if (!store.pages.exists(
              flash_addr(list[index].chan, list[index].die, list[index].block, page)
          ))
        break;
      page++;
    end
    reads += (page < pages_per_block) ? page + 1 : page;
  end
  return reads;
endfunction

function automatic string cycles_text(longint unsigned cycles);
  return $sformatf("%0d cycles (%.3f ms)", cycles, real'(cycles) / CLOCK_MHZ / 1000.0);
endfunction

// The full-size dump, a power cut after its seal and a RESUME over the pool
// with the flash read time given. Result, manifest and counters must match
// the model, and pass 2 must end within its bound, since the channels take
// every command at once, offer each status as soon as the read time allows
// and never pause their read beats.
task automatic measure_resume(int read_time);
  model_entry_t entries[$];
  model_dump dump;
  model_resume expected;
  log_record_t seen[$];
  int torn;
  int trailers;
  longint unsigned start;
  longint unsigned done_at;
  longint unsigned pass1;
  longint unsigned seal_check;
  longint unsigned pass2;
  longint unsigned bound;
  longint unsigned one_decoder;

  full_size_dump(entries, dump);

  // power cut after the seal
  u_host.drop_queues();
  tear_request = 1;
  rst_n <= 0;
  wait_cycles(3);
  tear_request = 0;
  foreach (tear_done[chan]) tear_done[chan] = 0;
  torn = 0;
  foreach (store_state[addr]) if (store_state[addr] != PS_PROGRAMMED) torn++;
  if (torn != 0) tb_error($sformatf("%0d pages torn or failed by a cut after the seal", torn));

  flash_read_time = read_time;
  scan.delete();
  pool_scan(scan);
  restart_for_resume(scan);
  drain_log(seen);
  expected = psb_model::predict_resume(store, scan, resume_config());
  if (expected.result != 1 || expected.fell_back || expected.pages != dump.n + 1)
    tb_error($sformatf(
             "the model gives result %0d, fell back %0d, %0d pages, where the dump has %0d",
             expected.result,
             expected.fell_back,
             expected.pages,
             dump.n + 1
             ));
  trailers = walk_trailer_reads(scan);

  clear_pass2_watch();
  resume_first_read = 0;
  resume_first_full = 0;
  pass1_trailer_reads = 0;
  resume_ports_on = 1;
  start = cycle;
  start_resume();
  wait_resume_end(int'(timeout));
  resume_ports_on = 0;

  // boundaries at the ports and the RESUME_DONE timestamp
  drain_log(seen);
  done_at = 0;
  foreach (seen[index])
    if (seen[index].code == EV_RESUME_DONE) done_at = reset_end_cycle + seen[index].stamp;
  if (done_at == 0 || resume_first_read == 0 || resume_first_full < resume_first_read ||
      pass2_first_trailer < resume_first_full || done_at < pass2_first_trailer)
    tb_fail($sformatf(
            "resume boundaries not found: first read %0d, first full read %0d, pass 2 from %0d, RESUME_DONE %0d",
            resume_first_read,
            resume_first_full,
            pass2_first_trailer,
            done_at
            ));
  pass1 = resume_first_full - resume_first_read;
  seal_check = pass2_first_trailer - resume_first_full;
  pass2 = done_at - pass2_first_trailer;

  $display("%s: flash read time %0d cycles (%.2f us), %0d scan list entries of %0d pages",
           test_name, read_time, real'(read_time) / CLOCK_MHZ, scan.size(), pages_per_block);
  $display(
      "%s: pass 1 %s for %0d trailer reads, from its first read command to the first full read",
      test_name, cycles_text(pass1), pass1_trailer_reads);
  $display("%s: seal check %s, from the first full read to the first trailer read of pass 2",
           test_name, cycles_text(seal_check));
  $display(
      "%s: pass 2 %s for %0d trailer reads and %0d pages, from its first trailer read to RESUME_DONE",
      test_name, cycles_text(pass2), pass2_trailer_reads, pass2_full_reads);
  $display("%s: RESUME to RESUME_DONE %s", test_name, cycles_text(done_at - start));
  for (int decoder = 0; decoder < RESUME_DECODERS; decoder++)
    $display(
        "%s: decoder %0d took %0d page reads of pass 2, busy %.1f%% of it",
        test_name,
        decoder,
        pass2_page_reads[decoder],
        pass2_cycles == 0 ? 0.0 : 100.0 * real'(pass2_open_cycles[decoder]) / real'(pass2_cycles)
    );
  $display(
      "%s: longest wait of a free decoder with a page on a free channel %0d cycles (limit %0d), %0d waits for an earlier copy",
      test_name, decoder_idle_most, DECODER_IDLE_LIMIT, copy_waits);

  // one decoder takes every page at its input, two beats a cycle
  one_decoder = longint'(dump.n) * 2 * PAGE_BEATS;
  $display("%s: one decoder's input alone needs %s for the %0d pages, pass 2 took %.2f times that",
           test_name, cycles_text(one_decoder), dump.n, real'(pass2) / real'(one_decoder));

  // the bound of pass 2, with the reads the walk over the store gives
  if (pass2_trailer_reads != trailers || pass2_full_reads != dump.n)
    tb_error($sformatf(
             "pass 2 read %0d trailers and %0d pages in full, the scan list and the dump give %0d and %0d",
             pass2_trailer_reads,
             pass2_full_reads,
             trailers,
             dump.n
             ));
  if (pass1_trailer_reads != trailers)
    tb_error($sformatf(
             "pass 1 read %0d trailers, the scan list gives %0d", pass1_trailer_reads, trailers));
  bound = pass2_bound(trailers, dump.n, read_time + FLASH_READ_EXTRA);
  $display("%s: pass 2 bound %s (R = %0d), measured %0d (%.3f of the bound)", test_name,
           cycles_text(bound), read_time + FLASH_READ_EXTRA, pass2, real'(pass2) / real'(bound));
  if (pass2 > bound) tb_error("pass 2 took longer than its bound");

  $display("%s: resume counters from the model: %p", test_name, expected.counter);
  check_resume(expected);
  check_resume_word(expected);
endtask

task automatic test_measure_resume();
  measure_resume(40);
endtask

task automatic test_measure_resume_slc();
  measure_resume(SLC_READ_TIME);
endtask
