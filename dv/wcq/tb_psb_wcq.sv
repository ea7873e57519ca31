// Write-cache queue testbench against a transaction-level model of the class lists
`timescale 1ns / 1ps

module tb_psb_wcq #(
    parameter int ENTRIES = 64,
    parameter int RANDOM_CYCLES = 120_000
);
  import psb_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int ERROR_PRINT_LIMIT = 12;
  localparam int MAX_CASES = 64;
  localparam int SWEEP_SLACK = 4;
  localparam int WALK_LATENCY_LIMIT = 64;
  localparam int RATE_OPS = 1200;
  localparam int OP_LATENCY = 64;
  localparam int REUSE_GAP = 8;

  typedef enum logic [1:0] {
    ENT_FREE,
    ENT_LISTED,
    ENT_IN_FLUSH
  } entry_state_e;

  typedef enum logic {
    GEN_RANDOM,
    GEN_RATE
  } gen_mode_e;

  typedef struct packed {
    logic [ENTRY_W-1:0]    entry;
    logic [CLASS_W-1:0]    class_id;
    logic [HOST_TAG_W-1:0] host_tag;
    int                    after;
    logic                  generated;
  } ins_op_t;

  typedef struct packed {
    flush_op_e          op;
    logic [ENTRY_W-1:0] entry;
    int                 after;
    logic               generated;
  } fl_op_t;

  // An accepted operation that changes a count and is not yet known to be applied
  typedef struct packed {
    int                 op_index;
    int                 accept_cycle;
    logic [CLASS_W-1:0] class_id;
    logic               adds;
  } pending_t;

  typedef struct packed {
    logic               ok;
    logic [ENTRY_W-1:0] entry;
    int                 op_index;
  } rsp_expected_t;

  // DUT ports
  logic                                         clk = 1'b0;
  logic                                         rst_n = 1'b0;
  logic                                         ins_valid = 1'b0;
  logic                                         ins_ready;
  logic       [   ENTRY_W-1:0]                  ins_entry = '0;
  logic       [   CLASS_W-1:0]                  ins_class = '0;
  logic       [HOST_TAG_W-1:0]                  ins_host_tag = '0;
  logic                                         rsp_valid;
  logic                                         rsp_ready = 1'b0;
  logic                                         rsp_ok;
  logic                                         fl_valid = 1'b0;
  logic                                         fl_ready;
  flush_op_e                                    fl_op = FLUSH_START;
  logic       [   ENTRY_W-1:0]                  fl_entry = '0;
  logic                                         flush_hold = 1'b0;
  logic                                         walk_valid = 1'b0;
  logic                                         walk_ready;
  logic       [   CLASS_W-1:0]                  walk_class = '0;
  logic                                         rec_valid;
  logic                                         rec_ready = 1'b0;
  entry_rec_t                                   rec;
  logic       [   CLASSES-1:0][ENTRY_CNT_W-1:0] class_count;
  logic                                         wcq_ready;
  logic                                         wcq_busy;
  logic       [    EVENTS-1:0]                  events;
  logic                                         tag_read = 1'b0;
  logic       [   ENTRY_W-1:0]                  tag_entry = '0;
  logic                                         tag_listed;
  logic       [HOST_TAG_W-1:0]                  tag_host_tag;
  logic       [   STAMP_W-1:0]                  tag_stamp;

  always #5 clk = ~clk;

  psb_wcq #(
      .ENTRIES(ENTRIES)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ins_valid    (ins_valid),
      .o_ins_ready    (ins_ready),
      .i_ins_entry    (ins_entry),
      .i_ins_class    (ins_class),
      .i_ins_host_tag (ins_host_tag),
      .o_ins_rsp_valid(rsp_valid),
      .i_ins_rsp_ready(rsp_ready),
      .o_ins_rsp_ok   (rsp_ok),
      .i_fl_valid     (fl_valid),
      .o_fl_ready     (fl_ready),
      .i_fl_op        (fl_op),
      .i_fl_entry     (fl_entry),
      .i_flush_hold   (flush_hold),
      .i_walk_valid   (walk_valid),
      .o_walk_ready   (walk_ready),
      .i_walk_class   (walk_class),
      .o_rec_valid    (rec_valid),
      .i_rec_ready    (rec_ready),
      .o_rec          (rec),
      .i_tag_read     (tag_read),
      .i_tag_entry    (tag_entry),
      .o_tag_listed   (tag_listed),
      .o_tag_host_tag (tag_host_tag),
      .o_tag_stamp    (tag_stamp),
      .o_class_count  (class_count),
      .o_ready        (wcq_ready),
      .o_busy         (wcq_busy),
      .o_events       (events)
  );

  // Random numbers
  logic [63:0] rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int below(int limit);
    return int'(rand32() % 32'(limit));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic logic [HOST_TAG_W-1:0] random_tag();
    return {rand32(), rand32()};
  endfunction

  // Reference model
  entry_state_e                  m_state      [ENTRIES];
  logic         [   CLASS_W-1:0] m_class      [ENTRIES];
  logic         [HOST_TAG_W-1:0] m_tag        [ENTRIES];
  logic         [   STAMP_W-1:0] m_stamp      [ENTRIES];
  int                            m_list       [CLASSES] [$];
  int                            m_count      [CLASSES];
  logic         [   STAMP_W-1:0] m_next_stamp;
  int                            m_errors;

  function automatic void model_clear();
    for (int e = 0; e < ENTRIES; e++) begin
      m_state[e] = ENT_FREE;
      m_class[e] = '0;
      m_tag[e]   = '0;
      m_stamp[e] = '0;
    end
    for (int c = 0; c < CLASSES; c++) begin
      m_list[c].delete();
      m_count[c] = 0;
    end
    m_next_stamp = '0;
    m_errors = 0;
  endfunction

  function automatic logic model_insert(int entry, int class_id, logic [HOST_TAG_W-1:0] host_tag);
    if (entry >= ENTRIES || m_state[entry] != ENT_FREE) return 1'b0;
    m_state[entry] = ENT_LISTED;
    m_class[entry] = CLASS_W'(class_id);
    m_tag[entry]   = host_tag;
    m_stamp[entry] = m_next_stamp;
    m_next_stamp++;
    m_list[class_id].push_back(entry);
    m_count[class_id]++;
    return 1'b1;
  endfunction

  // Returns 1 on a flush protocol error
  function automatic bit model_flush(flush_op_e op, int entry);
    int class_id;
    if (entry >= ENTRIES) return 1'b1;
    case (op)
      FLUSH_START: begin
        if (m_state[entry] != ENT_LISTED) return 1'b1;
        m_state[entry] = ENT_IN_FLUSH;
      end
      FLUSH_DONE: begin
        if (m_state[entry] != ENT_IN_FLUSH) return 1'b1;
        class_id = int'(m_class[entry]);
        foreach (m_list[class_id][i]) begin
          if (m_list[class_id][i] == entry) begin
            m_list[class_id].delete(i);
            break;
          end
        end
        m_count[class_id]--;
        m_state[entry] = ENT_FREE;
      end
      FLUSH_ABORT: begin
        if (m_state[entry] != ENT_IN_FLUSH) return 1'b1;
        m_state[entry] = ENT_LISTED;
      end
      default: return 1'b1;
    endcase
    return 1'b0;
  endfunction

  // Test bookkeeping
  int    cycle = 0;
  int    errors = 0;
  string case_name = "power-up";
  int    case_errors = 0;
  int    num_cases = 0;
  string case_names             [MAX_CASES];
  int    case_fails             [MAX_CASES];

  function automatic void fail(string message);
    errors++;
    case_errors++;
    if (case_errors <= ERROR_PRINT_LIMIT) $display("[%0d] %s: ERROR %s", cycle, case_name, message);
    else if (case_errors == ERROR_PRINT_LIMIT + 1)
      $display("[%0d] %s: further errors not printed", cycle, case_name);
  endfunction

  // Scoreboard state
  pending_t      pending                 [           $];
  int            errors_after            [           $];
  int            accepted_ops;
  int            known_ops;
  int            known_history           [           2];
  int            last_stall;
  int            pulses;
  rsp_expected_t rsp_expected            [           $];
  entry_rec_t    rec_expected            [           $];
  int            ins_pending             [1 << ENTRY_W];
  int            freed_cycle             [1 << ENTRY_W];
  int            ins_accepted;
  int            fl_accepted;
  bit            prev_rsp_hold;
  logic          prev_rsp_ok;
  bit            prev_rec_hold;
  entry_rec_t    prev_rec;
  bit            seen_ready;
  int            reset_edges = 0;
  bit            trace_on = 1'b0;
  bit            reset_strict = 1'b0;
  bit            walk_any_time = 1'b0;
  string         trace_case = "";
  int            sweep_count;
  int            sweep_len;
  int            ready_cycle;
  int            ins_accept_cycle;
  int            fl_accept_cycle;

  // Walk tracking
  bit            walk_active;
  bit            walk_strict;
  int            walk_accept_cycle;
  int            walk_records_seen;
  int            walk_gap;
  int            walk_first_cycle;
  int            walk_last_cycle;
  int            walk_latency_max = 0;
  int            walks_done = 0;
  int            records_checked = 0;

  // Rate measurement
  bit            measure_on = 1'b0;
  int            measure_ops;
  int            measure_inserts;
  int            measure_flushes;
  int            measure_first;
  int            measure_last;
  int            measure_idle;
  int            measure_idle_used;

  // Drivers
  ins_op_t       ins_q                   [           $];
  fl_op_t        fl_q                    [           $];
  bit            ins_taken = 1'b0;
  bit            fl_taken = 1'b0;
  bit            walk_taken = 1'b0;
  bit            gen_ins_on = 1'b0;
  bit            gen_fl_on = 1'b0;
  gen_mode_e     gen_mode = GEN_RANDOM;
  int            rate_class = 0;
  int            rate_cap = 0;
  int            ins_idle_percent = 0;
  int            fl_idle_percent = 0;
  int            rsp_ready_percent = 100;
  int            rec_ready_percent = 100;
  int            ins_good_percent = 80;
  int            fl_good_percent = 80;
  int            done_percent = 60;
  int            reuse_gap = REUSE_GAP;
  bit            allow_overlap = 1'b0;
  bit            hold_random = 1'b0;
  int            hold_percent = 0;
  int            hold_left = 0;

  // Totals for the summary
  int            total_inserts = 0;
  int            total_flushes = 0;
  int            total_refused = 0;
  int            total_protocol = 0;

  function automatic void scoreboard_clear();
    pending.delete();
    errors_after.delete();
    errors_after.push_back(0);
    accepted_ops = 0;
    known_ops = 0;
    known_history = '{0, 0};
    last_stall = cycle;
    pulses = 0;
    rsp_expected.delete();
    rec_expected.delete();
    for (int e = 0; e < (1 << ENTRY_W); e++) begin
      ins_pending[e] = 0;
      freed_cycle[e] = -1_000_000;
    end
    ins_accepted = 0;
    fl_accepted = 0;
    prev_rsp_hold = 1'b0;
    prev_rec_hold = 1'b0;
    seen_ready = 1'b0;
    sweep_count = 0;
    ins_accept_cycle = -1;
    fl_accept_cycle = -1;
    walk_active = 1'b0;
  endfunction

  function automatic string count_text(logic [CLASSES-1:0][ENTRY_CNT_W-1:0] count);
    return $sformatf("%0d/%0d/%0d/%0d", count[0], count[1], count[2], count[3]);
  endfunction

  function automatic string model_count_text();
    return $sformatf("%0d/%0d/%0d/%0d", m_count[0], m_count[1], m_count[2], m_count[3]);
  endfunction

  // Operation acceptance
  function automatic void accept_insert();
    logic ok;
    ok = model_insert(int'(ins_entry), int'(ins_class), ins_host_tag);
    rsp_expected.push_back('{ok: ok, entry: ins_entry, op_index: accepted_ops});
    if (ok)
      pending.push_back('{op_index: accepted_ops, accept_cycle: cycle, class_id: ins_class,
                        adds: 1'b1});
    errors_after.push_back(m_errors);
    accepted_ops++;
    ins_accepted++;
    ins_accept_cycle = cycle;
    total_inserts++;
    if (!ok) total_refused++;
    void'(ins_q.pop_front());
    ins_taken = 1'b1;
    if (measure_on) begin
      if (measure_ops == 0) measure_first = cycle;
      measure_last = cycle;
      measure_idle_used = measure_idle;
      measure_ops++;
      measure_inserts++;
    end
  endfunction

  function automatic void accept_flush();
    logic [CLASS_W-1:0] class_id;
    class_id = int'(fl_entry) < ENTRIES ? m_class[int'(fl_entry)] : '0;
    if (model_flush(fl_op, int'(fl_entry))) begin
      m_errors++;
      total_protocol++;
    end else if (fl_op == FLUSH_DONE) begin
      pending.push_back('{op_index: accepted_ops, accept_cycle: cycle, class_id: class_id,
                        adds: 1'b0});
      freed_cycle[int'(fl_entry)] = cycle;
    end
    errors_after.push_back(m_errors);
    accepted_ops++;
    fl_accepted++;
    fl_accept_cycle = cycle;
    total_flushes++;
    void'(fl_q.pop_front());
    fl_taken = 1'b1;
    if (measure_on) begin
      if (measure_ops == 0) measure_first = cycle;
      measure_last = cycle;
      measure_idle_used = measure_idle;
      measure_ops++;
      measure_flushes++;
    end
  endfunction

  function automatic void accept_walk();
    int class_id;
    int size;
    entry_rec_t expected;
    class_id = int'(walk_class);
    size = m_list[class_id].size();
    walk_taken = 1'b1;
    if (size == 0) fail($sformatf("walk of empty class %0d issued", class_id));
    if (!walk_any_time &&
        (known_ops != accepted_ops || rsp_expected.size() != 0 || rec_expected.size() != 0))
      fail("walk issued with an operation outstanding");
    foreach (m_list[class_id][i]) begin
      expected.entry    = ENTRY_W'(m_list[class_id][i]);
      expected.class_id = CLASS_W'(class_id);
      expected.host_tag = m_tag[m_list[class_id][i]];
      expected.stamp    = m_stamp[m_list[class_id][i]];
      expected.dump     = 1'b0;
      expected.last     = (i == size - 1);
      rec_expected.push_back(expected);
    end
    walk_active = 1'b1;
    walk_accept_cycle = cycle;
    walk_records_seen = 0;
    walk_gap = 0;
  endfunction

  // Checks made just before each rising edge, then the transfers of that edge
  function automatic void sample ();
    bit ins_go;
    bit fl_go;
    int low;
    int high;
    entry_rec_t expected;

    // Nothing is defined before the first edge
    if (cycle == 0) return;

    // Reset. The first cycle of reset is checked in the reset cases only, so
    // that one fault there does not mark every case.
    if (!rst_n) begin
      if ((reset_strict || reset_edges > 0) &&
          (ins_ready || fl_ready || walk_ready || rsp_valid || rec_valid))
        fail($sformatf(
             "ready or valid high in reset (ins %b fl %b walk %b rsp %b rec %b)",
             ins_ready,
             fl_ready,
             walk_ready,
             rsp_valid,
             rec_valid
             ));
      if ((reset_strict || reset_edges > 0) && wcq_ready) fail("o_ready high in reset");
      reset_edges++;
      return;
    end
    reset_edges = 0;

    // Init sweep
    if (!seen_ready) begin
      if (wcq_ready) begin
        seen_ready  = 1'b1;
        sweep_len   = sweep_count;
        ready_cycle = cycle;
        if (sweep_count < ENTRIES - 1 || sweep_count > ENTRIES + SWEEP_SLACK)
          fail($sformatf(
               "o_ready rose %0d cycles after reset, expected about %0d", sweep_count, ENTRIES));
      end else begin
        sweep_count++;
        if (ins_ready || fl_ready || walk_ready || rsp_valid || rec_valid)
          fail("ready or valid high during the init sweep");
      end
    end else if (!wcq_ready) fail("o_ready fell outside reset");

    // Hold and event bits
    if (flush_hold && fl_ready) fail("o_fl_ready high while i_flush_hold is high");
    if ((events & ~(EVENTS'(1) << EV_FLUSH_PROTOCOL)) != '0)
      fail($sformatf("event bits outside EV_FLUSH_PROTOCOL: %h", events));

    // Cycle trace of one case (+trace=name)
    if (trace_on)
      $display(
          "[%0d] %s ins %b%b %0d/%0d fl %b%b %0d/%0d rsp %b%b ok %b busy %b counts %s ev %b hold %b walk %b%b rec %b%b",
          cycle,
          case_name,
          ins_valid,
          ins_ready,
          ins_entry,
          ins_class,
          fl_valid,
          fl_ready,
          fl_op,
          fl_entry,
          rsp_valid,
          rsp_ready,
          rsp_ok,
          wcq_busy,
          count_text(
              class_count
          ),
          events[EV_FLUSH_PROTOCOL],
          flush_hold,
          walk_valid,
          walk_ready,
          rec_valid,
          rec_ready
      );

    // Operations known to be applied: all of them once o_busy is low, an insert
    // once its response shows, and any operation OP_LATENCY cycles old while
    // the response stream has not been stalled for that long
    if (!rsp_ready) last_stall = cycle;
    while (pending.size() != 0 && cycle - pending[0].accept_cycle > OP_LATENCY &&
           cycle - last_stall > OP_LATENCY) begin
      void'(pending.pop_front());
    end
    if (!wcq_busy) begin
      known_ops = accepted_ops;
      pending.delete();
    end
    if (rsp_valid && !prev_rsp_hold && rsp_expected.size() != 0) begin
      foreach (pending[i]) begin
        if (pending[i].op_index == rsp_expected[0].op_index) begin
          pending.delete(i);
          break;
        end
      end
    end

    // Each count lies between the model with and without the effects not yet
    // known to be applied. Operations on different entries may take effect in
    // either order, so this is a range rather than a point.
    for (int c = 0; c < CLASSES; c++) begin
      low  = m_count[c];
      high = m_count[c];
      foreach (pending[i]) begin
        if (int'(pending[i].class_id) == c) begin
          if (pending[i].adds) low--;
          else high++;
        end
      end
      if (int'(class_count[c]) < low || int'(class_count[c]) > high)
        fail($sformatf(
             "class %0d count %0d, model %0d to %0d (counts %s, model %s, %0d operations pending)",
             c,
             class_count[c],
             low,
             high,
             count_text(
                 class_count
             ),
             model_count_text(),
             pending.size()
             ));
    end

    // Flush protocol events, allowing two cycles of lag behind the applied operations
    if (events[EV_FLUSH_PROTOCOL]) pulses++;
    if (pulses > m_errors)
      fail($sformatf("%0d flush protocol events, only %0d protocol errors sent", pulses, m_errors));
    if (pulses < errors_after[known_history[1]])
      fail($sformatf(
           "%0d flush protocol events, %0d protocol errors already applied",
           pulses,
           errors_after[known_history[1]]
           ));
    known_history[1] = known_history[0];
    known_history[0] = known_ops;

    // Insert responses
    if (rsp_valid) begin
      if (prev_rsp_hold && rsp_ok !== prev_rsp_ok) fail("o_ins_rsp_ok changed while stalled");
      if (rsp_expected.size() == 0) begin
        if (!prev_rsp_hold) fail("insert response with no insert outstanding");
      end else if (rsp_ready) begin
        if (rsp_ok !== rsp_expected[0].ok)
          fail($sformatf(
               "insert response for entry %0d: ok %b, expected %b",
               rsp_expected[0].entry,
               rsp_ok,
               rsp_expected[0].ok
               ));
        ins_pending[int'(rsp_expected[0].entry)]--;
        void'(rsp_expected.pop_front());
      end
    end else if (prev_rsp_hold) fail("o_ins_rsp_valid dropped before it was taken");
    prev_rsp_hold = rsp_valid && !rsp_ready;
    prev_rsp_ok   = rsp_ok;

    // Records
    if (walk_active && walk_records_seen > 0 && rec_ready && !rec_valid) begin
      walk_gap++;
      if (walk_strict && walk_gap > 1) fail("walk left more than one idle cycle between records");
    end
    if (walk_active && walk_records_seen == 0 && cycle - walk_accept_cycle > WALK_LATENCY_LIMIT &&
        cycle - walk_accept_cycle <= WALK_LATENCY_LIMIT + 1)
      fail($sformatf("no record %0d cycles after the walk was accepted", WALK_LATENCY_LIMIT));
    if (rec_valid) begin
      if (prev_rec_hold && rec !== prev_rec) fail("o_rec changed while stalled");
      if (rec_expected.size() == 0) begin
        if (!prev_rec_hold)
          fail($sformatf("record for entry %0d with no walk outstanding", rec.entry));
      end else if (rec_ready) begin
        expected = rec_expected.pop_front();
        records_checked++;
        if (rec !== expected)
          fail($sformatf(
               "record %0d: entry %0d class %0d tag %h stamp %0d dump %b last %b, expected entry %0d class %0d tag %h stamp %0d dump %b last %b",
               walk_records_seen,
               rec.entry,
               rec.class_id,
               rec.host_tag,
               rec.stamp,
               rec.dump,
               rec.last,
               expected.entry,
               expected.class_id,
               expected.host_tag,
               expected.stamp,
               expected.dump,
               expected.last
               ));
        if (walk_records_seen == 0) begin
          walk_first_cycle = cycle;
          if (cycle - walk_accept_cycle > walk_latency_max)
            walk_latency_max = cycle - walk_accept_cycle;
        end
        walk_last_cycle = cycle;
        walk_records_seen++;
        walk_gap = 0;
        if (rec_expected.size() == 0) begin
          walk_active = 1'b0;
          walks_done++;
        end
      end
    end else if (prev_rec_hold) fail("o_rec_valid dropped before it was taken");
    prev_rec_hold = rec_valid && !rec_ready;
    prev_rec      = rec;

    // Walk request
    if (walk_valid && walk_ready) accept_walk();

    if (measure_on && measure_ops > 0 && !ins_valid && !fl_valid) measure_idle++;

    // List operations. The testbench never offers one entry on both streams in
    // one cycle, so two transfers at one edge commute.
    ins_go = ins_valid && ins_ready;
    fl_go  = fl_valid && fl_ready;
    if (fl_go) accept_flush();
    if (ins_go) accept_insert();
  endfunction

  // Stimulus generators
  function automatic int class_pick();
    int draw;
    draw = below(10);
    if (draw < 4) return 0;
    return (draw - 4) / 2 + 1;
  endfunction

  function automatic void gen_insert();
    int entry;
    int class_id;
    if (gen_mode == GEN_RATE) begin
      if (m_count[rate_class] >= rate_cap) return;
      for (int attempt = 0; attempt < 32; attempt++) begin
        entry = below(ENTRIES);
        if (m_state[entry] == ENT_FREE && ins_pending[entry] == 0 &&
            cycle - freed_cycle[entry] >= reuse_gap && !(fl_valid && int'(fl_entry) == entry)) begin
          ins_q.push_back('{ENTRY_W'(entry), CLASS_W'(rate_class), random_tag(), -1, 1'b1});
          return;
        end
      end
      return;
    end

    entry = below(ENTRIES);
    if (chance(ins_good_percent)) begin
      for (int attempt = 0; attempt < 8; attempt++) begin
        if (m_state[entry] == ENT_FREE && ins_pending[entry] == 0) break;
        entry = below(ENTRIES);
      end
    end
    if (cycle - freed_cycle[entry] < reuse_gap) return;
    class_id = class_pick();
    ins_q.push_back('{ENTRY_W'(entry), CLASS_W'(class_id), random_tag(), -1, 1'b1});
  endfunction

  function automatic bit fl_blocked(int entry);
    if (ins_valid && int'(ins_entry) == entry) return 1'b1;
    return ins_pending[entry] != 0 && !allow_overlap;
  endfunction

  function automatic void gen_flush();
    int entry;
    int class_id;
    flush_op_e op;
    bit picked;
    if (gen_mode == GEN_RATE) begin
      foreach (m_list[rate_class][i]) begin
        entry = m_list[rate_class][i];
        if (!fl_blocked(entry)) begin
          op = m_state[entry] == ENT_LISTED ? FLUSH_START : FLUSH_DONE;
          fl_q.push_back('{op, ENTRY_W'(entry), -1, 1'b1});
          return;
        end
      end
      return;
    end

    picked = 1'b0;
    if (chance(fl_good_percent)) begin
      class_id = below(CLASSES);
      for (int step_class = 0; step_class < CLASSES && !picked; step_class++) begin
        if (m_list[(class_id+step_class)%CLASSES].size() != 0) begin
          class_id = (class_id + step_class) % CLASSES;
          entry = m_list[class_id][below(m_list[class_id].size())];
          if (m_state[entry] == ENT_LISTED) op = FLUSH_START;
          else op = chance(done_percent) ? FLUSH_DONE : FLUSH_ABORT;
          picked = 1'b1;
        end
      end
    end
    if (!picked) begin
      entry = below(ENTRIES);
      op = flush_op_e'(below(3));
    end
    if (fl_blocked(entry)) return;
    fl_q.push_back('{op, ENTRY_W'(entry), -1, 1'b1});
  endfunction

  // Drive the next cycle's inputs, just after the falling edge
  function automatic void drive();
    ins_op_t ins_head;
    fl_op_t  fl_head;

    if (ins_taken) ins_valid = 1'b0;
    if (fl_taken) fl_valid = 1'b0;
    if (walk_taken) walk_valid = 1'b0;
    ins_taken  = 1'b0;
    fl_taken   = 1'b0;
    walk_taken = 1'b0;

    rsp_ready  = chance(rsp_ready_percent);
    rec_ready  = chance(rec_ready_percent);

    // Random flush hold windows
    if (hold_random) begin
      if (hold_left > 0) hold_left--;
      else if (flush_hold) flush_hold = 1'b0;
      else if (chance(hold_percent)) begin
        flush_hold = 1'b1;
        hold_left  = below(60);
      end
    end

    // Insert stream
    if (!ins_valid) begin
      if (ins_q.size() == 0 && gen_ins_on) gen_insert();
      if (ins_q.size() != 0) begin
        ins_head = ins_q[0];
        if (ins_head.after < 0 || fl_accepted >= ins_head.after) begin
          if (fl_valid && fl_entry == ins_head.entry) begin
            if (ins_head.generated) void'(ins_q.pop_front());
          end else if (!chance(ins_idle_percent)) begin
            ins_valid    = 1'b1;
            ins_entry    = ins_head.entry;
            ins_class    = ins_head.class_id;
            ins_host_tag = ins_head.host_tag;
            ins_pending[int'(ins_head.entry)]++;
          end
        end
      end
    end

    // Flush stream
    if (!fl_valid) begin
      if (fl_q.size() == 0 && gen_fl_on) gen_flush();
      if (fl_q.size() != 0) begin
        fl_head = fl_q[0];
        if (fl_head.after < 0 || ins_accepted >= fl_head.after) begin
          if (fl_blocked(int'(fl_head.entry))) begin
            if (fl_head.generated) void'(fl_q.pop_front());
          end else if (!chance(fl_idle_percent)) begin
            fl_valid = 1'b1;
            fl_op    = fl_head.op;
            fl_entry = fl_head.entry;
          end
        end
      end
    end
  endfunction

  // One process samples before every rising edge and drives after every
  // falling edge. Test tasks only wait for it, which keeps them small.
  event stepped;

  initial begin
    forever begin
      #4;
      sample ();
      @(negedge clk);
      cycle++;
      drive();
      ->stepped;
    end
  end

  task automatic step();
    @(stepped);
  endtask

  // Script helpers. A script is pushed in one go with both queues empty, so "after" counts the
  // other stream's operations of the same script.
  task automatic push_insert(int entry, int class_id, int after = -1);
    ins_q.push_back('{ENTRY_W'(entry), CLASS_W'(class_id), random_tag(),
                    after < 0 ? -1 : fl_accepted + after, 1'b0});
  endtask

  task automatic push_flush(flush_op_e op, int entry, int after = -1);
    fl_q.push_back('{op, ENTRY_W'(entry), after < 0 ? -1 : ins_accepted + after, 1'b0});
  endtask

  task automatic stop_traffic();
    gen_ins_on  = 1'b0;
    gen_fl_on   = 1'b0;
    hold_random = 1'b0;
    // Drop generated operations that were never offered
    while (ins_q.size() > (ins_valid ? 1 : 0) && ins_q[ins_q.size()-1].generated)
      void'(ins_q.pop_back());
    while (fl_q.size() > (fl_valid ? 1 : 0) && fl_q[fl_q.size()-1].generated)
      void'(fl_q.pop_back());
  endtask

  // Wait until every insert is answered and wcq is idle. Flush events may stay
  // offered when drain_flush is 0 (flush hold high).
  task automatic wait_quiet(bit drain_flush, int limit = 20_000);
    int waited;
    waited = 0;
    while (!(ins_q.size() == 0 && !ins_valid && rsp_expected.size() == 0 &&
             (!drain_flush || (fl_q.size() == 0 && !fl_valid)) && known_ops == accepted_ops &&
             !walk_active && rec_expected.size() == 0)) begin
      step();
      waited++;
      if (waited > limit) begin
        fail($sformatf(
             "not idle after %0d cycles (inserts queued %0d, responses due %0d, flushes queued %0d, o_busy %b, records due %0d)",
             limit,
             ins_q.size(),
             rsp_expected.size(),
             fl_q.size(),
             wcq_busy,
             rec_expected.size()
             ));
        return;
      end
    end
    repeat (3) step();
    if (pulses != m_errors)
      fail($sformatf("%0d flush protocol events for %0d protocol errors", pulses, m_errors));
  endtask

  task automatic walk_one(int class_id, int ready_percent);
    int waited;
    int saved_percent;
    saved_percent     = rec_ready_percent;
    rec_ready_percent = ready_percent;
    walk_strict       = ready_percent == 100;
    walk_valid        = 1'b1;
    walk_class        = CLASS_W'(class_id);
    waited            = 0;
    while (walk_valid && !walk_taken) begin
      step();
      if (++waited > 200) begin
        fail($sformatf("walk of class %0d not accepted", class_id));
        walk_valid = 1'b0;
        rec_ready_percent = saved_percent;
        return;
      end
    end
    waited = 0;
    while (walk_active) begin
      step();
      if (++waited > 8 * ENTRIES + 400) begin
        fail($sformatf("walk of class %0d: %0d records missing", class_id, rec_expected.size()));
        rec_expected.delete();
        walk_active = 1'b0;
      end
    end
    // Nothing may follow the last record
    repeat (4) step();
    rec_ready_percent = saved_percent;
  endtask

  // Walk every non-empty class the way the sequencer does: hold flush events,
  // stop inserts, wait for the pipeline to empty, then walk.
  task automatic walk_classes(bit any_order, int ready_percent);
    bit saved_ins;
    bit saved_fl;
    bit saved_hold;
    int order[CLASSES];
    int swap_with;
    int held;
    saved_ins   = gen_ins_on;
    saved_fl    = gen_fl_on;
    saved_hold  = hold_random;
    gen_ins_on  = 1'b0;
    gen_fl_on   = 1'b0;
    hold_random = 1'b0;
    flush_hold  = 1'b1;
    while (ins_q.size() > (ins_valid ? 1 : 0) && ins_q[ins_q.size()-1].generated)
      void'(ins_q.pop_back());
    wait_quiet(1'b0);
    for (int c = 0; c < CLASSES; c++) order[c] = c;
    if (any_order) begin
      for (int c = CLASSES - 1; c > 0; c--) begin
        swap_with = below(c + 1);
        held = order[c];
        order[c] = order[swap_with];
        order[swap_with] = held;
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (m_count[order[c]] != 0)
        walk_one(order[c], ready_percent < 0 ? (chance(40) ? 100 : 20 + below(80)) : ready_percent);
    end
    flush_hold  = 1'b0;
    gen_ins_on  = saved_ins;
    gen_fl_on   = saved_fl;
    hold_random = saved_hold;
  endtask

  function automatic void expect_list(int class_id, int entries[$]);
    bit same;
    same = m_list[class_id].size() == entries.size();
    foreach (entries[i]) if (same && m_list[class_id][i] != entries[i]) same = 1'b0;
    if (!same)
      fail($sformatf(
           "model list of class %0d is %p, script expects %p", class_id, m_list[class_id], entries
           ));
  endfunction

  // Reset, optionally keeping the operations on offer
  task automatic reset_dut(bit keep_offers, int length);
    rst_n = 1'b0;
    if (!keep_offers) begin
      ins_valid = 1'b0;
      fl_valid  = 1'b0;
      ins_q.delete();
      fl_q.delete();
    end else begin
      while (ins_q.size() > (ins_valid ? 1 : 0)) void'(ins_q.pop_back());
      while (fl_q.size() > (fl_valid ? 1 : 0)) void'(fl_q.pop_back());
    end
    walk_valid  = 1'b0;
    flush_hold  = 1'b0;
    hold_random = 1'b0;
    hold_left   = 0;
    gen_ins_on  = 1'b0;
    gen_fl_on   = 1'b0;
    model_clear();
    scoreboard_clear();
    if (ins_valid) ins_pending[int'(ins_entry)] = 1;
    repeat (length) step();
    rst_n = 1'b1;
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!seen_ready) begin
      step();
      if (++waited > ENTRIES + 200) begin
        fail("o_ready never rose after reset");
        return;
      end
    end
  endtask

  function automatic void default_traffic();
    gen_mode          = GEN_RANDOM;
    ins_idle_percent  = 0;
    fl_idle_percent   = 0;
    rsp_ready_percent = 100;
    rec_ready_percent = 100;
    ins_good_percent  = 80;
    fl_good_percent   = 80;
    done_percent      = 60;
    hold_percent      = 0;
  endfunction

  task automatic begin_case(string name);
    case_name   = name;
    trace_on    = trace_case == name;
    case_errors = 0;
    default_traffic();
    reuse_gap     = REUSE_GAP;
    allow_overlap = 1'b0;
    reset_strict  = 1'b0;
    walk_any_time = 1'b0;
    reset_dut(1'b0, 3);
    wait_ready();
  endtask

  // Read every entry through the tag port, one a cycle as the tag pages do,
  // and compare with the model. Traffic must be stopped and wcq quiet.
  task automatic check_tags();
    for (int e = 0; e < ENTRIES; e++) begin
      tag_read  = 1'b1;
      tag_entry = ENTRY_W'(e);
      step();
      if (tag_listed != (m_state[e] != ENT_FREE)) begin
        fail($sformatf(
             "tag read of entry %0d: listed %b, model state %s", e, tag_listed, m_state[e].name()));
      end else if (tag_listed && (tag_host_tag != m_tag[e] || tag_stamp != m_stamp[e])) begin
        fail($sformatf(
             "tag read of entry %0d: host tag %h stamp %0d, model %h stamp %0d",
             e,
             tag_host_tag,
             tag_stamp,
             m_tag[e],
             m_stamp[e]
             ));
      end
    end
    tag_read = 1'b0;
    step();
  endtask

  // Finish a case: drain, read the tags and walk every class against the
  // model, and record the result
  task automatic end_case();
    stop_traffic();
    flush_hold = 1'b0;
    wait_quiet(1'b1);
    check_tags();
    walk_classes(1'b0, 100);
    wait_quiet(1'b1);
    if (num_cases < MAX_CASES) begin
      case_names[num_cases] = case_name;
      case_fails[num_cases] = case_errors;
      num_cases++;
    end
    $display("%-28s %s (%0d inserts, %0d flush events, %0d protocol errors so far)", case_name,
             case_errors == 0 ? "pass" : $sformatf("FAIL, %0d errors", case_errors), total_inserts,
             total_flushes, total_protocol);
  endtask

  task automatic setup_list(int class_id, int entries[$]);
    foreach (entries[i]) push_insert(entries[i], class_id);
    wait_quiet(1'b1);
  endtask

  task automatic wait_accepts(int inserts, int flushes, int limit, string what);
    int waited;
    waited = 0;
    while (ins_accepted < inserts || fl_accepted < flushes) begin
      step();
      if (++waited > limit) begin
        fail($sformatf("%s: not accepted within %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Directed cases

  // Offers held through reset and the sweep are taken only once o_ready is high
  task automatic case_init_sweep();
    int insert_cycle;
    int waited;
    begin_case("init_sweep");
    reset_strict = 1'b1;
    stop_traffic();
    rst_n = 1'b0;
    push_insert(5, 1);
    push_flush(FLUSH_START, 9);
    repeat (2) step();
    reset_dut(1'b1, 2);
    wait_ready();
    wait_accepts(1, 1, 8, "offers held through the sweep");
    if (ins_accept_cycle < ready_cycle || fl_accept_cycle < ready_cycle)
      fail($sformatf(
           "operation accepted before o_ready (insert %0d, flush %0d, ready %0d)",
           ins_accept_cycle,
           fl_accept_cycle,
           ready_cycle
           ));
    wait_quiet(1'b1);
    if (pulses != 1) fail("flush start on a free entry after the sweep raised no protocol event");

    // First cycle after the sweep, offered in the cycle o_ready is first high
    reset_dut(1'b0, 2);
    waited = 0;
    while (!wcq_ready && waited < ENTRIES + 200) begin
      step();
      waited++;
    end
    insert_cycle = cycle;
    push_insert(6, 0);
    push_flush(FLUSH_ABORT, 7);
    drive();
    if (!ins_valid || !fl_valid) fail("testbench did not offer in the first ready cycle");
    wait_accepts(1, 1, 8, "operations offered in the first ready cycle");
    $display("  insert offered in the first ready cycle taken %0d cycles later",
             ins_accept_cycle - insert_cycle);
    if (ins_accept_cycle - insert_cycle > 4)
      fail($sformatf("first insert took %0d cycles", ins_accept_cycle - insert_cycle));
    expect_list(0, '{6});
    end_case();
  endtask

  task automatic case_remove_head();
    begin_case("remove_head");
    setup_list(1, '{10, 11, 12, 13});
    push_flush(FLUSH_START, 10);
    push_flush(FLUSH_DONE, 10);
    push_flush(FLUSH_START, 11);
    push_flush(FLUSH_DONE, 11);
    wait_quiet(1'b1);
    expect_list(1, '{12, 13});
    push_flush(FLUSH_START, 12);
    push_flush(FLUSH_START, 13);
    push_flush(FLUSH_DONE, 12);
    push_flush(FLUSH_DONE, 13);
    wait_quiet(1'b1);
    expect_list(1, '{});
    end_case();
  endtask

  task automatic case_remove_tail();
    begin_case("remove_tail");
    setup_list(2, '{20, 21, 22, 23});
    push_flush(FLUSH_START, 23);
    push_flush(FLUSH_DONE, 23);
    push_flush(FLUSH_START, 22);
    push_flush(FLUSH_DONE, 22);
    wait_quiet(1'b1);
    expect_list(2, '{20, 21});
    push_flush(FLUSH_START, 21);
    push_flush(FLUSH_START, 20);
    push_flush(FLUSH_DONE, 21);
    push_flush(FLUSH_DONE, 20);
    wait_quiet(1'b1);
    expect_list(2, '{});
    end_case();
  endtask

  task automatic case_remove_middle();
    begin_case("remove_middle");
    setup_list(0, '{30, 31, 32});
    push_flush(FLUSH_START, 31);
    push_flush(FLUSH_DONE, 31);
    wait_quiet(1'b1);
    expect_list(0, '{30, 32});

    // Neighbours in the middle, removed in list order and in reverse
    setup_list(3, '{40, 41, 42, 43});
    setup_list(1, '{44, 45, 46, 47});
    push_flush(FLUSH_START, 41);
    push_flush(FLUSH_START, 42);
    push_flush(FLUSH_START, 46);
    push_flush(FLUSH_START, 45);
    push_flush(FLUSH_DONE, 41);
    push_flush(FLUSH_DONE, 42);
    push_flush(FLUSH_DONE, 46);
    push_flush(FLUSH_DONE, 45);
    wait_quiet(1'b1);
    expect_list(3, '{40, 43});
    expect_list(1, '{44, 47});

    // Head, middle and tail of one list back to back
    setup_list(2, '{50, 51, 52, 53, 54});
    push_flush(FLUSH_START, 50);
    push_flush(FLUSH_START, 52);
    push_flush(FLUSH_START, 54);
    push_flush(FLUSH_DONE, 52);
    push_flush(FLUSH_DONE, 50);
    push_flush(FLUSH_DONE, 54);
    wait_quiet(1'b1);
    expect_list(2, '{51, 53});
    end_case();
  endtask

  // The insert is offered in the cycle after the tail's flush done is taken
  task automatic case_insert_after_tail();
    begin_case("insert_after_tail");
    setup_list(1, '{10, 11, 12});
    push_flush(FLUSH_START, 12);
    push_flush(FLUSH_DONE, 12);
    push_insert(13, 1, 2);
    wait_quiet(1'b1);
    expect_list(1, '{10, 11, 13});

    // Two inserts straight after the new tail goes
    push_flush(FLUSH_START, 13);
    push_flush(FLUSH_DONE, 13);
    push_insert(14, 1, 2);
    push_insert(15, 1, 2);
    wait_quiet(1'b1);
    expect_list(1, '{10, 11, 14, 15});

    // Insert offered together with the done
    push_flush(FLUSH_START, 15);
    push_flush(FLUSH_DONE, 15);
    push_insert(16, 1, 1);
    wait_quiet(1'b1);
    expect_list(1, '{10, 11, 14, 16});

    // An insert to another class in between
    push_flush(FLUSH_START, 16);
    push_flush(FLUSH_DONE, 16);
    push_insert(17, 2, 1);
    push_insert(18, 1, 2);
    wait_quiet(1'b1);
    expect_list(1, '{10, 11, 14, 18});
    expect_list(2, '{17});
    end_case();
  endtask

  // Reuse of an entry a given number of cycles after its flush done was taken.
  // The front end may reuse an entry once its flush done is accepted, so the
  // insert must find it free however soon it follows.
  task automatic case_reuse_gap();
    int errors_before;
    begin_case("wcq_d8_reuse_after_done");
    for (int gap = 0; gap <= 12; gap++) begin
      errors_before = case_errors;
      setup_list(0, '{20, 21});
      push_flush(FLUSH_START, 21);
      push_flush(FLUSH_DONE, 21);
      wait_accepts(ins_accepted, fl_accepted + 2, 50, "flush of the tail");
      repeat (gap) step();
      push_insert(21, 0);
      drive();
      wait_quiet(1'b1);
      if (m_state[21] != ENT_LISTED) fail("model did not grant the reuse");
      push_flush(FLUSH_START, 20);
      push_flush(FLUSH_START, 21);
      push_flush(FLUSH_DONE, 20);
      push_flush(FLUSH_DONE, 21);
      wait_quiet(1'b1);
      $display("  insert offered %0d cycles after the flush done was taken: %s", gap,
               case_errors == errors_before ? "pass" : "FAIL");
      // Start the next gap from a known design state after a failure
      if (case_errors != errors_before) begin
        reset_dut(1'b0, 2);
        wait_ready();
      end
    end
    end_case();
  endtask

  // The same reuse with the insert port busy, so both request buffers are full
  // when the done is taken. Other inserts run ahead of the reuse by a varying
  // number, which moves the reuse against the port turns.
  task automatic case_reuse_busy();
    int errors_before;
    int failed_leads;
    begin_case("wcq_d8_reuse_port_busy");
    failed_leads = 0;
    for (int lead = 0; lead <= 6; lead++) begin
      for (int delay = 0; delay <= 2; delay++) begin
        errors_before = case_errors;
        reset_dut(1'b0, 2);
        wait_ready();
        setup_list(0, '{20, 21});
        for (int k = 0; k < lead; k++) push_insert(30 + k, 1, delay);
        push_insert(21, 0, 2);
        push_insert(40, 1);
        push_insert(41, 1);
        push_flush(FLUSH_START, 21);
        push_flush(FLUSH_DONE, 21);
        wait_quiet(1'b1);
        expect_list(0, '{20, 21});
        if (case_errors != errors_before) begin
          failed_leads++;
          $display("  reuse behind %0d inserts offered after %0d flush events: FAIL", lead, delay);
        end
      end
    end
    if (failed_leads == 0) $display("  reuse with the insert port busy: pass at every alignment");
    end_case();
  endtask

  task automatic case_abort_then_done();
    begin_case("abort_then_done");
    setup_list(0, '{60, 61, 62});
    push_flush(FLUSH_START, 61);
    push_flush(FLUSH_ABORT, 61);
    push_flush(FLUSH_DONE, 61);
    wait_quiet(1'b1);
    expect_list(0, '{60, 61, 62});
    if (m_errors != 1) fail("script expects one protocol error");

    push_flush(FLUSH_START, 61);
    push_flush(FLUSH_ABORT, 61);
    push_flush(FLUSH_START, 61);
    push_flush(FLUSH_DONE, 61);
    wait_quiet(1'b1);
    expect_list(0, '{60, 62});

    // Aborts at the head and tail keep the order
    push_flush(FLUSH_START, 60);
    push_flush(FLUSH_START, 62);
    push_flush(FLUSH_ABORT, 60);
    push_flush(FLUSH_ABORT, 62);
    push_insert(63, 0, 4);
    wait_quiet(1'b1);
    expect_list(0, '{60, 62, 63});
    end_case();
  endtask

  task automatic case_only_entry();
    begin_case("only_entry");
    setup_list(3, '{7});
    push_flush(FLUSH_START, 7);
    push_flush(FLUSH_DONE, 7);
    wait_quiet(1'b1);
    expect_list(3, '{});
    push_insert(7, 3);
    wait_quiet(1'b1);
    push_flush(FLUSH_START, 7);
    push_flush(FLUSH_DONE, 7);
    push_insert(8, 3, 2);
    wait_quiet(1'b1);
    push_insert(7, 3);
    wait_quiet(1'b1);
    expect_list(3, '{8, 7});
    push_flush(FLUSH_START, 8);
    push_flush(FLUSH_DONE, 8);
    push_flush(FLUSH_START, 7);
    push_flush(FLUSH_DONE, 7);
    push_insert(9, 3, 4);
    wait_quiet(1'b1);
    expect_list(3, '{9});
    end_case();
  endtask

  task automatic case_protocol_errors();
    begin_case("protocol_errors");
    setup_list(2, '{31});

    // Free entry
    push_flush(FLUSH_START, 30);
    push_flush(FLUSH_DONE, 30);
    push_flush(FLUSH_ABORT, 30);

    // Listed, not in flush
    push_flush(FLUSH_DONE, 31);
    push_flush(FLUSH_ABORT, 31);
    wait_quiet(1'b1);
    if (m_errors != 5) fail("script expects five protocol errors");

    // In flush
    push_flush(FLUSH_START, 31);
    push_flush(FLUSH_START, 31);
    wait_quiet(1'b1);

    // Inserts of entries that are not free change nothing
    push_insert(31, 2);
    push_insert(31, 0);
    push_insert(32, 1);
    push_insert(32, 1);
    push_insert(32, 3);
    wait_quiet(1'b1);
    expect_list(2, '{31});
    expect_list(1, '{32});
    expect_list(0, '{});
    if (m_next_stamp != 2) fail("script expects two granted inserts");

    push_flush(FLUSH_DONE, 31);
    push_flush(FLUSH_DONE, 31);
    wait_quiet(1'b1);
    push_insert(31, 0);
    wait_quiet(1'b1);
    expect_list(0, '{31});
    expect_list(2, '{});
    if (m_errors != 7) fail("script expects seven protocol errors");

    // Entries past the table and the unused op code 3
    if (ENTRIES < (1 << ENTRY_W)) begin
      push_insert(ENTRIES, 1);
      push_insert((1 << ENTRY_W) - 1, 2);
      push_flush(FLUSH_START, ENTRIES);
      push_flush(FLUSH_DONE, (1 << ENTRY_W) - 1);
      push_flush(FLUSH_ABORT, ENTRIES + 1);
    end
    push_flush(flush_op_e'(2'd3), 31);
    push_flush(flush_op_e'(2'd3), 30);
    wait_quiet(1'b1);
    expect_list(0, '{31});
    expect_list(1, '{32});
    end_case();
  endtask

  // Flush events wait while the hold is high and go in once it drops
  task automatic case_flush_hold();
    int start_count;
    begin_case("flush_hold");
    setup_list(0, '{1, 2, 3});
    flush_hold = 1'b1;
    push_flush(FLUSH_START, 2);
    repeat (40) step();
    if (fl_accepted != 0) fail("flush event accepted under hold");
    flush_hold = 1'b0;
    wait_accepts(0, 1, 8, "flush event after the hold dropped");

    // Short hold pulses against a steady flush stream
    start_count = fl_accepted;
    gen_fl_on   = 1'b1;
    hold_random = 1'b1;
    hold_percent    = 30;
    repeat (600) begin
      step();
      if (hold_left == 0 && chance(50)) hold_left = below(3);
    end
    gen_ins_on = 1'b1;
    repeat (2000) step();
    if (fl_accepted == start_count) fail("no flush event accepted between hold pulses");
    end_case();
  endtask

  // Fill every entry, walk, then flush them all out in random order
  task automatic case_fill_and_empty();
    int order[$];
    int swap_with;
    int held;

    begin_case("fill_and_empty");
    for (int e = 0; e < ENTRIES; e++) order.push_back(e);
    for (int e = ENTRIES - 1; e > 0; e--) begin
      swap_with = below(e + 1);
      held = order[e];
      order[e] = order[swap_with];
      order[swap_with] = held;
    end

    measure_on = 1'b1;
    measure_ops = 0;
    measure_inserts = 0;
    measure_flushes = 0;
    measure_idle = 0;
    measure_idle_used = 0;
    foreach (order[i]) push_insert(order[i], class_pick());
    wait_quiet(1'b1, 40 * ENTRIES);
    measure_on = 1'b0;
    report_rate("insert only", ENTRIES >= 1000);
    if (m_next_stamp != ENTRIES) fail("not every insert of a free entry was granted");

    push_insert(0, 1);
    push_insert(ENTRIES - 1, 2);
    wait_quiet(1'b1);
    walk_classes(1'b1, -1);

    for (int e = ENTRIES - 1; e > 0; e--) begin
      swap_with = below(e + 1);
      held = order[e];
      order[e] = order[swap_with];
      order[swap_with] = held;
    end
    measure_on = 1'b1;
    measure_ops = 0;
    measure_inserts = 0;
    measure_flushes = 0;
    measure_idle = 0;
    measure_idle_used = 0;
    foreach (order[i]) push_flush(FLUSH_START, order[i]);
    foreach (order[i]) push_flush(FLUSH_DONE, order[ENTRIES-1-i]);
    wait_quiet(1'b1, 40 * ENTRIES);
    measure_on = 1'b0;
    report_rate("flush only", 2 * ENTRIES >= 1000);
    for (int c = 0; c < CLASSES; c++)
      if (m_count[c] != 0) fail("model not empty after flushing every entry");
    end_case();
  endtask

  // Cycles in which the testbench offered nothing do not count against wcq
  function automatic void report_rate(string what, bit checked);
    real rate;
    int  cycles;
    cycles = measure_last - measure_first - measure_idle_used;
    rate   = measure_ops > 1 && cycles > 0 ? real'(measure_ops - 1) / real'(cycles) : 0.0;
    $display(
        "  rate %-12s %0d operations (%0d inserts, %0d flush) in %0d cycles (%0d with nothing offered): %0.3f per cycle%s",
        what, measure_ops, measure_inserts, measure_flushes, measure_last - measure_first,
        measure_idle_used, rate,
        checked ? string'("") : string'(", not checked (too few operations at this size)"));
    if (checked && (measure_ops < 1000 || rate < 0.25))
      fail($sformatf(
           "%s rate %0.3f per cycle over %0d operations, need 0.25 over 1000",
           what,
           rate,
           measure_ops
           ));
  endfunction

  // Back-to-back inserts and flush events on one list, both streams always offered
  task automatic case_rate(int cap, string what);
    int waited;
    begin_case({"rate_", what});
    gen_mode   = GEN_RATE;
    rate_class = 2;
    rate_cap   = cap;
    gen_ins_on = 1'b1;
    gen_fl_on  = 1'b1;
    waited     = 0;
    while (m_count[rate_class] < cap / 2 && waited < 20 * ENTRIES) begin
      step();
      waited++;
    end
    measure_on = 1'b1;
    measure_ops = 0;
    measure_inserts = 0;
    measure_flushes = 0;
    measure_idle = 0;
    measure_idle_used = 0;
    waited = 0;
    while (measure_ops < RATE_OPS && waited < 8 * RATE_OPS) begin
      step();
      waited++;
    end
    measure_on = 1'b0;
    report_rate(what, 1'b1);
    end_case();
  endtask

  // Walk a long list with the record stream never stalled
  task automatic case_walk_rate();
    int  size;
    real rate;
    begin_case("walk_rate");
    size = ENTRIES > 512 ? 512 : ENTRIES;
    for (int e = 0; e < size; e++) push_insert(e, 3);
    wait_quiet(1'b1, 40 * size);
    walk_classes(1'b0, 100);
    rate = real'(size - 1) / real'(walk_last_cycle - walk_first_cycle);
    $display("  walk of %0d records: first after %0d cycles, then %0.3f per cycle", size,
             walk_first_cycle - walk_accept_cycle, rate);
    if (rate < 0.5) fail($sformatf("walk delivered %0.3f records per cycle, need 0.5", rate));
    walk_classes(1'b0, 30);
    end_case();
  endtask

  function automatic void random_phase();
    int kind;
    int ready_choice[4] = '{100, 80, 50, 15};
    kind              = below(4);
    ins_good_percent  = 60 + below(40);
    fl_good_percent   = 60 + below(40);
    done_percent      = 40 + below(50);
    rsp_ready_percent = ready_choice[below(4)];
    hold_percent      = below(3);
    case (kind)
      0: begin
        ins_idle_percent = 50;
        fl_idle_percent  = 50;
      end
      1: begin
        ins_idle_percent = 10;
        fl_idle_percent  = 85;
      end
      2: begin
        ins_idle_percent = 85;
        fl_idle_percent  = 5;
        done_percent     = 85;
      end
      default: begin
        ins_idle_percent = 0;
        fl_idle_percent  = 0;
      end
    endcase
  endfunction

  task automatic case_random(int cycles);
    begin_case("random");
    gen_ins_on  = 1'b1;
    gen_fl_on   = 1'b1;
    hold_random = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      if (n % 700 == 0) random_phase();
      if (n % 3000 == 1500) walk_classes(chance(50), -1);
      step();
    end
    end_case();
  endtask

  // Counterexamples of the pipeline model. Requests are back to back: the
  // second one waits while the first issues.

  // D1: a walk and an insert of its class taken in one cycle, record held
  task automatic case_d1();
    int held;
    int inserts_before;
    begin_case("wcq_d1_walk_and_insert");
    setup_list(2, '{40});
    inserts_before = ins_accepted;
    rec_ready_percent = 0;
    walk_strict = 1'b0;
    push_insert(41, 2);
    walk_valid = 1'b1;
    walk_class = 2'd2;
    drive();
    held = 0;
    while (walk_valid && !walk_taken && held < 20) begin
      step();
      held++;
    end
    if (ins_accepted != inserts_before + 1 || ins_accept_cycle != walk_accept_cycle)
      fail("insert and walk were not accepted in one cycle, so the case did not run");
    repeat (10) begin
      step();
      if (rsp_valid) fail("insert answered while the walk waits on its record");
      if (class_count[2] != 1) fail("class count changed while the walk waits on its record");
    end
    rec_ready_percent = 100;
    held = 0;
    while (walk_active && held < 50) begin
      step();
      held++;
    end
    if (walk_active) fail("walk did not end");
    wait_quiet(1'b1);
    expect_list(2, '{40, 41});
    end_case();
  endtask

  // D2: flush start right behind the insert of the same entry
  task automatic case_d2();
    begin_case("wcq_d2_insert_then_start");
    allow_overlap = 1'b1;
    push_insert(42, 1);
    push_flush(FLUSH_START, 42, 1);
    wait_quiet(1'b1);
    if (m_state[42] != ENT_IN_FLUSH || m_errors != 0)
      fail("model does not expect the start to succeed");
    allow_overlap = 1'b0;
    push_flush(FLUSH_DONE, 42);
    wait_quiet(1'b1);
    expect_list(1, '{});
    end_case();
  endtask

  // D3: only entry in flush, insert to the class and its done together
  task automatic case_d3();
    begin_case("wcq_d3_insert_with_done");
    setup_list(3, '{43});
    push_flush(FLUSH_START, 43);
    wait_quiet(1'b1);
    push_insert(44, 3);
    push_flush(FLUSH_DONE, 43);
    wait_quiet(1'b1);
    expect_list(3, '{44});
    end_case();
  endtask

  // D4 and D5: two neighbours done back to back
  task automatic case_d4_d5();
    begin_case("wcq_d4_d5_neighbour_done");
    setup_list(0, '{45, 46, 47});
    push_flush(FLUSH_START, 45);
    push_flush(FLUSH_START, 46);
    push_flush(FLUSH_START, 47);
    wait_quiet(1'b1);
    push_flush(FLUSH_DONE, 46);
    push_flush(FLUSH_DONE, 47);
    wait_quiet(1'b1);
    expect_list(0, '{45});

    setup_list(2, '{48, 49, 50});
    push_flush(FLUSH_START, 48);
    push_flush(FLUSH_START, 49);
    push_flush(FLUSH_START, 50);
    wait_quiet(1'b1);
    push_flush(FLUSH_DONE, 49);
    push_flush(FLUSH_DONE, 48);
    wait_quiet(1'b1);
    expect_list(2, '{50});
    end_case();
  endtask

  // D6: start, abort, start, done, abort on one entry
  task automatic case_d6();
    begin_case("wcq_d6_flush_sequence");
    setup_list(1, '{51});
    push_flush(FLUSH_START, 51);
    push_flush(FLUSH_ABORT, 51);
    push_flush(FLUSH_START, 51);
    push_flush(FLUSH_DONE, 51);
    push_flush(FLUSH_ABORT, 51);
    wait_quiet(1'b1);
    if (m_errors != 1 || m_state[51] != ENT_FREE)
      fail("model does not expect one error and a free entry");
    expect_list(1, '{});
    end_case();
  endtask

  // D7: only entry removed, insert to the class back to back with the done
  task automatic case_d7();
    begin_case("wcq_d7_only_entry_replaced");
    setup_list(0, '{52});
    push_flush(FLUSH_START, 52);
    push_flush(FLUSH_DONE, 52);
    push_insert(53, 0, 1);
    wait_quiet(1'b1);
    expect_list(0, '{53});
    end_case();
  endtask

  // D9: reset while an insert and a flush event are offered, a response is
  // held and a walk has its record waiting
  task automatic case_d9();
    int waited;
    begin_case("wcq_d9_reset_with_work_waiting");
    reset_strict = 1'b1;
    setup_list(1, '{10, 11, 12});
    rsp_ready_percent = 0;
    push_insert(13, 1);
    waited = 0;
    while (!rsp_valid && waited < 30) begin
      step();
      waited++;
    end

    walk_any_time = 1'b1;
    walk_strict = 1'b0;
    rec_ready_percent = 0;
    walk_valid = 1'b1;
    walk_class = 2'd1;
    waited = 0;
    while (!rec_valid && waited < 60) begin
      step();
      waited++;
    end
    push_insert(14, 2);
    push_flush(FLUSH_START, 10);
    drive();
    repeat (3) step();
    if (!(rsp_valid && rec_valid && ins_valid && fl_valid))
      fail($sformatf(
           "case did not set up (response %b, record %b, insert %b, flush %b offered)",
           rsp_valid,
           rec_valid,
           ins_valid,
           fl_valid
           ));

    reset_dut(1'b1, 3);
    rsp_ready_percent = 100;
    rec_ready_percent = 100;
    wait_ready();
    wait_accepts(1, 1, 8, "offers held across reset");
    wait_quiet(1'b1);
    expect_list(2, '{14});
    expect_list(1, '{});
    end_case();
  endtask

  // Reset in mid-traffic with an insert on offer, which must go in first after the sweep
  task automatic case_reset_traffic();
    int length;
    int class_id;
    int waited;
    begin_case("reset_mid_traffic");
    reset_strict = 1'b1;
    for (int round = 0; round < 4; round++) begin
      gen_ins_on  = 1'b1;
      gen_fl_on   = 1'b1;
      hold_random = 1'b1;
      repeat (400 + below(
          400
      )) begin
        if (below(300) == 0) random_phase();
        step();
      end
      if (round == 1) walk_classes(1'b0, -1);
      repeat (below(20)) step();

      // Last round: reset while a walk has records left and the stream is stalled
      if (round == 3) begin
        stop_traffic();
        flush_hold = 1'b1;
        // Skip the entry of a flush event held on offer, which would block the insert
        for (int entry = 0; entry < 4; entry++) begin
          if (!(fl_valid && int'(fl_entry) == entry)) push_insert(entry, 3);
        end
        wait_quiet(1'b0);
        class_id = 3;
        while (m_count[class_id] == 0) class_id--;
        rec_ready_percent = 30;
        walk_strict = 1'b0;
        walk_valid = 1'b1;
        walk_class = CLASS_W'(class_id);
        waited = 0;
        while ((walk_valid || walk_records_seen == 0) && waited < 100) begin
          step();
          waited++;
        end
        if (!walk_active) fail("walk ended before the reset, so the case did not run");
        rec_ready_percent = 0;
        repeat (3) step();
      end
      if (!ins_valid) begin
        ins_q.delete();
        push_insert(below(ENTRIES), below(CLASSES));
        ins_idle_percent = 0;
        gen_ins_on = 1'b0;
        drive();
      end
      length = round == 0 ? 1 : 2 + below(5);
      reset_dut(1'b1, length);
      rsp_ready_percent = 100;
      wait_ready();
      wait_accepts(1, 0, 6, "insert offered across reset");
      $display("  reset of %0d cycles: insert held across it taken %0d cycles after o_ready",
               length, ins_accept_cycle - ready_cycle);
      if (ins_accept_cycle - ready_cycle > 4)
        fail($sformatf(
             "insert offered across reset taken %0d cycles after o_ready",
             ins_accept_cycle - ready_cycle
             ));
      wait_quiet(1'b1);
      if (m_next_stamp != 1) fail("the first insert after reset was not granted");
      walk_classes(1'b0, 100);
    end
    end_case();
  endtask

  // Watchdog
  string run_name = "tb_psb_wcq";
  int watchdog = 0;
  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WATCHDOG_CYCLES) begin
      $display("%s: FAIL (watchdog after %0d cycles in %s)", run_name, WATCHDOG_CYCLES, case_name);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int failed;
    int seed;
    int random_cycles;
    seed = 1;
    random_cycles = RANDOM_CYCLES;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("random_cycles=%d", random_cycles));
    void'($value$plusargs("trace=%s", trace_case));
    rng_state = rng_state ^ {32'd0, seed};
    run_name  = $sformatf("tb_psb_wcq ENTRIES=%0d seed %0d", ENTRIES, seed);
    model_clear();
    scoreboard_clear();
    $display("%s, %0d random cycles", run_name, random_cycles);

    case_init_sweep();
    $display("  init sweep: o_ready after %0d cycles", sweep_len);
    case_remove_head();
    case_remove_tail();
    case_remove_middle();
    case_insert_after_tail();
    case_reuse_gap();
    case_reuse_busy();
    case_abort_then_done();
    case_only_entry();
    case_protocol_errors();
    case_flush_hold();
    case_fill_and_empty();
    case_rate(ENTRIES * 3 / 4, "long_list");
    case_rate(4, "short_list");
    case_walk_rate();
    case_d1();
    case_d2();
    case_d3();
    case_d4_d5();
    case_d6();
    case_d7();
    case_d9();
    case_reset_traffic();
    case_random(random_cycles);

    $display(
        "%0d walks, %0d records, %0d inserts (%0d refused), %0d flush events (%0d protocol errors), longest walk start %0d cycles",
        walks_done, records_checked, total_inserts, total_refused, total_flushes, total_protocol,
        walk_latency_max);
    failed = 0;
    for (int i = 0; i < num_cases; i++) begin
      if (case_fails[i] != 0) begin
        $display("failed case: %s (%0d errors)", case_names[i], case_fails[i]);
        failed++;
      end
    end
    if (errors == 0) begin
      $display("%s: PASS", run_name);
      $finish;
    end else begin
      $display("%s: FAIL (%0d errors in %0d of %0d cases)", run_name, errors, failed, num_cases);
      $fatal(1, "tb_psb_wcq failed");
    end
  end

endmodule
