// Checkpoint unit. We turn the drained entry records into data page jobs of
// four dumped entries, then plan the journal and bitmap pages, and finally
// build the seal once every page we issued has come back. Completions move
// each entry from pending to its final code in the status RAM and record the
// page CRCs and not-placed pages that the seal payload lists.
module psb_ckpt
  import psb_pkg::*;
#(
    parameter int ENTRIES   = 2048,
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter int MAX_PAGES = ENTRIES / SLOTS + 256
    /* verilator lint_on VARHIDDEN */
) (
    input logic i_clk,
    input logic i_rst_n,

    // only the generation and the journal and bitmap ranges are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // commands from seq
    input  logic    i_cmd_valid,
    output logic    o_cmd_ready,
    input  ck_cmd_e i_cmd,
    input  logic    i_repeat,

    output logic       o_started,
    output logic       o_journal_done,
    output logic       o_sealed,
    output logic       o_seal_failed,
    output logic       o_incomplete,
    output logic       o_ent_done_valid,
    output logic [2:0] o_ent_done_count,

    // entry records, whose class and last flag are not needed here
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_rec_t i_rec,
    /* verilator lint_on UNUSEDSIGNAL */

    // page jobs and completions
    output logic                       o_job_valid,
    input  logic                       i_job_ready,
    output page_job_t                  o_job,
    input  logic       [SEQ_CNT_W-1:0] i_free_pages,
    input  logic                       i_fq_idle,
    input  logic                       i_done_valid,
    output logic                       o_done_ready,
    // the flash address is not recorded here
    /* verilator lint_off UNUSEDSIGNAL */
    input  page_done_t                 i_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // seal payload
    input  logic              i_seal_start_valid,
    output logic              o_seal_start_ready,
    output logic              o_seal_valid,
    input  logic              i_seal_ready,
    output logic [BEAT_W-1:0] o_seal_data,
    output logic              o_seal_last,

    // status counters
    output logic [ENTRY_CNT_W-1:0] o_persisted,
    output logic [ENTRY_CNT_W-1:0] o_skipped,
    output logic [ENTRY_CNT_W-1:0] o_poisoned,
    output logic [  SEQ_CNT_W-1:0] o_pages,

    output logic [EVENTS-1:0] o_events
);

  localparam int PLAN_W = 8;
  localparam int FILL_W = $clog2(SLOTS + 1);
  localparam int STATUS_WORDS = ENTRIES * 2 / BEAT_W;
  localparam int STATUS_W = $clog2(STATUS_WORDS);
  localparam int HEAD_WORDS = SEAL_WORD_CRC;
  localparam int COOL_W = 2;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_CLEAR,
    PH_DRAIN,
    PH_DRAIN_DONE,
    PH_JOURNAL,
    PH_JOURNAL_DONE,
    PH_SEAL_WAIT,
    PH_SEAL,
    PH_SEALED
  } phase_e;

  logic live_r;
  phase_e phase_r;
  phase_e phase_nxt;

  // commands
  logic cmd_pending_r;
  ck_cmd_e cmd_r;
  logic cmd_take;
  logic cmd_done;
  logic quiet;
  logic start_go;
  logic journal_go;
  logic cut_go;
  logic [GEN_W-1:0] generation_r;
  logic repeat_r;

  // records and the data page being filled
  logic rec_valid_r;
  logic [ENTRY_W-1:0] rec_entry_r;
  logic [HOST_TAG_W-1:0] rec_host_tag_r;
  logic [STAMP_W-1:0] rec_stamp_r;
  logic rec_dump_r;
  logic rec_skip;
  logic rec_go;
  logic [FILL_W-1:0] fill_r;
  logic [SLOTS-1:0] fill_mask;
  logic [SLOTS-1:0][ENTRY_W-1:0] slot_entry_r;
  logic [SLOTS-1:0][HOST_TAG_W-1:0] slot_host_tag_r;
  logic [SLOTS-1:0][STAMP_W-1:0] slot_stamp_r;
  logic closing_r;
  logic exhausted_r;
  logic drop_pending_r;
  logic page_ready;
  logic page_try;
  logic space_ok;
  logic data_issue;
  logic data_drop;
  logic [PLAN_W:0] reserve_r;
  logic [COOL_W-1:0] cool_r;

  // job register
  logic job_valid_r;
  page_job_t job_r;
  page_job_t job_nxt;
  logic job_load;
  logic job_take;
  logic [SEQ_CNT_W-1:0] next_seq_r;
  logic [SEQ_CNT_W-1:0] completed_r;

  // journal planner
  logic snap_busy;
  logic snap_trunc;
  logic [PLAN_W-1:0] journal_pages;
  logic [PLAN_W-1:0] bitmap_pages;
  logic plan_valid;
  logic plan_take;
  page_type_e plan_type;
  logic [31:0] plan_offset;
  logic [31:0] plan_len;
  logic [31:0] plan_src;
  logic plan_done;
  logic [PLAN_W-1:0] journal_issued;
  logic [31:0] journal_bytes;
  logic [31:0] bitmap_bytes;

  // completions and the slot sequencer
  logic done_take;
  logic done_valid_r;
  logic [SEQ_W-1:0] done_seq_r;
  page_type_e done_type_r;
  logic done_placed_r;
  logic [31:0] done_crc_r;
  logic [SLOTS-1:0] done_slots_r;
  logic sequencer_busy_r;
  logic [SLOT_W-1:0] sequencer_slot_r;
  logic [SLOTS-1:0] sequencer_mask_r;
  logic [SLOTS-1:0][ENTRY_W-1:0] sequencer_entry_r;
  entry_state_e [SLOTS-1:0] sequencer_state_r;
  logic sequencer_load;

  // status RAM
  logic clearing;
  logic status_idle;
  logic op_valid;
  logic [ENTRY_W-1:0] op_entry;
  entry_state_e op_state;
  logic status_read;
  logic [STATUS_W-1:0] status_word;
  logic [BEAT_W-1:0] status_codes;
  logic [ENTRY_CNT_W-1:0] persisted;
  logic [ENTRY_CNT_W-1:0] skipped;
  logic [ENTRY_CNT_W-1:0] poisoned;

  // seal
  logic seal_go;
  logic seal_busy;
  logic [HEAD_WORDS-1:0][BEAT_W-1:0] seal_head;
  logic record_valid;
  logic trunc_r;
  logic trunc_nxt;
  logic unplaced_any_r;
  logic incomplete_r;

  // pulses
  logic started_r;
  logic journal_done_r;
  logic sealed_r;
  logic seal_failed_r;
  logic ent_done_valid_r;
  logic [2:0] ent_done_count_r;
  logic exhausted_event_r;
  logic trunc_event_r;
  logic unplaced_event_r;

  // commands
  // A command waits in one register until its phase lets it act, so ready
  // never depends on the command itself.
  assign o_cmd_ready = live_r && !cmd_pending_r && (phase_r != PH_CLEAR);
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign quiet = !job_valid_r && !seal_busy && !sequencer_busy_r && !done_valid_r;

  always_comb begin
    cmd_done   = 1'b0;
    start_go   = 1'b0;
    journal_go = 1'b0;
    cut_go     = 1'b0;
    if (cmd_pending_r) begin
      case (cmd_r)
        CK_START: begin
          start_go = quiet;
          cmd_done = quiet;
        end
        CK_DRAIN_END: begin
          cmd_done = (phase_r != PH_CLEAR) && !(phase_r == PH_DRAIN && rec_valid_r);
        end
        CK_JOURNAL: begin
          journal_go = (phase_r == PH_DRAIN_DONE);
          cmd_done   = (phase_r != PH_CLEAR) && (phase_r != PH_DRAIN);
        end
        CK_JOURNAL_CUT: begin
          cut_go   = (phase_r == PH_JOURNAL);
          cmd_done = 1'b1;
        end
        default: begin
          cmd_done = (phase_r != PH_CLEAR) && (phase_r != PH_JOURNAL);
        end
      endcase
    end
  end

  // records
  assign rec_skip = !rec_dump_r || exhausted_r;
  assign rec_go = rec_valid_r && !sequencer_busy_r && (rec_skip || fill_r != FILL_W'(SLOTS));
  assign o_rec_ready = live_r && (phase_r == PH_DRAIN) && !closing_r && (!rec_valid_r || rec_go);

  // data pages
  always_comb begin
    fill_mask = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      fill_mask[slot] = (FILL_W'(slot) < fill_r);
    end
  end

  assign page_ready = (phase_r == PH_DRAIN) && !drop_pending_r &&
      ((fill_r == FILL_W'(SLOTS)) || (closing_r && fill_r != '0));
  assign page_try = page_ready && !job_valid_r && (cool_r == '0);
  assign space_ok = i_free_pages > SEQ_CNT_W'(reserve_r);
  assign data_issue = page_try && space_ok;
  assign data_drop = page_try && !space_ok;

  // journal and bitmap pages
  assign plan_take = (phase_r == PH_JOURNAL) && plan_valid && !job_valid_r;

  // The seal waits for every page, the status pipeline and fq to be idle.
  assign seal_go = (phase_r == PH_SEAL_WAIT) && !job_valid_r && (completed_r == next_seq_r) &&
      !sequencer_busy_r && !done_valid_r && !drop_pending_r && status_idle && i_fq_idle;

  // job register
  assign job_load = data_issue || plan_take || seal_go;
  assign job_take = job_valid_r && i_job_ready;
  assign o_job_valid = job_valid_r;
  assign o_job = job_r;

  always_comb begin
    job_nxt = '0;
    job_nxt.hdr.generation = generation_r;
    job_nxt.hdr.seq = next_seq_r[SEQ_W-1:0];
    if (plan_take) begin
      job_nxt.hdr.ptype = plan_type;
      job_nxt.hdr.offset = plan_offset;
      job_nxt.hdr.valid_len = plan_len;
      job_nxt.src = (plan_type == PT_JOURNAL) ? SRC_JOURNAL : SRC_BITMAP;
      job_nxt.src_offset = plan_src;
    end else if (seal_go) begin
      job_nxt.hdr.ptype = PT_SEAL;
      job_nxt.hdr.valid_len = 32'(PAYLOAD_BYTES);
      job_nxt.src = SRC_SEAL;
    end else begin
      job_nxt.hdr.ptype = PT_DATA;
      job_nxt.hdr.slot_valid = fill_mask;
      job_nxt.hdr.valid_len = 32'(fill_r) * SLOT_BYTES;
      job_nxt.src = SRC_ENTRIES;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (fill_mask[slot]) begin
          job_nxt.hdr.host_tag[slot] = slot_host_tag_r[slot];
          job_nxt.hdr.entry[slot]    = slot_entry_r[slot];
          job_nxt.hdr.stamp[slot]    = slot_stamp_r[slot];
        end
      end
    end
  end

  // completions
  assign o_done_ready = live_r && !sequencer_busy_r && !drop_pending_r && (phase_r != PH_CLEAR);
  assign done_take = i_done_valid && o_done_ready;
  assign sequencer_load = (done_take && i_done.ptype == PT_DATA) ||
      (drop_pending_r && !sequencer_busy_r);
  assign record_valid = done_valid_r && (done_type_r != PT_SEAL);

  // status updates: the sequencer first, then the record on hand
  always_comb begin
    if (sequencer_busy_r) begin
      op_valid = sequencer_mask_r[sequencer_slot_r];
      op_entry = sequencer_entry_r[sequencer_slot_r];
      op_state = sequencer_state_r[sequencer_slot_r];
    end else begin
      op_valid = rec_go;
      op_entry = rec_entry_r;
      op_state = rec_skip ? ES_SKIPPED : ES_PENDING;
    end
  end

  psb_ckpt_status #(
      .ENTRIES(ENTRIES)
  ) u_status (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (start_go),
      .o_clearing  (clearing),
      .i_op_valid  (op_valid),
      .i_op_entry  (op_entry),
      .i_op_state  (op_state),
      .i_seal_read (status_read),
      .i_seal_word (status_word),
      .o_seal_codes(status_codes),
      .o_idle      (status_idle),
      .o_persisted (persisted),
      .o_skipped   (skipped),
      .o_poisoned  (poisoned)
  );

  psb_ckpt_journal u_journal (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_snap          (cmd_take && i_cmd == CK_START),
      .o_snap_busy     (snap_busy),
      .o_snap_trunc    (snap_trunc),
      .o_journal_pages (journal_pages),
      .o_bitmap_pages  (bitmap_pages),
      .i_run           (journal_go),
      .i_cut           (cut_go),
      .o_page_valid    (plan_valid),
      .i_page_ready    (plan_take),
      .o_page_type     (plan_type),
      .o_page_offset   (plan_offset),
      .o_page_len      (plan_len),
      .o_page_src      (plan_src),
      .o_done          (plan_done),
      .o_journal_issued(journal_issued),
      .o_journal_bytes (journal_bytes),
      .o_bitmap_bytes  (bitmap_bytes)
  );

  // seal payload words 0 to 7
  always_comb begin
    seal_head    = '0;
    seal_head[0] = {generation_r, SEAL_MAGIC};
    seal_head[1] = {29'd0, unplaced_any_r, repeat_r, trunc_r, 32'(next_seq_r)};
    seal_head[2] = {bitmap_bytes, journal_bytes};
    seal_head[3] = {32'(persisted), 32'(ENTRIES)};
    seal_head[4] = {32'(poisoned), 32'(skipped)};
    seal_head[5] = {32'(bitmap_pages), 32'(journal_issued)};
  end

  psb_ckpt_seal #(
      .ENTRIES  (ENTRIES),
      .MAX_PAGES(MAX_PAGES)
  ) u_seal (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (start_go),
      .i_page_valid   (record_valid),
      .i_page_seq     (done_seq_r),
      .i_page_crc     (done_crc_r),
      .i_page_unplaced(!done_placed_r),
      .i_pages        (next_seq_r),
      .i_head         (seal_head),
      .i_enable       (phase_r == PH_SEAL),
      .i_start_valid  (i_seal_start_valid),
      .o_start_ready  (o_seal_start_ready),
      .o_seal_valid   (o_seal_valid),
      .i_seal_ready   (i_seal_ready),
      .o_seal_data    (o_seal_data),
      .o_seal_last    (o_seal_last),
      .o_busy         (seal_busy),
      .o_status_read  (status_read),
      .o_status_word  (status_word),
      .i_status_codes (status_codes)
  );

  // phases
  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      PH_CLEAR: begin
        if (!clearing && !snap_busy) phase_nxt = PH_DRAIN;
      end
      PH_DRAIN: begin
        if (closing_r && fill_r == '0 && !drop_pending_r && !rec_valid_r) begin
          phase_nxt = PH_DRAIN_DONE;
        end
      end
      PH_DRAIN_DONE: begin
        if (journal_go) phase_nxt = PH_JOURNAL;
      end
      PH_JOURNAL: begin
        if (plan_done && !job_valid_r) phase_nxt = PH_JOURNAL_DONE;
      end
      PH_JOURNAL_DONE: begin
        if (cmd_pending_r && cmd_r == CK_SEAL) phase_nxt = PH_SEAL_WAIT;
      end
      PH_SEAL_WAIT: begin
        if (seal_go) phase_nxt = PH_SEAL;
      end
      PH_SEAL: begin
        if (done_valid_r && done_type_r == PT_SEAL) phase_nxt = PH_SEALED;
      end
      default: ;
    endcase
    if (start_go) phase_nxt = PH_CLEAR;
  end

  // journal truncation: over 2 MiB, cut by the budget, or a journal page not placed
  always_comb begin
    trunc_nxt = trunc_r;
    if (phase_r == PH_CLEAR && phase_nxt == PH_DRAIN && snap_trunc) trunc_nxt = 1'b1;
    if (cut_go) trunc_nxt = 1'b1;
    if (record_valid && !done_placed_r && done_type_r == PT_JOURNAL) trunc_nxt = 1'b1;
  end

  always_comb begin
    o_events = '0;
    o_events[EV_POOL_EXHAUSTED] = exhausted_event_r;
    o_events[EV_JOURNAL_TRUNC] = trunc_event_r;
    o_events[EV_PAGE_UNPLACED] = unplaced_event_r;
  end

  assign o_started = started_r;
  assign o_journal_done = journal_done_r;
  assign o_sealed = sealed_r;
  assign o_seal_failed = seal_failed_r;
  assign o_incomplete = incomplete_r;
  assign o_ent_done_valid = ent_done_valid_r;
  assign o_ent_done_count = ent_done_count_r;
  assign o_persisted = persisted;
  assign o_skipped = skipped;
  assign o_poisoned = poisoned;
  assign o_pages = next_seq_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r            <= 1'b0;
      phase_r           <= PH_IDLE;
      cmd_pending_r     <= 1'b0;
      generation_r      <= '0;
      repeat_r          <= 1'b0;
      rec_valid_r       <= 1'b0;
      fill_r            <= '0;
      closing_r         <= 1'b0;
      exhausted_r       <= 1'b0;
      drop_pending_r    <= 1'b0;
      reserve_r         <= '0;
      cool_r            <= '0;
      job_valid_r       <= 1'b0;
      next_seq_r        <= '0;
      completed_r       <= '0;
      done_valid_r      <= 1'b0;
      sequencer_busy_r  <= 1'b0;
      sequencer_slot_r  <= '0;
      trunc_r           <= 1'b0;
      unplaced_any_r    <= 1'b0;
      incomplete_r      <= 1'b0;
      started_r         <= 1'b0;
      journal_done_r    <= 1'b0;
      sealed_r          <= 1'b0;
      seal_failed_r     <= 1'b0;
      ent_done_valid_r  <= 1'b0;
      ent_done_count_r  <= '0;
      exhausted_event_r <= 1'b0;
      trunc_event_r     <= 1'b0;
      unplaced_event_r  <= 1'b0;
    end else begin
      live_r  <= 1'b1;
      phase_r <= phase_nxt;

      // The generation is taken at the freeze, together with the snapshot.
      if (cmd_take) begin
        cmd_pending_r <= 1'b1;
        if (i_cmd == CK_START) begin
          generation_r <= i_repeat ? generation_r + 1'b1 : i_cfg.generation;
          repeat_r     <= i_repeat;
        end
      end else if (cmd_done) begin
        cmd_pending_r <= 1'b0;
      end
      if (cmd_pending_r && (cmd_r == CK_DRAIN_END || cmd_r == CK_JOURNAL) &&
          phase_r == PH_DRAIN && !rec_valid_r) begin
        closing_r <= 1'b1;
      end

      // records and data pages
      if (o_rec_ready) begin
        rec_valid_r <= i_rec_valid;
      end else if (rec_go) begin
        rec_valid_r <= 1'b0;
      end
      if (rec_go && !rec_skip) begin
        fill_r <= fill_r + 1'b1;
      end
      if (data_issue || (sequencer_load && !done_take)) begin
        fill_r <= '0;
      end
      if (data_drop) begin
        drop_pending_r <= 1'b1;
        exhausted_r    <= 1'b1;
      end else if (sequencer_load && !done_take) begin
        drop_pending_r <= 1'b0;
      end
      exhausted_event_r <= data_drop && !exhausted_r;
      if (phase_r == PH_CLEAR) begin
        reserve_r <= (PLAN_W + 1)'(journal_pages) + (PLAN_W + 1)'(bitmap_pages) + 1'b1;
      end

      // job register
      if (job_load) begin
        job_valid_r <= 1'b1;
      end else if (job_take) begin
        job_valid_r <= 1'b0;
      end
      if (job_load && !seal_go) begin
        next_seq_r <= next_seq_r + 1'b1;
      end
      if (job_take) begin
        cool_r <= COOL_W'(2);
      end else if (cool_r != '0) begin
        cool_r <= cool_r - 1'b1;
      end

      // completions
      done_valid_r <= done_take;
      if (sequencer_load) begin
        sequencer_busy_r <= 1'b1;
        sequencer_slot_r <= '0;
      end else if (sequencer_busy_r) begin
        sequencer_slot_r <= sequencer_slot_r + 1'b1;
        if (sequencer_slot_r == SLOT_W'(SLOTS - 1)) sequencer_busy_r <= 1'b0;
      end
      if (record_valid) begin
        completed_r <= completed_r + 1'b1;
        if (!done_placed_r) unplaced_any_r <= 1'b1;
      end
      unplaced_event_r <= record_valid && !done_placed_r;
      ent_done_valid_r <= done_valid_r && done_type_r == PT_DATA;
      ent_done_count_r <= 3'($countones(done_slots_r));

      // flags and pulses
      trunc_r          <= trunc_nxt;
      trunc_event_r    <= trunc_nxt && !trunc_r;
      started_r        <= (phase_r == PH_CLEAR) && (phase_nxt == PH_DRAIN);
      journal_done_r   <= (phase_r == PH_JOURNAL) && (phase_nxt == PH_JOURNAL_DONE);
      sealed_r         <= (phase_r == PH_SEAL) && (phase_nxt == PH_SEALED) && done_placed_r;
      seal_failed_r    <= (phase_r == PH_SEAL) && (phase_nxt == PH_SEALED) && !done_placed_r;
      if ((phase_r == PH_SEAL) && (phase_nxt == PH_SEALED)) begin
        incomplete_r <= (skipped != '0) || trunc_r || unplaced_any_r || !done_placed_r;
      end

      // a new dump starts from scratch
      if (start_go) begin
        rec_valid_r    <= 1'b0;
        fill_r         <= '0;
        closing_r      <= 1'b0;
        exhausted_r    <= 1'b0;
        drop_pending_r <= 1'b0;
        next_seq_r     <= '0;
        completed_r    <= '0;
        trunc_r        <= 1'b0;
        trunc_event_r  <= 1'b0;
        unplaced_any_r <= 1'b0;
        incomplete_r   <= 1'b0;
      end
    end
  end

  // payload registers, qualified by the state above
  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      cmd_r <= i_cmd;
    end
    if (o_rec_ready && i_rec_valid) begin
      rec_entry_r    <= i_rec.entry;
      rec_host_tag_r <= i_rec.host_tag;
      rec_stamp_r    <= i_rec.stamp;
      rec_dump_r     <= i_rec.dump;
    end
    if (rec_go && !rec_skip) begin
      slot_entry_r[fill_r[SLOT_W-1:0]]    <= rec_entry_r;
      slot_host_tag_r[fill_r[SLOT_W-1:0]] <= rec_host_tag_r;
      slot_stamp_r[fill_r[SLOT_W-1:0]]    <= rec_stamp_r;
    end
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
    if (sequencer_load) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (done_take) begin
          sequencer_mask_r[slot]  <= i_done.slot_valid[slot];
          sequencer_entry_r[slot] <= i_done.entry[slot];
          if (!i_done.placed) sequencer_state_r[slot] <= ES_SKIPPED;
          else if (i_done.poison[slot]) sequencer_state_r[slot] <= ES_POISONED;
          else sequencer_state_r[slot] <= ES_PERSISTED;
        end else begin
          sequencer_mask_r[slot]  <= fill_mask[slot];
          sequencer_entry_r[slot] <= slot_entry_r[slot];
          sequencer_state_r[slot] <= ES_SKIPPED;
        end
      end
    end
  end

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_rec_ready && !o_job_valid && !o_done_ready
        && !o_seal_start_ready && !o_seal_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_ckpt handshake output high in reset");

  property p_quiet_in_sweep;
    @(posedge i_clk) disable iff (!i_rst_n) clearing |-> !o_cmd_ready && !o_rec_ready &&
        !o_done_ready && !o_job_valid;
  endproperty
  a_quiet_in_sweep :
  assert property (p_quiet_in_sweep)
  else $error("psb_ckpt handshake output high during the status sweep");

  property p_job_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !i_job_ready |=> o_job_valid && $stable(
        o_job
    );
  endproperty
  a_job_stable :
  assert property (p_job_stable)
  else $error("psb_ckpt job changed while waiting");

  // no seal before the completion of every page it lists
  property p_seal_after_pages;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && o_job.hdr.ptype == PT_SEAL |->
        completed_r == next_seq_r;
  endproperty
  a_seal_after_pages :
  assert property (p_seal_after_pages)
  else $error("psb_ckpt seal issued with pages outstanding");

  property p_completion_known;
    @(posedge i_clk) disable iff (!i_rst_n) done_take |-> (i_done.ptype == PT_SEAL) ?
        (phase_r == PH_SEAL && !o_job_valid) : (SEQ_CNT_W'(i_done.seq) < next_seq_r &&
        completed_r < next_seq_r);
  endproperty
  a_completion_known :
  assert property (p_completion_known)
  else $error("psb_ckpt completion for seq %0d that was never issued", i_done.seq);

  property p_data_fills_slots;
    @(posedge i_clk) disable iff (!i_rst_n) done_take && i_done.ptype == PT_DATA |->
        i_done.slot_valid != '0;
  endproperty
  a_data_fills_slots :
  assert property (p_data_fills_slots)
  else $error("psb_ckpt data page completion with no slots");

  property p_pages_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(next_seq_r) < MAX_PAGES;
  endproperty
  a_pages_bound :
  assert property (p_pages_bound)
  else $error("psb_ckpt page numbers reached MAX_PAGES");

  property p_command_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) cmd_pending_r && cmd_done && cmd_r != CK_START &&
        cmd_r != CK_JOURNAL_CUT |-> (cmd_r == CK_DRAIN_END && phase_r == PH_DRAIN) ||
        (cmd_r == CK_JOURNAL && phase_r == PH_DRAIN_DONE) ||
        (cmd_r == CK_SEAL && phase_r == PH_JOURNAL_DONE);
  endproperty
  a_command_in_order :
  assert property (p_command_in_order)
  else $error("psb_ckpt command %0d dropped in phase %0d", cmd_r, phase_r);
`endif

endmodule
