// Pasubio-PLP power-loss protection subsystem. The power monitor qualifies a
// fault, the sequencer fences the host and drains every acknowledged cache
// entry through the encoder lanes to the flash channels, and the dump is
// sealed once all of its pages have completed. At power-up the resume engine
// scans the dump area through the decoders and builds the manifest.
module psb_top
  import psb_pkg::*;
#(
    parameter int CHANNELS   = 8,
    parameter int DIES       = 4,
    parameter int ENTRIES    = 2048,
    parameter int AXI_DATA_W = 128,
    parameter int LANES      = 1,
    parameter int DECODERS   = 1,
    parameter int MAX_PAGES  = ENTRIES / SLOTS + 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // PMIC
    input  logic [PG_LINES-1:0] i_pwr_good,
    input  logic                i_vs_valid,
    input  logic [        11:0] i_vs_data,
    output logic                o_cap_load,

    // power manager
    output logic [SHED_DOMAINS-1:0] o_shed_req,
    input  logic [SHED_DOMAINS-1:0] i_shed_ack,

    // DRAM, AXI4 read
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [ AXI_LEN_W-1:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // flash channels, command and status queues
    output logic       [CHANNELS-1:0] o_fc_cmd_valid,
    input  logic       [CHANNELS-1:0] i_fc_cmd_ready,
    output flash_cmd_t [CHANNELS-1:0] o_fc_cmd,
    input  logic       [CHANNELS-1:0] i_fc_sts_valid,
    output logic       [CHANNELS-1:0] o_fc_sts_ready,
    input  flash_sts_t [CHANNELS-1:0] i_fc_sts,

    // flash channels, AXI4-Stream program and read data
    output logic [CHANNELS-1:0]             o_fw_tvalid,
    input  logic [CHANNELS-1:0]             i_fw_tready,
    output logic [CHANNELS-1:0][BEAT_W-1:0] o_fw_tdata,
    output logic [CHANNELS-1:0]             o_fw_tlast,
    input  logic [CHANNELS-1:0]             i_fr_tvalid,
    output logic [CHANNELS-1:0]             o_fr_tready,
    input  logic [CHANNELS-1:0][BEAT_W-1:0] i_fr_tdata,
    input  logic [CHANNELS-1:0]             i_fr_tlast,

    // host front end
    input  logic                       i_adm_valid,
    output logic                       o_adm_ready,
    input  logic      [     TAG_W-1:0] i_adm_tag,
    input  logic                       i_cmp_valid,
    output logic                       o_cmp_ready,
    input  logic      [     TAG_W-1:0] i_cmp_tag,
    input  logic      [   ENTRY_W-1:0] i_cmp_entry,
    input  logic      [   CLASS_W-1:0] i_cmp_class,
    input  logic      [HOST_TAG_W-1:0] i_cmp_host_tag,
    output logic                       o_ack_valid,
    input  logic                       i_ack_ready,
    output logic      [     TAG_W-1:0] o_ack_tag,
    output logic                       o_ack_granted,
    input  logic                       i_abn_valid,
    output logic                       o_abn_ready,
    input  logic      [     TAG_W-1:0] i_abn_tag,
    input  logic                       i_fl_valid,
    output logic                       o_fl_ready,
    input  flush_op_e                  i_fl_op,
    input  logic      [   ENTRY_W-1:0] i_fl_entry,
    output logic                       o_quiesce_req,
    input  logic                       i_quiesce_ack,

    // firmware, APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq
);

  // configuration and events
  cfg_t                                           cfg;
  logic        [     EVENTS-1:0]                  events;
  logic        [     EVENTS-1:0]                  pwrmon_events;
  logic        [     EVENTS-1:0]                  seq_events;
  logic        [     EVENTS-1:0]                  fence_events;
  logic        [     EVENTS-1:0]                  wcq_events;
  logic        [     EVENTS-1:0]                  rdma_events;
  logic        [     EVENTS-1:0]                  fq_events;
  logic        [     EVENTS-1:0]                  ckpt_events;
  logic        [     EVENTS-1:0]                  resume_events;
  mode_e                                          mode;
  logic                                           mode_drain;

  // power monitor
  logic                                           pwr_fault;
  logic                                           pwr_return;
  logic                                           pwr_ok;
  logic        [           11:0]                  pwr_vfilt;
  logic        [           31:0]                  pwr_energy;
  logic                                           pwr_energy_valid;
  logic                                           pwr_stale;
  logic                                           health_enable;
  logic                                           health_busy;
  logic                                           health_done;
  logic        [           15:0]                  health_cap;

  // firmware commands
  logic                                           cmd_valid;
  logic                                           cmd_ready;
  cmd_e                                           cmd;
  logic                                           cmd_done;
  cmd_status_e                                    cmd_status;
  logic                                           cfg_ok;

  // fence and wcq
  logic                                           fence_unfence;
  logic                                           fence_closed;
  logic                                           fence_busy;
  logic        [        TAG_W:0]                  fence_tags;
  logic                                           ins_valid;
  logic                                           ins_ready;
  logic        [    ENTRY_W-1:0]                  ins_entry;
  logic        [    CLASS_W-1:0]                  ins_class;
  logic        [ HOST_TAG_W-1:0]                  ins_host_tag;
  logic                                           ins_rsp_valid;
  logic                                           ins_rsp_ready;
  logic                                           ins_rsp_ok;
  logic                                           wcq_ready;
  logic                                           wcq_busy;
  logic                                           flush_hold;
  logic        [    CLASSES-1:0][ENTRY_CNT_W-1:0] class_count;
  logic                                           walk_valid;
  logic                                           walk_ready;
  logic        [    CLASS_W-1:0]                  walk_class;
  logic                                           wrec_valid;
  logic                                           wrec_ready;
  entry_rec_t                                     wrec;

  // seq and ckpt
  logic                                           rec_valid;
  logic                                           rec_ready;
  entry_rec_t                                     rec;
  logic                                           ck_cmd_valid;
  logic                                           ck_cmd_ready;
  ck_cmd_e                                        ck_cmd;
  logic                                           ck_repeat;
  logic                                           ck_started;
  logic                                           ck_journal_done;
  logic                                           ck_sealed;
  logic                                           ck_seal_failed;
  logic                                           ck_incomplete;
  logic                                           ck_ent_done_valid;
  logic        [            2:0]                  ck_ent_done_count;
  logic        [ENTRY_CNT_W-1:0]                  ck_persisted;
  logic        [ENTRY_CNT_W-1:0]                  ck_skipped;
  logic        [ENTRY_CNT_W-1:0]                  ck_poisoned;
  logic        [  SEQ_CNT_W-1:0]                  ck_pages;
  logic                                           ck_refused;
  logic                                           ck_freeze_wait;
  logic                                           journal_stop;
  logic                                           ck_chain_full;
  logic        [      GEN_W-1:0]                  ck_dump_generation;
  logic        [ APB_DATA_W-1:0]                  ck_dump_links;
  logic                                           rec_inherited;
  logic                                           inherit_read;
  logic        [    ENTRY_W-1:0]                  inherit_entry;
  logic                                           inherited;
  logic                                           config_write;

  // ckpt and fq
  logic                                           job_valid;
  logic                                           job_ready;
  page_job_t                                      job;
  logic                                           done_valid;
  logic                                           done_ready;
  page_done_t                                     done;
  logic        [  SEQ_CNT_W-1:0]                  free_pages;
  logic                                           fq_idle;
  logic                                           pool_ok;
  logic                                           pool_settled;

  // fq, lanes and rdma
  logic        [      LANES-1:0]                  lane_job_valid;
  logic        [      LANES-1:0]                  lane_job_ready;
  page_hdr_t   [      LANES-1:0]                  lane_job_hdr;
  logic        [      LANES-1:0]                  lane_pl_valid;
  logic        [      LANES-1:0]                  lane_pl_ready;
  logic        [      LANES-1:0][     BEAT_W-1:0] lane_pl_data;
  logic        [      LANES-1:0]                  lane_pl_poison;
  logic        [      LANES-1:0]                  lane_pg_valid;
  logic        [      LANES-1:0]                  lane_pg_ready;
  logic        [      LANES-1:0][     BEAT_W-1:0] lane_pg_data;
  logic        [      LANES-1:0]                  lane_pg_last;
  logic        [      LANES-1:0][           31:0] lane_pg_crc;
  logic        [      LANES-1:0][      SLOTS-1:0] lane_pg_poison;
  logic        [      LANES-1:0]                  rd_job_valid;
  logic        [      LANES-1:0]                  rd_job_ready;
  read_job_t   [      LANES-1:0]                  rd_job;

  // tag page reads from rdma into wcq
  logic                                           tag_read;
  logic        [    ENTRY_W-1:0]                  tag_entry;
  logic                                           tag_listed;
  logic        [ HOST_TAG_W-1:0]                  tag_host_tag;
  logic        [    STAMP_W-1:0]                  tag_stamp;

  // seal payload from ckpt through rdma
  logic                                           seal_start_valid;
  logic                                           seal_start_ready;
  logic                                           seal_valid;
  logic                                           seal_ready;
  logic        [     BEAT_W-1:0]                  seal_data;
  logic                                           seal_last;

  // resume reads and decoders
  logic                                           rreq_valid;
  logic                                           rreq_ready;
  read_req_t                                      rreq;
  logic        [   DECODERS-1:0]                  dec_cw_valid;
  logic        [   DECODERS-1:0]                  dec_cw_ready;
  logic        [   DECODERS-1:0][     BEAT_W-1:0] dec_cw_data;
  logic        [   DECODERS-1:0]                  dec_cw_last;
  logic        [   DECODERS-1:0]                  dec_cw_short;
  logic        [   DECODERS-1:0]                  dec_kind_valid;
  logic        [   DECODERS-1:0]                  dec_kind_ready;
  read_tag_t   [   DECODERS-1:0]                  dec_kind;
  logic        [   DECODERS-1:0]                  dec_msg_valid;
  logic        [   DECODERS-1:0]                  dec_msg_ready;
  logic        [   DECODERS-1:0][     BEAT_W-1:0] dec_msg_data;
  logic        [   DECODERS-1:0]                  dec_msg_last;
  logic        [   DECODERS-1:0]                  dec_msg_fail;
  logic        [   DECODERS-1:0][            7:0] dec_msg_nerr;
  logic                                           resume_start;
  logic                                           resume_stop;
  logic                                           resume_done;
  logic                                           resume_busy;
  logic                                           fq_read_idle;
  logic                                           read_drop;

  // register windows into unit memories
  logic                                           pool_win_valid;
  logic                                           pool_win_ready;
  logic                                           pool_win_write;
  logic        [ APB_ADDR_W-1:0]                  pool_win_addr;
  logic        [ APB_DATA_W-1:0]                  pool_win_wdata;
  logic                                           pool_win_rvalid;
  logic        [ APB_DATA_W-1:0]                  pool_win_rdata;
  logic                                           scan_win_valid;
  logic                                           scan_win_ready;
  logic                                           scan_win_write;
  logic        [ APB_ADDR_W-1:0]                  scan_win_addr;
  logic        [ APB_DATA_W-1:0]                  scan_win_wdata;
  logic                                           scan_win_rvalid;
  logic        [ APB_DATA_W-1:0]                  scan_win_rdata;
  logic        [ APB_DATA_W-1:0]                  resume_status;
  logic        [      GEN_W-1:0]                  resume_generation;
  logic        [      GEN_W-1:0]                  resume_newest;
  logic        [  SEQ_CNT_W-1:0]                  resume_pages;
  logic        [            9:0][           15:0] resume_counters;
  flash_addr_t                                    retry_fail_addr;
  read_kind_e                                     retry_fail_kind;

  assign events = pwrmon_events | seq_events | fence_events | wcq_events | rdma_events |
      fq_events | ckpt_events | resume_events;
  assign mode_drain = (mode == MODE_DRAIN);

  psb_pwrmon u_pwrmon (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (cfg),
      .i_pwr_good     (i_pwr_good),
      .i_vs_valid     (i_vs_valid),
      .i_vs_data      (i_vs_data),
      .i_health_enable(health_enable),
      .o_cap_load     (o_cap_load),
      .o_fault        (pwr_fault),
      .o_return       (pwr_return),
      .o_pwr_ok       (pwr_ok),
      .o_vfilt        (pwr_vfilt),
      .o_energy       (pwr_energy),
      .o_energy_valid (pwr_energy_valid),
      .o_stale        (pwr_stale),
      .o_health_busy  (health_busy),
      .o_health_done  (health_done),
      .o_health_cap   (health_cap),
      .o_events       (pwrmon_events)
  );

  psb_seq #(
      .ENTRIES(ENTRIES)
  ) u_seq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .i_cfg_ok           (cfg_ok),
      .i_pool_ok          (pool_ok),
      .i_pool_settled     (pool_settled),
      .i_config_write     (config_write),
      .i_resume_newest    (resume_newest),
      .i_cmd_valid        (cmd_valid),
      .o_cmd_ready        (cmd_ready),
      .i_cmd              (cmd),
      .o_cmd_done         (cmd_done),
      .o_cmd_status       (cmd_status),
      .o_mode             (mode),
      .i_fault            (pwr_fault),
      .i_return           (pwr_return),
      .i_pwr_ok           (pwr_ok),
      .i_energy           (pwr_energy),
      .i_energy_valid     (pwr_energy_valid),
      .o_health_enable    (health_enable),
      .o_unfence          (fence_unfence),
      .i_fence_closed     (fence_closed),
      .i_fence_busy       (fence_busy),
      .o_shed_req         (o_shed_req),
      .i_shed_ack         (i_shed_ack),
      .o_quiesce_req      (o_quiesce_req),
      .i_quiesce_ack      (i_quiesce_ack),
      .i_wcq_ready        (wcq_ready),
      .i_wcq_busy         (wcq_busy),
      .i_class_count      (class_count),
      .o_flush_hold       (flush_hold),
      .o_walk_valid       (walk_valid),
      .i_walk_ready       (walk_ready),
      .o_walk_class       (walk_class),
      .i_wrec_valid       (wrec_valid),
      .o_wrec_ready       (wrec_ready),
      .i_wrec             (wrec),
      .o_rec_valid        (rec_valid),
      .i_rec_ready        (rec_ready),
      .o_rec              (rec),
      .o_rec_inherited    (rec_inherited),
      .o_inherit_read     (inherit_read),
      .o_inherit_entry    (inherit_entry),
      .i_inherited        (inherited),
      .o_ck_cmd_valid     (ck_cmd_valid),
      .i_ck_cmd_ready     (ck_cmd_ready),
      .o_ck_cmd           (ck_cmd),
      .o_ck_repeat        (ck_repeat),
      .i_ck_started       (ck_started),
      .i_ck_refused       (ck_refused),
      .o_ck_freeze_wait   (ck_freeze_wait),
      .o_journal_stop     (journal_stop),
      .i_ck_journal_done  (ck_journal_done),
      .i_ck_sealed        (ck_sealed),
      .i_ck_seal_failed   (ck_seal_failed),
      .i_ck_incomplete    (ck_incomplete),
      .i_ck_chain_full    (ck_chain_full),
      .i_ck_generation    (ck_dump_generation),
      .i_ck_ent_done_valid(ck_ent_done_valid),
      .i_ck_ent_done_count(ck_ent_done_count),
      .o_resume_start     (resume_start),
      .o_resume_stop      (resume_stop),
      .i_resume_done      (resume_done),
      .o_events           (seq_events)
  );

  psb_fence u_fence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_fault        (pwr_fault),
      .i_unfence      (fence_unfence),
      .o_closed       (fence_closed),
      .o_busy         (fence_busy),
      .o_tags         (fence_tags),
      .i_adm_valid    (i_adm_valid),
      .o_adm_ready    (o_adm_ready),
      .i_adm_tag      (i_adm_tag),
      .i_cmp_valid    (i_cmp_valid),
      .o_cmp_ready    (o_cmp_ready),
      .i_cmp_tag      (i_cmp_tag),
      .i_cmp_entry    (i_cmp_entry),
      .i_cmp_class    (i_cmp_class),
      .i_cmp_host_tag (i_cmp_host_tag),
      .o_ack_valid    (o_ack_valid),
      .i_ack_ready    (i_ack_ready),
      .o_ack_tag      (o_ack_tag),
      .o_ack_granted  (o_ack_granted),
      .i_abn_valid    (i_abn_valid),
      .o_abn_ready    (o_abn_ready),
      .i_abn_tag      (i_abn_tag),
      .o_ins_valid    (ins_valid),
      .i_ins_ready    (ins_ready),
      .o_ins_entry    (ins_entry),
      .o_ins_class    (ins_class),
      .o_ins_host_tag (ins_host_tag),
      .i_ins_rsp_valid(ins_rsp_valid),
      .o_ins_rsp_ready(ins_rsp_ready),
      .i_ins_rsp_ok   (ins_rsp_ok),
      .o_events       (fence_events)
  );

  psb_wcq #(
      .ENTRIES(ENTRIES)
  ) u_wcq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ins_valid    (ins_valid),
      .o_ins_ready    (ins_ready),
      .i_ins_entry    (ins_entry),
      .i_ins_class    (ins_class),
      .i_ins_host_tag (ins_host_tag),
      .o_ins_rsp_valid(ins_rsp_valid),
      .i_ins_rsp_ready(ins_rsp_ready),
      .o_ins_rsp_ok   (ins_rsp_ok),
      .i_fl_valid     (i_fl_valid),
      .o_fl_ready     (o_fl_ready),
      .i_fl_op        (i_fl_op),
      .i_fl_entry     (i_fl_entry),
      .i_flush_hold   (flush_hold),
      .i_walk_valid   (walk_valid),
      .o_walk_ready   (walk_ready),
      .i_walk_class   (walk_class),
      .o_rec_valid    (wrec_valid),
      .i_rec_ready    (wrec_ready),
      .o_rec          (wrec),
      .i_tag_read     (tag_read),
      .i_tag_entry    (tag_entry),
      .o_tag_listed   (tag_listed),
      .o_tag_host_tag (tag_host_tag),
      .o_tag_stamp    (tag_stamp),
      .o_class_count  (class_count),
      .o_ready        (wcq_ready),
      .o_busy         (wcq_busy),
      .o_events       (wcq_events)
  );

  psb_ckpt #(
      .ENTRIES  (ENTRIES),
      .MAX_PAGES(MAX_PAGES)
  ) u_ckpt (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_cmd_valid       (ck_cmd_valid),
      .o_cmd_ready       (ck_cmd_ready),
      .i_cmd             (ck_cmd),
      .i_repeat          (ck_repeat),
      .o_started         (ck_started),
      .o_refused         (ck_refused),
      .o_journal_done    (ck_journal_done),
      .o_sealed          (ck_sealed),
      .o_seal_failed     (ck_seal_failed),
      .o_incomplete      (ck_incomplete),
      .i_drain           (mode_drain),
      .i_freeze_wait     (ck_freeze_wait),
      .i_journal_stop    (journal_stop),
      .o_ent_done_valid  (ck_ent_done_valid),
      .o_ent_done_count  (ck_ent_done_count),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .i_rec_inherited   (rec_inherited),
      .i_inherit_read    (inherit_read),
      .i_inherit_entry   (inherit_entry),
      .o_inherited       (inherited),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .i_free_pages      (free_pages),
      .i_fq_idle         (fq_idle),
      .i_done_valid      (done_valid),
      .o_done_ready      (done_ready),
      .i_done            (done),
      .i_seal_start_valid(seal_start_valid),
      .o_seal_start_ready(seal_start_ready),
      .o_seal_valid      (seal_valid),
      .i_seal_ready      (seal_ready),
      .o_seal_data       (seal_data),
      .o_seal_last       (seal_last),
      .o_persisted       (ck_persisted),
      .o_skipped         (ck_skipped),
      .o_poisoned        (ck_poisoned),
      .o_pages           (ck_pages),
      .o_dump_generation (ck_dump_generation),
      .o_dump_links      (ck_dump_links),
      .o_chain_full      (ck_chain_full),
      .o_events          (ckpt_events)
  );

  psb_fq #(
      .CHANNELS (CHANNELS),
      .DIES     (DIES),
      .LANES    (LANES),
      .DECODERS (DECODERS),
      .MAX_PAGES(MAX_PAGES),
      .ENTRIES  (ENTRIES)
  ) u_fq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_mode          (mode),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_done_valid    (done_valid),
      .i_done_ready    (done_ready),
      .o_done          (done),
      .o_free_pages    (free_pages),
      .o_idle          (fq_idle),
      .o_pool_ok       (pool_ok),
      .o_pool_settled  (pool_settled),
      .o_lane_job_valid(lane_job_valid),
      .i_lane_job_ready(lane_job_ready),
      .o_lane_job_hdr  (lane_job_hdr),
      .o_rd_job_valid  (rd_job_valid),
      .i_rd_job_ready  (rd_job_ready),
      .o_rd_job        (rd_job),
      .i_lane_pg_valid (lane_pg_valid),
      .o_lane_pg_ready (lane_pg_ready),
      .i_lane_pg_data  (lane_pg_data),
      .i_lane_pg_last  (lane_pg_last),
      .i_lane_pg_crc   (lane_pg_crc),
      .i_lane_pg_poison(lane_pg_poison),
      .o_fc_cmd_valid  (o_fc_cmd_valid),
      .i_fc_cmd_ready  (i_fc_cmd_ready),
      .o_fc_cmd        (o_fc_cmd),
      .i_fc_sts_valid  (i_fc_sts_valid),
      .o_fc_sts_ready  (o_fc_sts_ready),
      .i_fc_sts        (i_fc_sts),
      .o_fw_tvalid     (o_fw_tvalid),
      .i_fw_tready     (i_fw_tready),
      .o_fw_tdata      (o_fw_tdata),
      .o_fw_tlast      (o_fw_tlast),
      .i_fr_tvalid     (i_fr_tvalid),
      .o_fr_tready     (o_fr_tready),
      .i_fr_tdata      (i_fr_tdata),
      .i_fr_tlast      (i_fr_tlast),
      .i_rreq_valid    (rreq_valid),
      .o_rreq_ready    (rreq_ready),
      .i_rreq          (rreq),
      .o_read_idle     (fq_read_idle),
      .i_read_drop     (read_drop),
      .o_dec_cw_valid  (dec_cw_valid),
      .i_dec_cw_ready  (dec_cw_ready),
      .o_dec_cw_data   (dec_cw_data),
      .o_dec_cw_last   (dec_cw_last),
      .o_dec_cw_short  (dec_cw_short),
      .o_dec_kind_valid(dec_kind_valid),
      .i_dec_kind_ready(dec_kind_ready),
      .o_dec_kind      (dec_kind),
      .i_win_valid     (pool_win_valid),
      .o_win_ready     (pool_win_ready),
      .i_win_write     (pool_win_write),
      .i_win_addr      (pool_win_addr),
      .i_win_wdata     (pool_win_wdata),
      .o_win_rvalid    (pool_win_rvalid),
      .o_win_rdata     (pool_win_rdata),
      .o_events        (fq_events)
  );

  psb_rdma #(
      .LANES     (LANES),
      .AXI_DATA_W(AXI_DATA_W),
      .ENTRIES   (ENTRIES)
  ) u_rdma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (cfg),
      .i_job_valid       (rd_job_valid),
      .o_job_ready       (rd_job_ready),
      .i_job             (rd_job),
      .o_axi_arvalid     (o_axi_arvalid),
      .i_axi_arready     (i_axi_arready),
      .o_axi_arid        (o_axi_arid),
      .o_axi_araddr      (o_axi_araddr),
      .o_axi_arlen       (o_axi_arlen),
      .o_axi_arsize      (o_axi_arsize),
      .o_axi_arburst     (o_axi_arburst),
      .i_axi_rvalid      (i_axi_rvalid),
      .o_axi_rready      (o_axi_rready),
      .i_axi_rid         (i_axi_rid),
      .i_axi_rdata       (i_axi_rdata),
      .i_axi_rresp       (i_axi_rresp),
      .i_axi_rlast       (i_axi_rlast),
      .o_pl_valid        (lane_pl_valid),
      .i_pl_ready        (lane_pl_ready),
      .o_pl_data         (lane_pl_data),
      .o_pl_poison       (lane_pl_poison),
      .o_seal_start_valid(seal_start_valid),
      .i_seal_start_ready(seal_start_ready),
      .i_seal_valid      (seal_valid),
      .o_seal_ready      (seal_ready),
      .i_seal_data       (seal_data),
      .i_seal_last       (seal_last),
      .o_tag_read        (tag_read),
      .o_tag_entry       (tag_entry),
      .i_tag_listed      (tag_listed),
      .i_tag_host_tag    (tag_host_tag),
      .i_tag_stamp       (tag_stamp),
      .o_events          (rdma_events)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    psb_bchenc u_bchenc (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_job_valid(lane_job_valid[lane]),
        .o_job_ready(lane_job_ready[lane]),
        .i_job_hdr  (lane_job_hdr[lane]),
        .i_pl_valid (lane_pl_valid[lane]),
        .o_pl_ready (lane_pl_ready[lane]),
        .i_pl_data  (lane_pl_data[lane]),
        .i_pl_poison(lane_pl_poison[lane]),
        .o_pg_valid (lane_pg_valid[lane]),
        .i_pg_ready (lane_pg_ready[lane]),
        .o_pg_data  (lane_pg_data[lane]),
        .o_pg_last  (lane_pg_last[lane]),
        .o_pg_crc   (lane_pg_crc[lane]),
        .o_pg_poison(lane_pg_poison[lane])
    );
  end

  for (genvar decoder = 0; decoder < DECODERS; decoder++) begin : g_decoder
    psb_bchdec u_bchdec (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cw_valid (dec_cw_valid[decoder]),
        .o_cw_ready (dec_cw_ready[decoder]),
        .i_cw_data  (dec_cw_data[decoder]),
        .i_cw_last  (dec_cw_last[decoder]),
        .i_cw_short (dec_cw_short[decoder]),
        .o_msg_valid(dec_msg_valid[decoder]),
        .i_msg_ready(dec_msg_ready[decoder]),
        .o_msg_data (dec_msg_data[decoder]),
        .o_msg_last (dec_msg_last[decoder]),
        .o_msg_fail (dec_msg_fail[decoder]),
        .o_msg_nerr (dec_msg_nerr[decoder])
    );
  end

  psb_resume #(
      .CHANNELS (CHANNELS),
      .DIES     (DIES),
      .DECODERS (DECODERS),
      .MAX_PAGES(MAX_PAGES)
  ) u_resume (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_start          (resume_start),
      .i_stop           (resume_stop),
      .o_done           (resume_done),
      .o_busy           (resume_busy),
      .o_rreq_valid     (rreq_valid),
      .i_rreq_ready     (rreq_ready),
      .o_rreq           (rreq),
      .i_read_idle      (fq_read_idle),
      .o_read_drop      (read_drop),
      .i_kind_valid     (dec_kind_valid),
      .o_kind_ready     (dec_kind_ready),
      .i_kind           (dec_kind),
      .i_msg_valid      (dec_msg_valid),
      .o_msg_ready      (dec_msg_ready),
      .i_msg_data       (dec_msg_data),
      .i_msg_last       (dec_msg_last),
      .i_msg_fail       (dec_msg_fail),
      .i_msg_nerr       (dec_msg_nerr),
      .i_win_valid      (scan_win_valid),
      .o_win_ready      (scan_win_ready),
      .i_win_write      (scan_win_write),
      .i_win_addr       (scan_win_addr),
      .i_win_wdata      (scan_win_wdata),
      .o_win_rvalid     (scan_win_rvalid),
      .o_win_rdata      (scan_win_rdata),
      .o_status         (resume_status),
      .o_generation     (resume_generation),
      .o_pages          (resume_pages),
      .o_counters       (resume_counters),
      .o_events         (resume_events),
      .o_newest_gen     (resume_newest),
      .o_retry_fail_addr(retry_fail_addr),
      .o_retry_fail_kind(retry_fail_kind)
  );

  psb_regs #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES),
      .ENTRIES (ENTRIES),
      .LANES   (LANES),
      .DECODERS(DECODERS)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (o_prdata),
      .o_pready           (o_pready),
      .o_pslverr          (o_pslverr),
      .o_irq              (o_irq),
      .o_cfg              (cfg),
      .o_cfg_ok           (cfg_ok),
      .o_config_write     (config_write),
      .o_cmd_valid        (cmd_valid),
      .i_cmd_ready        (cmd_ready),
      .o_cmd              (cmd),
      .i_cmd_done         (cmd_done),
      .i_cmd_status       (cmd_status),
      .i_events           (events),
      .i_mode             (mode),
      .i_pwr_ok           (pwr_ok),
      .i_vfilt            (pwr_vfilt),
      .i_energy           (pwr_energy),
      .i_energy_valid     (pwr_energy_valid),
      .i_stale            (pwr_stale),
      .i_health_busy      (health_busy),
      .i_health_done      (health_done),
      .i_health_cap       (health_cap),
      .i_tags             (fence_tags),
      .i_class_count      (class_count),
      .i_persisted        (ck_persisted),
      .i_skipped          (ck_skipped),
      .i_poisoned         (ck_poisoned),
      .i_pages            (ck_pages),
      .i_dump_generation  (ck_dump_generation),
      .i_dump_links       (ck_dump_links),
      .i_seal_failed      (ck_seal_failed),
      .i_incomplete       (ck_incomplete),
      .i_resume_busy      (resume_busy),
      .i_resume_status    (resume_status),
      .i_resume_generation(resume_generation),
      .i_resume_newest    (resume_newest),
      .i_resume_pages     (resume_pages),
      .i_resume_counters  (resume_counters),
      .i_shed_req         (o_shed_req),
      .i_shed_ack         (i_shed_ack),
      .i_rec_valid        (rec_valid),
      .i_rec_entry        (rec.entry),
      .i_rec_class        (rec.class_id),
      .i_rec_dump         (rec.dump),
      .i_axi_rvalid       (i_axi_rvalid && o_axi_rready),
      .i_axi_rlast        (i_axi_rlast),
      .i_axi_rid          (i_axi_rid),
      .i_done_take        (done_valid && done_ready),
      .i_done_placed      (done.placed),
      .i_done_seq         (done.seq),
      .i_retry_fail_addr  (retry_fail_addr),
      .i_retry_fail_kind  (retry_fail_kind),
      .o_pool_win_valid   (pool_win_valid),
      .i_pool_win_ready   (pool_win_ready),
      .o_pool_win_write   (pool_win_write),
      .o_pool_win_addr    (pool_win_addr),
      .o_pool_win_wdata   (pool_win_wdata),
      .i_pool_win_rvalid  (pool_win_rvalid),
      .i_pool_win_rdata   (pool_win_rdata),
      .o_scan_win_valid   (scan_win_valid),
      .i_scan_win_ready   (scan_win_ready),
      .o_scan_win_write   (scan_win_write),
      .o_scan_win_addr    (scan_win_addr),
      .o_scan_win_wdata   (scan_win_wdata),
      .i_scan_win_rvalid  (scan_win_rvalid),
      .i_scan_win_rdata   (scan_win_rdata)
  );

`ifndef SYNTHESIS
  // a scan, stopped or not, ends with fq's read table empty
  a_reads_done_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_done |-> fq_read_idle && !rreq_valid)
  else $error("psb_top resume ended with reads still held or in flight in fq");

  a_decoders_built :
  assert property (@(posedge i_clk) DECODERS <= MAX_DECODERS)
  else $error("psb_top built with more decoders than read requests can name");

  // At the flash ports a die has at most one read in flight, from its
  // command to its status, and a read never overlaps a program of its die.
  // The status names its die through the tag that its command carried.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : g_sva_die
    logic                cmd_take;
    logic                sts_take;
    logic [2**DIE_W-1:0] read_busy_r;
    logic [2**DIE_W-1:0] any_busy_r;
    logic [   DIE_W-1:0] tag_die_r   [2**FTAG_W];
    logic [   DIE_W-1:0] sts_die;
    logic [   DIE_W-1:0] cmd_die;
    logic                cmd_read;

    assign cmd_die  = o_fc_cmd[chan].die;
    assign cmd_read = o_fc_cmd[chan].op != FOP_PROGRAM;
    assign cmd_take = o_fc_cmd_valid[chan] && i_fc_cmd_ready[chan];
    assign sts_take = i_fc_sts_valid[chan] && o_fc_sts_ready[chan];
    assign sts_die  = tag_die_r[i_fc_sts[chan].tag];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_busy_r <= '0;
        any_busy_r  <= '0;
      end else begin
        if (sts_take) begin
          read_busy_r[sts_die] <= 1'b0;
          any_busy_r[sts_die]  <= 1'b0;
        end
        if (cmd_take) begin
          read_busy_r[cmd_die] <= cmd_read;
          any_busy_r[cmd_die]  <= 1'b1;
        end
      end
      if (cmd_take) tag_die_r[o_fc_cmd[chan].tag] <= cmd_die;
    end

    a_one_read_per_die :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_take |->
        !read_busy_r[cmd_die] && (!cmd_read || !any_busy_r[cmd_die]))
    else $error("psb_top channel %0d command to die %0d beside its read in flight", chan, cmd_die);
  end
`endif

endmodule
