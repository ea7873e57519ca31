// BCH decoder testbench, checked against galois vectors
`timescale 1ns / 1ps

module tb_psb_bchdec #(
    parameter int M = psb_pkg::BCH_M,
    parameter int T = psb_pkg::BCH_T,
    parameter int FIELD_POLY = psb_pkg::BCH_FIELD_POLY,
    parameter int BEAT_W = 64,
    parameter int P = 32,
    parameter int LONG_MSG_BITS = 8192,
    parameter int SHORT_MSG_BITS = 1024,
    parameter int PARITY_BITS = 224,
    parameter int CHUNK_CYCLES = 264,
    parameter string NAME = "bchdec",
    parameter string VECTOR_FILE = "dec_product.txt",
    parameter string GENERATOR_FILE = "gen_poly_product.txt"
);

  localparam int LONG_CW_BEATS = (LONG_MSG_BITS + PARITY_BITS + BEAT_W - 1) / BEAT_W;
  localparam int SHORT_CW_BEATS = (SHORT_MSG_BITS + PARITY_BITS + BEAT_W - 1) / BEAT_W;
  localparam int LONG_MSG_BEATS = LONG_MSG_BITS / BEAT_W;
  localparam int SHORT_MSG_BEATS = SHORT_MSG_BITS / BEAT_W;
  localparam int MAX_REPORTS = 20;

  localparam int KIND_CORRECT = 0;
  localparam int KIND_GALOIS_DECODED = 1;
  localparam int KIND_GALOIS_FAILED = 2;
  localparam int KIND_ACCURACY = 3;
  localparam int CLASS_ACCURACY = 6;

  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct {
    int id;
    bit short_cw;
    int weight;
    int kind;
    int nerr;
    int cls;
    int cw_base;
    int cw_beats;
    int msg_base;
    int msg_beats;
  } codeword_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cw_valid = 1'b0;
  logic cw_ready;
  beat_t cw_data = '0;
  logic cw_last = 1'b0;
  logic cw_short = 1'b0;
  logic msg_valid;
  logic msg_ready = 1'b0;
  beat_t msg_data;
  logic msg_last;
  logic msg_fail;
  logic [7:0] msg_nerr;

  always #5 clk = ~clk;

  psb_bchdec #(
      .M(M),
      .T(T),
      .FIELD_POLY(FIELD_POLY),
      .BEAT_W(BEAT_W),
      .P(P),
      .LONG_MSG_BITS(LONG_MSG_BITS),
      .SHORT_MSG_BITS(SHORT_MSG_BITS)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cw_valid(cw_valid),
      .o_cw_ready(cw_ready),
      .i_cw_data(cw_data),
      .i_cw_last(cw_last),
      .i_cw_short(cw_short),
      .o_msg_valid(msg_valid),
      .i_msg_ready(msg_ready),
      .o_msg_data(msg_data),
      .o_msg_last(msg_last),
      .o_msg_fail(msg_fail),
      .o_msg_nerr(msg_nerr)
  );

  // Codeword store: received beats, expected message beats, descriptors
  beat_t cw_mem[$];
  beat_t msg_mem[$];
  codeword_t words[$];
  int num_vectors = 0;

  // Test state
  int cycle = 0;
  int errors = 0;
  int gap_percent = 0;
  int stall_percent = 0;
  int reset_edges = 0;
  int send_queue[$];
  int expect_queue[$];
  int in_beat = 0;
  bit cw_fire = 1'b0;
  int out_beat = 0;
  int words_done = 0;
  bit match_expected = 1'b1;
  bit match_raw = 1'b1;
  logic [31:0] out_crc = '0;
  int in_last_cycle[$];
  int out_last_cycle[$];

  // Above t: decoder failures and matches with galois
  int above_failed = 0;
  int above_matched = 0;

  // Accuracy results
  int acc_failed = 0;
  int acc_miscorrected = 0;
  int acc_undetected = 0;
  int acc_over_t = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_edges <= reset_edges + 1;
    else reset_edges <= 0;
  end

  task automatic error(input string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0d] ERROR %s", cycle, message);
  endtask

  task automatic finish_test(input string name, input string detail);
    if (errors == 0) begin
      $display("%s: PASS %s", name, detail);
      $finish;
    end else begin
      $display("%s: FAIL %0d errors %s", name, errors, detail);
      $fatal(1, "%s failed", name);
    end
  endtask

  // CRC-32C, reflected, bytes low first
  function automatic logic [31:0] crc32c_beat(input logic [31:0] crc, input beat_t beat);
    logic [31:0] value = crc;
    for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
      value = (value[0] ^ beat[bit_index]) ? ((value >> 1) ^ 32'h82F6_3B78) : (value >> 1);
    end
    return value;
  endfunction

  // File reading
  function automatic int open_file(input string path);
    int fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("%s: FAIL cannot open %s", NAME, path);
      $fatal(1, "missing vector file");
    end
    return fd;
  endfunction

  task automatic expect_scan(input int got, input int wanted, input string what);
    if (got != wanted) begin
      $display("%s: FAIL unreadable vector data at %s", NAME, what);
      $fatal(1, "bad vector file");
    end
  endtask

  task automatic check_generator(input string directory);
    int fd;
    int parity;
    logic [psb_gf_pkg::MAX_PARITY:0] from_file;
    fd = open_file({directory, "/", GENERATOR_FILE});
    expect_scan($fscanf(fd, "%d %h", parity, from_file), 2, "generator");
    $fclose(fd);
    if (psb_gf_pkg::bch_gen_poly(M, T, FIELD_POLY) != from_file)
      error("psb_gf_pkg generator polynomial differs from galois");
    if (parity != PARITY_BITS || psb_gf_pkg::bch_parity_bits(M, T, FIELD_POLY) != PARITY_BITS)
      error($sformatf("parity length %0d, galois %0d", PARITY_BITS, parity));
  endtask

  function automatic int add_word(input bit short_cw, input int weight, input int kind,
                                  input int nerr, input int cls, input int msg_base);
    codeword_t word;
    word.id = words.size();
    word.short_cw = short_cw;
    word.weight = weight;
    word.kind = kind;
    word.nerr = nerr;
    word.cls = cls;
    word.cw_base = cw_mem.size();
    word.cw_beats = short_cw ? SHORT_CW_BEATS : LONG_CW_BEATS;
    word.msg_base = msg_base;
    word.msg_beats = short_cw ? SHORT_MSG_BEATS : LONG_MSG_BEATS;
    words.push_back(word);
    return word.id;
  endfunction

  task automatic load_vectors(input string directory);
    int fd;
    int short_cw;
    int weight;
    int kind;
    int nerr;
    int cls;
    int id;
    beat_t beat;
    fd = open_file({directory, "/", VECTOR_FILE});
    expect_scan($fscanf(fd, "%d", num_vectors), 1, "record count");
    for (int record = 0; record < num_vectors; record++) begin
      expect_scan($fscanf(fd, "%d %d %d %d %d", short_cw, weight, kind, nerr, cls), 5,
                  "record header");
      id = add_word(short_cw != 0, weight, kind, nerr, cls, msg_mem.size());
      for (int index = 0; index < words[id].cw_beats; index++) begin
        expect_scan($fscanf(fd, "%h", beat), 1, "codeword beat");
        cw_mem.push_back(beat);
      end
      for (int index = 0; index < words[id].msg_beats; index++) begin
        expect_scan($fscanf(fd, "%h", beat), 1, "message beat");
        msg_mem.push_back(beat);
      end
    end
    $fclose(fd);
  endtask

  // Codeword driver
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        cw_valid = 1'b0;
        in_beat  = 0;
      end else begin
        if (cw_fire) begin
          cw_valid = 1'b0;
          in_beat++;
          if (in_beat == words[send_queue[0]].cw_beats) begin
            in_last_cycle.push_back(cycle);
            in_beat = 0;
            void'(send_queue.pop_front());
          end
        end
        if (!cw_valid && send_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
          cw_valid = 1'b1;
          cw_data  = cw_mem[words[send_queue[0]].cw_base+in_beat];
          cw_last  = in_beat == words[send_queue[0]].cw_beats - 1;
          cw_short = words[send_queue[0]].short_cw;
        end
      end
      if (!cw_valid) begin
        cw_data = beat_t'({$urandom, $urandom});
        cw_last = 1'($urandom_range(1));
      end
      #1;
      cw_fire = cw_valid && cw_ready && rst_n;
    end

  // Message monitor
  function automatic string describe(input codeword_t word);
    return $sformatf(
        "codeword %0d (%s, weight %0d, class %0d, kind %0d)",
        word.id,
        word.short_cw ? "short" : "long",
        word.weight,
        word.cls,
        word.kind
    );
  endfunction

  task automatic judge(input codeword_t word);
    logic [31:0] sent_crc = 32'hFFFF_FFFF;
    case (word.kind)
      KIND_CORRECT: begin
        if (msg_fail) error({describe(word), ": decoder reports failure"});
        else if (!match_expected) error({describe(word), ": wrong message"});
        else if (int'(msg_nerr) != word.nerr)
          error($sformatf("%s: o_msg_nerr %0d", describe(word), msg_nerr));
      end
      KIND_GALOIS_DECODED: begin
        if (msg_fail) above_failed++;
        else above_matched++;
        if (msg_fail && !match_raw) error({describe(word), ": failure without the raw message"});
        else if (!msg_fail && !match_expected) error({describe(word), ": differs from galois"});
        else if (!msg_fail && int'(msg_nerr) != word.nerr)
          error($sformatf("%s: o_msg_nerr %0d, galois %0d", describe(word), msg_nerr, word.nerr));
      end
      KIND_GALOIS_FAILED: begin
        if (msg_fail) above_failed++;
        if (!msg_fail) error({describe(word), ": decoded where galois fails"});
        else if (!match_raw) error({describe(word), ": failure without the raw message"});
      end
      default: begin
        if (word.weight <= T) begin
          if (msg_fail || !match_expected || int'(msg_nerr) != word.weight)
            error($sformatf(
                  "%s: fail %b, message %s, o_msg_nerr %0d",
                  describe(
                      word
                  ),
                  msg_fail,
                  match_expected ? "right" : "wrong",
                  msg_nerr
                  ));
        end else if (msg_fail) begin
          acc_failed++;
          if (!match_raw) error({describe(word), ": failure without the raw message"});
        end else if (match_expected) begin
          error($sformatf("%s: passed above t, o_msg_nerr %0d", describe(word), msg_nerr));
        end else begin
          // decoded to another codeword, which only the CRC can catch
          acc_miscorrected++;
          for (int index = 0; index < word.msg_beats; index++)
          sent_crc = crc32c_beat(sent_crc, msg_mem[word.msg_base+index]);
          if (sent_crc == out_crc) begin
            acc_undetected++;
            error({describe(word), ": wrong data passes BCH and CRC"});
          end
        end
      end
    endcase
  endtask

  task automatic check_beat();
    codeword_t word;
    if (expect_queue.size() == 0) begin
      error($sformatf("unexpected message beat %h", msg_data));
      return;
    end
    word = words[expect_queue[0]];
    if (out_beat == 0) begin
      match_expected = 1'b1;
      match_raw = 1'b1;
      out_crc = 32'hFFFF_FFFF;
    end
    if (msg_data !== msg_mem[word.msg_base+out_beat]) match_expected = 1'b0;
    if (msg_data !== cw_mem[word.cw_base+out_beat]) match_raw = 1'b0;
    out_crc = crc32c_beat(out_crc, msg_data);
    if (msg_last !== (out_beat == word.msg_beats - 1))
      error($sformatf("%s beat %0d: o_msg_last %b", describe(word), out_beat, msg_last));
    if (out_beat == word.msg_beats - 1 || msg_last) begin
      judge(word);
      out_last_cycle.push_back(cycle);
      void'(expect_queue.pop_front());
      words_done++;
      out_beat = 0;
    end else begin
      out_beat++;
    end
  endtask

  initial
    forever begin
      @(negedge clk);
      msg_ready = $urandom_range(99) >= stall_percent;
      if (!rst_n) out_beat = 0;
      #1;
      if (!rst_n && reset_edges > 0 && (cw_ready || msg_valid))
        error($sformatf(
              "ready or valid high in reset (codeword %b, message %b)", cw_ready, msg_valid));
      if (rst_n && msg_valid && msg_ready) check_beat();
    end

  // Sequence helpers. The main sequence acts 2 ns after a rising edge, so
  // the drivers see its changes at the next falling edge.
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  task automatic queue_word(input int id);
    send_queue.push_back(id);
    expect_queue.push_back(id);
  endtask

  task automatic wait_idle(input string what);
    int limit = cycle + 20_000 + (8 * CHUNK_CYCLES + 40 * LONG_CW_BEATS) * expect_queue.size();
    while (expect_queue.size() > 0 && cycle < limit) step();
    if (expect_queue.size() > 0) begin
      error($sformatf(
            "%s: %0d codewords still expected after %0d cycles", what, expect_queue.size(), limit));
      finish_test(NAME, what);
    end
    step(4);
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    send_queue.delete();
    expect_queue.delete();
    step(cycles);
  endtask

  task automatic run_vectors(input int gap, input int stall, input int first, input int count,
                             input string what);
    gap_percent   = gap;
    stall_percent = stall;
    for (int index = 0; index < count; index++) queue_word((first + index) % num_vectors);
    wait_idle(what);
  endtask

  // Steady-state rate after the first few codewords
  task automatic throughput(input int skip, output real in_cycles, output real out_cycles,
                            output int worst);
    int inputs = in_last_cycle.size();
    int outputs = out_last_cycle.size();
    in_cycles = real'(in_last_cycle[inputs-1] - in_last_cycle[skip]) / real'(inputs - 1 - skip);
    out_cycles = real'(out_last_cycle[outputs-1] - out_last_cycle[skip]) / real'(outputs - 1 - skip);
    worst = 0;
    for (int index = skip + 1; index < outputs; index++)
      if (out_last_cycle[index] - out_last_cycle[index-1] > worst)
        worst = out_last_cycle[index] - out_last_cycle[index-1];
  endtask

  function automatic int find_word(input bit short_cw, input int min_weight, input int max_weight);
    foreach (words[index]) begin
      if (words[index].short_cw == short_cw && words[index].kind == KIND_CORRECT &&
          words[index].weight >= min_weight && words[index].weight <= max_weight)
        return index;
    end
    return 0;
  endfunction

  task automatic functional_test();
    int lowest = T > 3 ? T - 3 : 0;
    int heavy = find_word(1'b0, T, T);
    int light = find_word(1'b1, T, T);
    int loaded[$];
    int limit;
    real in_cycles;
    real out_cycles;
    int worst;

    run_vectors(20, 30, 0, num_vectors, "gaps and stalls");
    run_vectors(0, 0, 0, num_vectors, "back to back");
    run_vectors(5, 85, num_vectors / 3, num_vectors / 4 + 1, "heavy backpressure");

    // long codewords near t errors, back to back at full rate
    foreach (words[index])
      if (!words[index].short_cw && words[index].kind == KIND_CORRECT && words[index].weight >= lowest)
        loaded.push_back(index);
    in_last_cycle.delete();
    out_last_cycle.delete();
    gap_percent   = 0;
    stall_percent = 0;
    for (int index = 0; index < 48; index++) queue_word(loaded[index%loaded.size()]);
    wait_idle("rate at t errors");
    throughput(8, in_cycles, out_cycles, worst);
    $display(
        "%s: long codewords with %0d to %0d errors, cycles a codeword: input %.1f, output %.1f, worst gap %0d",
        NAME, lowest, T, in_cycles, out_cycles, worst);
    if (CHUNK_CYCLES > 0 && (in_cycles > CHUNK_CYCLES || out_cycles > CHUNK_CYCLES))
      error($sformatf(
            "%.1f and %.1f cycles a codeword, limit %0d", in_cycles, out_cycles, CHUNK_CYCLES));

    // reset while codewords are still coming in
    for (int index = 0; index < 4; index++) queue_word(heavy);
    limit = cycle + 20_000;
    while (send_queue.size() > 2 && cycle < limit) step();
    step($urandom_range(40));
    apply_reset(3);
    queue_word(heavy);
    rst_n = 1'b1;
    wait_idle("codeword after reset in input");

    // reset while a message is going out under backpressure
    stall_percent = 60;
    queue_word(heavy);
    queue_word(light);
    queue_word(heavy);
    limit = cycle + 20_000;
    while (!(expect_queue.size() == 3 && out_beat >= (LONG_MSG_BEATS + 1) / 2) && cycle < limit)
      step();
    if (cycle >= limit) error("message never started before the reset");
    apply_reset(5);
    queue_word(light);
    queue_word(heavy);
    rst_n = 1'b1;
    wait_idle("codewords after reset in output");

    $display("%s: above t, %0d decodes failed and %0d matched galois", NAME, above_failed,
             above_matched);
    finish_test(NAME, $sformatf(
                "(%0d codewords checked, %.1f cycles a long codeword)", words_done, out_cycles));
  endtask

  // Accuracy run: codewords from a pool, errors from the vector file
  task automatic accuracy_test(input string directory);
    int fd;
    int pool_size;
    int chunks;
    int low;
    int high;
    int injected_over_t;
    int total_errors;
    int pool_base;
    int message_base;
    int pool_index;
    int count;
    int position;
    int id;
    int worst;
    int first;
    real ber;
    real probability;
    real predicted;
    real in_cycles;
    real out_cycles;
    beat_t beat;

    fd = open_file({directory, "/acc_pool.txt"});
    expect_scan($fscanf(fd, "%d", pool_size), 1, "pool size");
    pool_base = cw_mem.size();
    for (int index = 0; index < pool_size * LONG_CW_BEATS; index++) begin
      expect_scan($fscanf(fd, "%h", beat), 1, "pool beat");
      cw_mem.push_back(beat);
    end
    $fclose(fd);

    // pool codewords start with their message
    message_base = msg_mem.size();
    for (int word = 0; word < pool_size; word++)
      for (int index = 0; index < LONG_MSG_BEATS; index++)
        msg_mem.push_back(cw_mem[pool_base+word*LONG_CW_BEATS+index]);

    fd = open_file({directory, "/acc_chunks.txt"});
    expect_scan($fscanf(fd, "%d %d %d %d %d", chunks, low, high, injected_over_t, total_errors), 5,
                "accuracy header");
    expect_scan($fscanf(fd, "%e %e %f", ber, probability, predicted), 3, "accuracy figures");
    first = words.size();
    for (int chunk = 0; chunk < chunks; chunk++) begin
      expect_scan($fscanf(fd, "%d %d", pool_index, count), 2, "chunk header");
      if (pool_index < 0 || pool_index >= pool_size) expect_scan(0, 1, "pool index");
      id = add_word(
          1'b0,
          count,
          KIND_ACCURACY,
          count,
          CLASS_ACCURACY,
          message_base + pool_index * LONG_MSG_BEATS
      );
      for (int index = 0; index < LONG_CW_BEATS; index++)
      cw_mem.push_back(cw_mem[pool_base+pool_index*LONG_CW_BEATS+index]);
      for (int index = 0; index < count; index++) begin
        expect_scan($fscanf(fd, "%d", position), 1, "error position");
        cw_mem[words[id].cw_base+position/BEAT_W][position%BEAT_W] ^= 1'b1;
      end
      if (count > T) acc_over_t++;
    end
    $fclose(fd);

    in_last_cycle.delete();
    out_last_cycle.delete();
    gap_percent   = 0;
    stall_percent = 0;
    for (int index = first; index < words.size(); index++) queue_word(index);
    wait_idle("accuracy");
    throughput(10, in_cycles, out_cycles, worst);

    $display("accuracy: raw bit error rate %.3e, %0d chunks of %0d bits, %0d bit errors injected",
             ber, chunks, LONG_MSG_BITS + PARITY_BITS, total_errors);
    $display(
        "accuracy: P(more than %0d errors) %.4f, predicted failures %.1f, 95%% interval [%0d, %0d]",
        T, probability, predicted, low, high);
    $display(
        "accuracy: chunks over t %0d, decoder failures %0d, miscorrections caught by CRC %0d, undetected %0d",
        acc_over_t, acc_failed, acc_miscorrected - acc_undetected, acc_undetected);
    $display("accuracy: cycles a chunk, input %.1f, output %.1f, worst output gap %0d (limit %0d)",
             in_cycles, out_cycles, worst, CHUNK_CYCLES);
    if (acc_over_t != injected_over_t)
      error($sformatf("counted %0d chunks over t, file says %0d", acc_over_t, injected_over_t));
    if (acc_failed + acc_miscorrected < low || acc_failed + acc_miscorrected > high)
      error($sformatf("%0d failures outside [%0d, %0d]", acc_failed + acc_miscorrected, low, high));
    if (in_cycles > CHUNK_CYCLES || out_cycles > CHUNK_CYCLES)
      error($sformatf("%.1f and %.1f cycles a chunk, limit %0d", in_cycles, out_cycles, CHUNK_CYCLES
            ));
    finish_test("bch_accuracy", $sformatf(
                "(%0d failures in %0d chunks, %.1f cycles a chunk)",
                acc_failed + acc_miscorrected,
                chunks,
                out_cycles
                ));
  endtask

  initial begin
    string directory;
    int seed;
    int watchdog;
    bit accuracy;

    if (!$value$plusargs("vectors=%s", directory)) directory = "build/bch/vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    accuracy = $test$plusargs("accuracy");
    void'($urandom(seed));

    check_generator(directory);
    load_vectors(directory);

    step(8);
    rst_n = 1'b1;
    step(2);

    fork
      begin
        watchdog = 3_000_000 + 200 * cw_mem.size() + (accuracy ? 3_000_000 : 0);
        repeat (watchdog) @(posedge clk);
        error($sformatf("watchdog after %0d cycles, %0d codewords done", watchdog, words_done));
        finish_test(accuracy ? "bch_accuracy" : NAME, "watchdog");
      end
    join_none

    if (accuracy) accuracy_test(directory);
    else functional_test();
  end

endmodule
