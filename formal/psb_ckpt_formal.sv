// Checkpoint property wrapper: the seal waits for every page it lists
module psb_ckpt_formal
  import psb_pkg::*;
#(
    parameter  int ENTRIES   = 64,
    // the build's page limit, which hides the package's widest-build value
    /* verilator lint_off VARHIDDEN */
    parameter  int MAX_PAGES = 128,
    /* verilator lint_on VARHIDDEN */
    parameter  int JOBS      = 2,
    localparam int INDEX_W   = $clog2(ENTRIES),
    localparam int PICK_W    = $clog2(JOBS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // configuration, fixed for the run
    input logic [ 5:0] i_journal_kib,
    input logic [14:0] i_journal_start,
    input logic [14:0] i_journal_end,
    input logic        i_journal_full,
    input logic [ 4:0] i_bitmap_kib,

    // sequencer choices
    input logic               i_cmd_go,
    input logic               i_repeat,
    input logic               i_cut,
    input logic               i_rec_go,
    input logic [INDEX_W-1:0] i_rec_entry,
    input logic               i_rec_dump,

    // flash queue choices
    input logic                 i_job_ready,
    input logic [SEQ_CNT_W-1:0] i_free_pages,
    input logic                 i_fq_idle,
    input logic                 i_done_go,
    input logic [   PICK_W-1:0] i_done_pick,
    input logic                 i_done_placed,
    input logic [    SLOTS-1:0] i_done_poison,
    input logic                 i_seal_start,
    input logic                 i_seal_ready,

    output logic o_sealed,
    output logic o_seal_failed
);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_DRAIN,
    STEP_JOURNAL,
    STEP_WAIT,
    STEP_SEAL
  } step_e;

  // Configuration, taken while reset is held
  cfg_t        cfg;
  logic [ 5:0] journal_kib_r;
  logic [14:0] journal_start_r;
  logic [14:0] journal_end_r;
  logic        journal_full_r;
  logic [ 4:0] bitmap_kib_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      journal_kib_r   <= i_journal_kib;
      journal_start_r <= i_journal_start;
      journal_end_r   <= i_journal_end;
      journal_full_r  <= i_journal_full;
      bitmap_kib_r    <= i_bitmap_kib;
    end
  end

  always_comb begin
    cfg               = '0;
    cfg.generation    = 32'd7;
    cfg.journal_size  = 32'(journal_kib_r) << 10;
    cfg.journal_start = 32'(journal_start_r);
    cfg.journal_end   = 32'(journal_end_r);
    cfg.journal_full  = journal_full_r;
    cfg.bitmap_len    = 32'(bitmap_kib_r) << 10;
  end

  // Sequencer side
  // A repeat dump only follows a dump that has ended.
  step_e                        step_r;
  logic                         cmd_valid_r;
  ck_cmd_e                      cmd_r;
  logic                         repeat_r;
  logic                         sealed_once_r;
  logic                         journal_done_r;
  logic                         cut_sent_r;
  logic                         rec_valid_r;
  logic       [    INDEX_W-1:0] rec_entry_r;
  logic                         rec_dump_r;
  logic                         go_r;
  logic                         in_drain;
  logic       [    ENTRIES-1:0] given_r;
  entry_rec_t                   rec;
  logic                         cmd_ready;
  logic                         cmd_take;
  logic                         rec_ready;
  logic                         rec_take;
  logic                         cmd_free;
  logic                         start_issue;
  logic                         started;
  logic                         refused;
  logic                         journal_done;
  // status outputs that no property here reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         incomplete;
  logic                         ent_done_valid;
  logic       [            2:0] ent_done_count;
  logic       [ENTRY_CNT_W-1:0] persisted;
  logic       [ENTRY_CNT_W-1:0] skipped;
  logic       [ENTRY_CNT_W-1:0] poisoned;
  logic       [  SEQ_CNT_W-1:0] page_count;
  logic       [     EVENTS-1:0] events;
  logic                         inherited;
  logic       [      GEN_W-1:0] dump_generation;
  logic       [ APB_DATA_W-1:0] dump_links;
  logic                         chain_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmd_take = i_rst_n && cmd_valid_r && cmd_ready;
  assign rec_take = i_rst_n && rec_valid_r && rec_ready;
  assign cmd_free = !cmd_valid_r || cmd_ready;
  assign start_issue = i_rst_n && step_r == STEP_IDLE && i_cmd_go && cmd_free;
  assign in_drain = go_r && step_r == STEP_DRAIN;

  always_comb begin
    rec       = '0;
    rec.entry = ENTRY_W'(rec_entry_r);
    rec.dump  = rec_dump_r;
    rec.last  = 1'b1;
  end

  // Flash queue side
  logic                                            job_valid;
  logic                                            job_ready;
  logic                                            job_take;
  page_job_t                                       job;
  logic       [  JOBS-1:0]                         table_valid_r;
  logic       [  JOBS-1:0][SEQ_W-1:0]              table_seq_r;
  page_type_e [  JOBS-1:0]                         table_type_r;
  logic       [  JOBS-1:0][SLOTS-1:0]              table_slots_r;
  logic       [  JOBS-1:0][SLOTS-1:0][ENTRY_W-1:0] table_entry_r;
  logic                                            table_full;
  logic       [PICK_W-1:0]                         table_free;
  logic                                            done_valid_r;
  logic       [PICK_W-1:0]                         done_pick_r;
  logic                                            done_placed_r;
  logic       [ SLOTS-1:0]                         done_poison_r;
  page_done_t                                      done;
  logic                                            done_ready;
  logic                                            done_take;
  logic                                            seal_taken_r;
  logic                                            seal_started_r;
  logic                                            seal_start_valid_r;
  logic                                            seal_start_ready;
  logic                                            seal_valid;
  // the seal payload itself is checked elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [BEAT_W-1:0]                         seal_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            seal_last;
  logic                                            streamed_r;

  assign job_ready = i_job_ready && !table_full;
  assign job_take  = i_rst_n && job_valid && job_ready;
  assign done_take = i_rst_n && done_valid_r && done_ready;

  always_comb begin
    table_full = 1'b1;
    table_free = '0;
    for (int slot = JOBS - 1; slot >= 0; slot--) begin
      if (!table_valid_r[slot]) begin
        table_full = 1'b0;
        table_free = PICK_W'(slot);
      end
    end
  end

  always_comb begin
    done            = '0;
    done.seq        = table_seq_r[done_pick_r];
    done.ptype      = table_type_r[done_pick_r];
    done.placed     = done_placed_r;
    done.poison     = done_poison_r & table_slots_r[done_pick_r];
    done.slot_valid = table_slots_r[done_pick_r];
    done.entry      = table_entry_r[done_pick_r];
  end

  psb_ckpt #(
      .ENTRIES  (ENTRIES),
      .MAX_PAGES(MAX_PAGES)
  ) u_ckpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_cmd_valid       (cmd_valid_r),
      .o_cmd_ready       (cmd_ready),
      .i_cmd             (cmd_r),
      .i_repeat          (repeat_r),
      .o_started         (started),
      .o_refused         (refused),
      .o_journal_done    (journal_done),
      .o_sealed          (o_sealed),
      .o_seal_failed     (o_seal_failed),
      .o_incomplete      (incomplete),
      .i_drain           (in_drain),
      // the harness never aborts a freeze
      .i_freeze_wait     (1'b1),
      .i_journal_stop    (cut_sent_r),
      .o_ent_done_valid  (ent_done_valid),
      .o_ent_done_count  (ent_done_count),
      .i_rec_valid       (rec_valid_r),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_rec_inherited   (1'b0),
      .i_inherit_read    (1'b0),
      .i_inherit_entry   ('0),
      .o_inherited       (inherited),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_free_pages      (i_free_pages),
      .i_fq_idle         (i_fq_idle),
      .i_done_valid      (done_valid_r),
      .o_done_ready      (done_ready),
      .i_done            (done),
      .i_seal_start_valid(seal_start_valid_r),
      .o_seal_start_ready(seal_start_ready),
      .o_seal_valid      (seal_valid),
      .i_seal_ready      (i_seal_ready),
      .o_seal_data       (seal_data),
      .o_seal_last       (seal_last),
      .o_persisted       (persisted),
      .o_skipped         (skipped),
      .o_poisoned        (poisoned),
      .o_pages           (page_count),
      .o_dump_generation (dump_generation),
      .o_dump_links      (dump_links),
      .o_chain_full      (chain_full),
      .o_events          (events)
  );

  // The sequencer sends START, waits for the unit to start or refuse a
  // repeat dump, then sends records, DRAIN_END, JOURNAL, an optional
  // JOURNAL_CUT before the journal is done, and SEAL, one at a time. No
  // record is inherited here, since that needs the unit's own lookup.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r         <= STEP_IDLE;
      cmd_valid_r    <= 1'b0;
      cmd_r          <= CK_START;
      repeat_r       <= 1'b0;
      sealed_once_r  <= 1'b0;
      journal_done_r <= 1'b0;
      cut_sent_r     <= 1'b0;
      rec_valid_r    <= 1'b0;
      given_r        <= '0;
      go_r           <= 1'b0;
    end else begin
      if (cmd_take) cmd_valid_r <= 1'b0;
      if (rec_take) rec_valid_r <= 1'b0;
      if (journal_done) journal_done_r <= 1'b1;
      if (started) go_r <= 1'b1;
      if (o_sealed || o_seal_failed) sealed_once_r <= 1'b1;

      case (step_r)
        STEP_IDLE: begin
          if (start_issue) begin
            cmd_valid_r    <= 1'b1;
            cmd_r          <= CK_START;
            repeat_r       <= i_repeat && sealed_once_r;
            journal_done_r <= 1'b0;
            cut_sent_r     <= 1'b0;
            given_r        <= '0;
            go_r           <= 1'b0;
            step_r         <= STEP_DRAIN;
          end
        end
        STEP_DRAIN: begin
          if (refused) begin
            step_r <= STEP_IDLE;
          end else if (go_r && i_rec_go && (!rec_valid_r || rec_take) && !given_r[i_rec_entry]) begin
            rec_valid_r          <= 1'b1;
            rec_entry_r          <= i_rec_entry;
            rec_dump_r           <= i_rec_dump;
            given_r[i_rec_entry] <= 1'b1;
          end else if (go_r && i_cmd_go && cmd_free && (!rec_valid_r || rec_take)) begin
            cmd_valid_r <= 1'b1;
            cmd_r       <= CK_DRAIN_END;
            step_r      <= STEP_JOURNAL;
          end
        end
        STEP_JOURNAL: begin
          if (i_cmd_go && cmd_free) begin
            cmd_valid_r <= 1'b1;
            cmd_r       <= CK_JOURNAL;
            step_r      <= STEP_WAIT;
          end
        end
        STEP_WAIT: begin
          if (i_cmd_go && cmd_free && (journal_done_r || journal_done)) begin
            cmd_valid_r <= 1'b1;
            cmd_r       <= CK_SEAL;
            step_r      <= STEP_SEAL;
          end else if (i_cut && cmd_free && !cut_sent_r && !journal_done_r && !journal_done) begin
            cmd_valid_r <= 1'b1;
            cmd_r       <= CK_JOURNAL_CUT;
            cut_sent_r  <= 1'b1;
          end
        end
        default: begin
          if (o_sealed || o_seal_failed) step_r <= STEP_IDLE;
        end
      endcase
    end
  end

  // The flash queue holds up to JOBS pages, completes them in any order, and
  // completes the seal only after its payload has been streamed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_valid_r      <= '0;
      done_valid_r       <= 1'b0;
      seal_taken_r       <= 1'b0;
      seal_started_r     <= 1'b0;
      seal_start_valid_r <= 1'b0;
      streamed_r         <= 1'b0;
    end else begin
      if (job_take) begin
        table_valid_r[table_free] <= 1'b1;
        table_seq_r[table_free]   <= job.hdr.seq;
        table_type_r[table_free]  <= job.hdr.ptype;
        table_slots_r[table_free] <= job.hdr.slot_valid;
        table_entry_r[table_free] <= job.hdr.entry;
      end
      if (done_take) begin
        done_valid_r               <= 1'b0;
        table_valid_r[done_pick_r] <= 1'b0;
      end
      if ((!done_valid_r || done_take) && i_done_go && table_valid_r[i_done_pick] &&
          !(done_take && done_pick_r == i_done_pick) &&
          (table_type_r[i_done_pick] != PT_SEAL || streamed_r)) begin
        done_valid_r  <= 1'b1;
        done_pick_r   <= i_done_pick;
        done_placed_r <= i_done_placed;
        done_poison_r <= i_done_poison;
      end

      if (job_take && job.hdr.ptype == PT_SEAL) seal_taken_r <= 1'b1;
      if (start_issue) begin
        seal_taken_r   <= 1'b0;
        seal_started_r <= 1'b0;
        streamed_r     <= 1'b0;
      end
      if (seal_start_valid_r && seal_start_ready) begin
        seal_start_valid_r <= 1'b0;
        seal_started_r     <= 1'b1;
      end else if (i_seal_start && seal_taken_r && !seal_started_r) begin
        seal_start_valid_r <= 1'b1;
      end
      if (seal_valid && i_seal_ready && seal_last) streamed_r <= 1'b1;
    end
  end

  // The journal ring is at most 32 KiB and the bitmap at most 16 KiB, so a
  // dump has at most two journal and sixteen bitmap pages.
  logic legal_config;

  assign legal_config = journal_kib_r != '0 && journal_kib_r <= 6'd32 &&
      32'(journal_start_r) < (32'(journal_kib_r) << 10) &&
      32'(journal_end_r) < (32'(journal_kib_r) << 10) && bitmap_kib_r <= 5'd16;

  // Port history
  logic                 started_seen_r;
  logic                 seal_ordered_r;
  logic [SEQ_CNT_W-1:0] issued_r;
  logic [SEQ_CNT_W-1:0] jobs_out_r;
  logic                 job_stall_r;
  logic                 seal_new;
  logic                 job_is_data;
  logic                 done_is_data;

  assign job_is_data = job.hdr.ptype != PT_SEAL;
  assign done_is_data = done.ptype != PT_SEAL;
  assign seal_new = job_valid && job.hdr.ptype == PT_SEAL && !job_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_seen_r <= 1'b0;
      seal_ordered_r <= 1'b0;
      issued_r       <= '0;
      jobs_out_r     <= '0;
      job_stall_r    <= 1'b0;
    end else begin
      job_stall_r <= job_valid && !job_ready;
      jobs_out_r  <= jobs_out_r + SEQ_CNT_W'(job_take && job_is_data) -
          SEQ_CNT_W'(done_take && done_is_data);
      if (started) begin
        started_seen_r <= 1'b1;
        seal_ordered_r <= 1'b0;
        issued_r       <= u_ckpt.u_job.next_seq_r;
      end else if (job_take && job_is_data) begin
        issued_r <= issued_r + 1'b1;
      end
      if (cmd_take && cmd_r == CK_SEAL) seal_ordered_r <= 1'b1;
      if (start_issue) started_seen_r <= 1'b0;
    end
  end

  // Proof lemmas on the unit's own counters. The phase codes follow the
  // order of psb_ckpt's phase_e, which a cross-module reference cannot name.
  localparam logic [3:0] PHASE_IDLE = 4'd0;
  localparam logic [3:0] PHASE_CLEAR = 4'd1;
  localparam logic [3:0] PHASE_DRAIN = 4'd2;
  localparam logic [3:0] PHASE_DRAIN_DONE = 4'd3;
  localparam logic [3:0] PHASE_JOURNAL_DONE = 4'd5;
  localparam logic [3:0] PHASE_SEAL_WAIT = 4'd6;
  localparam logic [3:0] PHASE_SEAL = 4'd7;
  localparam logic [3:0] PHASE_SEALED = 4'd8;
  localparam logic [3:0] PHASE_PREP = 4'd9;

  logic [SEQ_CNT_W-1:0] table_data;
  logic [SEQ_CNT_W-1:0] table_seal;
  logic [          3:0] phase;
  logic                 unit_job_data;
  logic                 unit_done_data;
  logic                 unit_settled;
  logic                 lemma_counts;
  logic                 lemma_settled;
  logic                 lemma_seal;
  logic                 lemma_steps;

  always_comb begin
    table_data = '0;
    table_seal = '0;
    for (int slot = 0; slot < JOBS; slot++) begin
      if (table_valid_r[slot] && table_type_r[slot] != PT_SEAL) table_data = table_data + 1'b1;
      if (table_valid_r[slot] && table_type_r[slot] == PT_SEAL) table_seal = table_seal + 1'b1;
    end
  end

  assign phase = 4'(u_ckpt.phase_r);
  assign unit_job_data = u_ckpt.u_job.job_valid_r && u_ckpt.u_job.job_r.hdr.ptype != PT_SEAL;
  assign unit_done_data = u_ckpt.u_job.done_valid_r && u_ckpt.u_job.done_type_r != PT_SEAL;
  assign unit_settled = jobs_out_r == '0 && table_data == '0 && !unit_job_data &&
      !unit_done_data && u_ckpt.u_job.next_seq_r == u_ckpt.u_job.completed_r;

  assign lemma_counts = u_ckpt.u_job.next_seq_r - u_ckpt.u_job.completed_r == jobs_out_r +
      SEQ_CNT_W'(unit_job_data) + SEQ_CNT_W'(unit_done_data) && table_data == jobs_out_r &&
      (!started_seen_r || u_ckpt.u_job.next_seq_r == issued_r + SEQ_CNT_W'(unit_job_data)) &&
      (!u_ckpt.u_job.job_valid_r || (started_seen_r && u_ckpt.u_job.job_r.hdr.seq == issued_r[SEQ_W-1:0]));

  // Outside a dump nothing is outstanding, and a dump starts from a clean state.
  assign lemma_settled = (started_seen_r && step_r != STEP_IDLE) || (unit_settled &&
      !u_ckpt.u_job.job_valid_r && (phase == PHASE_IDLE || phase == PHASE_CLEAR ||
      phase == PHASE_PREP || phase == PHASE_SEALED || (phase == PHASE_DRAIN && u_ckpt.started_r &&
      u_ckpt.u_fill.fill_r == '0 && !u_ckpt.u_fill.rec_valid_r && !u_ckpt.u_fill.drop_pending_r &&
      !u_ckpt.u_fill.closing_r))) && (!u_ckpt.started_r || (phase == PHASE_DRAIN &&
      !u_ckpt.u_job.job_valid_r && u_ckpt.u_fill.fill_r == '0 && !u_ckpt.u_fill.drop_pending_r)) &&
      (!(phase == PHASE_CLEAR || u_ckpt.started_r) ||
      u_ckpt.u_job.next_seq_r == u_ckpt.u_job.completed_r) &&
      (phase != PHASE_CLEAR || (u_ckpt.u_fill.fill_r == '0 && !u_ckpt.u_fill.rec_valid_r &&
      !u_ckpt.u_fill.drop_pending_r && !u_ckpt.u_fill.closing_r && !u_ckpt.u_job.job_valid_r));

  assign lemma_seal = (!(seal_taken_r || (u_ckpt.u_job.job_valid_r &&
      u_ckpt.u_job.job_r.hdr.ptype == PT_SEAL)) || (unit_settled && (phase == PHASE_SEAL ||
      phase == PHASE_SEALED))) && (!seal_taken_r || !u_ckpt.u_job.job_valid_r) &&
      table_seal <= SEQ_CNT_W'(seal_taken_r) && (!(phase == PHASE_SEAL_WAIT ||
      phase == PHASE_SEAL || phase == PHASE_SEALED) || seal_ordered_r);

  logic [21:0] steps_hold;
  logic        start_pending;
  logic        in_dump;

  assign start_pending = (cmd_valid_r && cmd_r == CK_START) ||
      (u_ckpt.cmd_pending_r && u_ckpt.cmd_r == CK_START);
  assign in_dump = step_r == STEP_DRAIN || step_r == STEP_JOURNAL || step_r == STEP_WAIT;

  // The sequencer's step, its command and the unit's phase move together.
  assign steps_hold[0] = step_r != STEP_IDLE || (!cmd_valid_r && !u_ckpt.cmd_pending_r &&
      !done_valid_r && table_valid_r == '0 && (phase == PHASE_IDLE || phase == PHASE_SEALED));
  assign steps_hold[1] = (step_r != STEP_DRAIN || phase <= PHASE_DRAIN ||
      phase == PHASE_SEALED || phase == PHASE_PREP) && (step_r != STEP_JOURNAL || phase <= PHASE_DRAIN_DONE ||
      phase == PHASE_SEALED) && (step_r != STEP_WAIT || (phase >= PHASE_DRAIN &&
      phase <= PHASE_JOURNAL_DONE)) && (step_r != STEP_SEAL || (phase >= PHASE_JOURNAL_DONE &&
      phase <= PHASE_SEALED));
  assign steps_hold[2] = (!journal_done_r || step_r == STEP_IDLE || ((step_r == STEP_WAIT ||
      step_r == STEP_SEAL) && phase >= PHASE_JOURNAL_DONE)) &&
      step_r <= STEP_SEAL && phase <= PHASE_PREP;
  assign steps_hold[3] = !done_valid_r || table_valid_r[done_pick_r];
  assign steps_hold[4] = !cmd_valid_r || (step_r == STEP_DRAIN && cmd_r == CK_START) ||
      (step_r == STEP_JOURNAL && cmd_r == CK_DRAIN_END) || (step_r == STEP_WAIT &&
      (cmd_r == CK_JOURNAL || cmd_r == CK_JOURNAL_CUT)) || (step_r == STEP_SEAL &&
      cmd_r == CK_SEAL);
  assign steps_hold[5] = !u_ckpt.cmd_pending_r || (step_r == STEP_DRAIN &&
      u_ckpt.cmd_r == CK_START) || (step_r == STEP_JOURNAL && (u_ckpt.cmd_r == CK_START ||
      u_ckpt.cmd_r == CK_DRAIN_END)) || (step_r == STEP_WAIT && (u_ckpt.cmd_r == CK_DRAIN_END ||
      u_ckpt.cmd_r == CK_JOURNAL || u_ckpt.cmd_r == CK_JOURNAL_CUT)) || (step_r == STEP_SEAL &&
      (u_ckpt.cmd_r == CK_JOURNAL_CUT || u_ckpt.cmd_r == CK_SEAL));
  assign steps_hold[6] = !(u_ckpt.cmd_pending_r && u_ckpt.cmd_r == CK_START) ||
      phase == PHASE_IDLE || phase == PHASE_SEALED;
  assign steps_hold[7] = (!start_pending || (!started_seen_r && !seal_taken_r)) &&
      (!(cmd_valid_r && cmd_r == CK_START) || (!u_ckpt.cmd_pending_r &&
      (phase == PHASE_IDLE || phase == PHASE_SEALED)));
  assign steps_hold[8] = started_seen_r || (table_valid_r == '0 && !done_valid_r && !seal_taken_r);
  assign steps_hold[9] = !in_dump || (!seal_taken_r && (!started_seen_r ||
      (phase >= PHASE_DRAIN && phase <= PHASE_JOURNAL_DONE && !seal_ordered_r)));
  assign steps_hold[10] = !(step_r == STEP_DRAIN || step_r == STEP_JOURNAL) ||
      !(phase == PHASE_IDLE || phase == PHASE_SEALED) || start_pending || u_ckpt.refused_r;
  assign steps_hold[11] = !(step_r == STEP_JOURNAL || step_r == STEP_WAIT || step_r == STEP_SEAL) ||
      started_seen_r;
  assign steps_hold[12] = step_r != STEP_JOURNAL || (cmd_valid_r && cmd_r == CK_DRAIN_END) ||
      ((phase == PHASE_DRAIN || phase == PHASE_DRAIN_DONE) && started_seen_r);
  assign steps_hold[13] = !(u_ckpt.u_fill.closing_r && phase == PHASE_DRAIN) ||
      !(step_r == STEP_DRAIN || (step_r == STEP_JOURNAL && cmd_valid_r));
  assign steps_hold[14] = !(cmd_valid_r && u_ckpt.cmd_pending_r) ||
      (cmd_r == CK_DRAIN_END && u_ckpt.cmd_r == CK_START) ||
      (cmd_r == CK_JOURNAL && u_ckpt.cmd_r == CK_DRAIN_END) ||
      (cmd_r == CK_JOURNAL_CUT && u_ckpt.cmd_r == CK_JOURNAL) ||
      (cmd_r == CK_SEAL && u_ckpt.cmd_r == CK_JOURNAL_CUT);
  assign steps_hold[15] = !(step_r == STEP_WAIT && u_ckpt.cmd_pending_r &&
      u_ckpt.cmd_r == CK_DRAIN_END) || (cmd_valid_r && cmd_r == CK_JOURNAL);
  assign steps_hold[16] = 32'(u_ckpt.u_fill.fill_r) <= SLOTS;
  assign steps_hold[17] = (!(cmd_valid_r && cmd_r == CK_JOURNAL_CUT) || cut_sent_r) &&
      (!(u_ckpt.cmd_pending_r && u_ckpt.cmd_r == CK_JOURNAL_CUT) || cut_sent_r) &&
      (!cut_sent_r || step_r == STEP_WAIT || step_r == STEP_SEAL || step_r == STEP_IDLE) &&
      (!(cmd_valid_r && cmd_r == CK_JOURNAL) || !cut_sent_r);
  assign steps_hold[18] = phase != PHASE_IDLE || (!started_seen_r && !seal_taken_r &&
      !seal_ordered_r && !journal_done_r && u_ckpt.u_job.next_seq_r == '0 &&
      u_ckpt.u_job.completed_r == '0 && u_ckpt.u_fill.fill_r == '0 && !u_ckpt.u_fill.rec_valid_r &&
      !u_ckpt.u_job.job_valid_r && !u_ckpt.u_fill.closing_r && !u_ckpt.u_fill.drop_pending_r &&
      !u_ckpt.u_job.done_valid_r);
  assign steps_hold[19] = go_r == started_seen_r;
  assign steps_hold[20] = phase == PHASE_DRAIN || (u_ckpt.u_fill.fill_r == '0 &&
      !u_ckpt.u_fill.rec_valid_r && !u_ckpt.u_fill.drop_pending_r);
  assign steps_hold[21] = (!(phase == PHASE_PREP && u_ckpt.repeat_r) || seal_ordered_r) &&
      (!repeat_r || sealed_once_r) && (!u_ckpt.repeat_r || sealed_once_r) &&
      (phase != PHASE_IDLE || !sealed_once_r);
  assign lemma_steps = &steps_hold;

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // Stimulus rules
  m_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);
  m_config :
  assume property (@(posedge i_clk) !i_rst_n || legal_config);

`ifdef FORMAL
  // the job and idle flag one cycle back
  page_job_t job_r;
  logic      fq_idle_r;

  always_ff @(posedge i_clk) begin
    job_r     <= job;
    fq_idle_r <= i_fq_idle;
  end

  // Checks, one expression each
  logic check_seal_pages;
  logic check_seal_idle;
  logic check_seal_ordered;
  logic check_seal_last;
  logic check_job_hold;
  logic check_sequence;

  assign check_seal_pages = !seal_new || jobs_out_r == '0;
  assign check_seal_idle = !seal_new || fq_idle_r;
  assign check_seal_ordered = !seal_new || seal_ordered_r;
  assign check_seal_last = !job_valid || !seal_taken_r;
  assign check_job_hold = !job_stall_r || (job_valid && job == job_r);
  assign check_sequence = !job_valid || (started_seen_r && job.hdr.seq == issued_r[SEQ_W-1:0]);


  a_seal_pages :
  assert property (@(posedge i_clk) !i_rst_n || check_seal_pages);
  a_seal_idle :
  assert property (@(posedge i_clk) !i_rst_n || check_seal_idle);
  a_seal_ordered :
  assert property (@(posedge i_clk) !i_rst_n || check_seal_ordered);
  a_seal_last :
  assert property (@(posedge i_clk) !i_rst_n || check_seal_last);
  a_job_hold :
  assert property (@(posedge i_clk) !i_rst_n || check_job_hold);
  a_sequence :
  assert property (@(posedge i_clk) !i_rst_n || check_sequence);
  l_counts :
  assert property (@(posedge i_clk) !i_rst_n || lemma_counts);
  l_settled :
  assert property (@(posedge i_clk) !i_rst_n || lemma_settled);
  l_seal :
  assert property (@(posedge i_clk) !i_rst_n || lemma_seal);
  l_steps :
  assert property (@(posedge i_clk) !i_rst_n || lemma_steps);

  c_sealed :
  cover property (@(posedge i_clk) i_rst_n && seal_new && issued_r > 13'd2);
`else

  a_seal_pages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal_new |-> jobs_out_r == '0)
  else $error("seal issued with %0d pages not completed", jobs_out_r);
  a_seal_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal_new |-> $past(i_fq_idle))
  else $error("seal issued while the flash queue was busy");
  a_seal_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal_new |-> seal_ordered_r)
  else $error("seal issued before CK_SEAL");
  a_seal_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seal_taken_r |-> !job_valid)
  else $error("page job after the seal");
  a_job_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("page job changed before it was taken");
  a_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_valid |->
      started_seen_r && job.hdr.seq == issued_r[SEQ_W-1:0])
  else $error("page job with sequence %0d, expected %0d", job.hdr.seq, issued_r);
  l_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_counts)
  else $error("page counts differ from the unit's counters");
  l_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_settled)
  else $error("pages outstanding outside a dump");
  l_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_seal)
  else $error("seal flags out of step with the unit's phase");
  l_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lemma_steps)
  else $error("sequencer steps out of step with the unit's phase");
`endif

endmodule
