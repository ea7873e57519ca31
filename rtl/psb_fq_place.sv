// Page placement, the in-flight table and program status handling. Each
// page goes to an idle die picked round-robin (channel first) and to a free
// lane, one program per die, pages in block order. A failed program abandons
// its block and leaves the job in its table slot until a retarget sends it
// again, at most three times. Tag pages and the seal may start on a reserve
// block once the ordinary pool is used up, and retargets whenever no pool die
// is free. Every job ends in one completion, which the die owes until
// psb_fq_done sends it, so statuses never wait for ckpt.
module psb_fq_place
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter  int CHANNELS  = 16,
    parameter  int DIES      = 4,
    parameter  int LANES     = 2,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int SLOT_AW   = $clog2(DIE_SLOTS)
) (
    input logic  i_clk,
    input logic  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // geometry fields only
    input cfg_t  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input mode_e i_mode,

    // ckpt
    input  logic                       i_job_valid,
    output logic                       o_job_ready,
    input  page_job_t                  i_job,
    output logic                       o_done_valid,
    input  logic                       i_done_ready,
    output page_done_t                 o_done,
    output logic       [SEQ_CNT_W-1:0] o_free_pages,
    output logic                       o_idle,

    // pool
    output logic                                          o_fetch_valid,
    input  logic                                          i_fetch_ready,
    output logic     [  DIE_SLOT_W-1:0]                   o_fetch_slot,
    output logic     [ POOL_LIST_W-1:0]                   o_fetch_index,
    input  logic     [     BLOCK_W-1:0]                   i_fetch_block,
    input  logic     [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] i_count,
    input  logic                                          i_count_write,
    input  reserve_t [    RESERVES-1:0]                   i_reserve,
    input  logic     [POOL_PAGES_W-1:0]                   i_pool_pages,

    // lanes and routes
    output logic      [LANES-1:0]               o_lane_job_valid,
    input  logic      [LANES-1:0]               i_lane_job_ready,
    output page_hdr_t [LANES-1:0]               o_lane_job_hdr,
    output logic      [LANES-1:0]               o_rd_job_valid,
    input  logic      [LANES-1:0]               i_rd_job_ready,
    output read_job_t [LANES-1:0]               o_rd_job,
    output logic      [LANES-1:0]               o_route_valid,
    input  logic      [LANES-1:0]               i_route_ready,
    output route_t                              o_route,
    input  logic      [LANES-1:0][CHANNELS-1:0] i_chan_ok,

    // program commands, taken at once by a free channel command slot
    output logic                    o_prog_next,
    output logic                    o_prog_valid,
    output logic       [CHAN_W-1:0] o_prog_chan,
    output flash_cmd_t              o_prog_cmd,

    // page results from the router
    input logic [LANES-1:0]                 i_page_end,
    input logic [LANES-1:0][DIE_SLOT_W-1:0] i_page_end_slot,
    input logic [LANES-1:0][          31:0] i_page_end_crc,
    input logic [LANES-1:0][     SLOTS-1:0] i_page_end_poison,

    // program statuses
    input  logic               i_sts_valid,
    output logic               o_sts_ready,
    input  logic [SLOT_AW-1:0] i_sts_slot,
    input  logic               i_sts_fail,

    output logic o_prog_fail,
    output logic o_die_retired
);

  localparam int LANE_IW = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int CHAN_IW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  typedef enum logic [2:0] {
    D_IDLE,
    D_READ,
    D_LOAD,
    D_MASK,
    D_PICK,
    D_WRITE,
    D_UNPLACED,
    D_SETTLE
  } disp_state_e;

  // Round-robin order is channel first: position die * CHANNELS + channel
  function automatic logic [DIE_SLOTS-1:0] to_order(logic [DIE_SLOTS-1:0] mask);
    logic [DIE_SLOTS-1:0] order;
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      order[(slot%MAX_DIES)*CHANNELS+slot/MAX_DIES] = mask[slot];
    end
    return order;
  endfunction

  function automatic logic [SLOT_AW-1:0] to_slot(logic [SLOT_AW-1:0] position);
    logic [SLOT_AW-1:0] slot;
    slot = '0;
    for (int index = 0; index < DIE_SLOTS; index++) begin
      if (32'(position) == (index % MAX_DIES) * CHANNELS + index / MAX_DIES) begin
        slot = SLOT_AW'(index);
      end
    end
    return slot;
  endfunction

  logic                                        run_r;
  mode_e                                       mode_r;
  logic                                        arm;

  // die cursors
  die_state_e  [DIE_SLOTS-1:0]                 die_state_r;
  logic        [DIE_SLOTS-1:0][   BLOCK_W-1:0] die_block_r;
  logic        [DIE_SLOTS-1:0][    PAGE_W-1:0] die_page_r;
  logic        [DIE_SLOTS-1:0]                 busy_r;
  logic        [DIE_SLOTS-1:0]                 busy_nxt;
  logic        [DIE_SLOTS-1:0]                 held_r;
  logic        [DIE_SLOTS-1:0]                 held_nxt;
  logic        [DIE_SLOTS-1:0][RETARGET_W-1:0] retargets_r;
  logic        [DIE_SLOTS-1:0][RETARGET_W-1:0] retargets_nxt;

  // space
  logic        [SEQ_CNT_W-1:0]                 committed_r;
  logic        [SEQ_CNT_W-1:0]                 committed_nxt;
  logic        [DIE_SLOTS-1:0]                 free_pool;
  logic        [DIE_SLOTS-1:0]                 free_reserve;
  logic                                        maybe_pool;
  logic                                        maybe_any;
  logic                                        pool_empty;

  // job queue
  logic                                        job_fifo_valid;
  logic                                        job_fifo_pop;
  page_job_t                                   job_fifo_head;
  logic        [          1:0]                 job_count;

  // dispatch
  disp_state_e                                 disp_state_r;
  disp_state_e                                 disp_state_nxt;
  logic                                        retarget_src_r;
  logic        [  SLOT_AW-1:0]                 src_slot_r;
  logic        [  LANE_IW-1:0]                 lane_r;
  logic        [  LANE_IW-1:0]                 lane_ptr_r;
  logic                                        kind_any_r;
  page_job_t                                   job_r;
  logic        [DIE_SLOTS-1:0]                 pick_mask_r;
  logic                                        unplaceable_r;
  logic        [  SLOT_AW-1:0]                 target_r;
  logic        [  SLOT_AW-1:0]                 rr_position_r;
  logic        [    LANES-1:0]                 lane_free;
  logic                                        lane_found;
  logic        [  LANE_IW-1:0]                 lane_pick;
  logic        [DIE_SLOTS-1:0]                 own_ok;
  logic        [    LANES-1:0][  CHANNELS-1:0] chan_ok_r;
  logic        [  SLOT_AW-1:0]                 retarget_pick;
  logic        [DIE_SLOTS-1:0]                 chan_ok_die;
  logic        [DIE_SLOTS-1:0]                 held_block;
  logic        [DIE_SLOTS-1:0]                 pool_mask;
  logic        [DIE_SLOTS-1:0]                 any_mask;
  logic        [DIE_SLOTS-1:0]                 above;
  logic        [DIE_SLOTS-1:0]                 order_pick;
  logic        [  SLOT_AW-1:0]                 pick_position;
  logic        [   CHAN_W-1:0]                 target_chan;
  logic        [    DIE_W-1:0]                 target_die;
  logic                                        write_ok;
  logic                                        dispatch;
  logic                                        disp_read;

  // status handling
  logic                                        sts_valid_r;
  logic        [  SLOT_AW-1:0]                 sts_slot_r;
  logic        [  SLOT_AW-1:0]                 sts_slot_in;
  logic                                        sts_fail_r;
  logic                                        sts_take;
  logic                                        sts_retarget;

  // completions owed per die
  logic        [DIE_SLOTS-1:0]                 owed_r;
  logic        [DIE_SLOTS-1:0]                 owed_nxt;
  logic                                        done_read;
  logic                                        done_send;
  logic        [  SLOT_AW-1:0]                 done_slot;
  logic                                        done_load;
  logic                                        done_unplaced_ready;

  // in-flight table
  logic                                        table_we;
  logic        [  SLOT_AW-1:0]                 table_waddr;
  slot_entry_t                                 table_wdata;
  logic                                        table_re;
  logic        [  SLOT_AW-1:0]                 table_raddr;
  slot_entry_t                                 table_rdata;

  // lanes
  logic                                        disp_done_grant;
  logic        [    LANES-1:0]                 hdr_valid_r;
  page_hdr_t   [    LANES-1:0]                 hdr_r;
  logic        [    LANES-1:0]                 rd_valid_r;
  read_job_t   [    LANES-1:0]                 rd_r;
  logic                                        idle_r;
  logic                                        job_ready_raw;
  logic                                        prog_fail_r;

  assign arm = mode_r == MODE_IDLE && i_mode == MODE_ARMED;

  // We pick and program from a copy of i_chan_ok one cycle old, so that no
  // port reaches o_prog_valid. A channel turns unusable only when it takes a
  // program or a read. Our own program is followed by D_SETTLE, and psb_fq
  // takes no read while o_prog_next is high, so the copy is never stale in
  // D_WRITE.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chan_ok_r <= '0;
    else chan_ok_r <= i_chan_ok;
  end

  for (genvar slot = 0; slot < DIE_SLOTS; slot++) begin : g_chan_ok
    assign chan_ok_die[slot] = chan_ok_r[lane_r][slot/MAX_DIES];
  end

  // Job queue
  psb_fifo #(
      .WIDTH($bits(page_job_t)),
      .DEPTH(2)
  ) u_jobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_job_valid && run_r),
      .o_push_ready(job_ready_raw),
      .i_push_data (i_job),
      .o_pop_valid (job_fifo_valid),
      .i_pop_ready (job_fifo_pop),
      .o_pop_data  (job_fifo_head),
      .o_count     (job_count)
  );
  assign o_job_ready = job_ready_raw && run_r;

  // In-flight table, one slot per die
  psb_ram_1r1w #(
      .WIDTH($bits(slot_entry_t)),
      .DEPTH(DIE_SLOTS)
  ) u_table (
      .i_clk  (i_clk),
      .i_we   (table_we),
      .i_waddr(table_waddr),
      .i_wdata(table_wdata),
      .i_re   (table_re),
      .i_raddr(table_raddr),
      .o_rdata(table_rdata)
  );

  // Table read port, completions first
  assign disp_read = disp_state_r == D_READ && !done_read;
  assign table_re = done_read || disp_read;
  assign table_raddr = done_read ? done_slot : src_slot_r;

  // Dispatch --------------------------------------------------------------

  // lane choice, rotating from the lane after the last one used
  always_comb begin
    lane_found = 1'b0;
    lane_pick  = lane_ptr_r;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_free[lane] = !hdr_valid_r[lane] && !rd_valid_r[lane] && i_route_ready[lane];
    end
    for (int step = 0; step < LANES; step++) begin
      logic [LANE_IW-1:0] lane;
      lane = LANE_IW'((32'(lane_ptr_r) + step) % LANES);
      if (!lane_found && lane_free[lane]) begin
        lane_found = 1'b1;
        lane_pick  = lane;
      end
    end
  end

  // A retarget whose own die still has space goes first, so a held die
  // never blocks every retarget.
  always_comb begin
    own_ok = held_r & (free_pool | free_reserve);
    for (int slot = 0; slot < DIE_SLOTS; slot++) begin
      own_ok[slot] = own_ok[slot] && chan_ok_r[lane_pick][slot/MAX_DIES];
    end
    retarget_pick = SLOT_AW'(lowest_slot(MAX_DIE_SLOTS'((own_ok != '0) ? own_ok : held_r)));
  end

  // Dies a job may take: idle, channel free for the lane, space of the
  // right kind. A held die is reserved for its own retarget.
  always_comb begin
    held_block = held_r;
    if (retarget_src_r) held_block[src_slot_r] = 1'b0;
    pool_mask = ~held_block & chan_ok_die & free_pool;
    any_mask  = ~held_block & chan_ok_die & (free_pool | free_reserve);
  end

  always_comb begin
    for (int position = 0; position < DIE_SLOTS; position++) begin
      above[position] = position > 32'(rr_position_r);
    end
    order_pick = ((pick_mask_r & above) != '0) ? (pick_mask_r & above) : pick_mask_r;
    pick_position = SLOT_AW'(lowest_slot(MAX_DIE_SLOTS'(order_pick)));
  end

  assign target_chan = CHAN_W'(target_r[SLOT_AW-1:DIE_W]);
  assign target_die = target_r[DIE_W-1:0];
  assign write_ok = !busy_r[target_r] && chan_ok_r[lane_r][CHAN_IW'(target_chan)] &&
      (die_state_r[target_r] == DS_POOL ||
       (die_state_r[target_r] == DS_RESERVE && kind_any_r && (retarget_src_r || pool_empty))) &&
      !(held_r[target_r] && !(retarget_src_r && target_r == src_slot_r));
  assign dispatch = disp_state_r == D_WRITE && write_ok;
  assign disp_done_grant = disp_state_r == D_UNPLACED && done_unplaced_ready;
  assign job_fifo_pop = !retarget_src_r && (dispatch || disp_done_grant);

  always_comb begin
    disp_state_nxt = disp_state_r;
    case (disp_state_r)
      D_IDLE: begin
        if (run_r && lane_found && (held_r != '0 || job_fifo_valid)) begin
          disp_state_nxt = (held_r != '0) ? D_READ : D_MASK;
        end
      end
      D_READ:     if (!done_read) disp_state_nxt = D_LOAD;
      D_LOAD:     disp_state_nxt = D_MASK;
      D_MASK:     disp_state_nxt = D_PICK;
      D_PICK: begin
        if (unplaceable_r) disp_state_nxt = D_UNPLACED;
        else if (pick_mask_r != '0) disp_state_nxt = D_WRITE;
        else disp_state_nxt = D_IDLE;
      end
      D_WRITE:    disp_state_nxt = write_ok ? D_SETTLE : D_IDLE;
      D_UNPLACED: if (disp_done_grant) disp_state_nxt = D_SETTLE;
      default:    disp_state_nxt = D_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disp_state_r   <= D_IDLE;
      retarget_src_r <= 1'b0;
      src_slot_r     <= '0;
      lane_r         <= '0;
      lane_ptr_r     <= '0;
      kind_any_r     <= 1'b0;
      pick_mask_r    <= '0;
      unplaceable_r  <= 1'b0;
      target_r       <= '0;
      rr_position_r  <= SLOT_AW'(DIE_SLOTS - 1);
    end else begin
      disp_state_r <= disp_state_nxt;
      case (disp_state_r)
        D_IDLE: begin
          lane_r <= lane_pick;
          retarget_src_r <= held_r != '0;
          src_slot_r <= retarget_pick;
          kind_any_r     <= held_r != '0 || job_fifo_head.hdr.ptype == PT_SEAL ||
              job_fifo_head.hdr.ptype == PT_TAG;
        end
        D_MASK: begin
          if (retarget_src_r) begin
            pick_mask_r <= to_order(pool_mask == '0 ? any_mask : pool_mask);
          end else begin
            pick_mask_r <= to_order(kind_any_r && pool_empty ? any_mask : pool_mask);
          end
          unplaceable_r <= kind_any_r ? !maybe_any : !maybe_pool;
        end
        D_PICK:  target_r <= to_slot(pick_position);
        D_WRITE: begin
          if (write_ok) begin
            lane_ptr_r    <= LANE_IW'((32'(lane_r) + 1) % LANES);
            rr_position_r <= SLOT_AW'(32'(target_die) * CHANNELS + 32'(target_chan));
          end
        end
        default: ;
      endcase
    end
  end

  // The job travels in a register so the queue head and the table read port
  // are free while we pick the die.
  always_ff @(posedge i_clk) begin
    if (disp_state_r == D_IDLE) job_r <= job_fifo_head;
    if (disp_state_r == D_LOAD) job_r <= table_rdata.job;
  end

  assign table_we    = dispatch;
  assign table_waddr = target_r;
  assign table_wdata = '{job: job_r, block: die_block_r[target_r], page: die_page_r[target_r]};

  // route and program command
  assign o_route = '{chan: target_chan, slot: DIE_SLOT_W'(target_r)};
  for (genvar lane = 0; lane < LANES; lane++) begin : g_route
    assign o_route_valid[lane] = dispatch && 32'(lane_r) == lane;
  end
  assign o_prog_next = disp_state_r == D_PICK && !unplaceable_r && pick_mask_r != '0;
  assign o_prog_valid = dispatch;
  assign o_prog_chan = target_chan;
  assign o_prog_cmd = '{
          op: FOP_PROGRAM,
          die: target_die,
          block: die_block_r[target_r],
          page: die_page_r[target_r],
          tag: FTAG_W'(target_r),
          read_offset: '0
      };

  // lane header and read job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_valid_r <= '0;
      rd_valid_r  <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (dispatch && 32'(lane_r) == lane) begin
          hdr_valid_r[lane] <= 1'b1;
          rd_valid_r[lane]  <= 1'b1;
        end else begin
          if (i_lane_job_ready[lane]) hdr_valid_r[lane] <= 1'b0;
          if (i_rd_job_ready[lane]) rd_valid_r[lane] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (dispatch && 32'(lane_r) == lane) begin
        hdr_r[lane] <= job_r.hdr;
        rd_r[lane] <= '{
            src: job_r.src,
            slot_valid: job_r.hdr.slot_valid,
            entry: job_r.hdr.entry,
            src_offset: job_r.src_offset,
            valid_len: job_r.hdr.valid_len
        };
      end
    end
  end

  assign o_lane_job_valid = hdr_valid_r;
  assign o_lane_job_hdr = hdr_r;
  assign o_rd_job_valid = rd_valid_r;
  assign o_rd_job = rd_r;

  // Status handling -------------------------------------------------------

  // A status is taken every cycle and settled in the next one. A failure
  // with retargets left holds the die for its retarget, and anything else
  // leaves a completion owed by the die.
  assign o_sts_ready = run_r;
  assign sts_take = i_sts_valid && o_sts_ready;
  assign sts_slot_in = i_sts_slot;
  assign sts_retarget = sts_valid_r && sts_fail_r &&
      retargets_r[sts_slot_r] != RETARGET_W'(MAX_RETARGETS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sts_valid_r <= 1'b0;
      sts_slot_r  <= '0;
      sts_fail_r  <= 1'b0;
    end else begin
      sts_valid_r <= sts_take;
      if (sts_take) begin
        sts_slot_r <= sts_slot_in;
        sts_fail_r <= i_sts_fail;
      end
    end
  end

  // Completions -----------------------------------------------------------

  psb_fq_done #(
      .CHANNELS(CHANNELS),
      .LANES   (LANES)
  ) u_done (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_owed             (owed_r),
      .i_settle           (sts_valid_r && !sts_retarget),
      .i_settle_slot      (sts_slot_r),
      .i_settle_fail      (sts_fail_r),
      .i_page_end         (i_page_end),
      .i_page_end_slot    (i_page_end_slot),
      .i_page_end_crc     (i_page_end_crc),
      .i_page_end_poison  (i_page_end_poison),
      .o_table_read       (done_read),
      .o_slot             (done_slot),
      .i_table_rdata      (table_rdata),
      .o_unplaced_ready   (done_unplaced_ready),
      .i_unplaced         (disp_done_grant),
      .i_unplaced_job     (job_r),
      .i_unplaced_retarget(retarget_src_r),
      .i_unplaced_slot    (src_slot_r),
      .o_send             (done_send),
      .o_load             (done_load),
      .o_done_valid       (o_done_valid),
      .i_done_ready       (i_done_ready),
      .o_done             (o_done)
  );

  // Die cursors -----------------------------------------------------------

  psb_fq_die #(
      .CHANNELS(CHANNELS),
      .DIES    (DIES)
  ) u_die (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_arm          (arm),
      .i_place        (dispatch),
      .i_place_slot   (target_r),
      .i_fail         (sts_take && i_sts_fail),
      .i_fail_slot    (sts_slot_in),
      .i_busy_nxt     (busy_nxt),
      .i_committed_nxt(committed_nxt),
      .o_fetch_valid  (o_fetch_valid),
      .i_fetch_ready  (i_fetch_ready),
      .o_fetch_slot   (o_fetch_slot),
      .o_fetch_index  (o_fetch_index),
      .i_fetch_block  (i_fetch_block),
      .i_count        (i_count),
      .i_count_write  (i_count_write),
      .i_reserve      (i_reserve),
      .i_pool_pages   (i_pool_pages),
      .o_state        (die_state_r),
      .o_block        (die_block_r),
      .o_page         (die_page_r),
      .o_free_pool    (free_pool),
      .o_free_reserve (free_reserve),
      .o_maybe_pool   (maybe_pool),
      .o_maybe_any    (maybe_any),
      .o_pool_empty   (pool_empty),
      .o_free_pages   (o_free_pages),
      .o_retired      (o_die_retired)
  );

  // busy, held, owed and retarget counts per die slot
  always_comb begin
    busy_nxt      = busy_r;
    held_nxt      = held_r;
    owed_nxt      = owed_r;
    retargets_nxt = retargets_r;
    committed_nxt = committed_r;

    if (i_job_valid && o_job_ready) committed_nxt = committed_nxt + 1'b1;
    if (dispatch) begin
      busy_nxt[target_r] = 1'b1;
      if (retarget_src_r) begin
        held_nxt[src_slot_r]    = 1'b0;
        retargets_nxt[target_r] = retargets_r[src_slot_r] + 1'b1;
      end else begin
        retargets_nxt[target_r] = '0;
        committed_nxt           = committed_nxt - 1'b1;
      end
    end
    if (disp_done_grant) begin
      if (retarget_src_r) held_nxt[src_slot_r] = 1'b0;
      else committed_nxt = committed_nxt - 1'b1;
    end
    if (sts_retarget) begin
      busy_nxt[sts_slot_r] = 1'b0;
      held_nxt[sts_slot_r] = 1'b1;
    end else if (sts_valid_r) begin
      owed_nxt[sts_slot_r] = 1'b1;
    end
    if (done_send) begin
      busy_nxt[done_slot] = 1'b0;
      owed_nxt[done_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      mode_r      <= MODE_IDLE;
      busy_r      <= '0;
      held_r      <= '0;
      owed_r      <= '0;
      retargets_r <= '0;
      committed_r <= '0;
      prog_fail_r <= 1'b0;
      idle_r      <= 1'b0;
    end else begin
      run_r <= 1'b1;
      mode_r <= i_mode;
      busy_r <= busy_nxt;
      held_r <= held_nxt;
      owed_r <= owed_nxt;
      retargets_r <= retargets_nxt;
      committed_r <= committed_nxt;
      prog_fail_r <= sts_take && i_sts_fail;
      idle_r <= committed_nxt == '0 && busy_nxt == '0 && held_nxt == '0 &&
          disp_state_nxt == D_IDLE && !sts_take && !o_done_valid && !done_load;
    end
  end

  assign o_idle      = idle_r;
  assign o_prog_fail = prog_fail_r;

`ifndef SYNTHESIS
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_job_ready && !o_done_valid && !o_sts_ready &&
        o_lane_job_valid == '0 && o_rd_job_valid == '0;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_fq_place handshake active in reset");

  // one program per die, and statuses only for dies that have one
  property p_one_program;
    @(posedge i_clk) disable iff (!i_rst_n) dispatch |-> !busy_r[target_r];
  endproperty
  a_one_program :
  assert property (p_one_program)
  else $error("psb_fq_place second program on a die");

  property p_status_known;
    @(posedge i_clk) disable iff (!i_rst_n) sts_take |-> busy_r[sts_slot_in];
  endproperty
  a_status_known :
  assert property (p_status_known)
  else $error("psb_fq_place status for a die with no program");

  // an owed completion keeps its die busy, so no status can arrive for it
  property p_owed_busy;
    @(posedge i_clk) disable iff (!i_rst_n) (owed_r & ~busy_r) == '0;
  endproperty
  a_owed_busy :
  assert property (p_owed_busy)
  else $error("psb_fq_place completion owed by an idle die");

  property p_status_not_owed;
    @(posedge i_clk) disable iff (!i_rst_n) sts_take |-> !owed_r[sts_slot_in];
  endproperty
  a_status_not_owed :
  assert property (p_status_not_owed)
  else $error("psb_fq_place status for a die that still owes a completion");

  property p_retarget_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
        dispatch && retarget_src_r |-> retargets_r[src_slot_r] < RETARGET_W'(MAX_RETARGETS);
  endproperty
  a_retarget_bound :
  assert property (p_retarget_bound)
  else $error("psb_fq_place more than three retargets");

  // first attempts of data, journal and bitmap pages use pool blocks only
  property p_reserve_use;
    @(posedge i_clk) disable iff (!i_rst_n)
        dispatch && die_state_r[target_r] == DS_RESERVE |-> kind_any_r;
  endproperty
  a_reserve_use :
  assert property (p_reserve_use)
  else $error("psb_fq_place first attempt on a reserve block");

  // a tag page or the seal starts on a reserve block only on a used-up pool
  property p_tag_reserve_late;
    @(posedge i_clk) disable iff (!i_rst_n)
        dispatch && !retarget_src_r && die_state_r[target_r] == DS_RESERVE |->
        pool_empty && (job_r.hdr.ptype == PT_TAG || job_r.hdr.ptype == PT_SEAL);
  endproperty
  a_tag_reserve_late :
  assert property (p_tag_reserve_late)
  else
    $error(
        "psb_fq_place page of type %0d on a reserve block with pool pages left", job_r.hdr.ptype
    );

  // the copied channel state is current whenever a program goes out
  property p_chan_current;
    @(posedge i_clk) disable iff (!i_rst_n) dispatch |-> i_chan_ok[lane_r][CHAN_IW'(target_chan)];
  endproperty
  a_chan_current :
  assert property (p_chan_current)
  else $error("psb_fq_place program sent on a stale channel state");

  property p_prog_after_next;
    @(posedge i_clk) disable iff (!i_rst_n) dispatch |-> $past(
        o_prog_next
    );
  endproperty
  a_prog_after_next :
  assert property (p_prog_after_next)
  else $error("psb_fq_place program without o_prog_next in the cycle before");

  // the committed count is the job queue's fill
  property p_committed_count;
    @(posedge i_clk) disable iff (!i_rst_n) committed_r == SEQ_CNT_W'(job_count);
  endproperty
  a_committed_count :
  assert property (p_committed_count)
  else $error("psb_fq_place committed count off");
`endif

endmodule
