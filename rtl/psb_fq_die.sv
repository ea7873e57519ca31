// Die cursors and pool space. Every die walks its pool list and then the
// reserve blocks listed for it, one block at a time, and a refill engine
// loads the next block number whenever a die fills or abandons its block.
// We also keep the pool pages left, reserve excluded, for the free count
// and to tell when the ordinary pool is used up.
module psb_fq_die
  import psb_pkg::*;
  import psb_fq_pkg::*;
#(
    parameter  int CHANNELS  = 16,
    parameter  int DIES      = 4,
    localparam int DIE_SLOTS = CHANNELS * MAX_DIES,
    localparam int SLOT_AW   = $clog2(DIE_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // geometry fields only
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_arm,

    // placement, failure and the busy dies of the next cycle
    input logic                 i_place,
    input logic [  SLOT_AW-1:0] i_place_slot,
    input logic                 i_fail,
    input logic [  SLOT_AW-1:0] i_fail_slot,
    input logic [DIE_SLOTS-1:0] i_busy_nxt,
    input logic [SEQ_CNT_W-1:0] i_committed_nxt,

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

    output die_state_e [DIE_SLOTS-1:0]              o_state,
    output logic       [DIE_SLOTS-1:0][BLOCK_W-1:0] o_block,
    output logic       [DIE_SLOTS-1:0][ PAGE_W-1:0] o_page,
    output logic       [DIE_SLOTS-1:0]              o_free_pool,
    output logic       [DIE_SLOTS-1:0]              o_free_reserve,
    output logic                                    o_maybe_pool,
    output logic                                    o_maybe_any,
    output logic                                    o_pool_empty,
    output logic       [SEQ_CNT_W-1:0]              o_free_pages,
    output logic                                    o_retired
);

  typedef enum logic [1:0] {
    R_IDLE,
    R_LOOK,
    R_DATA
  } refill_state_e;

  logic          [   DIE_SLOTS-1:0]                   enabled;
  die_state_e    [   DIE_SLOTS-1:0]                   state_r;
  die_state_e    [   DIE_SLOTS-1:0]                   state_nxt;
  logic          [   DIE_SLOTS-1:0][     BLOCK_W-1:0] block_r;
  logic          [   DIE_SLOTS-1:0][     BLOCK_W-1:0] block_nxt;
  logic          [   DIE_SLOTS-1:0][      PAGE_W-1:0] page_r;
  logic          [   DIE_SLOTS-1:0][      PAGE_W-1:0] page_nxt;
  logic          [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] position_r;
  logic          [   DIE_SLOTS-1:0][POOL_COUNT_W-1:0] position_nxt;
  logic          [   DIE_SLOTS-1:0]                   retire_r;
  logic          [   DIE_SLOTS-1:0]                   retire_nxt;
  logic          [    RESERVES-1:0]                   reserve_used_r;
  logic          [    RESERVES-1:0]                   reserve_used_nxt;
  logic          [POOL_PAGES_W-1:0]                   pool_left_r;
  logic          [POOL_PAGES_W-1:0]                   pool_left_nxt;
  refill_state_e                                      refill_state_r;
  refill_state_e                                      refill_state_nxt;
  logic          [     SLOT_AW-1:0]                   refill_slot_r;
  logic          [     SLOT_AW-1:0]                   pick_slot;
  logic          [     SLOT_AW-1:0]                   look_slot;
  logic                                               has_block_r;
  logic                                               count_stale_r;
  logic          [   DIE_SLOTS-1:0]                   refill_mask;
  logic                                               reserve_hit;
  logic          [   RESERVE_W-1:0]                   reserve_index;
  logic                                               retired_nxt;
  logic                                               retired_r;
  logic          [   DIE_SLOTS-1:0]                   free_pool_r;
  logic          [   DIE_SLOTS-1:0]                   free_reserve_r;
  logic                                               maybe_pool_r;
  logic                                               maybe_any_r;
  logic                                               pool_empty_r;
  logic          [   SEQ_CNT_W-1:0]                   free_pages_r;

  for (genvar slot = 0; slot < DIE_SLOTS; slot++) begin : g_enabled
    localparam int CHAN = slot / MAX_DIES;
    localparam int DIE = slot % MAX_DIES;
    assign enabled[slot] = i_cfg.chan_enable[CHAN] && DIE < DIES && 3'(DIE) < i_cfg.dies;
    assign refill_mask[slot] = state_r[slot] == DS_REFILL;
  end

  // next reserve block of the die being refilled
  always_comb begin
    reserve_hit   = 1'b0;
    reserve_index = '0;
    for (int index = RESERVES - 1; index >= 0; index--) begin
      if (i_reserve[index].valid && !reserve_used_r[index] &&
          {i_reserve[index].chan, i_reserve[index].die} == DIE_SLOT_W'(refill_slot_r)) begin
        reserve_hit   = 1'b1;
        reserve_index = RESERVE_W'(index);
      end
    end
  end

  // The pool compare is registered a cycle ahead of the look, from the slot
  // being picked in R_IDLE, because i_count comes from outside and
  // o_fetch_valid drives the pool RAM enable. A count written in the cycle
  // before the look is missing from that compare, so the look waits a cycle.
  assign pick_slot = SLOT_AW'(lowest_slot(MAX_DIE_SLOTS'(refill_mask)));
  assign look_slot = refill_state_r == R_IDLE ? pick_slot : refill_slot_r;

  assign o_fetch_valid = refill_state_r == R_LOOK && !count_stale_r && has_block_r;
  assign o_fetch_slot = DIE_SLOT_W'(refill_slot_r);
  assign o_fetch_index = POOL_LIST_W'(position_r[refill_slot_r]);

  always_comb begin
    state_nxt        = state_r;
    block_nxt        = block_r;
    page_nxt         = page_r;
    position_nxt     = position_r;
    retire_nxt       = retire_r;
    reserve_used_nxt = reserve_used_r;
    pool_left_nxt    = pool_left_r;
    refill_state_nxt = refill_state_r;
    retired_nxt      = 1'b0;

    // placement takes the next page and leaves a full block
    if (i_place) begin
      if (state_r[i_place_slot] == DS_POOL) pool_left_nxt = pool_left_nxt - 1'b1;
      if ({1'b0, page_r[i_place_slot]} + 1'b1 == i_cfg.pages_per_block) begin
        state_nxt[i_place_slot] = DS_REFILL;
        page_nxt[i_place_slot]  = '0;
      end else begin
        page_nxt[i_place_slot] = page_r[i_place_slot] + 1'b1;
      end
    end

    // A failure abandons the block only while the die is still in it. A
    // die that already moved on has page 0, and its new block is kept.
    if (i_fail) begin
      case (state_r[i_fail_slot])
        DS_POOL, DS_RESERVE: begin
          if (page_r[i_fail_slot] != '0) begin
            if (state_r[i_fail_slot] == DS_POOL) begin
              pool_left_nxt = pool_left_nxt - POOL_PAGES_W'(i_cfg.pages_per_block) +
                  POOL_PAGES_W'(page_r[i_fail_slot]);
            end
            state_nxt[i_fail_slot]  = DS_REFILL;
            page_nxt[i_fail_slot]   = '0;
            retire_nxt[i_fail_slot] = 1'b1;
          end
        end
        DS_REFILL: retire_nxt[i_fail_slot] = 1'b1;
        default:   retired_nxt = 1'b1;
      endcase
    end

    // refill, pool list first, then the die's unused reserve blocks
    case (refill_state_r)
      R_IDLE: if (refill_mask != '0) refill_state_nxt = R_LOOK;
      R_LOOK: begin
        if (o_fetch_valid) begin
          if (i_fetch_ready) refill_state_nxt = R_DATA;
        end else if (!count_stale_r) begin
          refill_state_nxt = R_IDLE;
          if (reserve_hit) begin
            state_nxt[refill_slot_r]        = DS_RESERVE;
            block_nxt[refill_slot_r]        = i_reserve[reserve_index].block;
            reserve_used_nxt[reserve_index] = 1'b1;
          end else begin
            state_nxt[refill_slot_r] = DS_EMPTY;
            retired_nxt              = retired_nxt || retire_nxt[refill_slot_r];
          end
          retire_nxt[refill_slot_r] = 1'b0;
        end
      end
      default: begin
        refill_state_nxt            = R_IDLE;
        retire_nxt[refill_slot_r]   = 1'b0;
        state_nxt[refill_slot_r]    = DS_POOL;
        block_nxt[refill_slot_r]    = i_fetch_block;
        position_nxt[refill_slot_r] = position_r[refill_slot_r] + 1'b1;
      end
    endcase

    // ARM starts every enabled die at the head of its list
    if (i_arm) begin
      for (int slot = 0; slot < DIE_SLOTS; slot++) begin
        state_nxt[slot]    = enabled[slot] ? DS_REFILL : DS_EMPTY;
        page_nxt[slot]     = '0;
        position_nxt[slot] = '0;
        retire_nxt[slot]   = 1'b0;
      end
      reserve_used_nxt = '0;
      refill_state_nxt = R_IDLE;
      pool_left_nxt    = i_pool_pages;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= {DIE_SLOTS{DS_EMPTY}};
      block_r        <= '0;
      page_r         <= '0;
      position_r     <= '0;
      retire_r       <= '0;
      reserve_used_r <= '0;
      pool_left_r    <= '0;
      refill_state_r <= R_IDLE;
      refill_slot_r  <= '0;
      has_block_r    <= 1'b0;
      count_stale_r  <= 1'b0;
      retired_r      <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      block_r        <= block_nxt;
      page_r         <= page_nxt;
      position_r     <= position_nxt;
      retire_r       <= retire_nxt;
      reserve_used_r <= reserve_used_nxt;
      pool_left_r    <= pool_left_nxt;
      refill_state_r <= refill_state_nxt;
      retired_r      <= retired_nxt;
      has_block_r    <= position_r[look_slot] < i_count[look_slot];
      count_stale_r  <= i_count_write;
      if (refill_state_r == R_IDLE) refill_slot_r <= pick_slot;
    end
  end

  // Space masks and the free count, registered from the next state so they
  // match the dies as they are in the following cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_pool_r    <= '0;
      free_reserve_r <= '0;
      maybe_pool_r   <= 1'b0;
      maybe_any_r    <= 1'b0;
      pool_empty_r   <= 1'b1;
      free_pages_r   <= '0;
    end else begin
      pool_empty_r <= pool_left_nxt == '0;
      maybe_pool_r <= 1'b0;
      maybe_any_r  <= 1'b0;
      for (int slot = 0; slot < DIE_SLOTS; slot++) begin
        free_pool_r[slot] <= enabled[slot] && !i_busy_nxt[slot] && state_nxt[slot] == DS_POOL;
        free_reserve_r[slot] <= enabled[slot] && !i_busy_nxt[slot] && state_nxt[slot] == DS_RESERVE;
        if (enabled[slot] && (state_nxt[slot] == DS_POOL || state_nxt[slot] == DS_REFILL)) begin
          maybe_pool_r <= 1'b1;
        end
        if (enabled[slot] && state_nxt[slot] != DS_EMPTY) maybe_any_r <= 1'b1;
      end
      if (pool_left_nxt < POOL_PAGES_W'(i_committed_nxt)) begin
        free_pages_r <= '0;
      end else if (pool_left_nxt - POOL_PAGES_W'(i_committed_nxt) >
                   POOL_PAGES_W'({SEQ_CNT_W{1'b1}})) begin
        free_pages_r <= '1;
      end else begin
        free_pages_r <= SEQ_CNT_W'(pool_left_nxt - POOL_PAGES_W'(i_committed_nxt));
      end
    end
  end

  assign o_state        = state_r;
  assign o_block        = block_r;
  assign o_page         = page_r;
  assign o_free_pool    = free_pool_r;
  assign o_free_reserve = free_reserve_r;
  assign o_maybe_pool   = maybe_pool_r;
  assign o_maybe_any    = maybe_any_r;
  assign o_pool_empty   = pool_empty_r;
  assign o_free_pages   = free_pages_r;
  assign o_retired      = retired_r;

`ifndef SYNTHESIS
  a_pool_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_left_nxt <= pool_left_r || i_arm)
  else $error("psb_fq_die pool count wrapped or grew");

  a_page_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place |-> {1'b0, page_r[i_place_slot]} < i_cfg.pages_per_block)
  else $error("psb_fq_die page beyond the block");

  a_place_has_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place |-> state_r[i_place_slot] == DS_POOL || state_r[i_place_slot] == DS_RESERVE)
  else $error("psb_fq_die placement on a die without a block");

  // a die in a pool block has pages left in it, so the pool is not used up
  a_pool_empty_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_empty_r |-> !(|(free_pool_r)))
  else $error("psb_fq_die pool counted as used up with a pool block open");

  a_refill_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place && refill_state_r != R_IDLE |-> i_place_slot != refill_slot_r)
  else $error("psb_fq_die placement on the die being refilled");

  // The registered compare equals the live one in every look that uses it.
  // Only a count write can make them differ, and the look then waits.
  a_look_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      refill_state_r == R_LOOK && !count_stale_r |->
      has_block_r == (position_r[refill_slot_r] < i_count[refill_slot_r]))
  else $error("psb_fq_die refill decided on a stale pool count");

  a_look_waits_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_stale_r |=> !count_stale_r)
  else $error("psb_fq_die refill look held by back-to-back count writes");
`endif

endmodule
