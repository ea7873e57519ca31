// Block pool behind the register window. The block lists sit in a
// single-port RAM that the window and the die refill share, with the window
// first. Counts and reserve entries are flops, and we keep a running total
// of pool pages on enabled dies for the free-space count and POOL_OK. The
// total lags its inputs by a few cycles, so we also say when it has settled.
module psb_fq_pool
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter  int CHANNELS  = 16,
    parameter  int DIES      = 4,
    parameter  int TAG_PAGES = 2,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int ENTRIES_N = DIE_SLOTS * POOL_LIST,
    localparam int ENTRY_AW  = $clog2(ENTRIES_N)
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // geometry and bitmap fields only
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // register window
    input  logic                  i_win_valid,
    output logic                  o_win_ready,
    input  logic                  i_win_write,
    input  logic [APB_ADDR_W-1:0] i_win_addr,
    input  logic [APB_DATA_W-1:0] i_win_wdata,
    output logic                  o_win_rvalid,
    output logic [APB_DATA_W-1:0] o_win_rdata,

    // block list reads for the die refill, data one cycle after the grant
    input  logic                   i_fetch_valid,
    output logic                   o_fetch_ready,
    input  logic [ DIE_SLOT_W-1:0] i_fetch_slot,
    input  logic [POOL_LIST_W-1:0] i_fetch_index,
    output logic [    BLOCK_W-1:0] o_fetch_block,

    output logic     [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] o_count,
    output logic                                          o_count_write,
    output reserve_t [    RESERVES-1:0]                   o_reserve,
    output logic     [POOL_PAGES_W-1:0]                   o_pool_pages,
    output logic                                          o_pool_ok,
    output logic                                          o_pool_settled
);

  localparam int GROUP = 8;
  localparam int GROUPS = (DIE_SLOTS + GROUP - 1) / GROUP;
  localparam int GROUP_SUM_W = POOL_COUNT_W + 3;
  localparam int BLOCK_SUM_W = POOL_COUNT_W + DIE_SLOT_W;
  localparam int FLOOR_W = 32 - $clog2(PAYLOAD_BYTES) + 2;
  localparam int SETTLE = 4;
  localparam int SETTLE_W = $clog2(SETTLE + 1);
  localparam int WATCH_W = $bits(
      i_cfg.chan_enable
  ) + $bits(
      i_cfg.dies
  ) + $bits(
      i_cfg.pages_per_block
  ) + $bits(
      i_cfg.bitmap_len
  );

  typedef enum logic [1:0] {
    W_IDLE,
    W_ACCESS,
    W_REPLY
  } win_state_e;

  logic                                            run_r;
  win_state_e                                      win_state_r;
  win_state_e                                      win_state_nxt;
  logic                                            win_write_r;
  logic       [  APB_ADDR_W-1:0]                   win_addr_r;
  /* verilator lint_off UNUSEDSIGNAL */  // reserve words leave gaps between fields
  logic       [  APB_DATA_W-1:0]                   win_wdata_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  APB_DATA_W-1:0]                   win_rdata_r;
  logic       [  APB_DATA_W-1:0]                   win_rdata_nxt;
  logic                                            win_is_entry;
  logic                                            win_is_count;
  logic                                            win_is_reserve;
  logic       [  DIE_SLOT_W-1:0]                   win_slot;
  logic                                            win_slot_ok;
  logic                                            win_ram;
  logic                                            win_ram_read_r;

  logic       [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] count_r;
  logic       [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] count_nxt;
  reserve_t   [    RESERVES-1:0]                   reserve_r;
  reserve_t   [    RESERVES-1:0]                   reserve_nxt;

  logic                                            ram_en;
  logic                                            ram_we;
  logic       [    ENTRY_AW-1:0]                   ram_addr;
  logic       [     BLOCK_W-1:0]                   ram_wdata;
  logic       [     BLOCK_W-1:0]                   ram_rdata;

  logic       [   DIE_SLOTS-1:0]                   slot_enabled;
  logic       [      GROUPS-1:0][ GROUP_SUM_W-1:0] group_sum_r;
  logic       [ BLOCK_SUM_W-1:0]                   block_sum_r;
  logic       [POOL_PAGES_W-1:0]                   pool_pages_r;
  logic       [    RESERVES-1:0]                   reserve_usable;
  logic                                            reserve_pair;
  logic                                            pool_ok_r;
  logic       [     FLOOR_W-1:0]                   floor_r;
  logic       [     WATCH_W-1:0]                   watch;
  logic       [     WATCH_W-1:0]                   watch_r;
  logic                                            pool_change;
  logic       [    SETTLE_W-1:0]                   settle_r;

  // window decode
  always_comb begin
    win_is_entry = win_addr_r < APB_ADDR_W'(WIN_COUNT_BASE);
    win_is_count = !win_is_entry && win_addr_r < APB_ADDR_W'(WIN_RESERVE_BASE);
    win_is_reserve = win_addr_r >= APB_ADDR_W'(WIN_RESERVE_BASE) &&
        win_addr_r < APB_ADDR_W'(WIN_END);
    win_slot = win_is_entry ? win_addr_r[4+:DIE_SLOT_W] : win_addr_r[DIE_SLOT_W-1:0];
    win_slot_ok = 32'(win_slot) < DIE_SLOTS;
    win_ram = win_is_entry && win_slot_ok;
  end

  assign o_win_ready   = run_r && win_state_r == W_IDLE;
  assign o_win_rvalid  = win_state_r == W_REPLY;
  assign o_win_rdata   = win_ram_read_r ? 32'(ram_rdata) : win_rdata_r;

  // shared RAM port, window first
  assign o_fetch_ready = !(win_state_r == W_ACCESS && win_ram);
  always_comb begin
    if (win_state_r == W_ACCESS && win_ram) begin
      ram_en    = 1'b1;
      ram_we    = win_write_r;
      ram_addr  = ENTRY_AW'({win_slot, win_addr_r[POOL_LIST_W-1:0]});
      ram_wdata = win_wdata_r[BLOCK_W-1:0];
    end else begin
      ram_en    = i_fetch_valid;
      ram_we    = 1'b0;
      ram_addr  = ENTRY_AW'({i_fetch_slot, i_fetch_index});
      ram_wdata = '0;
    end
  end
  assign o_fetch_block = ram_rdata;

  psb_ram_sp #(
      .WIDTH(BLOCK_W),
      .DEPTH(ENTRIES_N)
  ) u_blocks (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // register writes and reads
  always_comb begin
    win_state_nxt = win_state_r;
    count_nxt     = count_r;
    reserve_nxt   = reserve_r;
    win_rdata_nxt = win_rdata_r;
    case (win_state_r)
      W_IDLE:  if (i_win_valid && o_win_ready) win_state_nxt = W_ACCESS;
      W_ACCESS: begin
        win_state_nxt = W_REPLY;
        win_rdata_nxt = '0;
        if (win_is_count && win_slot_ok) begin
          if (win_write_r) begin
            count_nxt[win_slot] = (win_wdata_r[POOL_COUNT_W-1:0] > POOL_COUNT_W'(POOL_LIST)) ?
                POOL_COUNT_W'(POOL_LIST) : win_wdata_r[POOL_COUNT_W-1:0];
          end
          win_rdata_nxt = 32'(count_r[win_slot]);
        end
        if (win_is_reserve) begin
          if (win_write_r) begin
            reserve_nxt[win_addr_r[RESERVE_W-1:0]] = '{
                valid: win_wdata_r[31],
                chan: win_wdata_r[16+:CHAN_W],
                die: win_wdata_r[12+:DIE_W],
                block: win_wdata_r[BLOCK_W-1:0]
            };
          end
          win_rdata_nxt[31]          = reserve_r[win_addr_r[RESERVE_W-1:0]].valid;
          win_rdata_nxt[16+:CHAN_W]  = reserve_r[win_addr_r[RESERVE_W-1:0]].chan;
          win_rdata_nxt[12+:DIE_W]   = reserve_r[win_addr_r[RESERVE_W-1:0]].die;
          win_rdata_nxt[BLOCK_W-1:0] = reserve_r[win_addr_r[RESERVE_W-1:0]].block;
        end
      end
      default: win_state_nxt = W_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      win_state_r    <= W_IDLE;
      win_write_r    <= 1'b0;
      win_addr_r     <= '0;
      win_wdata_r    <= '0;
      win_rdata_r    <= '0;
      win_ram_read_r <= 1'b0;
      count_r        <= '0;
      reserve_r      <= '0;
    end else begin
      run_r          <= 1'b1;
      win_state_r    <= win_state_nxt;
      win_rdata_r    <= win_rdata_nxt;
      win_ram_read_r <= win_state_r == W_ACCESS && win_ram && !win_write_r;
      count_r        <= count_nxt;
      reserve_r      <= reserve_nxt;
      if (i_win_valid && o_win_ready) begin
        win_write_r <= i_win_write;
        win_addr_r  <= i_win_addr;
        win_wdata_r <= i_win_wdata;
      end
    end
  end

  // count_r takes a written value at the end of this cycle
  assign o_count_write = win_state_r == W_ACCESS && win_is_count && win_slot_ok && win_write_r;
  assign o_count       = count_r;
  assign o_reserve     = reserve_r;

  // enabled dies
  for (genvar slot = 0; slot < DIE_SLOTS; slot++) begin : g_enabled
    localparam int CHAN = slot / MAX_DIES;
    localparam int DIE = slot % MAX_DIES;
    assign slot_enabled[slot] = i_cfg.chan_enable[CHAN] && DIE < DIES && 3'(DIE) < i_cfg.dies;
  end

  // Pool total in three registered steps (groups of eight, the sum, then
  // times the block length). Counts change only through the window, long
  // before an ARM that loads the total.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_sum_r  <= '0;
      block_sum_r  <= '0;
      pool_pages_r <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        logic [GROUP_SUM_W-1:0] sum;
        sum = '0;
        for (int member = 0; member < GROUP; member++) begin
          if (group * GROUP + member < DIE_SLOTS) begin
            if (slot_enabled[group*GROUP+member]) begin
              sum = sum + GROUP_SUM_W'(count_r[group*GROUP+member]);
            end
          end
        end
        group_sum_r[group] <= sum;
      end
      begin
        logic [BLOCK_SUM_W-1:0] total;
        total = '0;
        for (int group = 0; group < GROUPS; group++) begin
          total = total + BLOCK_SUM_W'(group_sum_r[group]);
        end
        block_sum_r <= total;
      end
      pool_pages_r <= POOL_PAGES_W'(block_sum_r * i_cfg.pages_per_block);
    end
  end

  // ARM needs room for the tag pages, the bitmap pages and one more page,
  // and a reserve block counts only on an enabled die, and two of them must
  // sit on different dies.
  always_comb begin
    for (int index = 0; index < RESERVES; index++) begin
      reserve_usable[index] = reserve_r[index].valid &&
          32'(reserve_r[index].chan) < CHANNELS &&
          i_cfg.chan_enable[reserve_r[index].chan] &&
          32'(reserve_r[index].die) < DIES &&
          3'(reserve_r[index].die) < i_cfg.dies;
    end
    reserve_pair = 1'b0;
    for (int first = 0; first < RESERVES; first++) begin
      for (int second = first + 1; second < RESERVES; second++) begin
        if (reserve_usable[first] && reserve_usable[second] &&
            {reserve_r[first].chan, reserve_r[first].die} !=
            {reserve_r[second].chan, reserve_r[second].die}) begin
          reserve_pair = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      floor_r   <= '0;
      pool_ok_r <= 1'b0;
    end else begin
      floor_r <= FLOOR_W'(TAG_PAGES + 1) + FLOOR_W'(i_cfg.bitmap_len[31:$clog2(
          PAYLOAD_BYTES
      )]) + FLOOR_W'(|i_cfg.bitmap_len[$clog2(
          PAYLOAD_BYTES
      )-1:0]);
      pool_ok_r <= FLOOR_W'(pool_pages_r) >= floor_r && reserve_pair;
    end
  end

  assign o_pool_pages = pool_pages_r;
  assign o_pool_ok = pool_ok_r;

  // Settling. A count written in W_ACCESS reaches POOL_OK SETTLE + 1 cycles
  // later (count, group sums, block sum, pages, flag), and a configuration
  // or reserve change sooner, so the flag is settled once SETTLE cycles have
  // passed with no change. The flag is taken from the counter alone, so that
  // no input reaches the port in the same cycle (sequencer's ARM path). A
  // change therefore clears it one cycle later, still ahead of any ARM that
  // a later transfer can start.
  assign watch = {i_cfg.chan_enable, i_cfg.dies, i_cfg.pages_per_block, i_cfg.bitmap_len};
  assign pool_change = watch != watch_r ||
      (win_state_r == W_ACCESS && win_write_r && (win_is_count || win_is_reserve));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r  <= '0;
      settle_r <= SETTLE_W'(SETTLE);
    end else begin
      watch_r <= watch;
      if (pool_change) settle_r <= SETTLE_W'(SETTLE);
      else if (settle_r != '0) settle_r <= settle_r - 1'b1;
    end
  end

  assign o_pool_settled = settle_r == '0;

`ifndef SYNTHESIS
  property p_reply_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_win_valid && o_win_ready |=> ##1 o_win_rvalid;
  endproperty
  a_reply_once :
  assert property (p_reply_once)
  else $error("psb_fq_pool window reply missing");

  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |=> !o_win_ready && !o_win_rvalid;
  endproperty
  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("psb_fq_pool window active in reset");

  property p_change_unsettles;
    @(posedge i_clk) disable iff (!i_rst_n) pool_change |=> !o_pool_settled [* SETTLE];
  endproperty
  a_change_unsettles :
  assert property (p_change_unsettles)
  else $error("psb_fq_pool pool total settled right after a change");

  property p_floor_kept;
    @(posedge i_clk) disable iff (!i_rst_n) o_pool_ok |-> $past(
        pool_pages_r
    ) >= POOL_PAGES_W'(TAG_PAGES + 1);
  endproperty
  a_floor_kept :
  assert property (p_floor_kept)
  else $error("psb_fq_pool pool valid without room for the tag pages");

  for (genvar slot = 0; slot < DIE_SLOTS; slot++) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r[slot] <= POOL_COUNT_W'(POOL_LIST))
    else $error("psb_fq_pool count above the list length");
  end
`endif

endmodule
