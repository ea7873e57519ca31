// Drain record stage. Each wcq record first waits one cycle in a lookup
// register while ckpt tells us whether a repeat dump inherits the entry, and
// is then marked dump or skip by the energy rule as it moves into the record
// register, so the next record already sees the new budget and in-flight
// energy. Inherited records pass without charge and never cut the dump. Every
// wide sum is prepared a cycle ahead, which leaves one compare and a select
// per record.
module psb_seq_energy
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

    input  logic i_start,
    input  logic i_enable,
    input  logic i_expired,
    output logic o_empty,
    output logic o_last_taken,
    output logic o_cut,

    input logic       i_ent_done_valid,
    input logic [2:0] i_ent_done_count,

    // inherited flag lookup in ckpt, one-cycle latency
    output logic               o_inherit_read,
    output logic [ENTRY_W-1:0] o_inherit_entry,
    input  logic               i_inherited,

    input  logic       i_wrec_valid,
    output logic       o_wrec_ready,
    input  entry_rec_t i_wrec,
    output logic       o_rec_valid,
    input  logic       i_rec_ready,
    output entry_rec_t o_rec,
    output logic       o_rec_inherited
);

  // Sums are signed and wide enough for every dumped entry of the large
  // build at the largest energy per entry.
  localparam int WIDE_W = 48;
  localparam int ENERGY_W = 32;
  localparam int TAG_PAGES = ENTRIES / TAG_ENTRIES_PER_PAGE;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // -------------------------------------------------------------------------
  // Operands, one cycle ahead
  // -------------------------------------------------------------------------

  wide_t per_entry;
  wide_t per_entry_triple_r;
  wide_t reserve_r;
  wide_t headroom_r;
  wide_t start_budget_r;
  wide_t live_r;
  wide_t done_energy;
  wide_t done_energy_r;
  wide_t done_rest_r;
  logic  rule_off_r;

  assign per_entry = wide_t'(i_energy_per_entry);

  // completed entries times e, by shifts and one precomputed triple
  always_comb begin
    unique case (i_ent_done_count)
      3'd1:    done_energy = per_entry;
      3'd2:    done_energy = per_entry <<< 1;
      3'd3:    done_energy = per_entry_triple_r;
      3'd4:    done_energy = per_entry <<< 2;
      default: done_energy = '0;
    endcase
    if (!i_ent_done_valid) begin
      done_energy = '0;
    end
  end

  // reserve: R = ENERGY_RESERVE + e for four entries of every tag page
  // headroom: E - R, with an invalid estimate read as zero
  // live: E - R - e, compared against F when a record is decided
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      per_entry_triple_r <= '0;
      reserve_r          <= '0;
      headroom_r         <= '0;
      start_budget_r     <= '0;
      live_r             <= '0;
      done_energy_r      <= '0;
      done_rest_r        <= '0;
      rule_off_r         <= 1'b1;
    end else begin
      per_entry_triple_r <= per_entry + (per_entry <<< 1);
      reserve_r <= wide_t'(i_energy_reserve) + per_entry * wide_t'(SLOTS * TAG_PAGES);
      headroom_r <= (i_energy_valid ? wide_t'(i_energy) : '0) - reserve_r;
      start_budget_r <= (headroom_r[WIDE_W-1] ? '0 : headroom_r) - per_entry;
      live_r <= headroom_r - per_entry;
      done_energy_r <= done_energy;
      done_rest_r <= per_entry - done_energy;
      rule_off_r <= (i_energy_per_entry == '0);
    end
  end

  // -------------------------------------------------------------------------
  // Lookup register
  // -------------------------------------------------------------------------

  // The flag comes back in the cycle after the read, and a held copy covers
  // the cycles in which the record waits for the record register.
  logic       look_valid_r;
  entry_rec_t look_rec_r;
  logic       look_fresh_r;
  logic       inherited_hold_r;
  logic       inherited;
  logic       take;
  logic       move;
  logic       rec_valid_r;

  assign move = look_valid_r && (!rec_valid_r || i_rec_ready);
  assign o_wrec_ready = i_enable && (!look_valid_r || move);
  assign take = i_wrec_valid && o_wrec_ready;
  assign inherited = look_fresh_r ? i_inherited : inherited_hold_r;

  assign o_inherit_read = take;
  assign o_inherit_entry = i_wrec.entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r     <= 1'b0;
      look_fresh_r     <= 1'b0;
      inherited_hold_r <= 1'b0;
    end else begin
      if (take) begin
        look_valid_r <= 1'b1;
      end else if (move) begin
        look_valid_r <= 1'b0;
      end
      look_fresh_r     <= take;
      inherited_hold_r <= inherited;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      look_rec_r <= i_wrec;
    end
  end

  // -------------------------------------------------------------------------
  // Decision
  // -------------------------------------------------------------------------

  // budget_left_r holds B - e, so B >= e is its sign bit. inflight_r is F.
  wide_t      budget_left_r;
  wide_t      inflight_r;
  logic       cut_r;
  logic       energy_ok;
  logic       dump;
  logic       charge;
  logic       fail;
  entry_rec_t rec_r;
  logic       rec_inherited_r;

  assign energy_ok = rule_off_r || (!budget_left_r[WIDE_W-1] && (live_r >= inflight_r));
  assign dump = !inherited && !cut_r && !i_expired && energy_ok;
  assign charge = move && dump;
  assign fail = move && !inherited && !dump;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_left_r <= '0;
      inflight_r    <= '0;
      cut_r         <= 1'b0;
    end else if (i_start) begin
      budget_left_r <= start_budget_r;
      inflight_r    <= '0;
      cut_r         <= 1'b0;
    end else begin
      if (charge) begin
        budget_left_r <= budget_left_r - per_entry;
        inflight_r    <= inflight_r + done_rest_r;
      end else begin
        inflight_r <= inflight_r - done_energy_r;
      end
      if (fail) begin
        cut_r <= 1'b1;
      end
    end
  end

  assign o_cut        = fail && !cut_r;
  assign o_last_taken = take && i_wrec.last;

  // -------------------------------------------------------------------------
  // Record register
  // -------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
    end else if (move) begin
      rec_valid_r <= 1'b1;
    end else if (i_rec_ready) begin
      rec_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      rec_r           <= look_rec_r;
      rec_r.dump      <= dump;
      rec_inherited_r <= inherited;
    end
  end

  assign o_rec_valid     = rec_valid_r;
  assign o_rec           = rec_r;
  assign o_rec_inherited = rec_inherited_r;
  assign o_empty         = !look_valid_r && !rec_valid_r;

`ifndef SYNTHESIS
  logic sva_cut_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sva_cut_out_r <= 1'b0;
    end else if (o_rec_valid && i_rec_ready && !o_rec.dump && !o_rec_inherited) begin
      sva_cut_out_r <= 1'b1;
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_rec_valid && !o_inherit_read;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_seq_energy record valid in reset");

  property p_rec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
        {o_rec, o_rec_inherited}
    );
  endproperty
  a_rec_stable :
  assert property (p_rec_stable)
  else $error("psb_seq_energy record changed while stalled");

  property p_no_dump_after_cut;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && sva_cut_out_r |-> !o_rec.dump;
  endproperty
  a_no_dump_after_cut :
  assert property (p_no_dump_after_cut)
  else $error("psb_seq_energy entry dumped after the cut");

  property p_cut_sticky;
    @(posedge i_clk) disable iff (!i_rst_n) move && cut_r |-> !dump;
  endproperty
  a_cut_sticky :
  assert property (p_cut_sticky)
  else $error("psb_seq_energy dump decided after the cut");

  // an inherited record changes neither B nor F and never cuts
  property p_inherited_free;
    @(posedge i_clk) disable iff (!i_rst_n) move && inherited && !i_start |=>
        budget_left_r == $past(
        budget_left_r
    ) && inflight_r == $past(
        inflight_r - done_energy_r
    ) && cut_r == $past(
        cut_r
    );
  endproperty
  a_inherited_free :
  assert property (p_inherited_free)
  else $error("psb_seq_energy inherited record charged or cut the dump");

  property p_inherited_not_dumped;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && o_rec_inherited |-> !o_rec.dump;
  endproperty
  a_inherited_not_dumped :
  assert property (p_inherited_not_dumped)
  else $error("psb_seq_energy inherited record marked dump");

  property p_budget_falls;
    @(posedge i_clk) disable iff (!i_rst_n) !i_start |=> budget_left_r <= $past(
        budget_left_r
    );
  endproperty
  a_budget_falls :
  assert property (p_budget_falls)
  else $error("psb_seq_energy budget rose during a drain");

  property p_inflight_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) inflight_r >= 0 && budget_left_r >= -(wide_t'(
        {ENERGY_W{1'b1}}
    ));
  endproperty
  a_inflight_bounded :
  assert property (p_inflight_bounded)
  else $error("psb_seq_energy in-flight energy or budget out of range");

  property p_reserve_no_wrap;
    @(posedge i_clk) disable iff (!i_rst_n) reserve_r >= 0;
  endproperty
  a_reserve_no_wrap :
  assert property (p_reserve_no_wrap)
  else $error("psb_seq_energy reserve wrapped");

  property p_done_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_ent_done_valid |-> i_ent_done_count inside {
        [3'd1 : 3'd4]};
  endproperty
  a_done_count_range :
  assert property (p_done_count_range)
  else $error("psb_seq_energy completed entry count outside 1..4");
`endif

endmodule
