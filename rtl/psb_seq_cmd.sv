// Firmware commands of the sequencer. We hold one command at a time, check it
// against the mode and the ARM conditions in the order that decides its
// refusal code, and answer it with a status. A command waits while a fault is
// being handled, so it always sees the mode the fault leads to, and an ARM
// also waits for the pool total to catch up with the last write.
module psb_seq_cmd
  import psb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_cmd_valid,
    output logic        o_cmd_ready,
    input  cmd_e        i_cmd,
    output logic        o_cmd_done,
    output cmd_status_e o_cmd_status,

    input logic  i_hold,
    input mode_e i_mode,
    input logic  i_wcq_ready,
    input logic  i_pwr_ok,
    input logic  i_cfg_ok,
    input logic  i_generation_ok,
    input logic  i_pool_ok,
    input logic  i_pool_settled,

    // the command taken in this cycle, and a refusal to log
    output logic o_accept,
    output cmd_e o_command,
    output logic o_refused
);

  logic        busy_r;
  logic        busy_nxt;
  cmd_e        command_r;
  cmd_status_e status;
  logic        evaluate;

  assign evaluate = busy_r && !i_hold && (command_r != CMD_ARM || i_pool_settled);

  always_comb begin
    status = CMD_OK;
    unique case (command_r)
      CMD_ARM: begin
        if (i_mode != MODE_IDLE) begin
          status = CMD_BAD_MODE;
        end else if (!i_wcq_ready) begin
          status = CMD_NOT_READY;
        end else if (!i_pwr_ok) begin
          status = CMD_POWER_NOT_OK;
        end else if (!i_cfg_ok || !i_generation_ok) begin
          status = CMD_BAD_CONFIG;
        end else if (!i_pool_ok) begin
          status = CMD_EMPTY_POOL;
        end
      end
      CMD_RELEASE: begin
        if (i_mode != MODE_SEALED) begin
          status = CMD_BAD_MODE;
        end
      end
      CMD_RESUME: begin
        if (i_mode != MODE_IDLE) begin
          status = CMD_BAD_MODE;
        end
      end
      default: status = CMD_BAD_MODE;
    endcase
  end

  always_comb begin
    busy_nxt = busy_r && !evaluate;
    if (i_cmd_valid && o_cmd_ready) begin
      busy_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= 1'b0;
      command_r    <= CMD_ARM;
      o_cmd_ready  <= 1'b0;
      o_cmd_done   <= 1'b0;
      o_cmd_status <= CMD_OK;
    end else begin
      busy_r       <= busy_nxt;
      o_cmd_ready  <= !busy_nxt;
      o_cmd_done   <= evaluate;
      o_cmd_status <= evaluate ? status : CMD_OK;
      if (i_cmd_valid && o_cmd_ready) begin
        command_r <= i_cmd;
      end
    end
  end

  assign o_accept  = evaluate && (status == CMD_OK);
  assign o_refused = evaluate && (status != CMD_OK);
  assign o_command = command_r;

`ifndef SYNTHESIS
  logic [2:0] sva_commands_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_commands_r <= '0;
    end else begin
      sva_commands_r <= sva_commands_r + 3'(i_cmd_valid && o_cmd_ready) - 3'(o_cmd_done);
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_cmd_done;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_seq_cmd handshake output high in reset");

  property p_done_answers_command;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |-> sva_commands_r != '0;
  endproperty
  a_done_answers_command :
  assert property (p_done_answers_command)
  else $error("psb_seq_cmd command done without a command");

  property p_one_at_a_time;
    @(posedge i_clk) disable iff (!i_rst_n) sva_commands_r <= 3'd1;
  endproperty
  a_one_at_a_time :
  assert property (p_one_at_a_time)
  else $error("psb_seq_cmd more than one command taken");

  property p_arm_checks;
    @(posedge i_clk) disable iff (!i_rst_n) o_accept && command_r == CMD_ARM |-> i_mode == MODE_IDLE &&
        i_wcq_ready && i_pwr_ok && i_cfg_ok && i_generation_ok && i_pool_ok && i_pool_settled;
  endproperty
  a_arm_checks :
  assert property (p_arm_checks)
  else $error("psb_seq_cmd ARM accepted with a check failing");
`endif

endmodule
