// Capacitor health test and event log, included in psb_model_pkg

// Health test

typedef struct {
  bit [15:0] pulse;
  bit [15:0] settle;
  bit [15:0] current;
  bit [15:0] cap_min;
  bit [15:0] cap_max;
  bit [15:0] cap_alarm;
} health_cfg_t;

// A voltage sample and the cycle it was strobed in
typedef struct {
  longint unsigned cycle;
  int code;
} vs_sample_t;

typedef struct {
  bit valid;
  int v1;
  int v2;
  int dv;
  longint unsigned q;
  bit kept;
  bit alarm;
  longint unsigned result_cycle;
} health_result_t;

class model_health;

  static function int median5(int values[5]);
    int sorted[5];
    sorted = values;
    sorted.sort();
    return sorted[2];
  endfunction

  // Median of the five latest samples strobed in cycle c - 3 or earlier, or
  // -1 when fewer than five were strobed by then
  static function int reading(ref vs_sample_t samples[$], input longint unsigned c);
    int values[5];
    int found;
    found = 0;
    for (int index = samples.size() - 1; index >= 0 && found < 5; index--) begin
      if (samples[index].cycle + 3 <= c) values[found++] = samples[index].code;
    end
    if (found < 5) return -1;
    return median5(values);
  endfunction

  // Outcome of a test that starts in cycle start and runs to its end
  static function health_result_t predict(health_cfg_t cfg, ref vs_sample_t samples[$],
                                          input longint unsigned start);
    health_result_t result;
    longint unsigned e2;
    longint unsigned span;
    result = '{default: 0};
    span = longint'(cfg.pulse) + cfg.settle;
    if (span == 0) span = 1;
    e2 = start + span;
    result.v1 = reading(samples, start - 1);
    result.v2 = reading(samples, e2 - 1);
    result.valid = result.v1 >= 0 && result.v2 >= 0;
    result.dv = result.v1 - result.v2;
    if (result.dv <= 0) begin
      result.result_cycle = e2 + 1;
      return result;
    end
    result.result_cycle = e2 + 18;
    result.q = (longint'(cfg.current) * cfg.pulse) / result.dv;
    result.kept = result.q <= 16'hFFFF && result.q >= cfg.cap_min && result.q <= cfg.cap_max;
    result.alarm = result.kept && result.q < cfg.cap_alarm;
    return result;
  endfunction

  // Largest distance between a kept estimate and the bank's capacitance,
  // C / (x - 1) + 1 for a droop of x codes, when both readings are
  // quantized the same way. Sample noise of +-n codes can move each
  // median by n, so the droop may read up to e = 1 + 2n codes off and the
  // distance grows to C * e / (x - e) + 1.
  static function real tolerance(real capacitance, int current, int pulse, int noise = 0);
    real droop;
    real error;
    droop = real'(current) * real'(pulse) / capacitance;
    error = 1.0 + 2.0 * noise;
    if (droop <= error) return capacitance * 1.0e6;
    return capacitance * error / (droop - error) + 1.0;
  endfunction

endclass

// Event log

localparam int MODEL_LOG_DEPTH = 64;
localparam int MODEL_EVENTS = LISTED_EVENTS;

typedef struct {
  bit [4:0]  code;
  bit [3:0]  mode;
  bit [31:0] stamp;
  bit [31:0] arg;
} log_record_t;

// Cycle-by-cycle log: pending events, rounds, the FIFO and its drop count
class model_event_log;
  log_record_t entries[$];
  log_record_t held[MODEL_EVENTS];
  bit pending[MODEL_EVENTS];
  bit in_round[MODEL_EVENTS];
  int round[$];
  int unsigned dropped;
  int unsigned counts[MODEL_EVENTS];

  function void reset();
    entries.delete();
    round.delete();
    dropped = 0;
    foreach (pending[e]) begin
      pending[e]  = 0;
      in_round[e] = 0;
      counts[e]   = 0;
    end
  endfunction

  function void drop();
    if (dropped != 16'hFFFF) dropped++;
  endfunction

  // One cycle: the pop (a LOG_POP read with this setup cycle), the entry
  // of the running round, then the pulses of the cycle with their mode,
  // stamp and argument. Returns whether the pop found an entry.
  function bit step(bit pop, log_record_t pulses[$], output log_record_t popped);
    int start_size;
    bit popped_one;
    start_size = entries.size();
    popped_one = 0;
    popped = '{default: 0};
    if (pop && start_size != 0) begin
      popped = entries.pop_front();
      popped_one = 1;
    end

    if (round.size() == 0) begin
      for (int e = 0; e < MODEL_EVENTS; e++) begin
        if (pending[e] && !in_round[e]) begin
          round.push_back(e);
          in_round[e] = 1;
        end
      end
    end
    if (round.size() != 0) begin
      int e;
      e = round.pop_front();
      pending[e]  = 0;
      in_round[e] = 0;
      if (start_size >= MODEL_LOG_DEPTH && !popped_one) drop();
      else entries.push_back(held[e]);
    end

    foreach (pulses[index]) begin
      int e;
      e = pulses[index].code;
      if (counts[e] != 16'hFFFF) counts[e]++;
      if (pending[e]) begin
        drop();
      end else begin
        pending[e] = 1;
        held[e] = pulses[index];
      end
    end
    return popped_one;
  endfunction

  function bit idle();
    foreach (pending[e]) if (pending[e]) return 0;
    return 1;
  endfunction
endclass

// Events of a whole dump and resume as firmware sees them: the fault in
// ARMED, the seal, a power return in SEALED, a refused RELEASE in IDLE and
// the resume. A mode of 4'hF in alternate means no second choice. SEALED
// is raised with the change to SEALED and logs it, and RESUME_DONE pulses
// in the last cycle of RESUME and logs that.
typedef struct {
  log_record_t expected[$];
  bit [3:0] alternate[$];
  bit [31:0] arg_mask[$];
} log_expect_t;

function automatic void expect_event(ref log_expect_t list, input int code, input int mode,
                                     input int alternate, input bit [31:0] arg,
                                     input bit [31:0] mask = '1);
  list.expected.push_back('{5'(code), 4'(mode), 0, arg});
  list.alternate.push_back(4'(alternate));
  list.arg_mask.push_back(mask);
endfunction

function automatic log_expect_t dump_resume_events(bit [31:0] energy, int seal_n,
                                                   int resume_result, int seal_copies);
  log_expect_t list;
  expect_event(list, EV_FAULT, MODE_ARMED, 4'hF, energy);
  expect_event(list, EV_SEALED, MODE_SEALED, 4'hF, 32'(seal_n));
  expect_event(list, EV_RETURN, MODE_SEALED, 4'hF, energy);
  expect_event(list, EV_BOUNCE, MODE_SEALED, 4'hF, energy);
  expect_event(list, EV_CMD_REFUSED, MODE_IDLE, 4'hF, 32'h0000_0011);

  // RESUME_STATUS in the pulse cycle: result and seal copies, the busy bit
  // may still show. The sequencer leaves RESUME one cycle after the pulse.
  expect_event(list, EV_RESUME_DONE, MODE_RESUME, 4'hF,
               32'(resume_result) | (32'(seal_copies) << 4), 32'h0000_00F7);
  return list;
endfunction
