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
      rcfg = '{pages_per_block: 16, gen_min: 0, gen_max: 32'hFFFF_FFFF, max_pages: 768};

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

    if (checked == 0) fail_case("no vectors");
    if (errors == 0) $display("model_check: PASS (%0d vectors)", checked);
    else begin
      $display("model_check: FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
