// APB4 register file. We decode each transfer in its setup cycle and answer
// from registers in the first access cycle, so control registers need no wait
// state. Pool and scan window accesses are forwarded to fq and resume as one
// request each and hold PREADY low until the unit answers. Commands go to seq
// through a one-entry holding register, busy until seq reports the status.
module psb_regs
  import psb_pkg::*;
  import psb_fq_pkg::POOL_LIST;
  import psb_resume_pkg::LIST_ENTRIES;
  import psb_resume_pkg::CNT_RETRIED;
  import psb_resume_pkg::CNT_RECOVERED;
#(
    parameter int CHANNELS = 8,
    parameter int DIES     = 4,
    parameter int ENTRIES  = 2048,
    parameter int LANES    = 1,
    parameter int DECODERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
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
    output logic                  o_irq,

    // configuration and commands
    output cfg_t        o_cfg,
    output logic        o_cfg_ok,
    output logic        o_config_write,
    output logic        o_cmd_valid,
    input  logic        i_cmd_ready,
    output cmd_e        o_cmd,
    input  logic        i_cmd_done,
    input  cmd_status_e i_cmd_status,

    // status from the units
    input logic  [     EVENTS-1:0]                  i_events,
    input mode_e                                    i_mode,
    input logic                                     i_pwr_ok,
    input logic  [           11:0]                  i_vfilt,
    input logic  [           31:0]                  i_energy,
    input logic                                     i_energy_valid,
    input logic                                     i_stale,
    input logic                                     i_health_busy,
    input logic                                     i_health_done,
    input logic  [           15:0]                  i_health_cap,
    input logic  [        TAG_W:0]                  i_tags,
    input logic  [    CLASSES-1:0][ENTRY_CNT_W-1:0] i_class_count,
    input logic  [ENTRY_CNT_W-1:0]                  i_persisted,
    input logic  [ENTRY_CNT_W-1:0]                  i_skipped,
    input logic  [ENTRY_CNT_W-1:0]                  i_poisoned,
    input logic  [  SEQ_CNT_W-1:0]                  i_pages,
    input logic  [      GEN_W-1:0]                  i_dump_generation,
    input logic  [ APB_DATA_W-1:0]                  i_dump_links,
    input logic                                     i_seal_failed,
    input logic                                     i_incomplete,
    input logic                                     i_resume_busy,
    input logic  [ APB_DATA_W-1:0]                  i_resume_status,
    input logic  [      GEN_W-1:0]                  i_resume_generation,
    input logic  [      GEN_W-1:0]                  i_resume_newest,
    input logic  [  SEQ_CNT_W-1:0]                  i_resume_pages,
    input logic  [            9:0][           15:0] i_resume_counters,

    // event log arguments
    input logic        [SHED_DOMAINS-1:0] i_shed_req,
    input logic        [SHED_DOMAINS-1:0] i_shed_ack,
    input logic                           i_rec_valid,
    input logic        [     ENTRY_W-1:0] i_rec_entry,
    input logic        [     CLASS_W-1:0] i_rec_class,
    input logic                           i_rec_dump,
    input logic                           i_axi_rvalid,
    input logic                           i_axi_rlast,
    input logic        [    AXI_ID_W-1:0] i_axi_rid,
    input logic                           i_done_take,
    input logic                           i_done_placed,
    input logic        [       SEQ_W-1:0] i_done_seq,
    input flash_addr_t                    i_retry_fail_addr,
    input read_kind_e                     i_retry_fail_kind,

    // pool window, fq
    output logic                  o_pool_win_valid,
    input  logic                  i_pool_win_ready,
    output logic                  o_pool_win_write,
    output logic [APB_ADDR_W-1:0] o_pool_win_addr,
    output logic [APB_DATA_W-1:0] o_pool_win_wdata,
    input  logic                  i_pool_win_rvalid,
    input  logic [APB_DATA_W-1:0] i_pool_win_rdata,

    // scan window, resume
    output logic                  o_scan_win_valid,
    input  logic                  i_scan_win_ready,
    output logic                  o_scan_win_write,
    output logic [APB_ADDR_W-1:0] o_scan_win_addr,
    output logic [APB_DATA_W-1:0] o_scan_win_wdata,
    input  logic                  i_scan_win_rvalid,
    input  logic [APB_DATA_W-1:0] i_scan_win_rdata
);

  // control block
  localparam logic [11:0] OFS_ID = 12'h000;
  localparam logic [11:0] OFS_BUILD = 12'h004;
  localparam logic [11:0] OFS_CMD = 12'h010;
  localparam logic [11:0] OFS_CMD_STATUS = 12'h014;
  localparam logic [11:0] OFS_STATUS = 12'h020;
  localparam logic [11:0] OFS_VFILT = 12'h024;
  localparam logic [11:0] OFS_ENERGY = 12'h028;
  localparam logic [11:0] OFS_TAGS_IN_FLIGHT = 12'h02C;
  localparam logic [11:0] OFS_HEALTH_CAP = 12'h030;
  localparam logic [11:0] OFS_CLASS_COUNT0 = 12'h040;
  localparam logic [11:0] OFS_CLASS_COUNT1 = 12'h044;
  localparam logic [11:0] OFS_CLASS_COUNT2 = 12'h048;
  localparam logic [11:0] OFS_CLASS_COUNT3 = 12'h04C;
  localparam logic [11:0] OFS_DUMP_PERSISTED = 12'h050;
  localparam logic [11:0] OFS_DUMP_SKIPPED = 12'h054;
  localparam logic [11:0] OFS_DUMP_POISONED = 12'h058;
  localparam logic [11:0] OFS_DUMP_PAGES = 12'h05C;
  localparam logic [11:0] OFS_RESUME_STATUS = 12'h060;
  localparam logic [11:0] OFS_RESUME_GENERATION = 12'h064;
  localparam logic [11:0] OFS_RESUME_PAGES = 12'h068;
  localparam logic [11:0] OFS_RESUME_NEWEST = 12'h074;
  localparam logic [11:0] OFS_DUMP_GENERATION = 12'h06C;
  localparam logic [11:0] OFS_DUMP_LINKS = 12'h070;
  localparam logic [11:0] OFS_RESUME_RETRIED = 12'h078;
  localparam logic [11:0] OFS_RESUME_RECOVERED = 12'h07C;
  localparam logic [11:0] OFS_JOURNAL_START = 12'h394;
  localparam logic [11:0] OFS_JOURNAL_END = 12'h398;
  localparam logic [11:0] OFS_JOURNAL_FULL = 12'h39C;
  localparam logic [11:0] OFS_RESUME_COUNTER = 12'h080;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5053_4C01;
  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    16'(ENTRIES), 2'(DECODERS), 2'(LANES), 4'(DIES), 8'(CHANNELS)
  };

  // address regions, by PADDR[15:12]
  localparam int REGION_W = 4;
  localparam logic [REGION_W-1:0] REGION_CONTROL = 4'h0;
  localparam logic [REGION_W-1:0] REGION_POOL_FIRST = 4'h4;
  localparam logic [REGION_W-1:0] REGION_POOL_LAST = 4'h7;
  localparam logic [REGION_W-1:0] REGION_SCAN_FIRST = 4'h8;

  // pool window layout in words
  localparam int POOL_WORD_W = 12;
  localparam int POOL_COUNT_BASE = 1024;
  localparam int POOL_RESERVE_BASE = 1088;
  localparam int POOL_RESERVES = 4;
  localparam int SCAN_WORD_W = 13;

  // fields of the block address words, reserve and scan list alike
  localparam int WORD_DIE_LSB = 12;
  localparam int WORD_CHAN_LSB = 16;
  localparam logic [APB_DATA_W-1:0] BLOCK_FIELD = APB_DATA_W'((1 << BLOCK_W) - 1);
  localparam logic [APB_DATA_W-1:0] PLACE_FIELDS = BLOCK_FIELD |
      (APB_DATA_W'((1 << DIE_W) - 1) << WORD_DIE_LSB) |
      (APB_DATA_W'((1 << CHAN_W) - 1) << WORD_CHAN_LSB);
  localparam logic [APB_DATA_W-1:0] RESERVE_FIELDS = PLACE_FIELDS | (APB_DATA_W'(1) << 31);

  function automatic logic place_ok(logic [APB_DATA_W-1:0] data, logic [APB_DATA_W-1:0] fields);
    return ((data & ~fields) == '0) && (32'(data[WORD_CHAN_LSB+:CHAN_W]) < CHANNELS);
  endfunction

  // values a pool window write may carry, by word
  function automatic logic pool_value_ok(logic [POOL_WORD_W-1:0] word, logic [APB_DATA_W-1:0] data);
    if (32'(word) < POOL_COUNT_BASE) return (data & ~BLOCK_FIELD) == '0;
    if (32'(word) < POOL_RESERVE_BASE) return data <= APB_DATA_W'(POOL_LIST);
    return place_ok(data, RESERVE_FIELDS);
  endfunction

  // Only the scan list words are checked. The rest of the window reads as
  // zero or as the manifest and ignores writes.
  function automatic logic scan_value_ok(logic [SCAN_WORD_W-1:0] word, logic [APB_DATA_W-1:0] data);
    return (32'(word) >= LIST_ENTRIES) || place_ok(data, PLACE_FIELDS);
  endfunction

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WINDOW_REQUEST,
    APB_WINDOW_WAIT,
    APB_RESPOND
  } apb_state_e;

  apb_state_e                    apb_state_r;
  apb_state_e                    apb_state_nxt;
  logic                          pready_r;
  logic                          pready_nxt;
  logic                          pslverr_r;
  logic                          pslverr_nxt;
  logic        [ APB_DATA_W-1:0] prdata_r;
  logic        [ APB_DATA_W-1:0] prdata_nxt;

  // window request
  logic                          win_valid_r;
  logic                          win_valid_nxt;
  logic                          win_scan_r;
  logic                          win_scan_nxt;
  logic                          win_write_r;
  logic                          win_write_nxt;
  logic        [ APB_ADDR_W-1:0] win_addr_r;
  logic        [ APB_ADDR_W-1:0] win_addr_nxt;
  logic        [ APB_DATA_W-1:0] win_wdata_r;
  logic        [ APB_DATA_W-1:0] win_wdata_nxt;
  logic                          win_ready;
  logic                          win_rvalid;
  logic        [ APB_DATA_W-1:0] win_rdata;

  // commands
  logic                          cmd_valid_r;
  logic                          cmd_valid_nxt;
  logic                          cmd_busy_r;
  logic                          cmd_busy_nxt;
  cmd_e                          cmd_r;
  cmd_e                          cmd_nxt;
  cmd_status_e                   cmd_status_r;
  cmd_status_e                   cmd_status_nxt;

  // captured status
  logic                          seal_failed_r;
  logic                          health_valid_r;
  logic        [           15:0] health_cap_r;

  // transfer decode
  logic                          request;
  logic                          request_write;
  logic        [   REGION_W-1:0] region;
  logic        [           11:0] offset;
  logic                          aligned;
  logic                          strobe_ok;
  logic                          access_ok;
  logic                          control_access;
  logic                          pool_access;
  logic                          scan_access;
  logic        [POOL_WORD_W-1:0] pool_word;
  logic        [SCAN_WORD_W-1:0] scan_word;
  logic                          pool_word_ok;
  logic                          window_value_ok;
  logic                          config_open;
  logic                          window_refused;
  logic                          control_write;
  logic                          journal_pointer;
  logic                          config_write_r;
  logic                          cmd_write;
  logic                          cmd_refused;
  logic                          status_hit;
  logic        [ APB_DATA_W-1:0] status_rdata;
  logic                          control_hit;
  logic                          control_refused;
  logic        [ APB_DATA_W-1:0] control_rdata;

  // unit outputs
  logic                          cfg_hit;
  logic                          cfg_refused;
  logic        [ APB_DATA_W-1:0] cfg_rdata;
  logic                          event_hit;
  logic        [ APB_DATA_W-1:0] event_rdata;
  logic                          log_hit;
  logic                          log_writable;
  logic        [ APB_DATA_W-1:0] log_rdata;

  // setup cycle decode
  assign request = i_psel && (apb_state_r == APB_IDLE);
  assign request_write = request && i_pwrite;
  assign region = i_paddr[APB_ADDR_W-1:APB_ADDR_W-REGION_W];
  assign offset = i_paddr[11:0];
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign strobe_ok = !i_pwrite || (i_pstrb == 4'hF);
  assign access_ok = aligned && strobe_ok;
  assign control_access = access_ok && (region == REGION_CONTROL);
  assign pool_access = access_ok && (region >= REGION_POOL_FIRST) && (region <= REGION_POOL_LAST);
  assign scan_access = access_ok && (region >= REGION_SCAN_FIRST);
  assign config_open = (i_mode == MODE_IDLE) && !cmd_busy_r;

  // pool words that the layout defines
  assign pool_word = i_paddr[POOL_WORD_W+1:2];
  assign scan_word = i_paddr[SCAN_WORD_W+1:2];
  always_comb begin
    if (32'(pool_word) < POOL_COUNT_BASE) begin
      pool_word_ok = (32'(pool_word[9:6]) < CHANNELS);
    end else if (32'(pool_word) < POOL_RESERVE_BASE) begin
      pool_word_ok = (32'(pool_word[5:2]) < CHANNELS);
    end else begin
      pool_word_ok = (32'(pool_word) < POOL_RESERVE_BASE + POOL_RESERVES);
    end
  end

  always_comb begin
    if (pool_access) window_value_ok = pool_value_ok(pool_word, i_pwdata);
    else window_value_ok = scan_value_ok(scan_word, i_pwdata);
  end

  assign window_refused = (pool_access && !pool_word_ok) ||
      (i_pwrite && (!config_open || !window_value_ok));

  // read-only status
  always_comb begin
    status_hit   = 1'b1;
    status_rdata = '0;
    unique case (offset)
      OFS_ID:                status_rdata = ID_VALUE;
      OFS_BUILD:             status_rdata = BUILD_VALUE;
      OFS_CMD_STATUS:        status_rdata = {cmd_busy_r, 25'd0, cmd_r, 1'b0, cmd_status_r};
      OFS_STATUS: begin
        status_rdata = {
          20'd0,
          i_resume_busy,
          i_incomplete,
          seal_failed_r,
          i_health_busy,
          o_cfg_ok,
          i_stale,
          i_energy_valid,
          i_pwr_ok,
          i_mode
        };
      end
      OFS_VFILT:             status_rdata = APB_DATA_W'(i_vfilt);
      OFS_ENERGY:            status_rdata = i_energy;
      OFS_TAGS_IN_FLIGHT:    status_rdata = APB_DATA_W'(i_tags);
      OFS_HEALTH_CAP:        status_rdata = {health_valid_r, 15'd0, health_cap_r};
      OFS_CLASS_COUNT0:      status_rdata = APB_DATA_W'(i_class_count[0]);
      OFS_CLASS_COUNT1:      status_rdata = APB_DATA_W'(i_class_count[1]);
      OFS_CLASS_COUNT2:      status_rdata = APB_DATA_W'(i_class_count[2]);
      OFS_CLASS_COUNT3:      status_rdata = APB_DATA_W'(i_class_count[3]);
      OFS_DUMP_PERSISTED:    status_rdata = APB_DATA_W'(i_persisted);
      OFS_DUMP_SKIPPED:      status_rdata = APB_DATA_W'(i_skipped);
      OFS_DUMP_POISONED:     status_rdata = APB_DATA_W'(i_poisoned);
      OFS_DUMP_PAGES:        status_rdata = APB_DATA_W'(i_pages);
      OFS_RESUME_STATUS:     status_rdata = i_resume_status;
      OFS_RESUME_GENERATION: status_rdata = i_resume_generation;
      OFS_RESUME_PAGES:      status_rdata = APB_DATA_W'(i_resume_pages);
      OFS_RESUME_NEWEST:     status_rdata = i_resume_newest;
      OFS_DUMP_GENERATION:   status_rdata = i_dump_generation;
      OFS_DUMP_LINKS:        status_rdata = i_dump_links;
      OFS_RESUME_RETRIED:    status_rdata = APB_DATA_W'(i_resume_counters[CNT_RETRIED]);
      OFS_RESUME_RECOVERED:  status_rdata = APB_DATA_W'(i_resume_counters[CNT_RECOVERED]);
      default: begin
        if (offset[11:5] == OFS_RESUME_COUNTER[11:5]) begin
          status_rdata = APB_DATA_W'(i_resume_counters[offset[4:2]]);
        end else begin
          status_hit = 1'b0;
        end
      end
    endcase
  end

  // control block writes
  assign control_write = request_write && control_access;
  assign journal_pointer = offset inside {OFS_JOURNAL_START, OFS_JOURNAL_END, OFS_JOURNAL_FULL};
  assign cmd_write = control_write && (offset == OFS_CMD);
  assign cmd_refused = cmd_busy_r || (i_pwdata > APB_DATA_W'(CMD_RESUME));

  psb_regs_cfg #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES)
  ) u_cfg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_write  (control_write),
      .i_offset (offset),
      .i_wdata  (i_pwdata),
      .i_open   (config_open),
      .o_hit    (cfg_hit),
      .o_refused(cfg_refused),
      .o_rdata  (cfg_rdata),
      .o_cfg    (o_cfg),
      .o_cfg_ok (o_cfg_ok)
  );

  psb_regs_event u_event (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_events(i_events),
      .i_write (control_write),
      .i_offset(offset),
      .i_wdata (i_pwdata),
      .o_hit   (event_hit),
      .o_rdata (event_rdata),
      .o_irq   (o_irq)
  );

  // event log arguments
  logic [SHED_DOMAINS-1:0] shed_missing;
  logic [AXI_ID_W-1:0] burst_id_r;
  logic [SEQ_W-1:0] done_seq_r;
  logic [SEQ_W-1:0] unplaced_seq_r;
  logic [LISTED_EVENTS-1:0][APB_DATA_W-1:0] log_args;

  assign shed_missing = i_shed_req & ~i_shed_ack;

  // Arguments are sampled in the pulse cycle. The DRAM error pulses the
  // cycle after the last beat of its burst and a page not placed two cycles
  // after its completion, so those two come from short delay lines checked
  // by the assertions below.
  always_comb begin
    log_args                     = '0;
    log_args[EV_FAULT]           = i_energy;
    log_args[EV_RETURN]          = i_energy;
    log_args[EV_BOUNCE]          = i_energy;
    log_args[EV_STALE]           = APB_DATA_W'(i_vfilt);
    log_args[EV_SHED_TIMEOUT]    = APB_DATA_W'(shed_missing);
    log_args[EV_CLASS_CUT]       = {14'd0, i_rec_class, 3'd0, i_rec_entry};
    log_args[EV_DRAIN_TIMEOUT]   = APB_DATA_W'(i_pages);
    log_args[EV_JOURNAL_TIMEOUT] = APB_DATA_W'(i_pages);
    log_args[EV_SEAL_TIMEOUT]    = APB_DATA_W'(i_pages);
    log_args[EV_SEALED]          = APB_DATA_W'(i_pages);
    log_args[EV_SEAL_FAIL]       = APB_DATA_W'(i_pages);
    log_args[EV_DRAM_ERROR]      = APB_DATA_W'(burst_id_r);
    log_args[EV_POOL_EXHAUSTED]  = APB_DATA_W'(i_pages);
    log_args[EV_CMD_REFUSED]     = {26'd0, cmd_r, 1'b0, i_cmd_status};
    log_args[EV_RESUME_DONE]     = APB_DATA_W'(i_resume_status[7:0]);
    log_args[EV_RESUME_STOPPED]  = APB_DATA_W'(i_resume_status[7:0]);
    log_args[EV_HEALTH_DONE]     = APB_DATA_W'(i_health_done ? i_health_cap : health_cap_r);
    log_args[EV_HEALTH_ALARM]    = APB_DATA_W'(i_health_done ? i_health_cap : health_cap_r);
    log_args[EV_REPEAT_DUMP]     = APB_DATA_W'(i_pages);
    log_args[EV_JOURNAL_TRUNC]   = APB_DATA_W'(i_pages);
    log_args[EV_PAGE_UNPLACED]   = APB_DATA_W'(unplaced_seq_r);
    log_args[EV_RETRY_FAIL]      = {2'd0, i_retry_fail_kind, 1'b0, i_retry_fail_addr};
  end

  always_ff @(posedge i_clk) begin
    burst_id_r     <= i_axi_rid;
    done_seq_r     <= i_done_seq;
    unplaced_seq_r <= done_seq_r;
  end

  psb_regs_log u_log (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_events  (i_events),
      .i_mode    (i_mode),
      .i_args    (log_args),
      .i_read    (request && !i_pwrite && control_access),
      .i_write   (control_write),
      .i_offset  (offset),
      .o_hit     (log_hit),
      .o_writable(log_writable),
      .o_rdata   (log_rdata)
  );

  // the four decoders never claim the same offset
  assign control_hit = status_hit || cfg_hit || event_hit || log_hit || (offset == OFS_CMD);
  assign control_rdata = status_rdata | cfg_rdata | event_rdata | log_rdata |
      ((offset == OFS_CMD) ? APB_DATA_W'(cmd_r) : '0);
  always_comb begin
    if (!i_pwrite) begin
      control_refused = !control_hit;
    end else if (offset == OFS_CMD) begin
      control_refused = cmd_refused;
    end else begin
      control_refused = !(cfg_hit || event_hit || log_writable) || cfg_refused;
    end
  end

  // APB transfer
  always_comb begin
    apb_state_nxt = apb_state_r;
    pready_nxt    = 1'b0;
    pslverr_nxt   = 1'b0;
    prdata_nxt    = '0;
    win_valid_nxt = win_valid_r;
    win_scan_nxt  = win_scan_r;
    win_write_nxt = win_write_r;
    win_addr_nxt  = win_addr_r;
    win_wdata_nxt = win_wdata_r;

    unique case (apb_state_r)
      APB_IDLE: begin
        if (request) begin
          if ((pool_access || scan_access) && !window_refused) begin
            apb_state_nxt = APB_WINDOW_REQUEST;
            win_valid_nxt = 1'b1;
            win_scan_nxt  = scan_access;
            win_write_nxt = i_pwrite;
            win_addr_nxt  = scan_access ? APB_ADDR_W'(scan_word) : APB_ADDR_W'(pool_word);
            win_wdata_nxt = i_pwrite ? i_pwdata : '0;
          end else begin
            apb_state_nxt = APB_RESPOND;
            pready_nxt    = 1'b1;
            pslverr_nxt   = !control_access || control_refused;
            prdata_nxt    = (!i_pwrite && control_access && !control_refused) ? control_rdata : '0;
          end
        end
      end
      APB_WINDOW_REQUEST: begin
        if (win_ready) begin
          apb_state_nxt = APB_WINDOW_WAIT;
          win_valid_nxt = 1'b0;
        end
      end
      APB_WINDOW_WAIT: begin
        if (win_rvalid) begin
          apb_state_nxt = APB_RESPOND;
          pready_nxt    = 1'b1;
          prdata_nxt    = win_write_r ? '0 : win_rdata;
        end
      end
      APB_RESPOND: apb_state_nxt = APB_IDLE;
      default:     apb_state_nxt = APB_IDLE;
    endcase
  end

  assign win_ready  = win_scan_r ? i_scan_win_ready : i_pool_win_ready;
  assign win_rvalid = win_scan_r ? i_scan_win_rvalid : i_pool_win_rvalid;
  assign win_rdata  = win_scan_r ? i_scan_win_rdata : i_pool_win_rdata;

  // command holding register
  always_comb begin
    cmd_valid_nxt  = cmd_valid_r && !i_cmd_ready;
    cmd_busy_nxt   = cmd_busy_r && !i_cmd_done;
    cmd_nxt        = cmd_r;
    cmd_status_nxt = i_cmd_done ? i_cmd_status : cmd_status_r;
    if (cmd_write && !cmd_refused) begin
      cmd_valid_nxt = 1'b1;
      cmd_busy_nxt  = 1'b1;
      cmd_nxt       = cmd_e'(i_pwdata[$bits(cmd_e)-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r    <= APB_IDLE;
      pready_r       <= 1'b0;
      pslverr_r      <= 1'b0;
      prdata_r       <= '0;
      win_valid_r    <= 1'b0;
      win_scan_r     <= 1'b0;
      win_write_r    <= 1'b0;
      win_addr_r     <= '0;
      win_wdata_r    <= '0;
      cmd_valid_r    <= 1'b0;
      cmd_busy_r     <= 1'b0;
      cmd_r          <= CMD_ARM;
      cmd_status_r   <= CMD_OK;
      seal_failed_r  <= 1'b0;
      health_valid_r <= 1'b0;
      health_cap_r   <= '0;
    end else begin
      apb_state_r  <= apb_state_nxt;
      pready_r     <= pready_nxt;
      pslverr_r    <= pslverr_nxt;
      prdata_r     <= prdata_nxt;
      win_valid_r  <= win_valid_nxt;
      win_scan_r   <= win_scan_nxt;
      win_write_r  <= win_write_nxt;
      win_addr_r   <= win_addr_nxt;
      win_wdata_r  <= win_wdata_nxt;
      cmd_valid_r  <= cmd_valid_nxt;
      cmd_busy_r   <= cmd_busy_nxt;
      cmd_r        <= cmd_nxt;
      cmd_status_r <= cmd_status_nxt;

      // seal failure belongs to the last dump until the next one drains
      if (i_seal_failed) begin
        seal_failed_r <= 1'b1;
      end else if (i_mode == MODE_DRAIN) begin
        seal_failed_r <= 1'b0;
      end

      if (i_health_done) begin
        health_valid_r <= 1'b1;
        health_cap_r   <= i_health_cap;
      end
    end
  end

  // accepted configuration or pool writes, which end a repeat-dump chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_write_r <= 1'b0;
    end else begin
      config_write_r <= (control_write && cfg_hit && !cfg_refused && !journal_pointer) ||
          (request_write && pool_access && !window_refused);
    end
  end

  assign o_config_write   = config_write_r;

  // Gate the handshake outputs and the APB response with the reset input, so
  // they are low from the first cycle of a reset and not only after its first
  // clock edge.
  assign o_prdata         = {APB_DATA_W{i_rst_n}} & prdata_r;
  assign o_pready         = pready_r && i_rst_n;
  assign o_pslverr        = pslverr_r && i_rst_n;
  assign o_cmd_valid      = cmd_valid_r && i_rst_n;
  assign o_cmd            = cmd_r;
  assign o_pool_win_valid = win_valid_r && !win_scan_r && i_rst_n;
  assign o_pool_win_write = win_write_r;
  assign o_pool_win_addr  = win_addr_r;
  assign o_pool_win_wdata = win_wdata_r;
  assign o_scan_win_valid = win_valid_r && win_scan_r && i_rst_n;
  assign o_scan_win_write = win_write_r;
  assign o_scan_win_addr  = win_addr_r;
  assign o_scan_win_wdata = win_wdata_r;

  // PPROT carries nothing we act on
  logic unused_ok;
  assign unused_ok = &{1'b0, i_pprot, i_penable};

`ifndef SYNTHESIS
  localparam int WINDOW_ANSWER_CYCLES = 4;

  // handshakes hold until taken
  property p_cmd_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
        o_cmd
    );
  endproperty
  a_cmd_stable :
  assert property (p_cmd_stable)
  else $error("psb_regs command dropped before it was taken");

  property p_window_stable;
    @(posedge i_clk) disable iff (!i_rst_n) win_valid_r && !win_ready |=> win_valid_r && $stable(
        {win_scan_r, win_write_r, win_addr_r, win_wdata_r}
    );
  endproperty
  a_window_stable :
  assert property (p_window_stable)
  else $error("psb_regs window request dropped before it was taken");

  // every answer belongs to a request we are waiting for
  property p_pool_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_pool_win_rvalid |-> (apb_state_r == APB_WINDOW_WAIT) &&
        !win_scan_r;
  endproperty
  a_pool_answer_expected :
  assert property (p_pool_answer_expected)
  else $error("psb_regs unexpected pool window answer");

  property p_scan_answer_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_scan_win_rvalid |-> (apb_state_r == APB_WINDOW_WAIT) &&
        win_scan_r;
  endproperty
  a_scan_answer_expected :
  assert property (p_scan_answer_expected)
  else $error("psb_regs unexpected scan window answer");

  property p_window_answered;
    @(posedge i_clk) disable iff (!i_rst_n) win_valid_r && win_ready |-> ##[1:WINDOW_ANSWER_CYCLES]
        win_rvalid;
  endproperty
  a_window_answered :
  assert property (p_window_answered)
  else $error("psb_regs window answer late");

  // forwarded writes carry only values the layout takes
  logic sva_win_value_ok;
  always_comb begin
    if (win_scan_r) sva_win_value_ok = scan_value_ok(SCAN_WORD_W'(win_addr_r), win_wdata_r);
    else sva_win_value_ok = pool_value_ok(POOL_WORD_W'(win_addr_r), win_wdata_r);
  end

  property p_window_write_legal;
    @(posedge i_clk) disable iff (!i_rst_n) win_valid_r && win_write_r |-> sva_win_value_ok;
  endproperty
  a_window_write_legal :
  assert property (p_window_write_legal)
  else $error("psb_regs window write with a value the layout refuses");

  property p_cmd_done_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_cmd_done |-> cmd_busy_r && !cmd_valid_r;
  endproperty
  a_cmd_done_expected :
  assert property (p_cmd_done_expected)
  else $error("psb_regs command status without a command");

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready && !o_pslverr && o_prdata == '0;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_regs APB response high in reset");

  // a transfer completes only in an access cycle
  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable;
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access)
  else $error("psb_regs PREADY outside an access phase");

  property p_access_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && !o_pready |=> i_psel && $stable(
        {i_paddr, i_pwrite}
    );
  endproperty
  a_access_held :
  assert property (p_access_held)
  else $error("psb_regs APB master changed an access in progress");

  property p_decoders_disjoint;
    @(posedge i_clk) disable iff (!i_rst_n) request |-> $onehot0(
        {status_hit, cfg_hit, event_hit, log_hit, offset == OFS_CMD}
    );
  endproperty
  a_decoders_disjoint :
  assert property (p_decoders_disjoint)
  else $error("psb_regs two register decoders claim one offset");

  // the argument sources line up with their pulses
  property p_cut_record;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_CLASS_CUT] |-> i_rec_valid && !i_rec_dump;
  endproperty
  a_cut_record :
  assert property (p_cut_record)
  else $error("psb_regs class cut without the cut record on the seq output");

  property p_dram_error_burst;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_DRAM_ERROR] |-> $past(
        i_axi_rvalid && i_axi_rlast
    );
  endproperty
  a_dram_error_burst :
  assert property (p_dram_error_burst)
  else $error("psb_regs DRAM error not one cycle after a last beat");

  property p_unplaced_page;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_PAGE_UNPLACED] |-> $past(
        i_done_take && !i_done_placed, 2
    );
  endproperty
  a_unplaced_page :
  assert property (p_unplaced_page)
  else $error("psb_regs page not placed without its completion two cycles before");

  property p_refused_answer;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_CMD_REFUSED] |-> i_cmd_done &&
        (i_cmd_status != CMD_OK);
  endproperty
  a_refused_answer :
  assert property (p_refused_answer)
  else $error("psb_regs refused command without its answer");

  property p_retry_fail_done;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_RETRY_FAIL] |-> i_events[EV_RESUME_DONE];
  endproperty
  a_retry_fail_done :
  assert property (p_retry_fail_done)
  else $error("psb_regs retry failure without the RESUME_DONE pulse");
`endif

endmodule
