// Class walk of the DRAIN phase. We ask wcq for the classes that held entries
// at the freeze, in order 0 to 3, and pass every record through the energy
// stage to ckpt. The walk is done once the last class's last record has left
// the record stage.
module psb_seq_drain
  import psb_pkg::*;
#(
    parameter int ENTRIES = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [31:0] i_energy_per_entry,
    input logic [31:0] i_energy_reserve,
    input logic [31:0] i_energy,
    input logic        i_energy_valid,

    input logic                                i_freeze,
    input logic [CLASSES-1:0][ENTRY_CNT_W-1:0] i_class_count,
    input logic                                i_start,
    input logic                                i_expired,

    output logic o_done,
    output logic o_cut,

    input logic       i_ent_done_valid,
    input logic [2:0] i_ent_done_count,

    // inherited flag lookup in ckpt
    output logic               o_inherit_read,
    output logic [ENTRY_W-1:0] o_inherit_entry,
    input  logic               i_inherited,

    // wcq walk
    output logic                     o_walk_valid,
    input  logic                     i_walk_ready,
    output logic       [CLASS_W-1:0] o_walk_class,
    input  logic                     i_wrec_valid,
    output logic                     o_wrec_ready,
    input  entry_rec_t               i_wrec,

    // ckpt records
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output entry_rec_t o_rec,
    output logic       o_rec_inherited
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_NEXT,
    WALK_REQ,
    WALK_RECORDS
  } walk_e;

  walk_e               step_r;
  walk_e               step_nxt;
  logic  [CLASSES-1:0] frozen_r;
  logic  [CLASSES-1:0] left_r;
  logic  [CLASSES-1:0] left_nxt;
  logic                walk_valid_r;
  logic                walk_valid_nxt;
  logic  [CLASS_W-1:0] walk_class_r;
  logic  [CLASS_W-1:0] walk_class_nxt;
  logic                empty;
  logic                last_taken;

  always_comb begin
    step_nxt       = step_r;
    left_nxt       = left_r;
    walk_valid_nxt = walk_valid_r && !i_walk_ready;
    walk_class_nxt = walk_class_r;
    unique case (step_r)
      WALK_NEXT: begin
        if (left_r == '0) begin
          step_nxt = WALK_IDLE;
        end else begin
          step_nxt       = WALK_REQ;
          walk_valid_nxt = 1'b1;
          for (int class_index = CLASSES - 1; class_index >= 0; class_index--) begin
            if (left_r[class_index]) begin
              walk_class_nxt = CLASS_W'(class_index);
            end
          end
          left_nxt[walk_class_nxt] = 1'b0;
        end
      end
      WALK_REQ: begin
        if (i_walk_ready) step_nxt = WALK_RECORDS;
      end
      WALK_RECORDS: begin
        if (last_taken) step_nxt = WALK_NEXT;
      end
      default: ;
    endcase
    if (i_start) begin
      step_nxt = WALK_NEXT;
      left_nxt = frozen_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= WALK_IDLE;
      frozen_r     <= '0;
      left_r       <= '0;
      walk_valid_r <= 1'b0;
      walk_class_r <= '0;
    end else begin
      step_r       <= step_nxt;
      left_r       <= left_nxt;
      walk_valid_r <= walk_valid_nxt;
      walk_class_r <= walk_class_nxt;
      if (i_freeze) begin
        for (int class_index = 0; class_index < CLASSES; class_index++) begin
          frozen_r[class_index] <= (i_class_count[class_index] != '0);
        end
      end
    end
  end

  assign o_walk_valid = walk_valid_r;
  assign o_walk_class = walk_class_r;
  assign o_done = (step_r == WALK_IDLE) && empty;

  // record stage and energy rule
  psb_seq_energy #(
      .ENTRIES(ENTRIES)
  ) u_energy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_energy_per_entry(i_energy_per_entry),
      .i_energy_reserve  (i_energy_reserve),
      .i_energy          (i_energy),
      .i_energy_valid    (i_energy_valid),
      .i_start           (i_start),
      .i_enable          (step_r inside {WALK_REQ, WALK_RECORDS}),
      .i_expired         (i_expired),
      .o_empty           (empty),
      .o_last_taken      (last_taken),
      .o_cut             (o_cut),
      .i_ent_done_valid  (i_ent_done_valid),
      .i_ent_done_count  (i_ent_done_count),
      .o_inherit_read    (o_inherit_read),
      .o_inherit_entry   (o_inherit_entry),
      .i_inherited       (i_inherited),
      .i_wrec_valid      (i_wrec_valid),
      .o_wrec_ready      (o_wrec_ready),
      .i_wrec            (i_wrec),
      .o_rec_valid       (o_rec_valid),
      .i_rec_ready       (i_rec_ready),
      .o_rec             (o_rec),
      .o_rec_inherited   (o_rec_inherited)
  );

`ifndef SYNTHESIS
  logic [    CLASSES-1:0][ENTRY_CNT_W-1:0] frozen_count_r;
  logic [ENTRY_CNT_W-1:0]                  sva_left_r;

  always_ff @(posedge i_clk) begin
    if (i_freeze) begin
      frozen_count_r <= i_class_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_left_r <= '0;
    end else if (o_walk_valid && i_walk_ready) begin
      sva_left_r <= frozen_count_r[o_walk_class];
    end else if (i_wrec_valid && o_wrec_ready) begin
      sva_left_r <= sva_left_r - 1'b1;
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_walk_valid && !o_wrec_ready && !o_rec_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_seq_drain handshake output high in reset");

  property p_walk_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_walk_valid && !i_walk_ready |=> o_walk_valid &&
        $stable(
        o_walk_class
    );
  endproperty
  a_walk_stable :
  assert property (p_walk_stable)
  else $error("psb_seq_drain walk request changed while stalled");

  property p_walk_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> frozen_count_r[o_walk_class] != '0;
  endproperty
  a_walk_nonempty :
  assert property (p_walk_nonempty)
  else $error("psb_seq_drain walk of an empty class");

  property p_last_matches_count;
    @(posedge i_clk) disable iff (!i_rst_n) i_wrec_valid && o_wrec_ready |-> sva_left_r != '0 &&
        (i_wrec.last == (sva_left_r == ENTRY_CNT_W'(1)));
  endproperty
  a_last_matches_count :
  assert property (p_last_matches_count)
  else $error("psb_seq_drain record count of a class differs from its frozen count");

  property p_last_while_walking;
    @(posedge i_clk) disable iff (!i_rst_n) last_taken |-> step_r == WALK_RECORDS;
  endproperty
  a_last_while_walking :
  assert property (p_last_while_walking)
  else $error("psb_seq_drain last record before its walk request was taken");

  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == WALK_IDLE && empty;
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("psb_seq_drain walk started while another runs");
`endif

endmodule
