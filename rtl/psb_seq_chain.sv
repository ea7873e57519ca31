// Repeat-dump decisions of the sequencer. We track whether the chain since
// the last ARM is still open and whether its last dump is incomplete, hold a
// fault that qualifies while a dump or resume is running until the mode is
// SEALED or IDLE again, and then decide whether that fault starts a repeat
// dump or is refused. We also check the ARM generation against the chain and
// the last resume, and refuse a repeat dump whose generation would wrap.
module psb_seq_chain
  import psb_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input mode_e i_mode,

    input logic i_fault,
    input logic i_return,
    input logic i_arm,
    input logic i_config_write,

    // end of the last dump's seal, and what ckpt reports about the chain
    input logic i_seal_end,
    input logic i_seal_failed,
    input logic i_incomplete,
    input logic i_chain_full,

    // generation check for ARM
    input  logic [GEN_W-1:0] i_generation,
    input  logic [GEN_W-1:0] i_dump_generation,
    input  logic [GEN_W-1:0] i_resume_newest,
    output logic             o_generation_ok,

    // fault in SEALED or IDLE, held or new, and what it does
    output logic o_fault,
    output logic o_repeat,
    output logic o_refused
);

  logic remember_r;
  logic chain_open_r;
  logic incomplete_r;
  logic last_placed_r;
  logic sealed_before_r;
  logic generation_ok_r;
  logic generation_top_r;
  logic settled;
  logic running;
  logic chain_open;
  logic wants_repeat;
  logic seal_rule;

  assign settled = (i_mode == MODE_IDLE) || (i_mode == MODE_SEALED);
  assign running = i_mode inside {MODE_DRAIN, MODE_JOURNAL, MODE_SEAL, MODE_RESUME};

  // A held fault acts in the first cycle of SEALED or IDLE. The write flag
  // from regs comes one cycle after the write's own edge, so it closes the
  // chain at once to keep a fault in that cycle from starting a dump.
  assign o_fault = settled && (i_fault || remember_r);
  assign chain_open = chain_open_r && !i_config_write;
  assign wants_repeat = o_fault && chain_open && incomplete_r;

  // Resume falls back by one generation only, so a dump whose seal was not
  // placed may not be followed by another one once the chain has a seal.
  assign seal_rule = !last_placed_r && sealed_before_r;
  assign o_refused = wants_repeat && (seal_rule || i_chain_full || generation_top_r);
  assign o_repeat = wants_repeat && !seal_rule && !i_chain_full && !generation_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remember_r       <= 1'b0;
      chain_open_r     <= 1'b0;
      incomplete_r     <= 1'b0;
      last_placed_r    <= 1'b0;
      sealed_before_r  <= 1'b0;
      generation_ok_r  <= 1'b0;
      generation_top_r <= 1'b0;
    end else begin
      if (i_fault && running) begin
        remember_r <= 1'b1;
      end else if (i_return || settled) begin
        remember_r <= 1'b0;
      end

      if (i_arm) begin
        chain_open_r <= 1'b1;
      end else if (i_config_write || (wants_repeat && seal_rule)) begin
        chain_open_r <= 1'b0;
      end

      if (i_arm) begin
        incomplete_r    <= 1'b0;
        last_placed_r   <= 1'b0;
        sealed_before_r <= 1'b0;
      end else if (i_seal_end) begin
        incomplete_r    <= i_incomplete || i_seal_failed;
        last_placed_r   <= !i_seal_failed;
        sealed_before_r <= sealed_before_r || last_placed_r;
      end

      generation_ok_r  <= (i_generation > i_dump_generation) && (i_generation > i_resume_newest);

      // The dump generation changes only from DRAIN to SEAL, so the flag is
      // current by the time a fault in SEALED or IDLE reads it.
      generation_top_r <= (i_dump_generation == '1);
    end
  end

  assign o_generation_ok = generation_ok_r;

`ifndef SYNTHESIS
  property p_held_fault_running;
    @(posedge i_clk) disable iff (!i_rst_n) remember_r |-> running || settled;
  endproperty
  a_held_fault_running :
  assert property (p_held_fault_running)
  else $error("psb_seq_chain fault held outside a dump or resume");

  property p_repeat_or_refused;
    @(posedge i_clk) disable iff (!i_rst_n) !(o_repeat && o_refused);
  endproperty
  a_repeat_or_refused :
  assert property (p_repeat_or_refused)
  else $error("psb_seq_chain repeat dump both started and refused");

  property p_closed_after_refusal;
    @(posedge i_clk) disable iff (!i_rst_n) wants_repeat && seal_rule && !i_arm |=> !chain_open_r;
  endproperty
  a_closed_after_refusal :
  assert property (p_closed_after_refusal)
  else $error("psb_seq_chain chain still open after the failed-seal refusal");

  property p_no_repeat_without_arm;
    @(posedge i_clk) disable iff (!i_rst_n) o_repeat |-> chain_open_r && !i_config_write &&
        incomplete_r;
  endproperty
  a_no_repeat_without_arm :
  assert property (p_no_repeat_without_arm)
  else $error("psb_seq_chain repeat dump outside an open chain");

  property p_no_generation_wrap;
    @(posedge i_clk) disable iff (!i_rst_n) o_repeat |-> i_dump_generation != '1;
  endproperty
  a_no_generation_wrap :
  assert property (p_no_generation_wrap)
  else $error("psb_seq_chain repeat dump started at the top generation");
`endif

endmodule
