// Completions of the flash queue. A die whose page has ended (programmed,
// failed for good or given up) owes ckpt one completion, and we send the owed
// ones one at a time, reading the page's job back from the in-flight table.
// A page that could not be placed at all is reported from the dispatcher's
// own copy of the job instead, in a cycle when no owed completion goes out.
module psb_fq_done
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter  int CHANNELS  = 16,
    parameter  int LANES     = 2,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int SLOT_AW   = $clog2(DIE_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // owed completions and the statuses that settle them
    input logic [DIE_SLOTS-1:0] i_owed,
    input logic                 i_settle,
    input logic [  SLOT_AW-1:0] i_settle_slot,
    input logic                 i_settle_fail,

    // page results, written when the last beat reaches the channel
    input logic [LANES-1:0]                 i_page_end,
    input logic [LANES-1:0][DIE_SLOT_W-1:0] i_page_end_slot,
    input logic [LANES-1:0][          31:0] i_page_end_crc,
    input logic [LANES-1:0][     SLOTS-1:0] i_page_end_poison,

    // in-flight table read port, ours whenever we ask, for die o_slot
    output logic                      o_table_read,
    output logic        [SLOT_AW-1:0] o_slot,
    input  slot_entry_t               i_table_rdata,

    // pages the dispatcher could not place
    output logic                    o_unplaced_ready,
    input  logic                    i_unplaced,
    // a completion carries only some of the job's header fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  page_job_t               i_unplaced_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_unplaced_retarget,
    input  logic      [SLOT_AW-1:0] i_unplaced_slot,

    // the owed completion of die o_slot leaves in this cycle
    output logic o_send,
    output logic o_load,

    output logic       o_done_valid,
    input  logic       i_done_ready,
    output page_done_t o_done
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_READ,
    C_CAPTURE,
    C_SEND
  } done_state_e;

  done_state_e                            state_r;
  logic        [  SLOT_AW-1:0]            slot_r;
  slot_entry_t                            entry_r;
  logic        [DIE_SLOTS-1:0]            fail_r;
  logic        [DIE_SLOTS-1:0][     31:0] crc_r;
  logic        [DIE_SLOTS-1:0][SLOTS-1:0] poison_r;
  logic                                   send;
  logic                                   load;
  page_done_t                             done_in;
  logic                                   done_valid_r;
  page_done_t                             done_r;

  assign send = state_r == C_SEND && !done_valid_r;

  // owed completions, lowest die slot first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= C_IDLE;
      slot_r  <= '0;
    end else begin
      case (state_r)
        C_IDLE: begin
          if (i_owed != '0) begin
            state_r <= C_READ;
            slot_r  <= SLOT_AW'(lowest_slot(MAX_DIE_SLOTS'(i_owed)));
          end
        end
        C_READ:    state_r <= C_CAPTURE;
        C_CAPTURE: state_r <= C_SEND;
        default:   if (send) state_r <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == C_CAPTURE) entry_r <= i_table_rdata;
  end

  // final outcome and page results per die
  always_ff @(posedge i_clk) begin
    if (i_settle) fail_r[i_settle_slot] <= i_settle_fail;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_page_end[lane]) begin
        crc_r[SLOT_AW'(i_page_end_slot[lane])]    <= i_page_end_crc[lane];
        poison_r[SLOT_AW'(i_page_end_slot[lane])] <= i_page_end_poison[lane];
      end
    end
  end

  // completion record
  always_comb begin
    load    = 1'b0;
    done_in = '0;
    if (send) begin
      load = 1'b1;
      done_in.seq = entry_r.job.hdr.seq;
      done_in.ptype = entry_r.job.hdr.ptype;
      done_in.placed = !fail_r[slot_r];
      done_in.addr = '{
          chan: CHAN_W'(slot_r[SLOT_AW-1:DIE_W]),
          die: slot_r[DIE_W-1:0],
          block: entry_r.block,
          page: entry_r.page
      };
      done_in.crc = crc_r[slot_r];
      done_in.poison = poison_r[slot_r];
      done_in.slot_valid = entry_r.job.hdr.slot_valid;
      done_in.entry = entry_r.job.hdr.entry;
    end else if (i_unplaced) begin
      load               = 1'b1;
      done_in.seq        = i_unplaced_job.hdr.seq;
      done_in.ptype      = i_unplaced_job.hdr.ptype;
      done_in.placed     = 1'b0;
      done_in.slot_valid = i_unplaced_job.hdr.slot_valid;
      done_in.entry      = i_unplaced_job.hdr.entry;
      if (i_unplaced_retarget) begin
        done_in.crc    = crc_r[i_unplaced_slot];
        done_in.poison = poison_r[i_unplaced_slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else if (load) begin
      done_valid_r <= 1'b1;
    end else if (i_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) done_r <= done_in;
  end

  assign o_table_read     = state_r == C_READ;
  assign o_slot           = slot_r;
  assign o_unplaced_ready = !send && !done_valid_r;
  assign o_send           = send;
  assign o_load           = load;
  assign o_done_valid     = done_valid_r;
  assign o_done           = done_r;

`ifndef SYNTHESIS
  property p_done_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_done_valid && !i_done_ready |=> o_done_valid &&
        $stable(
        o_done
    );
  endproperty
  a_done_stable :
  assert property (p_done_stable)
  else $error("psb_fq_done completion changed while stalled");

  property p_unplaced_granted;
    @(posedge i_clk) disable iff (!i_rst_n) i_unplaced |-> o_unplaced_ready;
  endproperty
  a_unplaced_granted :
  assert property (p_unplaced_granted)
  else $error("psb_fq_done unplaced page reported over a pending completion");

  // the die keeps its completion owed until it has been sent
  property p_sent_was_owed;
    @(posedge i_clk) disable iff (!i_rst_n) state_r != C_IDLE |-> i_owed[slot_r];
  endproperty
  a_sent_was_owed :
  assert property (p_sent_was_owed)
  else $error("psb_fq_done completion for a die that owes none");
`endif

endmodule
