// Encoder lane testbench, checked against galois page vectors
`timescale 1ns / 1ps

module tb_psb_bchenc;
  import psb_pkg::*;

  localparam int MAX_VECTORS = 16;
  localparam int MAX_REPORTS = 20;
  localparam int WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic job_valid = 1'b0;
  logic job_ready;
  page_hdr_t job_hdr = '0;
  logic pl_valid = 1'b0;
  logic pl_ready;
  logic [63:0] pl_data = '0;
  logic pl_poison = 1'b0;
  logic pg_valid;
  logic pg_ready = 1'b0;
  logic [63:0] pg_data;
  logic pg_last;
  logic [31:0] pg_crc;
  logic [3:0] pg_poison;

  always #5 clk = ~clk;

  psb_bchenc dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job_valid(job_valid),
      .o_job_ready(job_ready),
      .i_job_hdr(job_hdr),
      .i_pl_valid(pl_valid),
      .o_pl_ready(pl_ready),
      .i_pl_data(pl_data),
      .i_pl_poison(pl_poison),
      .o_pg_valid(pg_valid),
      .i_pg_ready(pg_ready),
      .o_pg_data(pg_data),
      .o_pg_last(pg_last),
      .o_pg_crc(pg_crc),
      .o_pg_poison(pg_poison)
  );

  // Vectors
  int num_vectors;
  page_hdr_t vec_hdr[MAX_VECTORS];
  logic [63:0] vec_payload[MAX_VECTORS][PAYLOAD_BEATS];
  logic vec_poison_beat[MAX_VECTORS][PAYLOAD_BEATS];
  logic [63:0] vec_page[MAX_VECTORS][PAGE_BEATS];
  logic [31:0] vec_crc[MAX_VECTORS];
  logic [3:0] vec_slot_poison[MAX_VECTORS];

  // Test state
  int cycle = 0;
  int errors = 0;
  int gap_percent = 0;
  int stall_percent = 0;
  int reset_edges = 0;
  int job_queue[$];
  int payload_queue[$];
  int expect_queue[$];
  int page_first_cycle[$];
  int page_last_cycle[$];
  int out_beat = 0;
  longint out_beats_total = 0;
  int pages_done = 0;
  bit job_fire = 1'b0;
  bit pl_fire = 1'b0;
  int pl_beat = 0;
  int jobs_taken = 0;
  int pages_started = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  task automatic error(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] ERROR %s", cycle, message);
  endtask

  task automatic finish_test(input string detail);
    if (errors == 0) begin
      $display("bchenc: PASS %s", detail);
      $finish;
    end else begin
      $display("bchenc: FAIL %0d errors %s", errors, detail);
      $fatal(1, "bchenc failed");
    end
  endtask

  // Vector loading
  function automatic int open_file(input string path);
    int fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("bchenc: FAIL cannot open %s", path);
      $fatal(1, "missing vector file");
    end
    return fd;
  endfunction

  task automatic expect_scan(input int got, input int wanted, input string what);
    if (got != wanted) begin
      $display("bchenc: FAIL unreadable vector data at %s", what);
      $fatal(1, "bad vector file");
    end
  endtask

  task automatic check_generator(input string directory);
    int fd;
    int parity;
    logic [psb_gf_pkg::MAX_PARITY:0] from_file;
    logic [psb_gf_pkg::MAX_PARITY:0] from_package;
    fd = open_file({directory, "/gen_poly_product.txt"});
    expect_scan($fscanf(fd, "%d %h", parity, from_file), 2, "generator");
    $fclose(fd);
    from_package = psb_gf_pkg::bch_gen_poly(BCH_M, BCH_T, BCH_FIELD_POLY);
    if (from_package != from_file) error("psb_gf_pkg generator polynomial differs from galois");
    if (psb_gf_pkg::bch_parity_bits(
            BCH_M, BCH_T, BCH_FIELD_POLY
        ) != parity || parity != BCH_PARITY_BITS)
      error($sformatf("parity length %0d, galois %0d", BCH_PARITY_BITS, parity));
  endtask

  task automatic load_vectors(input string directory);
    int fd;
    int poison_count;
    int beat;
    logic [63:0] field[6];
    logic [63:0] host_tag;
    logic [63:0] entry;
    logic [63:0] stamp;
    logic [63:0] crc;
    logic [63:0] slot_poison;
    fd = open_file({directory, "/enc_pages.txt"});
    expect_scan($fscanf(fd, "%d", num_vectors), 1, "page count");
    if (num_vectors < 1 || num_vectors > MAX_VECTORS) expect_scan(0, 1, "page count range");
    for (int vector = 0; vector < num_vectors; vector++) begin
      expect_scan(
          $fscanf(
          fd, "%h %h %h %h %h %h", field[0], field[1], field[2], field[3], field[4], field[5]), 6,
          "header");
      vec_hdr[vector] = '0;
      vec_hdr[vector].generation = field[0][GEN_W-1:0];
      vec_hdr[vector].seq = field[1][SEQ_W-1:0];
      vec_hdr[vector].ptype = page_type_e'(field[2][7:0]);
      vec_hdr[vector].slot_valid = field[3][SLOTS-1:0];
      vec_hdr[vector].offset = field[4][31:0];
      vec_hdr[vector].valid_len = field[5][31:0];
      for (int slot = 0; slot < SLOTS; slot++) begin
        expect_scan($fscanf(fd, "%h %h %h", host_tag, entry, stamp), 3, "slot fields");
        vec_hdr[vector].host_tag[slot] = host_tag;
        vec_hdr[vector].entry[slot] = entry[ENTRY_W-1:0];
        vec_hdr[vector].stamp[slot] = stamp[STAMP_W-1:0];
      end

      for (int index = 0; index < PAYLOAD_BEATS; index++) vec_poison_beat[vector][index] = 1'b0;
      expect_scan($fscanf(fd, "%d", poison_count), 1, "poison count");
      for (int index = 0; index < poison_count; index++) begin
        expect_scan($fscanf(fd, "%d", beat), 1, "poison beat");
        vec_poison_beat[vector][beat] = 1'b1;
      end
      expect_scan($fscanf(fd, "%h %h", crc, slot_poison), 2, "page crc");
      vec_crc[vector] = crc[31:0];
      vec_slot_poison[vector] = slot_poison[3:0];

      for (int index = 0; index < PAYLOAD_BEATS; index++)
      expect_scan($fscanf(fd, "%h", vec_payload[vector][index]), 1, "payload");
      for (int index = 0; index < PAGE_BEATS; index++)
      expect_scan($fscanf(fd, "%h", vec_page[vector][index]), 1, "page");
    end
    $fclose(fd);
  endtask

  // Job driver
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        job_valid  = 1'b0;
        jobs_taken = 0;
      end else begin
        if (job_fire) begin
          jobs_taken++;
          void'(job_queue.pop_front());
          job_valid = 1'b0;
        end
        if (!job_valid && job_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
          job_valid = 1'b1;
          job_hdr   = vec_hdr[job_queue[0]];
        end
      end
      #1;
      job_fire = job_valid && job_ready && rst_n;
    end

  // Payload driver
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        pl_valid = 1'b0;
        pl_beat = 0;
        pages_started = 0;
      end else begin
        if (pl_fire) begin
          if (pl_beat == 0) pages_started++;
          pl_valid = 1'b0;
          pl_beat++;
          if (pl_beat == PAYLOAD_BEATS) begin
            pl_beat = 0;
            void'(payload_queue.pop_front());
          end
        end
        if (!pl_valid && payload_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
          pl_valid  = 1'b1;
          pl_data   = vec_payload[payload_queue[0]][pl_beat];
          pl_poison = vec_poison_beat[payload_queue[0]][pl_beat];
        end
      end
      if (!pl_valid) begin
        pl_data   = {$urandom, $urandom};
        pl_poison = 1'b1;
      end
      #1;
      pl_fire = pl_valid && pl_ready && rst_n;

      // a page's first beat needs its job taken at the same edge or earlier
      if (pl_fire && pl_beat == 0 && !(jobs_taken + int'(job_valid && job_ready) > pages_started))
        error($sformatf("payload of page %0d taken before its job", pages_started));
    end

  // Page monitor
  task automatic check_beat();
    int vector;
    if (expect_queue.size() == 0) begin
      error($sformatf("unexpected output beat %h", pg_data));
      return;
    end
    vector = expect_queue[0];
    if (out_beat == 0) page_first_cycle.push_back(cycle);
    if (pg_data !== vec_page[vector][out_beat])
      error($sformatf(
            "page %0d beat %0d: expected %h, seen %h",
            vector,
            out_beat,
            vec_page[vector][out_beat],
            pg_data
            ));
    if (pg_last !== (out_beat == PAGE_BEATS - 1))
      error($sformatf("page %0d beat %0d: o_pg_last %b", vector, out_beat, pg_last));
    out_beats_total++;
    if (out_beat == PAGE_BEATS - 1 || pg_last) begin
      if (pg_crc !== vec_crc[vector])
        error($sformatf("page %0d: crc expected %h, seen %h", vector, vec_crc[vector], pg_crc));
      if (pg_poison !== vec_slot_poison[vector])
        error($sformatf(
              "page %0d: poison expected %b, seen %b", vector, vec_slot_poison[vector], pg_poison));
      page_last_cycle.push_back(cycle);
      void'(expect_queue.pop_front());
      pages_done++;
      out_beat = 0;
    end else begin
      out_beat++;
    end
  endtask

  initial
    forever begin
      @(negedge clk);
      pg_ready = $urandom_range(99) >= stall_percent;
      if (!rst_n) out_beat = 0;
      #1;
      if (!rst_n && reset_edges > 0 && (job_ready || pl_ready || pg_valid))
        error($sformatf(
              "ready or valid high in reset (job %b, payload %b, page %b)",
              job_ready,
              pl_ready,
              pg_valid
              ));
      if (rst_n && pg_valid && pg_ready) check_beat();
    end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("[%0d] ERROR watchdog, %0d pages done", cycle, pages_done);
    errors++;
    finish_test("watchdog");
  end

  // Sequence helpers. The main sequence acts 2 ns after a rising edge, so
  // the drivers see its changes at the next falling edge.
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic queue_page(input int vector);
    job_queue.push_back(vector);
    payload_queue.push_back(vector);
    expect_queue.push_back(vector);
  endtask

  task automatic wait_idle(input string what);
    int limit = cycle + 40 * PAGE_BEATS * (expect_queue.size() + 1);
    while (expect_queue.size() > 0 && cycle < limit) step();
    if (expect_queue.size() > 0) begin
      error($sformatf("%s: %0d pages still expected, beat %0d", what, expect_queue.size(), out_beat
            ));
      finish_test(what);
    end
    step(4);
    if (job_queue.size() != 0 || payload_queue.size() != 0)
      error($sformatf("%s: input left over", what));
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    job_queue.delete();
    payload_queue.delete();
    expect_queue.delete();
    step(cycles);
  endtask

  task automatic run_pages(input int gap, input int stall, input int count, input int first,
                           input string what);
    gap_percent   = gap;
    stall_percent = stall;
    for (int index = 0; index < count; index++) queue_page((first + index) % num_vectors);
    wait_idle(what);
  endtask

  // Back to back at full rate, every page must take exactly PAGE_BEATS cycles
  task automatic measure_pages(input int count, input int first, output int per_page);
    page_first_cycle.delete();
    page_last_cycle.delete();
    run_pages(0, 0, count, first, "full rate");
    for (int page = 0; page < count; page++) begin
      if (page_last_cycle[page] - page_first_cycle[page] != PAGE_BEATS - 1)
        error($sformatf(
              "page %0d of run took %0d cycles",
              page,
              page_last_cycle[page] - page_first_cycle[page] + 1
              ));
      if (page > 0 && page_first_cycle[page] != page_last_cycle[page-1] + 1)
        error($sformatf(
              "gap of %0d cycles before page %0d",
              page_first_cycle[page] - page_last_cycle[page-1] - 1,
              page
              ));
    end
    per_page = (page_last_cycle[count-1] - page_last_cycle[0]) / (count - 1);
  endtask

  // Reset once the output has reached a given beat of the page
  task automatic reset_at_beat(input int vector, input int beat, input int stall,
                               input string what);
    int limit;
    gap_percent   = 0;
    stall_percent = stall;
    queue_page(vector);
    limit = cycle + 20 * PAGE_BEATS;
    while (!(expect_queue.size() > 0 && out_beat >= beat) && cycle < limit) step();
    if (cycle >= limit) error($sformatf("%s: output never reached beat %0d", what, beat));
    apply_reset(3 + $urandom_range(5));
  endtask

  // Release reset with the next page already offered, so a job and a
  // payload beat are presented in the first cycle out of reset.
  task automatic release_with_page(input int vector, input string what);
    gap_percent = 0;
    queue_page(vector);
    rst_n = 1'b1;
    wait_idle(what);
  endtask

  initial begin
    string directory;
    int seed;
    int per_page;
    int per_page_late;

    if (!$value$plusargs("vectors=%s", directory)) directory = "build/bch/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    check_generator(directory);
    load_vectors(directory);

    step(8);
    rst_n = 1'b1;
    step(2);

    measure_pages(num_vectors, 0, per_page);
    $display("full rate: %0d pages back to back, %0d cycles a page", num_vectors, per_page);

    run_pages(30, 30, num_vectors, 3, "gaps and stalls");
    run_pages(10, 75, 4, 5, "heavy backpressure");
    run_pages(70, 0, 3, 8, "sparse input");

    reset_at_beat(0, 300, 0, "reset in chunk 2");
    release_with_page(1, "page after reset in chunk 2");
    reset_at_beat(2, 129, 40, "reset in parity beats");
    release_with_page(3, "page after reset in parity");
    reset_at_beat(4, 2120, 20, "reset in trailer");
    release_with_page(5, "page after reset in trailer");
    reset_at_beat(6, 2131, 0, "reset on last beat");
    release_with_page(7, "page after reset on last beat");

    // job accepted, no payload yet
    gap_percent = 0;
    job_queue.push_back(8);
    step(20);
    apply_reset(4);
    release_with_page(9, "page after reset with job only");

    // payload offered mid-page, output stalled
    stall_percent = 100;
    queue_page(10);
    step(900);
    apply_reset(2);
    stall_percent = 0;
    release_with_page(11, "page after reset with output stalled");

    measure_pages(4, 2, per_page_late);
    if (per_page != PAGE_BEATS || per_page_late != PAGE_BEATS)
      error($sformatf("full rate took %0d and %0d cycles a page", per_page, per_page_late));

    finish_test($sformatf(
                "(%0d pages checked, %0d cycles a page at full rate)", pages_done, per_page));
  end

endmodule
