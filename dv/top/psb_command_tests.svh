// ARM against a fault while it waits for the pool total, and APB transfers across a reset

// Port monitor

longint unsigned arm_wait_first_setup;
longint unsigned arm_wait_cmd_setup;
longint unsigned arm_wait_armed_at;
longint unsigned arm_wait_fence_at;
bit [15:0] arm_wait_first_addr;
mode_e arm_wait_mode_last;

always @(posedge clk) begin
  if (rst_n && psel && !penable && pwrite) begin
    if (paddr == REG_CMD) arm_wait_cmd_setup = cycle;
    else if (paddr == arm_wait_first_addr) arm_wait_first_setup = cycle;
  end
  if (rst_n && top_mode != arm_wait_mode_last) begin
    if (top_mode == MODE_ARMED) arm_wait_armed_at = cycle;
    if (top_mode == MODE_FENCE) arm_wait_fence_at = cycle;
  end
  arm_wait_mode_last = top_mode;
end

typedef enum {
  ARM_WAIT_CHAN,
  ARM_WAIT_POOL
} arm_wait_variant_e;

typedef struct {
  int        target;
  longint    offset;
  bit [2:0]  status;
  longint    answer;
  bit        armed;
} arm_wait_row_t;

function automatic string arm_wait_name(arm_wait_variant_e variant);
  return (variant == ARM_WAIT_CHAN) ? "CHAN_ENABLE" : "POOL_COUNT";
endfunction

function automatic string arm_wait_status_name(bit [2:0] status);
  case (status)
    CMD_OK: return "OK";
    CMD_BAD_MODE: return "BAD_MODE";
    CMD_BAD_CONFIG: return "BAD_CONFIG";
    CMD_EMPTY_POOL: return "EMPTY_POOL";
    CMD_POWER_NOT_OK: return "POWER_NOT_OK";
    CMD_NOT_READY: return "NOT_READY";
    default: return $sformatf("status %0d", status);
  endcase
endfunction

// Cycle text relative to a named cycle, as A+3 or r-1
function automatic string cycle_text(string base, longint delta);
  return $sformatf("%s%s%0d", base, (delta < 0) ? "-" : "+", (delta < 0) ? -delta : delta);
endfunction

// The write that completes the pool, and the address it goes to
function automatic bit [15:0] arm_wait_addr(arm_wait_variant_e variant);
  return (variant == ARM_WAIT_CHAN) ? REG_CHAN_ENABLE : pool_count_addr(CHANNELS - 1, 0);
endfunction

function automatic bit [31:0] arm_wait_data(arm_wait_variant_e variant);
  return (variant == ARM_WAIT_CHAN) ? (32'h1 << CHANNELS) - 1 : pool_blocks;
endfunction

// A fresh block whose pool fails the ARM check until one more write. The
// pool sits on the last channel only. With CHAN_ENABLE at channels 0 and 1
// the reserves pass but no ordinary page is enabled, and otherwise every
// POOL_COUNT is zero. The journal and bitmap are empty, so a dump is the
// tag pages and the seal.
task automatic arm_wait_prepare(arm_wait_variant_e variant, bit [31:0] generation);
  int last;
  default_config();
  cfg.generation = generation;
  cfg.journal_end = cfg.journal_start;
  cfg.bitmap_len = 0;
  flash_prog_time = 400;
  flash_prog_jitter = 40;
  bring_up();
  write_config();

  last = CHANNELS - 1;
  pool_allowed.delete();
  for (int chan = 0; chan < CHANNELS; chan++) begin
    for (int die = 0; die < MAX_DIES; die++) begin
      bit used;
      used = chan == last && (variant == ARM_WAIT_CHAN || die == 0);
      if (used) begin
        for (int k = 0; k < pool_blocks; k++) begin
          u_apb.write(pool_block_addr(chan, die, k), pool_first_block + k);
          pool_allowed[{4'(chan), 2'(die), 12'(pool_first_block + k)}] = 1;
        end
      end
      u_apb.write(pool_count_addr(chan, die),
                  (used && variant == ARM_WAIT_CHAN) ? pool_blocks : 0);
    end
  end
  u_apb.write(pool_reserve_addr(0), 32'h8000_0000 | (0 << 16) | (1 << 12) | 900);
  u_apb.write(pool_reserve_addr(1), 32'h8000_0000 | (1 << 16) | (2 << 12) | 901);
  pool_allowed[{4'd0, 2'd1, 12'd900}] = 1;
  pool_allowed[{4'd1, 2'd2, 12'd901}] = 1;
  cfg.pool_pages = longint'((variant == ARM_WAIT_CHAN) ? MAX_DIES : 1) * pool_blocks *
      pages_per_block;
  if (variant == ARM_WAIT_CHAN) u_apb.write(REG_CHAN_ENABLE, 32'h3);

  u_apb.write(REG_IRQ_ENABLE, 32'h0000_0C00);
  arm_wait_first_addr = arm_wait_addr(variant);
  wait_sweep();
  arm_wait_armed_at = 0;
  arm_wait_fence_at = 0;
endtask

// The pool write and CMD = ARM queued together, so that the CMD setup cycle
// follows the first transfer at once. With fault_edge set, the power-good
// line drops in the second cycle after that edge.
task automatic arm_wait_pair(arm_wait_variant_e variant, longint unsigned setup_edge,
                             longint fault_edge);
  bit [31:0] rdata;
  bit first_error;
  bit cmd_error;
  fork
    u_apb.access(1, arm_wait_addr(variant), arm_wait_data(variant), 4'hF, rdata, first_error,
                 setup_edge);
    begin
      #0;
      u_apb.access(1, REG_CMD, CMD_ARM, 4'hF, rdata, cmd_error);
    end
    begin
      if (fault_edge >= 0) begin
        while (cycle < fault_edge) @(posedge clk);
        u_pmic.power_fail(2'b01);
      end
    end
  join
  if (first_error) tb_error($sformatf("%s write refused", arm_wait_name(variant)));
  if (cmd_error) tb_error("CMD write refused");
endtask

task automatic arm_wait_answer(output bit [2:0] status);
  bit [31:0] value;
  int polls;
  polls = 0;
  do begin
    u_apb.read(REG_CMD_STATUS, value);
    if (++polls > 1000) tb_fail("ARM stays busy");
  end while (value[31]);
  if (value[5:4] != CMD_ARM) tb_error($sformatf("CMD_STATUS %h names another command", value));
  status = value[2:0];
endtask

// The dump of an armed block after its fault, with no entry listed
task automatic arm_wait_dump(string label);
  model_entry_t entries[$];
  model_dump dump;
  longint unsigned start;
  start = cycle;
  while (arm_wait_fence_at == 0 || arm_wait_fence_at < fault_cycle) begin
    @(posedge clk);
    if (cycle - start > 64)
      tb_fail($sformatf("%s: ARM accepted, fault qualified, mode %0d and no FENCE", label,
                        top_mode));
  end
  wait_sealed(400000, 0, label);
  u_apb.expect_read(REG_STATUS, MODE_SEALED, 32'hF);
  u_host.listed(entries);
  if (entries.size() != 0) tb_error($sformatf("%s: %0d entries listed", label, entries.size()));
  check_against_model(entries, dump);
endtask

// First run of a variant: the stale pool is refused, the pair is accepted
// with no fault, and a later fault dumps. Returns the wait states of the
// pool write and, when asked, the delay from the line drop to the fault.
task automatic arm_wait_baseline(arm_wait_variant_e variant, bit [31:0] generation,
                                 bit calibrate, inout longint latency, output longint first_waits);
  bit [2:0] status;
  string label;
  label = $sformatf("%s baseline", arm_wait_name(variant));
  arm_wait_prepare(variant, generation);
  arm(CMD_EMPTY_POOL);

  arm_wait_pair(variant, cycle + 4, -1);
  first_waits = longint'(arm_wait_cmd_setup) - longint'(arm_wait_first_setup) - 2;
  arm_wait_answer(status);
  if (status != CMD_OK)
    tb_error($sformatf("%s: ARM after the pool write answered %s", label,
                       arm_wait_status_name(status)));
  if (variant == ARM_WAIT_CHAN ? first_waits != 0 : first_waits < 2 || first_waits > 20)
    tb_fail($sformatf("%s: CMD setup cycle %0d cycles after the first setup", label,
                      longint'(arm_wait_cmd_setup) - longint'(arm_wait_first_setup)));
  u_host.open = 1;

  fault_qualified();
  if (calibrate) latency = longint'(fault_cycle) - longint'(u_pmic.last_t0);
  arm_wait_dump(label);
  u_host.open = 0;
  $display("[%0d] %s: pool write with %0d wait states, ARM %s, fault %0d cycles after t0",
           cycle, label, first_waits, arm_wait_status_name(status),
           longint'(fault_cycle) - longint'(u_pmic.last_t0));
endtask

// One point: the fault qualified offset cycles after the CMD access cycle A
task automatic arm_wait_point(arm_wait_variant_e variant, int offset, bit [31:0] generation,
                              longint latency, longint first_waits, output arm_wait_row_t row);
  longint unsigned setup;
  longint unsigned access_cycle;
  longint target_fault;
  longint unsigned start;
  int programs_before;
  bit [2:0] status;
  bit [31:0] value;
  string label;

  arm_wait_prepare(variant, generation);
  programs_before = progs.size();
  setup = cycle + 24 + latency;
  target_fault = longint'(setup) + 3 + first_waits + offset;
  fault_seen = 0;
  arm_wait_pair(variant, setup - 1, target_fault - latency - 2);
  start = cycle;
  while (!fault_seen) begin
    @(posedge clk);
    if (cycle - start > 1000) tb_fail("no fault qualified after the line dropped");
  end
  access_cycle = arm_wait_cmd_setup + 1;
  arm_wait_answer(status);

  row = '{offset, longint'(fault_cycle) - longint'(access_cycle), status, 0, 0};
  label = $sformatf("%s, fault at %s", arm_wait_name(variant), cycle_text("A", row.offset));
  if (row.offset != offset)
    tb_error($sformatf("%s: placed for %s", label, cycle_text("A", offset)));
  if (arm_wait_cmd_setup != arm_wait_first_setup + 2 + first_waits)
    tb_error($sformatf("%s: CMD setup cycle %0d cycles after the pool write's", label,
                       arm_wait_cmd_setup - arm_wait_first_setup));

  // an accepted ARM must dump, whatever the order of ARMED and the fault
  if (status == CMD_OK) begin
    row.armed = 1;
    if (arm_wait_armed_at == 0)
      tb_error($sformatf("%s: ARM answered OK and the mode never showed ARMED", label));
    else row.answer = longint'(arm_wait_armed_at) - longint'(access_cycle);
    arm_wait_dump(label);
  end else if (status == CMD_POWER_NOT_OK) begin
    log_record_t seen[$];
    bit logged;
    u_apb.read(REG_STATUS, value);
    if (value[3:0] != MODE_IDLE || (value & STATUS_PWR_OK) != 0)
      tb_error($sformatf("%s: STATUS %h after POWER_NOT_OK", label, value));
    if (arm_wait_armed_at != 0)
      tb_error($sformatf("%s: mode showed ARMED at %s and ARM answered POWER_NOT_OK", label,
                         cycle_text("A", longint'(arm_wait_armed_at) - longint'(access_cycle))));
    repeat (64) begin
      @(posedge clk);
      if (adm_ready) begin
        tb_error($sformatf("%s: admission open after POWER_NOT_OK", label));
        break;
      end
    end
    if (progs.size() != programs_before)
      tb_error($sformatf("%s: %0d pages programmed after POWER_NOT_OK", label,
                         progs.size() - programs_before));
    drain_log(seen);
    logged = 0;
    foreach (seen[index]) begin
      if (seen[index].code == EV_CMD_REFUSED) begin
        logged = 1;
        row.answer = longint'(seen[index].stamp) + longint'(reset_end_cycle) -
            longint'(access_cycle);
      end
    end
    if (!logged) tb_error($sformatf("%s: no CMD_REFUSED in the log", label));
  end else begin
    tb_error($sformatf("%s: ARM answered %s", label, arm_wait_status_name(status)));
  end

  if (status == CMD_OK)
    $display("[%0d] %s: OK, ARMED from %s, FENCE from %s, dump sealed", cycle, label,
             cycle_text("A", row.answer),
             cycle_text("A", longint'(arm_wait_fence_at) - longint'(access_cycle)));
  else if (status == CMD_POWER_NOT_OK)
    $display("[%0d] %s: POWER_NOT_OK, CMD_REFUSED at %s, IDLE", cycle, label,
             cycle_text("A", row.answer));
endtask

// The answer can only turn from POWER_NOT_OK to OK once along the sweep,
// because the cycle of the decision does not depend on the fault
task automatic arm_wait_sweep(arm_wait_variant_e variant, longint latency, longint first_waits,
                              inout int generation, output int late_refusals);
  arm_wait_row_t rows[$];
  bit accepted;
  late_refusals = 0;
  for (int offset = -4; offset <= 12; offset++) begin
    arm_wait_row_t row;
    arm_wait_point(variant, offset, generation, latency, first_waits, row);
    generation++;
    rows.push_back(row);
  end

  accepted = 0;
  foreach (rows[index]) begin
    string point;
    point = $sformatf("%s, fault at %s", arm_wait_name(variant),
                      cycle_text("A", rows[index].offset));
    if (rows[index].status == CMD_OK) accepted = 1;
    if (rows[index].offset < 0 && rows[index].status != CMD_POWER_NOT_OK)
      tb_error($sformatf("%s: fault before the CMD access cycle and ARM answered %s", point,
                         arm_wait_status_name(rows[index].status)));
    if (rows[index].status != CMD_POWER_NOT_OK) continue;
    if (accepted) tb_error($sformatf("%s: POWER_NOT_OK after OK at an earlier fault", point));
    if (rows[index].offset >= 1) late_refusals++;
  end

  foreach (rows[index])
    $display("arm_fault_wait: %s write, fault at %s: %s, %s %s", arm_wait_name(variant),
             cycle_text("A", rows[index].offset), arm_wait_status_name(rows[index].status),
             either(rows[index].armed, "ARMED from", "CMD_REFUSED at"),
             cycle_text("A", rows[index].answer));
  $display("arm_fault_wait: %s write: %0d refusals with the fault after the CMD access cycle",
           arm_wait_name(variant), late_refusals);
endtask

task automatic test_arm_fault_wait();
  longint latency;
  longint first_waits;
  int generation;
  int late_chan;
  int late_pool;

  error_limit = 200;
  generation = 10;
  latency = -1;
  arm_wait_baseline(ARM_WAIT_CHAN, generation, 1, latency, first_waits);
  generation++;
  if (latency < 2 || latency > 32 + 4)
    tb_fail($sformatf("fault %0d cycles after t0 with a window of 32", latency));
  arm_wait_sweep(ARM_WAIT_CHAN, latency, first_waits, generation, late_chan);

  arm_wait_baseline(ARM_WAIT_POOL, generation, 0, latency, first_waits);
  generation++;
  arm_wait_sweep(ARM_WAIT_POOL, latency, first_waits, generation, late_pool);

  if (late_chan == 0)
    tb_error("CHAN_ENABLE write: no POWER_NOT_OK with the fault after the CMD access cycle");
  if (late_pool == 0)
    tb_error("POOL_COUNT write: no POWER_NOT_OK with the fault after the CMD access cycle");
endtask

// APB transfer across a reset

typedef struct {
  longint unsigned at;
  bit rst_n;
  bit psel;
  bit penable;
  bit pready;
  bit pslverr;
  bit [31:0] prdata;
} reset_cross_sample_t;

reset_cross_sample_t reset_cross_trace[$];
bit reset_cross_on;

always @(posedge clk)
  if (reset_cross_on)
    reset_cross_trace.push_back('{cycle, rst_n, psel, penable, pready, pslverr, prdata});

// A transfer with its setup cycle in r - 1 and reset low in cycles r to
// r + hold - 1, with the master holding PSEL and PENABLE until PREADY
task automatic reset_cross_run(bit write, bit [15:0] addr, bit [31:0] data, int hold,
                               bit [31:0] old_value, output bit [31:0] rdata, output bit error,
                               output longint ready_after, output int waits);
  longint unsigned first_reset;
  longint unsigned done_at;
  longint unsigned setup_at;
  string label;
  string trace;

  label = $sformatf("%s of %h across a reset of %0d cycles", either(write, "write", "read"), addr,
                    hold);
  u_apb.write(addr, old_value);
  first_reset = cycle + 20;
  reset_cross_trace.delete();
  reset_cross_on = 1;
  fork
    u_apb.access(write, addr, data, 4'hF, rdata, error, first_reset - 2);
    begin
      while (cycle < first_reset - 2) @(posedge clk);
      reset_block(hold);
    end
  join
  waits = u_apb.wait_states;
  @(posedge clk);
  reset_cross_on = 0;

  // placement, the reset cycles and the completion
  setup_at = 0;
  done_at = 0;
  trace = "";
  foreach (reset_cross_trace[index]) begin
    reset_cross_sample_t sample;
    sample = reset_cross_trace[index];
    if (sample.psel && !sample.penable && setup_at == 0) setup_at = sample.at;
    if (sample.psel && sample.penable && sample.pready && done_at == 0) done_at = sample.at;
    if (sample.at + 1 >= first_reset && (done_at == 0 || sample.at <= done_at))
      trace = {trace, $sformatf(" %s:%s%s%s%s",
                                cycle_text("r", longint'(sample.at) - longint'(first_reset)),
                                either(sample.rst_n, "", "R"), either(sample.psel, "S", ""),
                                either(sample.penable, "E", ""), either(sample.pready, "Y", ""))};
    if (!sample.rst_n && (sample.pready || sample.pslverr || sample.prdata != 0))
      tb_error($sformatf("%s: PREADY %0d, PSLVERR %0d, PRDATA %h in reset cycle %s", label,
                         sample.pready, sample.pslverr, sample.prdata,
                         cycle_text("r", longint'(sample.at) - longint'(first_reset))));
    if (sample.at >= first_reset && sample.at < first_reset + hold && sample.rst_n)
      tb_error($sformatf("%s: reset high in cycle %s", label,
                         cycle_text("r", longint'(sample.at) - longint'(first_reset))));
  end
  if (setup_at != first_reset - 1)
    tb_error($sformatf("%s: setup cycle at %s", label,
                       cycle_text("r", longint'(setup_at) - longint'(first_reset))));
  if (done_at == 0) tb_fail($sformatf("%s: no completion seen", label));
  ready_after = longint'(done_at) - longint'(first_reset + hold);
  $display("[%0d] %s: PREADY in cycle %s, %0d cycles after the reset, %0d wait states, PSLVERR %0d, PRDATA %h",
           cycle, label, cycle_text("r", longint'(done_at) - longint'(first_reset)), ready_after,
           waits, error, rdata);
  $display("[%0d] %s: cycles (R reset, S PSEL, E PENABLE, Y PREADY):%s", cycle, label, trace);

  // served as if its setup cycle were the last reset cycle
  if (ready_after != 1 || error)
    tb_error($sformatf("%s: PREADY %0d cycles after the reset with PSLVERR %0d, expected 1 and 0",
                       label, ready_after, error));
endtask

// What a register holds after the transfer, against the values it could take
function automatic string reset_cross_outcome(bit [31:0] value, bit [31:0] written,
                                              bit [31:0] reset_value, bit [31:0] old_value);
  if (value == written) return "written";
  if (value == reset_value) return "reset value";
  if (value == old_value) return "value before the reset";
  return "other";
endfunction

task automatic test_apb_reset_cross();
  int holds[2];
  bit [31:0] rdata;
  bit [31:0] value;
  bit error;
  longint ready_after;
  int waits;

  holds = '{1, 3};
  u_apb.wait_limit = 200;
  u_pmic.power_up();
  reset_block();
  wait_cycles(4);

  foreach (holds[index]) begin
    // IRQ_ENABLE, reset value 0
    reset_cross_run(1, REG_IRQ_ENABLE, 32'h0000_0C00, holds[index], 32'h0000_0003, rdata, error,
                    ready_after, waits);
    u_apb.read(REG_IRQ_ENABLE, value);
    $display("apb_reset_cross: IRQ_ENABLE write, reset of %0d: PREADY %0d cycles after the reset, %0d wait states, PSLVERR %0d, reads back %h (%s)",
             holds[index], ready_after, waits, error, value,
             reset_cross_outcome(value, 32'h0000_0C00, 0, 32'h0000_0003));
    if (value != 32'h0000_0C00) tb_error($sformatf("IRQ_ENABLE reads %h after the write", value));

    // GENERATION, reset value 1
    reset_cross_run(1, REG_GENERATION, 32'h0000_0077, holds[index], 32'h0000_0055, rdata, error,
                    ready_after, waits);
    u_apb.read(REG_GENERATION, value);
    $display("apb_reset_cross: GENERATION write, reset of %0d: PREADY %0d cycles after the reset, %0d wait states, PSLVERR %0d, reads back %h (%s)",
             holds[index], ready_after, waits, error, value,
             reset_cross_outcome(value, 32'h0000_0077, 1, 32'h0000_0055));
    if (value != 32'h0000_0077) tb_error($sformatf("GENERATION reads %h after the write", value));

    // GENERATION read, 0x55 before the reset
    reset_cross_run(0, REG_GENERATION, 0, holds[index], 32'h0000_0055, rdata, error, ready_after,
                    waits);
    $display("apb_reset_cross: GENERATION read, reset of %0d: PREADY %0d cycles after the reset, %0d wait states, PSLVERR %0d, PRDATA %h (%s)",
             holds[index], ready_after, waits, error, rdata,
             reset_cross_outcome(rdata, 32'hFFFF_FFFF, 1, 32'h0000_0055));
    if (rdata != 32'h0000_0001) tb_error($sformatf("GENERATION read gave %h", rdata));
    u_apb.expect_read(REG_GENERATION, 1);
  end

  // served normally afterwards
  u_apb.write(REG_IRQ_ENABLE, 0);
  u_apb.expect_read(REG_ID, 32'h5053_4C01);
endtask
