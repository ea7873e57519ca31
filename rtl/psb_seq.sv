// Phase sequencer. We run the modes from ARMED through FENCE, SHED, QUIESCE,
// DRAIN, JOURNAL and SEAL to SEALED, each dump phase with its own cycle
// budget, and take firmware commands in between. A power return before DRAIN
// aborts the dump, while from DRAIN on the dump is always sealed. After an
// incomplete dump a new fault in IDLE or SEALED starts a repeat dump at SHED.
module psb_seq
  import psb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // the sequencer reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_cfg_ok,
    input logic i_pool_ok,

    // firmware commands
    input  logic        i_cmd_valid,
    output logic        o_cmd_ready,
    input  cmd_e        i_cmd,
    output logic        o_cmd_done,
    output cmd_status_e o_cmd_status,
    output mode_e       o_mode,

    // power monitor
    input  logic        i_fault,
    input  logic        i_return,
    input  logic        i_pwr_ok,
    input  logic [31:0] i_energy,
    input  logic        i_energy_valid,
    output logic        o_health_enable,

    // fence, shed and quiesce
    output logic                    o_unfence,
    input  logic                    i_fence_closed,
    input  logic                    i_fence_busy,
    output logic [SHED_DOMAINS-1:0] o_shed_req,
    input  logic [SHED_DOMAINS-1:0] i_shed_ack,
    output logic                    o_quiesce_req,
    input  logic                    i_quiesce_ack,

    // wcq
    input  logic                                      i_wcq_ready,
    input  logic                                      i_wcq_busy,
    input  logic       [CLASSES-1:0][ENTRY_CNT_W-1:0] i_class_count,
    output logic                                      o_flush_hold,
    output logic                                      o_walk_valid,
    input  logic                                      i_walk_ready,
    output logic       [CLASS_W-1:0]                  o_walk_class,
    input  logic                                      i_wrec_valid,
    output logic                                      o_wrec_ready,
    input  entry_rec_t                                i_wrec,

    // ckpt
    output logic             o_rec_valid,
    input  logic             i_rec_ready,
    output entry_rec_t       o_rec,
    output logic             o_ck_cmd_valid,
    input  logic             i_ck_cmd_ready,
    output ck_cmd_e          o_ck_cmd,
    output logic             o_ck_repeat,
    input  logic             i_ck_started,
    input  logic             i_ck_journal_done,
    input  logic             i_ck_sealed,
    input  logic             i_ck_seal_failed,
    input  logic             i_ck_incomplete,
    input  logic             i_ck_ent_done_valid,
    input  logic       [2:0] i_ck_ent_done_count,

    // resume
    output logic o_resume_start,
    output logic o_resume_stop,
    input  logic i_resume_done,

    output logic [EVENTS-1:0] o_events
);

  typedef enum logic [3:0] {
    STEP_NONE,
    STEP_QUIESCE_ACK,
    STEP_QUIESCE_IDLE,
    STEP_FREEZE,
    STEP_WALK_NEXT,
    STEP_WALK_REQ,
    STEP_WALK_RECORDS,
    STEP_DRAIN_END,
    STEP_DRAIN_END_WAIT
  } step_e;

  localparam int BUDGET_W = 32;
  localparam int STARTS_W = 2;

  mode_e                          mode_r;
  mode_e                          mode_nxt;
  step_e                          step_r;
  step_e                          step_nxt;
  mode_e                          origin_r;
  mode_e                          origin_nxt;
  logic                           repeat_r;
  logic                           repeat_nxt;
  logic                           incomplete_r;
  logic                           incomplete_nxt;
  logic                           seal_fresh_r;
  logic                           seal_fresh_nxt;
  logic        [SHED_DOMAINS-1:0] shed_r;
  logic        [SHED_DOMAINS-1:0] shed_nxt;
  logic                           quiesce_r;
  logic                           quiesce_nxt;
  logic        [     CLASSES-1:0] classes_left_r;
  logic        [     CLASSES-1:0] classes_left_nxt;
  logic        [     CLASSES-1:0] classes_frozen_r;
  logic                           freeze;
  logic                           walk_valid_r;
  logic                           walk_valid_nxt;
  logic        [     CLASS_W-1:0] walk_class_r;
  logic        [     CLASS_W-1:0] walk_class_nxt;
  logic                           ck_valid_r;
  logic                           ck_valid_nxt;
  ck_cmd_e                        ck_cmd_r;
  ck_cmd_e                        ck_cmd_nxt;
  logic                           ck_repeat_r;
  logic                           ck_repeat_nxt;
  logic                           ck_take;
  logic        [    STARTS_W-1:0] starts_r;
  logic                           journal_done_r;
  logic                           journal_done_nxt;
  logic                           journal_cut_r;
  logic                           journal_cut_nxt;
  logic                           stopped_r;
  logic                           stopped_nxt;
  logic                           unfence_nxt;
  logic                           resume_start_nxt;
  logic                           resume_stop_nxt;
  logic                           drain_start;
  logic        [    BUDGET_W-1:0] timer_r;
  logic                           expired_r;
  logic                           timeout_logged_r;
  logic                           timeout_logged_nxt;
  logic        [    BUDGET_W-1:0] budget;
  logic        [      EVENTS-1:0] events_nxt;
  logic                           cmd_busy_r;
  logic                           cmd_busy_nxt;
  cmd_e                           cmd_r;
  cmd_status_e                    cmd_status;
  logic                           cmd_eval;
  logic                           rec_empty;
  logic                           rec_last_taken;
  logic                           rec_cut;

  assign ck_take = o_ck_cmd_valid && i_ck_cmd_ready;
  assign freeze = (mode_r == MODE_QUIESCE) && (step_nxt == STEP_FREEZE) && (step_r != STEP_FREEZE);

  // -------------------------------------------------------------------------
  // Command checks
  // -------------------------------------------------------------------------

  // A command waits while a fault pulse is being handled, so it always sees
  // the mode the fault leads to.
  assign cmd_eval = cmd_busy_r && !i_fault;

  always_comb begin
    cmd_status = CMD_OK;
    unique case (cmd_r)
      CMD_ARM: begin
        if (mode_r != MODE_IDLE) begin
          cmd_status = CMD_BAD_MODE;
        end else if (!i_wcq_ready) begin
          cmd_status = CMD_NOT_READY;
        end else if (!i_pwr_ok) begin
          cmd_status = CMD_POWER_NOT_OK;
        end else if (!i_cfg_ok) begin
          cmd_status = CMD_BAD_CONFIG;
        end else if (!i_pool_ok) begin
          cmd_status = CMD_EMPTY_POOL;
        end
      end
      CMD_RELEASE: begin
        if (mode_r != MODE_SEALED) begin
          cmd_status = CMD_BAD_MODE;
        end
      end
      CMD_RESUME: begin
        if (mode_r != MODE_IDLE) begin
          cmd_status = CMD_BAD_MODE;
        end
      end
      default: cmd_status = CMD_BAD_MODE;
    endcase
  end

  // -------------------------------------------------------------------------
  // Mode and step
  // -------------------------------------------------------------------------

  always_comb begin
    mode_nxt           = mode_r;
    step_nxt           = step_r;
    origin_nxt         = origin_r;
    repeat_nxt         = repeat_r;
    incomplete_nxt     = incomplete_r;
    seal_fresh_nxt     = 1'b0;
    shed_nxt           = shed_r;
    quiesce_nxt        = quiesce_r;
    classes_left_nxt   = classes_left_r;
    walk_valid_nxt     = walk_valid_r && !i_walk_ready;
    walk_class_nxt     = walk_class_r;
    ck_valid_nxt       = ck_valid_r && !i_ck_cmd_ready;
    ck_cmd_nxt         = ck_cmd_r;
    ck_repeat_nxt      = ck_repeat_r;
    journal_done_nxt   = journal_done_r;
    journal_cut_nxt    = journal_cut_r;
    stopped_nxt        = stopped_r;
    timeout_logged_nxt = timeout_logged_r;
    unfence_nxt        = 1'b0;
    resume_start_nxt   = 1'b0;
    resume_stop_nxt    = 1'b0;
    drain_start        = 1'b0;
    events_nxt         = '0;

    unique case (mode_r)
      MODE_IDLE, MODE_SEALED: begin
        if (mode_r == MODE_SEALED && seal_fresh_r) begin
          incomplete_nxt = incomplete_r || i_ck_incomplete;
        end
        if (i_fault && (incomplete_r || (seal_fresh_r && i_ck_incomplete))) begin
          mode_nxt                   = MODE_SHED;
          origin_nxt                 = mode_r;
          repeat_nxt                 = 1'b1;
          shed_nxt                   = i_cfg.shed_mask;
          events_nxt[EV_REPEAT_DUMP] = 1'b1;
        end
      end

      MODE_RESUME: begin
        if (i_resume_done) begin
          mode_nxt = MODE_IDLE;
        end else if (i_fault && !stopped_r) begin
          stopped_nxt     = 1'b1;
          resume_stop_nxt = 1'b1;
        end
      end

      MODE_ARMED: begin
        if (i_fault) begin
          mode_nxt   = MODE_FENCE;
          origin_nxt = MODE_ARMED;
          repeat_nxt = 1'b0;
        end
      end

      MODE_FENCE: begin
        if (i_fence_closed) begin
          mode_nxt = MODE_SHED;
          shed_nxt = i_cfg.shed_mask;
        end
      end

      MODE_SHED: begin
        if ((i_shed_ack & shed_r) == shed_r) begin
          mode_nxt = MODE_QUIESCE;
        end else if (expired_r) begin
          mode_nxt = MODE_QUIESCE;
          events_nxt[EV_SHED_TIMEOUT] = 1'b1;
        end
        if (mode_nxt == MODE_QUIESCE) begin
          step_nxt    = STEP_QUIESCE_ACK;
          quiesce_nxt = 1'b1;
        end
      end

      MODE_QUIESCE: begin
        unique case (step_r)
          STEP_QUIESCE_ACK: begin
            if (i_quiesce_ack) begin
              step_nxt = STEP_QUIESCE_IDLE;
            end else if (expired_r) begin
              step_nxt = STEP_QUIESCE_IDLE;
              events_nxt[EV_QUIESCE_TIMEOUT] = 1'b1;
            end
          end
          STEP_QUIESCE_IDLE: begin
            if (!i_fence_busy && !i_wcq_busy && !ck_valid_r) begin
              step_nxt      = STEP_FREEZE;
              ck_valid_nxt  = 1'b1;
              ck_cmd_nxt    = CK_START;
              ck_repeat_nxt = repeat_r;
            end
          end
          STEP_FREEZE: begin
            // An aborted freeze can leave an older start outstanding, so we
            // wait for the started pulse that answers our own.
            if (i_ck_started && !ck_valid_r && (starts_r == STARTS_W'(1))) begin
              mode_nxt         = MODE_DRAIN;
              step_nxt         = STEP_WALK_NEXT;
              classes_left_nxt = classes_frozen_r;
              drain_start      = 1'b1;
            end
          end
          default: step_nxt = STEP_QUIESCE_ACK;
        endcase
      end

      MODE_DRAIN: begin
        if (expired_r && !timeout_logged_r) begin
          timeout_logged_nxt = 1'b1;
          events_nxt[EV_DRAIN_TIMEOUT] = 1'b1;
        end
        unique case (step_r)
          STEP_WALK_NEXT: begin
            if (classes_left_r == '0) begin
              step_nxt = STEP_DRAIN_END;
            end else begin
              step_nxt       = STEP_WALK_REQ;
              walk_valid_nxt = 1'b1;
              for (int class_index = CLASSES - 1; class_index >= 0; class_index--) begin
                if (classes_left_r[class_index]) begin
                  walk_class_nxt = CLASS_W'(class_index);
                end
              end
              classes_left_nxt[walk_class_nxt] = 1'b0;
            end
          end
          STEP_WALK_REQ: begin
            if (i_walk_ready) begin
              step_nxt = STEP_WALK_RECORDS;
            end
          end
          STEP_WALK_RECORDS: begin
            if (rec_last_taken) begin
              step_nxt = STEP_WALK_NEXT;
            end
          end
          STEP_DRAIN_END: begin
            if (rec_empty && !ck_valid_r) begin
              step_nxt     = STEP_DRAIN_END_WAIT;
              ck_valid_nxt = 1'b1;
              ck_cmd_nxt   = CK_DRAIN_END;
            end
          end
          STEP_DRAIN_END_WAIT: begin
            if (!ck_valid_r) begin
              mode_nxt         = MODE_JOURNAL;
              step_nxt         = STEP_NONE;
              ck_valid_nxt     = 1'b1;
              ck_cmd_nxt       = CK_JOURNAL;
              journal_done_nxt = 1'b0;
              journal_cut_nxt  = 1'b0;
            end
          end
          default: step_nxt = STEP_WALK_NEXT;
        endcase
        if (rec_cut) begin
          events_nxt[EV_CLASS_CUT] = 1'b1;
        end
      end

      // The cut goes out after CK_JOURNAL has been taken and only while the
      // journal is still running. journal_cut_r marks that the timeout has
      // been handled, whether or not the cut was still needed.
      MODE_JOURNAL: begin
        if (i_ck_journal_done) begin
          journal_done_nxt = 1'b1;
        end
        if (expired_r && !timeout_logged_r && !journal_done_r && !i_ck_journal_done) begin
          timeout_logged_nxt = 1'b1;
          events_nxt[EV_JOURNAL_TIMEOUT] = 1'b1;
        end
        if (timeout_logged_r && !journal_cut_r && !ck_valid_r) begin
          journal_cut_nxt = 1'b1;
          if (!journal_done_r && !i_ck_journal_done) begin
            ck_valid_nxt = 1'b1;
            ck_cmd_nxt   = CK_JOURNAL_CUT;
          end
        end
        if (journal_done_r && !ck_valid_r && (journal_cut_r || !timeout_logged_r)) begin
          mode_nxt     = MODE_SEAL;
          step_nxt     = STEP_NONE;
          ck_valid_nxt = 1'b1;
          ck_cmd_nxt   = CK_SEAL;
        end
      end

      MODE_SEAL: begin
        if (expired_r && !timeout_logged_r) begin
          timeout_logged_nxt = 1'b1;
          events_nxt[EV_SEAL_TIMEOUT] = 1'b1;
        end
        if (i_ck_sealed || i_ck_seal_failed) begin
          mode_nxt       = MODE_SEALED;
          step_nxt       = STEP_NONE;
          incomplete_nxt = i_ck_incomplete || i_ck_seal_failed;
          seal_fresh_nxt = 1'b1;
          if (i_ck_seal_failed) begin
            events_nxt[EV_SEAL_FAIL] = 1'b1;
          end else begin
            events_nxt[EV_SEALED] = 1'b1;
          end
        end
      end

      default: begin
        mode_nxt = MODE_IDLE;
        step_nxt = STEP_NONE;
      end
    endcase

    // Abort on a power return before DRAIN. A repeat dump goes back to
    // where it started, and SEALED keeps its shed and quiesce requests.
    if (i_return && (mode_r inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE})) begin
      mode_nxt     = origin_r;
      step_nxt     = STEP_NONE;
      ck_valid_nxt = ck_valid_r && !i_ck_cmd_ready;
      ck_cmd_nxt   = ck_cmd_r;
      if (origin_r != MODE_SEALED) begin
        shed_nxt    = '0;
        quiesce_nxt = 1'b0;
      end
      if (origin_r == MODE_ARMED) begin
        unfence_nxt = 1'b1;
      end
    end

    // firmware commands
    cmd_busy_nxt = cmd_busy_r;
    if (cmd_eval) begin
      cmd_busy_nxt = 1'b0;
      if (cmd_status != CMD_OK) begin
        events_nxt[EV_CMD_REFUSED] = 1'b1;
      end else begin
        unique case (cmd_r)
          CMD_ARM: begin
            mode_nxt       = MODE_ARMED;
            unfence_nxt    = 1'b1;
            incomplete_nxt = 1'b0;
            repeat_nxt     = 1'b0;
          end
          CMD_RELEASE: begin
            mode_nxt    = MODE_IDLE;
            shed_nxt    = '0;
            quiesce_nxt = 1'b0;
          end
          CMD_RESUME: begin
            mode_nxt         = MODE_RESUME;
            stopped_nxt      = 1'b0;
            resume_start_nxt = 1'b1;
          end
          default: ;
        endcase
      end
    end
    if (i_cmd_valid && o_cmd_ready) begin
      cmd_busy_nxt = 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Phase budget
  // -------------------------------------------------------------------------

  always_comb begin
    unique case (mode_nxt)
      MODE_SHED:    budget = i_cfg.shed_budget;
      MODE_QUIESCE: budget = i_cfg.quiesce_budget;
      MODE_DRAIN:   budget = i_cfg.drain_budget;
      MODE_JOURNAL: budget = i_cfg.journal_budget;
      MODE_SEAL:    budget = i_cfg.seal_budget;
      default:      budget = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r          <= '0;
      expired_r        <= 1'b0;
      timeout_logged_r <= 1'b0;
    end else if (mode_nxt != mode_r) begin
      timer_r          <= budget;
      expired_r        <= (budget == '0);
      timeout_logged_r <= 1'b0;
    end else begin
      if (timer_r != '0) begin
        timer_r   <= timer_r - 1'b1;
        expired_r <= (timer_r == BUDGET_W'(1));
      end
      timeout_logged_r <= timeout_logged_nxt;
    end
  end

  // -------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= MODE_IDLE;
      step_r         <= STEP_NONE;
      origin_r       <= MODE_ARMED;
      repeat_r       <= 1'b0;
      incomplete_r   <= 1'b0;
      seal_fresh_r   <= 1'b0;
      shed_r         <= '0;
      quiesce_r      <= 1'b0;
      classes_left_r <= '0;
      walk_valid_r   <= 1'b0;
      walk_class_r   <= '0;
      ck_valid_r     <= 1'b0;
      ck_cmd_r       <= CK_START;
      ck_repeat_r    <= 1'b0;
      journal_done_r <= 1'b0;
      journal_cut_r  <= 1'b0;
      stopped_r      <= 1'b0;
      cmd_busy_r     <= 1'b0;
      o_cmd_ready    <= 1'b0;
      o_cmd_done     <= 1'b0;
      o_cmd_status   <= CMD_OK;
      o_unfence      <= 1'b0;
      o_resume_start <= 1'b0;
      o_resume_stop  <= 1'b0;
      o_events       <= '0;
    end else begin
      mode_r         <= mode_nxt;
      step_r         <= step_nxt;
      origin_r       <= origin_nxt;
      repeat_r       <= repeat_nxt;
      incomplete_r   <= incomplete_nxt;
      seal_fresh_r   <= seal_fresh_nxt;
      shed_r         <= shed_nxt;
      quiesce_r      <= quiesce_nxt;
      classes_left_r <= classes_left_nxt;
      walk_valid_r   <= walk_valid_nxt;
      walk_class_r   <= walk_class_nxt;
      ck_valid_r     <= ck_valid_nxt;
      ck_cmd_r       <= ck_cmd_nxt;
      ck_repeat_r    <= ck_repeat_nxt;
      journal_done_r <= journal_done_nxt;
      journal_cut_r  <= journal_cut_nxt;
      stopped_r      <= stopped_nxt;
      cmd_busy_r     <= cmd_busy_nxt;
      o_cmd_ready    <= !cmd_busy_nxt;
      o_cmd_done     <= cmd_eval;
      o_cmd_status   <= cmd_eval ? cmd_status : CMD_OK;
      o_unfence      <= unfence_nxt;
      o_resume_start <= resume_start_nxt;
      o_resume_stop  <= resume_stop_nxt;
      o_events       <= events_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r <= CMD_ARM;
    end else if (i_cmd_valid && o_cmd_ready) begin
      cmd_r <= i_cmd;
    end
  end

  // starts taken by ckpt and not yet answered by a started pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starts_r <= '0;
    end else begin
      starts_r <= starts_r + STARTS_W'(ck_take && (o_ck_cmd == CK_START)) - STARTS_W'(i_ck_started);
    end
  end

  // classes with entries at the freeze
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      classes_frozen_r <= '0;
    end else if (freeze) begin
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        classes_frozen_r[class_index] <= (i_class_count[class_index] != '0);
      end
    end
  end

  assign o_mode          = mode_r;
  assign o_flush_hold    = !(mode_r inside {MODE_IDLE, MODE_ARMED, MODE_RESUME});
  assign o_health_enable = (mode_r inside {MODE_IDLE, MODE_ARMED});
  assign o_shed_req      = shed_r;
  assign o_quiesce_req   = quiesce_r;
  assign o_walk_valid    = walk_valid_r;
  assign o_walk_class    = walk_class_r;
  assign o_ck_cmd_valid  = ck_valid_r;
  assign o_ck_cmd        = ck_cmd_r;
  assign o_ck_repeat     = ck_repeat_r;

  // -------------------------------------------------------------------------
  // Record stage and energy rule
  // -------------------------------------------------------------------------

  psb_seq_energy u_energy (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_energy_per_entry(i_cfg.energy_per_entry),
      .i_energy_reserve  (i_cfg.energy_reserve),
      .i_energy          (i_energy),
      .i_energy_valid    (i_energy_valid),
      .i_start           (drain_start),
      .i_enable          (step_r inside {STEP_WALK_REQ, STEP_WALK_RECORDS}),
      .i_expired         (expired_r),
      .o_empty           (rec_empty),
      .o_last_taken      (rec_last_taken),
      .o_cut             (rec_cut),
      .i_ent_done_valid  (i_ck_ent_done_valid),
      .i_ent_done_count  (i_ck_ent_done_count),
      .i_wrec_valid      (i_wrec_valid),
      .o_wrec_ready      (o_wrec_ready),
      .i_wrec            (i_wrec),
      .o_rec_valid       (o_rec_valid),
      .i_rec_ready       (i_rec_ready),
      .o_rec             (o_rec)
  );

`ifndef SYNTHESIS
  logic [    CLASSES-1:0][ENTRY_CNT_W-1:0] frozen_count_r;
  logic [ENTRY_CNT_W-1:0]                  sva_left_r;
  logic [            2:0]                  sva_commands_r;

  always_ff @(posedge i_clk) begin
    if (freeze) begin
      frozen_count_r <= i_class_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_left_r     <= '0;
      sva_commands_r <= '0;
    end else begin
      if (o_walk_valid && i_walk_ready) begin
        sva_left_r <= frozen_count_r[o_walk_class];
      end else if (i_wrec_valid && o_wrec_ready) begin
        sva_left_r <= sva_left_r - 1'b1;
      end
      sva_commands_r <= sva_commands_r + 3'(i_cmd_valid && o_cmd_ready) - 3'(o_cmd_done);
    end
  end

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_walk_valid && !o_wrec_ready && !o_rec_valid &&
        !o_ck_cmd_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_seq handshake output high in reset");

  property p_one_mode;
    @(posedge i_clk) disable iff (!i_rst_n) mode_r inside {[MODE_IDLE : MODE_SEALED]};
  endproperty
  a_one_mode :
  assert property (p_one_mode)
  else $error("psb_seq mode outside the mode list");

  property p_commit_once;
    @(posedge i_clk) disable iff (!i_rst_n) mode_r inside {MODE_DRAIN, MODE_JOURNAL, MODE_SEAL} |=>
        mode_r inside {MODE_DRAIN, MODE_JOURNAL, MODE_SEAL, MODE_SEALED};
  endproperty
  a_commit_once :
  assert property (p_commit_once)
  else $error("psb_seq left a committed dump before SEALED");

  property p_walk_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_walk_valid && !i_walk_ready |=> o_walk_valid &&
        $stable(
        o_walk_class
    );
  endproperty
  a_walk_stable :
  assert property (p_walk_stable)
  else $error("psb_seq walk request changed while stalled");

  property p_ck_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ck_cmd_valid && !i_ck_cmd_ready |=> o_ck_cmd_valid &&
        $stable(
        {o_ck_cmd, o_ck_repeat}
    );
  endproperty
  a_ck_stable :
  assert property (p_ck_stable)
  else $error("psb_seq ckpt command changed while stalled");

  property p_walk_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> frozen_count_r[o_walk_class] != '0;
  endproperty
  a_walk_nonempty :
  assert property (p_walk_nonempty)
  else $error("psb_seq walk of an empty class");

  property p_last_matches_count;
    @(posedge i_clk) disable iff (!i_rst_n) i_wrec_valid && o_wrec_ready |-> sva_left_r != '0 &&
        (i_wrec.last == (sva_left_r == ENTRY_CNT_W'(1)));
  endproperty
  a_last_matches_count :
  assert property (p_last_matches_count)
  else $error("psb_seq record count of a class differs from its frozen count");

  property p_last_while_walking;
    @(posedge i_clk) disable iff (!i_rst_n) rec_last_taken |-> step_r == STEP_WALK_RECORDS;
  endproperty
  a_last_while_walking :
  assert property (p_last_while_walking)
  else $error("psb_seq last record before its walk request was taken");

  property p_timer_counts_down;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        mode_r
    ) == mode_r && $past(
        i_rst_n
    ) |-> timer_r <= $past(
        timer_r
    );
  endproperty
  a_timer_counts_down :
  assert property (p_timer_counts_down)
  else $error("psb_seq phase timer rose inside a phase");

  property p_walk_in_drain;
    @(posedge i_clk) disable iff (!i_rst_n) o_walk_valid || o_wrec_ready |-> mode_r == MODE_DRAIN;
  endproperty
  a_walk_in_drain :
  assert property (p_walk_in_drain)
  else $error("psb_seq walk outside DRAIN");

  property p_unfence_armed;
    @(posedge i_clk) disable iff (!i_rst_n) o_unfence |-> mode_r == MODE_ARMED;
  endproperty
  a_unfence_armed :
  assert property (p_unfence_armed)
  else $error("psb_seq unfence outside ARMED");

  property p_done_answers_command;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_done |-> sva_commands_r != '0;
  endproperty
  a_done_answers_command :
  assert property (p_done_answers_command)
  else $error("psb_seq command done without a command");
`endif

endmodule
