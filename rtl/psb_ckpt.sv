// Checkpoint unit. We turn the drained entry records into data page jobs of
// four dumped entries, then plan the journal, bitmap and tag pages, and
// finally build the seal once every page we issued has come back. Completions
// move each entry from pending to its final code in the status RAM and record
// the page CRCs and not-placed pages that the seal payload lists. A repeat
// dump first checks its room, then keeps the entries and data pages that the
// chain already holds and numbers its own pages on from them.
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
    output logic       o_refused,
    output logic       o_journal_done,
    output logic       o_sealed,
    output logic       o_seal_failed,
    output logic       o_incomplete,
    input  logic       i_drain,
    input  logic       i_freeze_wait,
    input  logic       i_journal_stop,
    output logic       o_ent_done_valid,
    output logic [2:0] o_ent_done_count,

    // entry records
    input  logic       i_rec_valid,
    output logic       o_rec_ready,
    input  entry_rec_t i_rec,
    input  logic       i_rec_inherited,

    // inherited flag lookup for the energy rule
    input  logic               i_inherit_read,
    input  logic [ENTRY_W-1:0] i_inherit_entry,
    output logic               o_inherited,

    // page jobs and completions
    output logic                       o_job_valid,
    input  logic                       i_job_ready,
    output page_job_t                  o_job,
    input  logic       [SEQ_CNT_W-1:0] i_free_pages,
    input  logic                       i_fq_idle,
    input  logic                       i_done_valid,
    output logic                       o_done_ready,
    input  page_done_t                 i_done,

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
    output logic [      GEN_W-1:0] o_dump_generation,
    output logic [ APB_DATA_W-1:0] o_dump_links,
    output logic                   o_chain_full,

    output logic [EVENTS-1:0] o_events
);

  localparam int PLAN_W = 8;
  localparam int NEED_W = PLAN_W + 1;
  localparam int TAG_PAGES = ENTRIES / TAG_ENTRIES_PER_PAGE;
  localparam int FILL_W = $clog2(SLOTS + 1);
  localparam int STATUS_WORDS = ENTRIES * 2 / BEAT_W;
  localparam int STATUS_W = $clog2(STATUS_WORDS);
  localparam int HEAD_WORDS = SEAL_WORD_CRC;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_CLEAR,
    PH_DRAIN,
    PH_DRAIN_DONE,
    PH_JOURNAL,
    PH_JOURNAL_DONE,
    PH_SEAL_WAIT,
    PH_SEAL,
    PH_SEALED,
    PH_PREP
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
  logic journal_cut;
  logic journal_left;
  logic repeat_r;
  logic settling;

  // freeze and the chain
  logic commit_go;
  logic refuse_go;
  sweep_mode_e sweep_mode;
  logic [SEQ_CNT_W-1:0] start_seq;
  logic [NEED_W-1:0] need;
  logic [NEED_W-1:0] after_journal;
  logic [SEQ_CNT_W-1:0] seq_limit;
  logic [GEN_W-1:0] generation;
  logic [APB_DATA_W-1:0] dump_links;
  logic [2:0] link_count;
  logic [CHAIN_LINKS-1:0][BEAT_W-1:0] links;
  logic data_end;
  logic seal_end;

  // data pages
  logic rec_held;
  logic update_valid;
  logic [ENTRY_W-1:0] update_entry;
  entry_state_e update_state;
  logic page_ready;
  logic data_issue;
  logic data_drop;
  logic drop_pending;
  logic drain_finished;
  logic exhausted_event;
  logic [FILL_W-1:0] fill;
  logic [SLOTS-1:0] fill_mask;
  logic [SLOTS-1:0][ENTRY_W-1:0] slot_entry;
  logic [SLOTS-1:0][HOST_TAG_W-1:0] slot_host_tag;
  logic [SLOTS-1:0][STAMP_W-1:0] slot_stamp;

  // job register
  logic job_valid;
  logic [SEQ_CNT_W-1:0] next_seq;

  // journal planner
  logic snap_busy;
  logic snap_trunc;
  logic [PLAN_W-1:0] journal_pages;
  logic [PLAN_W-1:0] bitmap_pages;
  logic space_cut;
  logic plan_done;
  logic [PLAN_W-1:0] journal_issued;
  logic [31:0] journal_bytes;
  logic [31:0] bitmap_bytes;

  // completions
  logic done_busy;
  logic record_valid;
  logic [SEQ_W-1:0] record_seq;
  page_type_e record_type;
  logic record_placed;
  logic [31:0] record_crc;
  logic page_load;
  logic drop_taken;
  logic [SLOTS-1:0] page_mask;
  logic [SLOTS-1:0][ENTRY_W-1:0] page_entry;
  entry_state_e [SLOTS-1:0] page_state;
  logic page_busy;

  // status RAM
  logic clearing;
  logic unplaced_clearing;
  logic kept_unplaced;
  logic status_idle;
  logic status_read;
  logic [STATUS_W-1:0] status_word;
  logic [BEAT_W-1:0] status_codes;
  logic [ENTRY_CNT_W-1:0] persisted;
  logic [ENTRY_CNT_W-1:0] skipped;
  logic [ENTRY_CNT_W-1:0] poisoned;

  // seal
  logic seal_go;
  logic seal_wait;
  logic seal_busy;
  logic [HEAD_WORDS-1:0][BEAT_W-1:0] seal_head;
  logic trunc_r;
  logic trunc_nxt;
  logic unplaced_any_r;
  logic incomplete_r;

  // pulses
  logic started_r;
  logic refused_r;
  logic journal_done_r;
  logic sealed_r;
  logic seal_failed_r;
  logic trunc_event_r;
  logic unplaced_event_r;

  // dump results as the registers show them
  typedef struct packed {
    logic [ENTRY_CNT_W-1:0] persisted;
    logic [ENTRY_CNT_W-1:0] skipped;
    logic [ENTRY_CNT_W-1:0] poisoned;
    logic [SEQ_CNT_W-1:0]   pages;
    logic [GEN_W-1:0]       generation;
    logic [APB_DATA_W-1:0]  links;
    logic                   incomplete;
  } shown_t;

  shown_t live;
  shown_t kept_r;
  shown_t shown;
  logic   kept_valid_r;

  // commands
  // A command waits in one register until its phase lets it act, so ready
  // never depends on the command itself.
  assign settling = (phase_r == PH_CLEAR) || (phase_r == PH_PREP);
  assign o_cmd_ready = live_r && !cmd_pending_r && !settling;
  assign cmd_take = i_cmd_valid && o_cmd_ready;
  assign quiet = !job_valid && !seal_busy && !page_busy && !done_busy;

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
          cmd_done = !settling && !(phase_r == PH_DRAIN && rec_held);
        end
        CK_JOURNAL: begin
          journal_go = (phase_r == PH_DRAIN_DONE);
          cmd_done   = !settling && (phase_r != PH_DRAIN);
        end
        CK_JOURNAL_CUT: begin
          cut_go   = (phase_r == PH_JOURNAL);
          cmd_done = 1'b1;
        end
        default: begin
          cmd_done = !settling && (phase_r != PH_JOURNAL);
        end
      endcase
    end
  end

  // The budget's stop cuts the journal in the expiry cycle, and the cut
  // command from seq follows a few cycles later. The stop also marks the
  // truncation while the journal has not started yet, so that it is
  // logged together with the time-out.
  assign journal_cut = cut_go || (i_journal_stop && (phase_r == PH_JOURNAL));

  // freeze and the chain
  assign data_end = (phase_r == PH_DRAIN) && (phase_nxt == PH_DRAIN_DONE);
  assign seal_end = (phase_r == PH_SEAL) && (phase_nxt == PH_SEALED);

  psb_ckpt_chain #(
      .TAG_PAGES(TAG_PAGES),
      .MAX_PAGES(MAX_PAGES)
  ) u_chain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_generation   (i_cfg.generation),
      .i_repeat       (repeat_r),
      .i_start        (start_go),
      .i_prep         (phase_r == PH_PREP),
      .i_snap_busy    (snap_busy),
      .i_journal_pages(journal_pages),
      .i_bitmap_pages (bitmap_pages),
      .i_free_pages   (i_free_pages),
      .o_commit       (commit_go),
      .o_refuse       (refuse_go),
      .o_sweep_mode   (sweep_mode),
      .o_start_seq    (start_seq),
      .o_need         (need),
      .o_after_journal(after_journal),
      .o_seq_limit    (seq_limit),
      .i_data_end     (data_end),
      .i_next_seq     (next_seq),
      .i_seal_end     (seal_end),
      .o_generation   (generation),
      .o_link_count   (link_count),
      .o_links        (links),
      .o_dump_links   (dump_links),
      .o_chain_full   (o_chain_full)
  );

  // data pages
  // A data page goes out only while the pool and the sequence numbers keep
  // room for the journal, bitmap and tag pages and the seal.
  psb_ckpt_fill u_fill (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_clear          (commit_go),
      .i_drain          (live_r && phase_r == PH_DRAIN),
      .i_close          (cmd_pending_r && (cmd_r == CK_DRAIN_END || cmd_r == CK_JOURNAL)),
      .i_rec_valid      (i_rec_valid),
      .o_rec_ready      (o_rec_ready),
      .i_rec            (i_rec),
      .i_rec_inherited  (i_rec_inherited),
      .o_rec_held       (rec_held),
      .i_update_free    (!page_busy),
      .o_update_valid   (update_valid),
      .o_update_entry   (update_entry),
      .o_update_state   (update_state),
      .o_page_ready     (page_ready),
      .i_issue          (data_issue),
      .i_drop           (data_drop),
      .o_fill           (fill),
      .o_fill_mask      (fill_mask),
      .o_slot_entry     (slot_entry),
      .o_slot_host_tag  (slot_host_tag),
      .o_slot_stamp     (slot_stamp),
      .o_drop_pending   (drop_pending),
      .i_drop_taken     (drop_taken),
      .o_finished       (drain_finished),
      .o_exhausted_event(exhausted_event)
  );

  // page issue
  // The seal waits for every page, the status pipeline and fq to be idle.
  psb_ckpt_job #(
      .TAG_PAGES(TAG_PAGES)
  ) u_job (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_commit        (commit_go),
      .i_start_seq     (start_seq),
      .i_generation    (generation),
      .i_free_pages    (i_free_pages),
      .i_need          (need),
      .i_after_journal (after_journal),
      .i_seq_limit     (seq_limit),
      .i_page_ready    (page_ready),
      .i_fill          (fill),
      .i_fill_mask     (fill_mask),
      .i_slot_entry    (slot_entry),
      .i_slot_host_tag (slot_host_tag),
      .i_slot_stamp    (slot_stamp),
      .o_data_issue    (data_issue),
      .o_data_drop     (data_drop),
      .i_cfg           (i_cfg),
      .i_snap          (cmd_take && i_cmd == CK_START),
      .o_snap_busy     (snap_busy),
      .o_snap_trunc    (snap_trunc),
      .o_journal_pages (journal_pages),
      .o_bitmap_pages  (bitmap_pages),
      .i_journal       (phase_r == PH_JOURNAL),
      .i_run           (journal_go),
      .i_cut           (journal_cut),
      .i_stop          (i_journal_stop),
      .o_space_cut     (space_cut),
      .o_plan_done     (plan_done),
      .o_journal_left  (journal_left),
      .o_journal_issued(journal_issued),
      .o_journal_bytes (journal_bytes),
      .o_bitmap_bytes  (bitmap_bytes),
      .i_seal_wait     (seal_wait),
      .o_seal_go       (seal_go),
      .i_done_open     (live_r && !settling),
      .i_done_valid    (i_done_valid),
      .o_done_ready    (o_done_ready),
      .i_done          (i_done),
      .i_drop_pending  (drop_pending),
      .o_drop_taken    (drop_taken),
      .i_page_busy     (page_busy),
      .o_page_load     (page_load),
      .o_page_mask     (page_mask),
      .o_page_entry    (page_entry),
      .o_page_state    (page_state),
      .o_done_busy     (done_busy),
      .o_record_valid  (record_valid),
      .o_record_seq    (record_seq),
      .o_record_type   (record_type),
      .o_record_placed (record_placed),
      .o_record_crc    (record_crc),
      .o_ent_done_valid(o_ent_done_valid),
      .o_ent_done_count(o_ent_done_count),
      .o_job_valid     (job_valid),
      .i_job_ready     (i_job_ready),
      .o_job           (o_job),
      .o_next_seq      (next_seq)
  );

  assign seal_wait = (phase_r == PH_SEAL_WAIT) && !page_busy && !done_busy && !drop_pending &&
      status_idle && i_fq_idle;
  assign o_job_valid = job_valid;

  psb_ckpt_status #(
      .ENTRIES(ENTRIES)
  ) u_status (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (commit_go),
      .i_clear_mode   (sweep_mode),
      .o_clearing     (clearing),
      .i_rec_valid    (update_valid),
      .i_rec_entry    (update_entry),
      .i_rec_state    (update_state),
      .i_page_load    (page_load),
      .i_page_mask    (page_mask),
      .i_page_entry   (page_entry),
      .i_page_state   (page_state),
      .o_page_busy    (page_busy),
      .i_seal_read    (status_read),
      .i_seal_word    (status_word),
      .o_seal_codes   (status_codes),
      .i_inherit_read (i_inherit_read),
      .i_inherit_entry(i_inherit_entry),
      .o_inherited    (o_inherited),
      .o_idle         (status_idle),
      .o_persisted    (persisted),
      .o_skipped      (skipped),
      .o_poisoned     (poisoned)
  );

  // seal payload words 0 to 7
  always_comb begin
    seal_head = '0;
    seal_head[0] = {generation, SEAL_MAGIC};
    seal_head[1] = {
      26'd0, link_count, kept_unplaced || unplaced_any_r, repeat_r, trunc_r, 32'(next_seq)
    };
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
      .i_clear        (commit_go),
      .i_keep_below   (start_seq),
      .o_clearing     (unplaced_clearing),
      .o_kept_unplaced(kept_unplaced),
      .i_page_valid   (record_valid),
      .i_page_seq     (record_seq),
      .i_page_crc     (record_crc),
      .i_page_unplaced(!record_placed),
      .i_pages        (next_seq),
      .i_head         (seal_head),
      .i_links        (links),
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
  // A refused repeat dump goes back to SEALED as if it had never started.
  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      PH_PREP: begin
        if (commit_go) phase_nxt = PH_CLEAR;
        if (refuse_go) phase_nxt = PH_SEALED;
      end
      PH_CLEAR: begin
        if (!clearing && !unplaced_clearing && !snap_busy) phase_nxt = PH_DRAIN;
      end
      PH_DRAIN: begin
        if (drain_finished) phase_nxt = PH_DRAIN_DONE;
      end
      PH_DRAIN_DONE: begin
        if (journal_go) phase_nxt = PH_JOURNAL;
      end
      PH_JOURNAL: begin
        if (plan_done && !job_valid) phase_nxt = PH_JOURNAL_DONE;
      end
      PH_JOURNAL_DONE: begin
        if (cmd_pending_r && cmd_r == CK_SEAL) phase_nxt = PH_SEAL_WAIT;
      end
      PH_SEAL_WAIT: begin
        if (seal_go) phase_nxt = PH_SEAL;
      end
      PH_SEAL: begin
        if (done_busy && record_type == PT_SEAL) phase_nxt = PH_SEALED;
      end
      default: ;
    endcase
    if (start_go) phase_nxt = PH_PREP;
  end

  // journal truncation: over 2 MiB, a journal page left out by the budget
  // or for space, or a journal page not placed
  always_comb begin
    trunc_nxt = trunc_r;
    if (phase_r == PH_CLEAR && phase_nxt == PH_DRAIN && snap_trunc) trunc_nxt = 1'b1;
    if ((journal_cut && journal_left) || space_cut) trunc_nxt = 1'b1;
    if (i_journal_stop && journal_left) trunc_nxt = 1'b1;
    if (record_valid && !record_placed && record_type == PT_JOURNAL) trunc_nxt = 1'b1;
  end

  // A freeze that the sequencer no longer waits for was aborted by a power
  // return, so its truncation is not an event of any dump.
  always_comb begin
    o_events = '0;
    o_events[EV_POOL_EXHAUSTED] = exhausted_event;
    o_events[EV_JOURNAL_TRUNC] = trunc_event_r && (i_freeze_wait || !started_r);
    o_events[EV_PAGE_UNPLACED] = unplaced_event_r;
  end

  assign o_started = started_r;
  assign o_refused = refused_r;
  assign o_journal_done = journal_done_r;
  assign o_sealed = sealed_r;
  assign o_seal_failed = seal_failed_r;

  // shown results
  // The freeze clears the counts, renumbers the pages and takes the new
  // generation and links before seq knows whether the dump goes on. We show
  // the values from before the freeze through the first cycle of DRAIN, and
  // keep showing them after an abort. Switching on the registered flag
  // rather than on i_drain keeps the mode off the path to the outputs.
  assign live = '{
          persisted: persisted,
          skipped: skipped,
          poisoned: poisoned,
          pages: next_seq,
          generation: generation,
          links: dump_links,
          incomplete: incomplete_r
      };
  assign shown = kept_valid_r ? kept_r : live;

  assign o_incomplete = shown.incomplete;
  assign o_persisted = shown.persisted;
  assign o_skipped = shown.skipped;
  assign o_poisoned = shown.poisoned;
  assign o_pages = shown.pages;
  assign o_dump_generation = shown.generation;
  assign o_dump_links = shown.links;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r           <= 1'b0;
      phase_r          <= PH_IDLE;
      cmd_pending_r    <= 1'b0;
      repeat_r         <= 1'b0;
      trunc_r          <= 1'b0;
      unplaced_any_r   <= 1'b0;
      incomplete_r     <= 1'b0;
      started_r        <= 1'b0;
      refused_r        <= 1'b0;
      journal_done_r   <= 1'b0;
      sealed_r         <= 1'b0;
      seal_failed_r    <= 1'b0;
      trunc_event_r    <= 1'b0;
      unplaced_event_r <= 1'b0;
      kept_valid_r     <= 1'b0;
    end else begin
      live_r  <= 1'b1;
      phase_r <= phase_nxt;

      if (cmd_take) begin
        cmd_pending_r <= 1'b1;
        if (i_cmd == CK_START) begin
          repeat_r <= i_repeat;
        end
      end else if (cmd_done) begin
        cmd_pending_r <= 1'b0;
      end

      // completions
      if (record_valid && !record_placed) begin
        unplaced_any_r <= 1'b1;
      end
      unplaced_event_r <= record_valid && !record_placed;

      // flags and pulses
      // Only the dump's own pages and entries make it incomplete, not the
      // ones that the chain carries.
      trunc_r          <= trunc_nxt;
      trunc_event_r    <= trunc_nxt && !trunc_r;
      started_r        <= (phase_r == PH_CLEAR) && (phase_nxt == PH_DRAIN);
      refused_r        <= refuse_go;
      journal_done_r   <= (phase_r == PH_JOURNAL) && (phase_nxt == PH_JOURNAL_DONE);
      sealed_r         <= seal_end && record_placed;
      seal_failed_r    <= seal_end && !record_placed;
      if (seal_end) begin
        incomplete_r <= (skipped != '0) || trunc_r || unplaced_any_r || !record_placed;
      end

      // a new dump starts from scratch, a repeat dump after the chain's data pages
      if (commit_go) begin
        trunc_r        <= 1'b0;
        trunc_event_r  <= 1'b0;
        unplaced_any_r <= 1'b0;
        incomplete_r   <= 1'b0;
      end

      if (commit_go) begin
        kept_valid_r <= 1'b1;
      end else if (i_drain) begin
        kept_valid_r <= 1'b0;
      end
    end
  end

  // payload registers, qualified by the state above
  always_ff @(posedge i_clk) begin
    if (cmd_take) begin
      cmd_r <= i_cmd;
    end
    if (commit_go && !kept_valid_r) begin
      kept_r <= live;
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

  property p_pages_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(next_seq) < MAX_PAGES;
  endproperty
  a_pages_bound :
  assert property (p_pages_bound)
  else $error("psb_ckpt page numbers reached MAX_PAGES");

  // a data page always leaves sequence numbers for the pages after it
  property p_data_page_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) data_issue |-> 32'(next_seq) + 32'(need) < MAX_PAGES;
  endproperty
  a_data_page_in_range :
  assert property (p_data_page_in_range)
  else $error("psb_ckpt data page %0d leaves no room for the pages after it", next_seq);

  // seq asks for the freeze only before DRAIN, so the kept results are
  // taken from the dump before it
  property p_freeze_before_drain;
    @(posedge i_clk) disable iff (!i_rst_n) commit_go |-> !i_drain;
  endproperty
  a_freeze_before_drain :
  assert property (p_freeze_before_drain)
  else $error("psb_ckpt freeze while seq is in DRAIN");

  // A freeze after an abort keeps the results of the dump before both.
  property p_kept_once;
    @(posedge i_clk) disable iff (!i_rst_n) kept_valid_r |=> $stable(
        kept_r
    );
  endproperty
  a_kept_once :
  assert property (p_kept_once)
  else $error("psb_ckpt kept results changed while shown");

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
