// Drain walker of the write-cache queue
module psb_wcq_walk
  import psb_pkg::*;
#(
    parameter  int ENTRIES = 2048,
    localparam int INDEX_W = $clog2(ENTRIES),
    localparam int DATA_W  = HOST_TAG_W + STAMP_W
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  logic       [    CLASS_W-1:0] i_class,
    input  logic       [    INDEX_W-1:0] i_head,
    input  logic       [ENTRY_CNT_W-1:0] i_count,
    output logic                         o_read,
    output logic       [    INDEX_W-1:0] o_read_index,
    input  logic       [    INDEX_W-1:0] i_next,
    input  logic       [     DATA_W-1:0] i_data,
    output logic                         o_rec_valid,
    input  logic                         i_rec_ready,
    output entry_rec_t                   o_rec,
    output logic                         o_busy
);

  logic                         active_r;
  logic                         active_nxt;
  logic                         capture_r;
  logic                         capture_nxt;
  logic       [    CLASS_W-1:0] class_r;
  logic       [    CLASS_W-1:0] class_nxt;
  logic       [    INDEX_W-1:0] current_r;
  logic       [    INDEX_W-1:0] current_nxt;
  logic       [ENTRY_CNT_W-1:0] left_r;
  logic       [ENTRY_CNT_W-1:0] left_nxt;
  logic                         rec_valid_r;
  logic                         rec_valid_nxt;
  entry_rec_t                   rec_r;
  entry_rec_t                   rec_nxt;
  logic                         capture;

  // The link and data reads go out only when the record register will be
  // free in the capture cycle, so a captured word never waits in the RAM.
  assign o_read       = active_r && !capture_r && (!rec_valid_r || i_rec_ready);
  assign o_read_index = current_r;
  assign capture      = active_r && capture_r;

  always_comb begin
    active_nxt    = active_r;
    capture_nxt   = capture_r;
    class_nxt     = class_r;
    current_nxt   = current_r;
    left_nxt      = left_r;
    rec_valid_nxt = rec_valid_r;
    rec_nxt       = rec_r;

    if (rec_valid_r && i_rec_ready) begin
      rec_valid_nxt = 1'b0;
    end

    if (o_read) begin
      capture_nxt = 1'b1;
    end

    // record out, step to the next link
    if (capture) begin
      rec_valid_nxt    = 1'b1;
      rec_nxt.entry    = ENTRY_W'(current_r);
      rec_nxt.class_id = class_r;
      rec_nxt.host_tag = i_data[DATA_W-1-:HOST_TAG_W];
      rec_nxt.stamp    = i_data[STAMP_W-1:0];
      rec_nxt.dump     = 1'b0;
      rec_nxt.last     = (left_r == ENTRY_CNT_W'(1));
      capture_nxt      = 1'b0;
      current_nxt      = i_next;
      left_nxt         = left_r - 1'b1;
      if (left_r == ENTRY_CNT_W'(1)) begin
        active_nxt = 1'b0;
      end
    end

    // A walk of an empty class ends at once with no record.
    if (i_start) begin
      active_nxt  = (i_count != '0);
      capture_nxt = 1'b0;
      class_nxt   = i_class;
      current_nxt = i_head;
      left_nxt    = i_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      capture_r   <= 1'b0;
      class_r     <= '0;
      current_r   <= '0;
      left_r      <= '0;
      rec_valid_r <= 1'b0;
    end else begin
      active_r    <= active_nxt;
      capture_r   <= capture_nxt;
      class_r     <= class_nxt;
      current_r   <= current_nxt;
      left_r      <= left_nxt;
      rec_valid_r <= rec_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= rec_nxt;
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = rec_r;
  assign o_busy      = active_r || rec_valid_r;

`ifndef SYNTHESIS
  logic [ENTRY_CNT_W-1:0] expected_r;
  logic [ENTRY_CNT_W-1:0] emitted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_r <= '0;
      emitted_r  <= '0;
    end else if (i_start) begin
      expected_r <= i_count;
      emitted_r  <= '0;
    end else if (o_rec_valid && i_rec_ready) begin
      emitted_r <= emitted_r + 1'b1;
    end
  end

  property p_rec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
        o_rec
    );
  endproperty
  a_rec_stable :
  assert property (p_rec_stable)
  else $error("psb_wcq_walk record changed while stalled");

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("psb_wcq_walk started while busy");

  property p_capture_free;
    @(posedge i_clk) disable iff (!i_rst_n) capture |-> !rec_valid_r;
  endproperty
  a_capture_free :
  assert property (p_capture_free)
  else $error("psb_wcq_walk captured over a waiting record");

  property p_last_count;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rec_valid && i_rec_ready |-> o_rec.last == (emitted_r + 1'b1 == expected_r);
  endproperty
  a_last_count :
  assert property (p_last_count)
  else $error("psb_wcq_walk record count differs from the class count");

  property p_no_extra_record;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> emitted_r < expected_r;
  endproperty
  a_no_extra_record :
  assert property (p_no_extra_record)
  else $error("psb_wcq_walk record beyond the class count");
`endif

endmodule
