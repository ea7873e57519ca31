// Phase sequencer. We run the modes from ARMED through FENCE, SHED, QUIESCE,
// DRAIN, JOURNAL and SEAL to SEALED, each dump phase with its own cycle
// budget, and take firmware commands in between. A power return before DRAIN
// aborts the dump, while from DRAIN on the dump is always sealed. After an
// incomplete dump a new fault in IDLE or SEALED starts a repeat dump at SHED,
// which goes back to where it started when ckpt finds no room for it.
module psb_seq
  import psb_pkg::*;
#(
    parameter int ENTRIES = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // the sequencer reads only its own fields of the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_cfg_ok,
    input logic i_pool_ok,
    input logic i_pool_settled,
    input logic i_config_write,
    input logic [GEN_W-1:0] i_resume_newest,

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
    output logic                     o_rec_valid,
    input  logic                     i_rec_ready,
    output entry_rec_t               o_rec,
    output logic                     o_rec_inherited,
    output logic                     o_inherit_read,
    output logic       [ENTRY_W-1:0] o_inherit_entry,
    input  logic                     i_inherited,
    output logic                     o_ck_cmd_valid,
    input  logic                     i_ck_cmd_ready,
    output ck_cmd_e                  o_ck_cmd,
    output logic                     o_ck_repeat,
    input  logic                     i_ck_started,
    input  logic                     i_ck_refused,
    output logic                     o_ck_freeze_wait,
    output logic                     o_journal_stop,
    input  logic                     i_ck_journal_done,
    input  logic                     i_ck_sealed,
    input  logic                     i_ck_seal_failed,
    input  logic                     i_ck_incomplete,
    input  logic                     i_ck_chain_full,
    input  logic       [  GEN_W-1:0] i_ck_generation,
    input  logic                     i_ck_ent_done_valid,
    input  logic       [        2:0] i_ck_ent_done_count,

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
    STEP_WALK,
    STEP_DRAIN_END,
    STEP_DRAIN_END_WAIT
  } step_e;

  localparam int BUDGET_W = 32;
  localparam int STARTS_W = 2;

  mode_e                      mode_r;
  mode_e                      mode_nxt;
  step_e                      step_r;
  step_e                      step_nxt;
  mode_e                      origin_r;
  mode_e                      origin_nxt;
  logic                       repeat_r;
  logic                       repeat_nxt;
  logic                       fault_settled;
  logic                       chain_repeat;
  logic                       chain_refused;
  logic                       generation_ok;
  logic                       arm_go;
  logic                       seal_end;
  logic                       freeze_wait;
  logic                       freeze_refused;
  logic    [SHED_DOMAINS-1:0] shed_r;
  logic    [SHED_DOMAINS-1:0] shed_nxt;
  logic                       quiesce_r;
  logic                       quiesce_nxt;
  logic                       freeze;
  logic                       ck_valid_r;
  logic                       ck_valid_nxt;
  ck_cmd_e                    ck_cmd_r;
  ck_cmd_e                    ck_cmd_nxt;
  logic                       ck_repeat_r;
  logic                       ck_repeat_nxt;
  logic                       ck_take;
  logic    [    STARTS_W-1:0] starts_r;
  logic                       journal_done_r;
  logic                       journal_done_nxt;
  logic                       journal_cut_r;
  logic                       journal_cut_nxt;
  logic                       stopped_r;
  logic                       stopped_nxt;
  logic                       unfence_nxt;
  logic                       resume_start_nxt;
  logic                       resume_stop_nxt;
  logic                       drain_start;
  logic    [    BUDGET_W-1:0] timer_r;
  logic                       expired_r;
  logic                       drain_expired_r;
  logic                       timeout_logged_r;
  logic                       timeout_logged_nxt;
  logic    [    BUDGET_W-1:0] budget;
  logic    [      EVENTS-1:0] events_nxt;
  cmd_e                       cmd_r;
  logic                       cmd_accept;
  logic                       cmd_refused;
  logic                       rec_cut;
  logic                       drain_done;

  assign ck_take = o_ck_cmd_valid && i_ck_cmd_ready;
  assign freeze = (mode_r == MODE_QUIESCE) && (step_nxt == STEP_FREEZE) && (step_r != STEP_FREEZE);

  // -------------------------------------------------------------------------
  // Commands and the repeat-dump chain
  // -------------------------------------------------------------------------

  assign seal_end = (mode_r == MODE_SEAL) && (i_ck_sealed || i_ck_seal_failed);
  assign arm_go = cmd_accept && (cmd_r == CMD_ARM);

  // An aborted freeze can leave an older start outstanding, so only the
  // answer to our own start counts.
  assign freeze_wait = (mode_r == MODE_QUIESCE) && (step_r == STEP_FREEZE) && !ck_valid_r &&
      (starts_r == STARTS_W'(1));
  assign freeze_refused = freeze_wait && i_ck_refused;

  psb_seq_cmd u_cmd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (i_cmd_valid),
      .o_cmd_ready    (o_cmd_ready),
      .i_cmd          (i_cmd),
      .o_cmd_done     (o_cmd_done),
      .o_cmd_status   (o_cmd_status),
      .i_hold         (i_fault || fault_settled),
      .i_mode         (mode_r),
      .i_wcq_ready    (i_wcq_ready),
      .i_pwr_ok       (i_pwr_ok),
      .i_cfg_ok       (i_cfg_ok),
      .i_generation_ok(generation_ok),
      .i_pool_ok      (i_pool_ok),
      .i_pool_settled (i_pool_settled),
      .o_accept       (cmd_accept),
      .o_command      (cmd_r),
      .o_refused      (cmd_refused)
  );

  psb_seq_chain u_chain (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_mode           (mode_r),
      .i_fault          (i_fault),
      .i_return         (i_return),
      .i_arm            (arm_go),
      .i_config_write   (i_config_write),
      .i_seal_end       (seal_end),
      .i_seal_failed    (i_ck_seal_failed),
      .i_incomplete     (i_ck_incomplete),
      .i_chain_full     (i_ck_chain_full),
      .i_generation     (i_cfg.generation),
      .i_dump_generation(i_ck_generation),
      .i_resume_newest  (i_resume_newest),
      .o_generation_ok  (generation_ok),
      .o_fault          (fault_settled),
      .o_repeat         (chain_repeat),
      .o_refused        (chain_refused)
  );

  // -------------------------------------------------------------------------
  // Mode and step
  // -------------------------------------------------------------------------

  always_comb begin
    mode_nxt           = mode_r;
    step_nxt           = step_r;
    origin_nxt         = origin_r;
    repeat_nxt         = repeat_r;
    shed_nxt           = shed_r;
    quiesce_nxt        = quiesce_r;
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
        if (chain_repeat) begin
          mode_nxt                   = MODE_SHED;
          origin_nxt                 = mode_r;
          repeat_nxt                 = 1'b1;
          shed_nxt                   = i_cfg.shed_mask;
          events_nxt[EV_REPEAT_DUMP] = 1'b1;
        end
        if (chain_refused) begin
          events_nxt[EV_REPEAT_REFUSED] = 1'b1;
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
            if (i_ck_started && !ck_valid_r && (starts_r == STARTS_W'(1))) begin
              mode_nxt    = MODE_DRAIN;
              step_nxt    = STEP_WALK;
              drain_start = 1'b1;
            end
            if (freeze_refused) begin
              events_nxt[EV_REPEAT_REFUSED] = 1'b1;
            end
          end
          default: step_nxt = STEP_QUIESCE_ACK;
        endcase
      end

      MODE_DRAIN: begin
        unique case (step_r)
          STEP_WALK: begin
            if (drain_done) begin
              step_nxt = STEP_DRAIN_END;
            end
          end
          STEP_DRAIN_END: begin
            if (!ck_valid_r) begin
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
          default: step_nxt = STEP_WALK;
        endcase
        if (expired_r && !timeout_logged_r && (mode_nxt == MODE_DRAIN)) begin
          timeout_logged_nxt = 1'b1;
          events_nxt[EV_DRAIN_TIMEOUT] = 1'b1;
        end
        if (rec_cut) begin
          events_nxt[EV_CLASS_CUT] = 1'b1;
        end
      end

      // The expiry stops journal pages at once through o_journal_stop. The
      // cut command that follows moves ckpt past the journal, and only once
      // it has gone out may the mode move on. journal_cut_r marks that the
      // timeout has been handled, whether or not the cut was still needed.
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
        if ((journal_done_r || i_ck_journal_done) && !ck_valid_r &&
            (journal_cut_r || !timeout_logged_r)) begin
          mode_nxt     = MODE_SEAL;
          step_nxt     = STEP_NONE;
          ck_valid_nxt = 1'b1;
          ck_cmd_nxt   = CK_SEAL;
        end
      end

      MODE_SEAL: begin
        if (expired_r && !timeout_logged_r && !seal_end) begin
          timeout_logged_nxt = 1'b1;
          events_nxt[EV_SEAL_TIMEOUT] = 1'b1;
        end
        if (seal_end) begin
          mode_nxt = MODE_SEALED;
          step_nxt = STEP_NONE;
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

    // Abort on a power return before DRAIN, or when ckpt finds no room for a
    // repeat dump. A repeat dump goes back to where it started, and SEALED
    // keeps its shed and quiesce requests. A return in the cycle that ckpt
    // reports the freeze done still aborts, so the walk must not start then.
    if ((i_return && (mode_r inside {MODE_FENCE, MODE_SHED, MODE_QUIESCE})) || freeze_refused) begin
      mode_nxt     = origin_r;
      step_nxt     = STEP_NONE;
      drain_start  = 1'b0;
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
    if (cmd_refused) begin
      events_nxt[EV_CMD_REFUSED] = 1'b1;
    end
    if (cmd_accept) begin
      unique case (cmd_r)
        CMD_ARM: begin
          mode_nxt    = MODE_ARMED;
          unfence_nxt = 1'b1;
          repeat_nxt  = 1'b0;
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

  // The walk skips for the budget from the cycle after the expiry, once
  // DRAIN is known not to have ended in the expiry cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_expired_r <= 1'b0;
    end else begin
      drain_expired_r <= expired_r && (mode_r == MODE_DRAIN) && (mode_nxt == MODE_DRAIN);
    end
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
      shed_r         <= '0;
      quiesce_r      <= 1'b0;
      ck_valid_r     <= 1'b0;
      ck_cmd_r       <= CK_START;
      ck_repeat_r    <= 1'b0;
      journal_done_r <= 1'b0;
      journal_cut_r  <= 1'b0;
      stopped_r      <= 1'b0;
      o_unfence      <= 1'b0;
      o_resume_start <= 1'b0;
      o_resume_stop  <= 1'b0;
      o_events       <= '0;
    end else begin
      mode_r         <= mode_nxt;
      step_r         <= step_nxt;
      origin_r       <= origin_nxt;
      repeat_r       <= repeat_nxt;
      shed_r         <= shed_nxt;
      quiesce_r      <= quiesce_nxt;
      ck_valid_r     <= ck_valid_nxt;
      ck_cmd_r       <= ck_cmd_nxt;
      ck_repeat_r    <= ck_repeat_nxt;
      journal_done_r <= journal_done_nxt;
      journal_cut_r  <= journal_cut_nxt;
      stopped_r      <= stopped_nxt;
      o_unfence      <= unfence_nxt;
      o_resume_start <= resume_start_nxt;
      o_resume_stop  <= resume_stop_nxt;
      o_events       <= events_nxt;
    end
  end

  // starts taken by ckpt and not yet answered by a started pulse
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starts_r <= '0;
    end else begin
      starts_r <= starts_r + STARTS_W'(ck_take && (o_ck_cmd == CK_START)) -
          STARTS_W'(i_ck_started || i_ck_refused);
    end
  end

  assign o_mode           = mode_r;
  assign o_flush_hold     = !(mode_r inside {MODE_IDLE, MODE_ARMED, MODE_RESUME});
  assign o_health_enable  = (mode_r inside {MODE_IDLE, MODE_ARMED});
  assign o_shed_req       = {SHED_DOMAINS{i_rst_n}} & shed_r;
  assign o_quiesce_req    = i_rst_n && quiesce_r;
  assign o_ck_cmd_valid   = ck_valid_r;
  assign o_ck_cmd         = ck_cmd_r;
  assign o_ck_repeat      = ck_repeat_r;
  assign o_ck_freeze_wait = freeze_wait;
  assign o_journal_stop   = (mode_r == MODE_JOURNAL) && expired_r;

  // -------------------------------------------------------------------------
  // Class walk, record stage and energy rule
  // -------------------------------------------------------------------------

  psb_seq_drain #(
      .ENTRIES(ENTRIES)
  ) u_drain (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_energy_per_entry(i_cfg.energy_per_entry),
      .i_energy_reserve  (i_cfg.energy_reserve),
      .i_energy          (i_energy),
      .i_energy_valid    (i_energy_valid),
      .i_freeze          (freeze),
      .i_class_count     (i_class_count),
      .i_start           (drain_start),
      .i_expired         (drain_expired_r),
      .o_done            (drain_done),
      .o_cut             (rec_cut),
      .i_ent_done_valid  (i_ck_ent_done_valid),
      .i_ent_done_count  (i_ck_ent_done_count),
      .o_inherit_read    (o_inherit_read),
      .o_inherit_entry   (o_inherit_entry),
      .i_inherited       (i_inherited),
      .o_walk_valid      (o_walk_valid),
      .i_walk_ready      (i_walk_ready),
      .o_walk_class      (o_walk_class),
      .i_wrec_valid      (i_wrec_valid),
      .o_wrec_ready      (o_wrec_ready),
      .i_wrec            (i_wrec),
      .o_rec_valid       (o_rec_valid),
      .i_rec_ready       (i_rec_ready),
      .o_rec             (o_rec),
      .o_rec_inherited   (o_rec_inherited)
  );

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_cmd_ready && !o_walk_valid && !o_wrec_ready && !o_rec_valid &&
        !o_ck_cmd_valid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_seq handshake output high in reset");

  property p_requests_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> (o_shed_req == '0) && !o_quiesce_req;
  endproperty
  a_requests_low_in_reset :
  assert property (p_requests_low_in_reset)
  else $error("psb_seq shed or quiesce request high in reset");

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

  property p_ck_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ck_cmd_valid && !i_ck_cmd_ready |=> o_ck_cmd_valid &&
        $stable(
        {o_ck_cmd, o_ck_repeat}
    );
  endproperty
  a_ck_stable :
  assert property (p_ck_stable)
  else $error("psb_seq ckpt command changed while stalled");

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

  property p_drain_start_enters;
    @(posedge i_clk) disable iff (!i_rst_n) drain_start |=> mode_r == MODE_DRAIN;
  endproperty
  a_drain_start_enters :
  assert property (p_drain_start_enters)
  else $error("psb_seq drain walk started without entering DRAIN");

  property p_unfence_armed;
    @(posedge i_clk) disable iff (!i_rst_n) o_unfence |-> mode_r == MODE_ARMED;
  endproperty
  a_unfence_armed :
  assert property (p_unfence_armed)
  else $error("psb_seq unfence outside ARMED");

  property p_refused_goes_back;
    @(posedge i_clk) disable iff (!i_rst_n) freeze_refused |=> mode_r == $past(
        origin_r
    ) && $past(
        repeat_r
    );
  endproperty
  a_refused_goes_back :
  assert property (p_refused_goes_back)
  else $error("psb_seq repeat dump refused at the freeze did not go back");

  property p_repeat_from_settled;
    @(posedge i_clk) disable iff (!i_rst_n) mode_r == MODE_SHED && $past(
        mode_r
    ) inside {MODE_IDLE, MODE_SEALED} |-> repeat_r && o_events[EV_REPEAT_DUMP];
  endproperty
  a_repeat_from_settled :
  assert property (p_repeat_from_settled)
  else $error("psb_seq dump started from IDLE or SEALED without the repeat rule");

  property p_flush_held_in_repeat;
    @(posedge i_clk) disable iff (!i_rst_n) repeat_r && !(mode_r inside {MODE_IDLE, MODE_SEALED,
        MODE_ARMED, MODE_RESUME}) |-> o_flush_hold;
  endproperty
  a_flush_held_in_repeat :
  assert property (p_flush_held_in_repeat)
  else $error("psb_seq flush events taken during a repeat dump");

`endif

endmodule
