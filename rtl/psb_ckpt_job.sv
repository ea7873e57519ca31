// Page issue of the checkpoint unit. We number the pages, apply the space
// rules and load one page job at a time: data pages while the pool and the
// sequence numbers keep room for the journal, bitmap and tag pages and the
// seal, then the journal, bitmap and tag pages from the planner, journal
// pages only while the pool keeps room for the rest, and the seal once every
// page issued before it has completed. Completions come back here too, and
// a completed or dropped data page goes on to the status updates.
module psb_ckpt_job
  import psb_pkg::*;
#(
    parameter  int TAG_PAGES = 2,
    localparam int PLAN_W    = 8,
    localparam int NEED_W    = PLAN_W + 1,
    localparam int FILL_W    = $clog2(SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // numbering
    input logic                 i_commit,
    input logic [SEQ_CNT_W-1:0] i_start_seq,
    input logic [    GEN_W-1:0] i_generation,

    // room
    input logic [SEQ_CNT_W-1:0] i_free_pages,
    input logic [   NEED_W-1:0] i_need,
    input logic [   NEED_W-1:0] i_after_journal,
    input logic [SEQ_CNT_W-1:0] i_seq_limit,

    // data page on offer
    input  logic                              i_page_ready,
    input  logic [FILL_W-1:0]                 i_fill,
    input  logic [ SLOTS-1:0]                 i_fill_mask,
    input  logic [ SLOTS-1:0][   ENTRY_W-1:0] i_slot_entry,
    input  logic [ SLOTS-1:0][HOST_TAG_W-1:0] i_slot_host_tag,
    input  logic [ SLOTS-1:0][   STAMP_W-1:0] i_slot_stamp,
    output logic                              o_data_issue,
    output logic                              o_data_drop,

    // journal, bitmap and tag pages
    // only the journal and bitmap ranges are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t              i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_snap,
    output logic              o_snap_busy,
    output logic              o_snap_trunc,
    output logic [PLAN_W-1:0] o_journal_pages,
    output logic [PLAN_W-1:0] o_bitmap_pages,
    input  logic              i_journal,
    input  logic              i_run,
    input  logic              i_cut,
    input  logic              i_stop,
    output logic              o_space_cut,
    output logic              o_plan_done,
    output logic              o_journal_left,
    output logic [PLAN_W-1:0] o_journal_issued,
    output logic [      31:0] o_journal_bytes,
    output logic [      31:0] o_bitmap_bytes,

    // seal, once the rest of the unit is quiet
    input  logic i_seal_wait,
    output logic o_seal_go,

    // completions
    input  logic                                  i_done_open,
    input  logic                                  i_done_valid,
    output logic                                  o_done_ready,
    // the flash address is not recorded here
    /* verilator lint_off UNUSEDSIGNAL */
    input  page_done_t                            i_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_drop_pending,
    output logic                                  o_drop_taken,
    input  logic                                  i_page_busy,
    output logic                                  o_page_load,
    output logic         [SLOTS-1:0]              o_page_mask,
    output logic         [SLOTS-1:0][ENTRY_W-1:0] o_page_entry,
    output entry_state_e [SLOTS-1:0]              o_page_state,
    output logic                                  o_done_busy,
    output logic                                  o_record_valid,
    output logic         [SEQ_W-1:0]              o_record_seq,
    output page_type_e                            o_record_type,
    output logic                                  o_record_placed,
    output logic         [     31:0]              o_record_crc,
    output logic                                  o_ent_done_valid,
    output logic         [      2:0]              o_ent_done_count,

    output logic                      o_job_valid,
    input  logic                      i_job_ready,
    output page_job_t                 o_job,
    output logic      [SEQ_CNT_W-1:0] o_next_seq
);

  localparam int COOL_W = 2;

  logic                       job_valid_r;
  page_job_t                  job_r;
  page_job_t                  job_nxt;
  logic                       job_load;
  logic                       job_take;
  logic       [SEQ_CNT_W-1:0] next_seq_r;
  logic       [SEQ_CNT_W-1:0] completed_r;
  logic       [   COOL_W-1:0] cool_r;
  logic                       page_try;
  logic                       space_ok;
  logic                       plan_journal;
  logic                       journal_room;
  logic                       all_done;
  logic                       done_take;
  logic                       done_valid_r;
  logic       [    SEQ_W-1:0] done_seq_r;
  page_type_e                 done_type_r;
  logic                       done_placed_r;
  logic       [         31:0] done_crc_r;
  logic       [    SLOTS-1:0] done_slots_r;
  logic                       ent_done_valid_r;
  logic       [          2:0] ent_done_count_r;
  logic                       plan_valid;
  logic                       plan_take;
  page_type_e                 plan_type;
  logic       [         31:0] plan_offset;
  logic       [         31:0] plan_len;
  logic       [         31:0] plan_src;

  // Space checks wait for the free count to settle after the last job.
  assign page_try = i_page_ready && !job_valid_r && (cool_r == '0);
  assign space_ok = (i_free_pages > SEQ_CNT_W'(i_need)) && (next_seq_r < i_seq_limit);
  assign o_data_issue = page_try && space_ok;
  assign o_data_drop = page_try && !space_ok;

  // An expired budget stops journal pages in its own cycle, before the cut
  assign plan_journal = i_journal && plan_valid && (plan_type == PT_JOURNAL) && !job_valid_r &&
      (cool_r == '0) && !i_stop;
  assign journal_room = i_free_pages > SEQ_CNT_W'(i_after_journal);
  assign o_space_cut = plan_journal && !journal_room;
  assign plan_take = i_journal && plan_valid && !job_valid_r &&
      ((plan_type != PT_JOURNAL) || (plan_journal && journal_room));

  psb_ckpt_journal #(
      .TAG_PAGES(TAG_PAGES)
  ) u_journal (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_snap          (i_snap),
      .o_snap_busy     (o_snap_busy),
      .o_snap_trunc    (o_snap_trunc),
      .o_journal_pages (o_journal_pages),
      .o_bitmap_pages  (o_bitmap_pages),
      .i_run           (i_run),
      .i_cut           (i_cut || o_space_cut),
      .o_page_valid    (plan_valid),
      .i_page_ready    (plan_take),
      .o_page_type     (plan_type),
      .o_page_offset   (plan_offset),
      .o_page_len      (plan_len),
      .o_page_src      (plan_src),
      .o_done          (o_plan_done),
      .o_journal_left  (o_journal_left),
      .o_journal_issued(o_journal_issued),
      .o_journal_bytes (o_journal_bytes),
      .o_bitmap_bytes  (o_bitmap_bytes)
  );

  assign all_done = (completed_r == next_seq_r);
  assign o_seal_go = i_seal_wait && !job_valid_r && all_done;

  // completions
  // A completed data page, or a dropped one, is applied to the status slot
  // by slot before the next record update.
  assign o_done_ready = i_done_open && !i_page_busy && !i_drop_pending;
  assign done_take = i_done_valid && o_done_ready;
  assign o_drop_taken = i_drop_pending && !i_page_busy && !done_take;
  assign o_page_load = (done_take && i_done.ptype == PT_DATA) || o_drop_taken;
  assign o_record_valid = done_valid_r && (done_type_r != PT_SEAL);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (done_take) begin
        o_page_mask[slot]  = i_done.slot_valid[slot];
        o_page_entry[slot] = i_done.entry[slot];
        if (!i_done.placed) o_page_state[slot] = ES_SKIPPED;
        else if (i_done.poison[slot]) o_page_state[slot] = ES_POISONED;
        else o_page_state[slot] = ES_PERSISTED;
      end else begin
        o_page_mask[slot]  = i_fill_mask[slot];
        o_page_entry[slot] = i_slot_entry[slot];
        o_page_state[slot] = ES_SKIPPED;
      end
    end
  end

  assign o_done_busy      = done_valid_r;
  assign o_record_seq     = done_seq_r;
  assign o_record_type    = done_type_r;
  assign o_record_placed  = done_placed_r;
  assign o_record_crc     = done_crc_r;
  assign o_ent_done_valid = ent_done_valid_r;
  assign o_ent_done_count = ent_done_count_r;

  // job register
  assign job_load         = o_data_issue || plan_take || o_seal_go;
  assign job_take         = job_valid_r && i_job_ready;

  always_comb begin
    job_nxt = '0;
    job_nxt.hdr.generation = i_generation;
    job_nxt.hdr.seq = next_seq_r[SEQ_W-1:0];
    if (plan_take) begin
      job_nxt.hdr.ptype = plan_type;
      job_nxt.hdr.offset = plan_offset;
      job_nxt.hdr.valid_len = plan_len;
      unique case (plan_type)
        PT_JOURNAL: job_nxt.src = SRC_JOURNAL;
        PT_BITMAP:  job_nxt.src = SRC_BITMAP;
        default:    job_nxt.src = SRC_TAGS;
      endcase
      job_nxt.src_offset = plan_src;
    end else if (o_seal_go) begin
      job_nxt.hdr.ptype = PT_SEAL;
      job_nxt.hdr.valid_len = 32'(PAYLOAD_BYTES);
      job_nxt.src = SRC_SEAL;
    end else begin
      job_nxt.hdr.ptype = PT_DATA;
      job_nxt.hdr.slot_valid = i_fill_mask;
      job_nxt.hdr.valid_len = 32'(i_fill) * SLOT_BYTES;
      job_nxt.src = SRC_ENTRIES;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_fill_mask[slot]) begin
          job_nxt.hdr.host_tag[slot] = i_slot_host_tag[slot];
          job_nxt.hdr.entry[slot]    = i_slot_entry[slot];
          job_nxt.hdr.stamp[slot]    = i_slot_stamp[slot];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r      <= 1'b0;
      next_seq_r       <= '0;
      completed_r      <= '0;
      cool_r           <= '0;
      done_valid_r     <= 1'b0;
      ent_done_valid_r <= 1'b0;
      ent_done_count_r <= '0;
    end else begin
      if (job_load) begin
        job_valid_r <= 1'b1;
      end else if (job_take) begin
        job_valid_r <= 1'b0;
      end

      if (job_load && !o_seal_go) begin
        next_seq_r <= next_seq_r + 1'b1;
      end
      if (o_record_valid) begin
        completed_r <= completed_r + 1'b1;
      end
      if (i_commit) begin
        next_seq_r  <= i_start_seq;
        completed_r <= i_start_seq;
      end

      done_valid_r     <= done_take;
      ent_done_valid_r <= done_valid_r && done_type_r == PT_DATA;
      ent_done_count_r <= 3'($countones(done_slots_r));

      if (job_take) begin
        cool_r <= COOL_W'(2);
      end else if (cool_r != '0) begin
        cool_r <= cool_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_load) begin
      job_r <= job_nxt;
    end
    if (done_take) begin
      done_seq_r    <= i_done.seq;
      done_type_r   <= i_done.ptype;
      done_placed_r <= i_done.placed;
      done_crc_r    <= i_done.crc;
      done_slots_r  <= i_done.slot_valid;
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job       = job_r;
  assign o_next_seq  = next_seq_r;

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_job_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_ckpt_job job valid in reset");

  property p_job_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !i_job_ready |=> o_job_valid && $stable(
        o_job
    );
  endproperty
  a_job_stable :
  assert property (p_job_stable)
  else $error("psb_ckpt_job job changed while waiting");

  property p_one_load;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_data_issue, plan_take, o_seal_go}
    );
  endproperty
  a_one_load :
  assert property (p_one_load)
  else $error("psb_ckpt_job two page jobs loaded in one cycle");

  // no seal before the completion of every page it lists
  property p_seal_after_pages;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && o_job.hdr.ptype == PT_SEAL |->
        completed_r == next_seq_r;
  endproperty
  a_seal_after_pages :
  assert property (p_seal_after_pages)
  else $error("psb_ckpt_job seal issued with pages outstanding");

  property p_completion_known;
    @(posedge i_clk) disable iff (!i_rst_n) done_take && i_done.ptype != PT_SEAL |->
        SEQ_CNT_W'(i_done.seq) < next_seq_r && completed_r < next_seq_r;
  endproperty
  a_completion_known :
  assert property (p_completion_known)
  else $error("psb_ckpt_job completion for seq %0d that was never issued", i_done.seq);

  property p_data_fills_slots;
    @(posedge i_clk) disable iff (!i_rst_n) done_take && i_done.ptype == PT_DATA |->
        i_done.slot_valid != '0;
  endproperty
  a_data_fills_slots :
  assert property (p_data_fills_slots)
  else $error("psb_ckpt_job data page completion with no slots");

  property p_completed_behind;
    @(posedge i_clk) disable iff (!i_rst_n) completed_r <= next_seq_r;
  endproperty
  a_completed_behind :
  assert property (p_completed_behind)
  else $error("psb_ckpt_job more pages completed than issued");

  property p_journal_page_room;
    @(posedge i_clk) disable iff (!i_rst_n) plan_take && plan_type == PT_JOURNAL |->
        i_free_pages > SEQ_CNT_W'(i_after_journal);
  endproperty
  a_journal_page_room :
  assert property (p_journal_page_room)
  else $error("psb_ckpt_job journal page issued into the room of the pages after it");

  property p_tag_job_format;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && o_job.hdr.ptype == PT_TAG |->
        o_job.src == SRC_TAGS && o_job.src_offset == o_job.hdr.offset &&
        o_job.hdr.valid_len == 32'(PAYLOAD_BYTES) && o_job.hdr.slot_valid == '0;
  endproperty
  a_tag_job_format :
  assert property (p_tag_job_format)
  else $error("psb_ckpt_job tag page job malformed");
`endif

endmodule
