// Journal, bitmap and tag page planner. At the freeze we snapshot the ring
// pointers and work out, one add a cycle, the dumped tail in 1 KiB units:
// start rounded down, end rounded up, newest 2 MiB kept. In the JOURNAL phase
// we hand out one page at a time, journal first, then bitmap, then the tag
// pages, and step the ring offset 1 KiB a cycle between journal pages so it
// never needs a modulo.
module psb_ckpt_journal
  import psb_pkg::*;
#(
    parameter  int TAG_PAGES = 2,
    localparam int PLAN_W    = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // only the journal and bitmap ranges are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // snapshot at the freeze
    input  logic              i_snap,
    output logic              o_snap_busy,
    output logic              o_snap_trunc,
    output logic [PLAN_W-1:0] o_journal_pages,
    output logic [PLAN_W-1:0] o_bitmap_pages,

    // page descriptors
    input  logic              i_run,
    input  logic              i_cut,
    output logic              o_page_valid,
    input  logic              i_page_ready,
    output page_type_e        o_page_type,
    output logic       [31:0] o_page_offset,
    output logic       [31:0] o_page_len,
    output logic       [31:0] o_page_src,
    output logic              o_done,
    output logic              o_journal_left,

    // what went out, for the seal
    output logic [PLAN_W-1:0] o_journal_issued,
    output logic [      31:0] o_journal_bytes,
    output logic [      31:0] o_bitmap_bytes
);

  localparam int KIB_W = 32 - $clog2(BURST_BYTES);
  localparam int CALC_W = KIB_W + 2;
  localparam int PAGE_KIB = PAYLOAD_BYTES / BURST_BYTES;
  localparam int PAGE_SHIFT = $clog2(PAYLOAD_BYTES);
  localparam int KIB_SHIFT = $clog2(BURST_BYTES);
  localparam int LIMIT_KIB = JOURNAL_MAX_BYTES / BURST_BYTES;
  localparam int BITMAP_W = $clog2(BITMAP_MAX_BYTES + 1);
  localparam int STEP_W = $clog2(PAGE_KIB);
  localparam int TAG_COUNT_W = $clog2(TAG_PAGES + 2);

  typedef enum logic [2:0] {
    SNAP_IDLE,
    SNAP_DIFF,
    SNAP_LENGTH,
    SNAP_LIMIT,
    SNAP_START
  } snap_state_e;

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_JOURNAL,
    RUN_ADVANCE,
    RUN_BITMAP,
    RUN_TAG,
    RUN_DONE
  } run_state_e;

  // snapshot
  snap_state_e snap_state_r;
  logic same_r;
  logic full_r;
  logic behind_r;
  logic [CALC_W-1:0] size_r;
  logic [CALC_W-1:0] start_r;
  logic [CALC_W-1:0] end_r;
  logic [CALC_W-1:0] calc_r;
  logic [CALC_W-1:0] length_r;
  logic trunc_r;
  logic [BITMAP_W-1:0] bitmap_len_r;
  logic [PLAN_W-1:0] journal_pages_r;
  logic [PLAN_W-1:0] bitmap_pages_r;

  // run
  run_state_e run_state_r;
  run_state_e run_state_nxt;
  logic [CALC_W-1:0] ring_r;
  logic [CALC_W-1:0] left_r;
  logic [BITMAP_W-1:0] bitmap_left_r;
  logic [STEP_W-1:0] step_r;
  logic [PLAN_W-1:0] journal_issued_r;
  logic [PLAN_W-1:0] bitmap_issued_r;
  logic [TAG_COUNT_W-1:0] tag_issued_r;
  logic [31:0] journal_bytes_r;
  logic [31:0] bitmap_bytes_r;
  logic take;
  logic [CALC_W-1:0] page_kib;
  logic [BITMAP_W-1:0] bitmap_page_len;
  logic journal_last;
  run_state_e after_journal;
  run_state_e after_bitmap;

  assign o_snap_busy = (snap_state_r != SNAP_IDLE);
  assign o_snap_trunc = trunc_r;
  assign o_journal_pages = journal_pages_r;
  assign o_bitmap_pages = bitmap_pages_r;

  // page being offered
  assign take = o_page_valid && i_page_ready;
  assign page_kib = (left_r >= CALC_W'(PAGE_KIB)) ? CALC_W'(PAGE_KIB) : left_r;
  assign bitmap_page_len = (bitmap_left_r >= BITMAP_W'(PAYLOAD_BYTES)) ?
      BITMAP_W'(PAYLOAD_BYTES) : bitmap_left_r;
  assign journal_last = (left_r == page_kib);
  assign after_bitmap = (TAG_PAGES == 0) ? RUN_DONE : RUN_TAG;
  assign after_journal = (bitmap_len_r == '0) ? after_bitmap : RUN_BITMAP;

  always_comb begin
    o_page_valid  = 1'b0;
    o_page_type   = PT_JOURNAL;
    o_page_offset = 32'(journal_issued_r) << PAGE_SHIFT;
    o_page_len    = 32'(page_kib) << KIB_SHIFT;
    o_page_src    = 32'(ring_r) << KIB_SHIFT;
    if (run_state_r == RUN_JOURNAL) begin
      o_page_valid = 1'b1;
    end
    if (run_state_r == RUN_BITMAP) begin
      o_page_valid  = 1'b1;
      o_page_type   = PT_BITMAP;
      o_page_offset = 32'(bitmap_issued_r) << PAGE_SHIFT;
      o_page_len    = 32'(bitmap_page_len);
      o_page_src    = 32'(bitmap_issued_r) << PAGE_SHIFT;
    end
    if (run_state_r == RUN_TAG) begin
      o_page_valid  = 1'b1;
      o_page_type   = PT_TAG;
      o_page_offset = 32'(tag_issued_r) << PAGE_SHIFT;
      o_page_len    = 32'(PAYLOAD_BYTES);
      o_page_src    = 32'(tag_issued_r) << PAGE_SHIFT;
    end
  end

  assign o_done = (run_state_r == RUN_DONE);
  assign o_journal_left = (run_state_r == RUN_JOURNAL) || (run_state_r == RUN_ADVANCE) ||
      ((run_state_r == RUN_IDLE) && (journal_pages_r != '0) && (snap_state_r == SNAP_IDLE));
  assign o_journal_issued = journal_issued_r;
  assign o_journal_bytes = journal_bytes_r;
  assign o_bitmap_bytes = bitmap_bytes_r;

  // A cut drops the journal page on offer unless it is taken in the same cycle.
  always_comb begin
    run_state_nxt = run_state_r;
    case (run_state_r)
      RUN_IDLE: begin
        if (i_run) begin
          run_state_nxt = (journal_pages_r != '0) ? RUN_JOURNAL : after_journal;
        end
      end
      RUN_JOURNAL: begin
        if (i_cut || (take && journal_last)) begin
          run_state_nxt = after_journal;
        end else if (take) begin
          run_state_nxt = RUN_ADVANCE;
        end
      end
      RUN_ADVANCE: begin
        if (i_cut) begin
          run_state_nxt = after_journal;
        end else if (step_r == STEP_W'(PAGE_KIB - 1)) begin
          run_state_nxt = RUN_JOURNAL;
        end
      end
      RUN_BITMAP: begin
        if (take && bitmap_left_r == bitmap_page_len) run_state_nxt = after_bitmap;
      end
      RUN_TAG: begin
        if (take && 32'(tag_issued_r) == TAG_PAGES - 1) run_state_nxt = RUN_DONE;
      end
      default: ;
    endcase
    if (i_snap) run_state_nxt = RUN_IDLE;
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_state_r     <= SNAP_IDLE;
      run_state_r      <= RUN_IDLE;
      trunc_r          <= 1'b0;
      journal_pages_r  <= '0;
      bitmap_pages_r   <= '0;
      journal_issued_r <= '0;
      bitmap_issued_r  <= '0;
      tag_issued_r     <= '0;
      journal_bytes_r  <= '0;
      bitmap_bytes_r   <= '0;
      step_r           <= '0;
    end else begin
      run_state_r <= run_state_nxt;

      // snapshot steps, one add each
      case (snap_state_r)
        SNAP_DIFF:   snap_state_r <= SNAP_LENGTH;
        SNAP_LENGTH: snap_state_r <= SNAP_LIMIT;
        SNAP_LIMIT:  snap_state_r <= SNAP_START;
        SNAP_START: begin
          snap_state_r    <= SNAP_IDLE;
          journal_pages_r <= PLAN_W'((length_r + CALC_W'(PAGE_KIB - 1)) >> STEP_W);
          bitmap_pages_r  <= PLAN_W'((32'(bitmap_len_r) + PAYLOAD_BYTES - 1) >> PAGE_SHIFT);
        end
        default:     ;
      endcase
      if (snap_state_r == SNAP_LIMIT && length_r > CALC_W'(LIMIT_KIB)) trunc_r <= 1'b1;
      if (i_snap) begin
        snap_state_r     <= SNAP_DIFF;
        trunc_r          <= 1'b0;
        journal_issued_r <= '0;
        bitmap_issued_r  <= '0;
        tag_issued_r     <= '0;
        journal_bytes_r  <= '0;
        bitmap_bytes_r   <= '0;
      end

      // pages
      if (take && run_state_r == RUN_JOURNAL) begin
        journal_issued_r <= journal_issued_r + 1'b1;
        journal_bytes_r  <= journal_bytes_r + o_page_len;
      end
      if (take && run_state_r == RUN_BITMAP) begin
        bitmap_issued_r <= bitmap_issued_r + 1'b1;
        bitmap_bytes_r  <= bitmap_bytes_r + o_page_len;
      end
      if (take && run_state_r == RUN_TAG) begin
        tag_issued_r <= tag_issued_r + 1'b1;
      end
      step_r <= (run_state_r == RUN_ADVANCE) ? step_r + 1'b1 : '0;
    end
  end

  // snapshot arithmetic and run offsets, sequenced by the state above
  always_ff @(posedge i_clk) begin
    case (snap_state_r)
      SNAP_DIFF: calc_r <= end_r - start_r;

      // The end is kept unwrapped, so a tail that wraps spans size plus the
      // difference. An end behind the start in the start's own KiB widens
      // past the whole ring, and we keep the ring.
      SNAP_LENGTH: begin
        if (same_r && !full_r) length_r <= '0;
        else if (behind_r || same_r) length_r <= calc_r[CALC_W-1] ? calc_r + size_r : size_r;
        else length_r <= calc_r;
      end

      // newest 2 MiB, ending at the rounded end
      SNAP_LIMIT: begin
        calc_r <= end_r - CALC_W'(LIMIT_KIB);
        if (length_r > CALC_W'(LIMIT_KIB)) length_r <= CALC_W'(LIMIT_KIB);
      end
      SNAP_START: begin
        if (trunc_r) start_r <= calc_r[CALC_W-1] ? calc_r + size_r : calc_r;
      end
      default: ;
    endcase
    if (i_snap) begin
      same_r <= (i_cfg.journal_start == i_cfg.journal_end);
      behind_r <= (i_cfg.journal_end < i_cfg.journal_start);
      full_r <= i_cfg.journal_full;
      size_r <= CALC_W'(i_cfg.journal_size[31:KIB_SHIFT]);
      start_r <= CALC_W'(i_cfg.journal_start[31:KIB_SHIFT]);
      end_r        <= CALC_W'(i_cfg.journal_end[31:KIB_SHIFT]) +
          CALC_W'(|i_cfg.journal_end[KIB_SHIFT-1:0]);
      bitmap_len_r <= (i_cfg.bitmap_len > 32'(BITMAP_MAX_BYTES)) ?
          BITMAP_W'(BITMAP_MAX_BYTES) : BITMAP_W'(i_cfg.bitmap_len);
    end

    if (i_run && run_state_r == RUN_IDLE) begin
      ring_r        <= start_r;
      left_r        <= length_r;
      bitmap_left_r <= bitmap_len_r;
    end
    if (take && run_state_r == RUN_JOURNAL) begin
      left_r <= left_r - page_kib;
    end
    if (take && run_state_r == RUN_BITMAP) begin
      bitmap_left_r <= bitmap_left_r - bitmap_page_len;
    end
    if (run_state_r == RUN_ADVANCE) begin
      ring_r <= (ring_r + 1'b1 == size_r) ? '0 : ring_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  property p_run_after_snapshot;
    @(posedge i_clk) disable iff (!i_rst_n) i_run |-> !o_snap_busy && run_state_r == RUN_IDLE;
  endproperty
  a_run_after_snapshot :
  assert property (p_run_after_snapshot)
  else $error("psb_ckpt_journal run before the snapshot was ready");

  property p_page_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_valid && !i_page_ready && !i_cut |=>
        o_page_valid && $stable(
        {o_page_type, o_page_offset, o_page_len, o_page_src}
    );
  endproperty
  a_page_stable :
  assert property (p_page_stable)
  else $error("psb_ckpt_journal page changed while offered");

  property p_journal_bound;
    @(posedge i_clk) disable iff (!i_rst_n) journal_pages_r <= PLAN_W'(LIMIT_KIB / PAGE_KIB);
  endproperty
  a_journal_bound :
  assert property (p_journal_bound)
  else $error("psb_ckpt_journal more journal pages than the 2 MiB limit allows");

  // the registers keep both pointers inside the ring
  property p_snapshot_in_ring;
    @(posedge i_clk) disable iff (!i_rst_n) i_snap |-> (i_cfg.journal_start < i_cfg.journal_size) &&
        (i_cfg.journal_end < i_cfg.journal_size);
  endproperty
  a_snapshot_in_ring :
  assert property (p_snapshot_in_ring)
  else $error("psb_ckpt_journal pointer outside the ring at the snapshot");

  property p_ring_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) o_page_valid && o_page_type == PT_JOURNAL |->
        ring_r < size_r;
  endproperty
  a_ring_in_range :
  assert property (p_ring_in_range)
  else $error("psb_ckpt_journal ring offset outside the ring");

  property p_tag_pages_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_done |-> 32'(tag_issued_r) == TAG_PAGES;
  endproperty
  a_tag_pages_last :
  assert property (p_tag_pages_last)
  else $error("psb_ckpt_journal planning done with %0d tag pages issued", tag_issued_r);

`endif

endmodule
