// Entry status of the current dump. One RAM word holds 32 entries: their 2-bit
// seal codes in bits [63:0], so the seal builder reads a whole payload word a
// cycle, and their pending bits in [95:64]. Updates are read-modify-write in
// two stages, read then merge and write, and the counts of final codes follow
// the writes.
module psb_ckpt_status
  import psb_pkg::*;
#(
    parameter  int ENTRIES = 2048,
    localparam int WORDS   = ENTRIES * 2 / BEAT_W,
    localparam int WORD_W  = $clog2(WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // clear sweep, started at every dump
    input  logic i_clear,
    output logic o_clearing,

    // one update a cycle, not during the sweep or a seal read
    input logic                       i_op_valid,
    input logic         [ENTRY_W-1:0] i_op_entry,
    input entry_state_e               i_op_state,

    // seal read, one-cycle latency
    input  logic              i_seal_read,
    input  logic [WORD_W-1:0] i_seal_word,
    output logic [BEAT_W-1:0] o_seal_codes,

    output logic                   o_idle,
    output logic [ENTRY_CNT_W-1:0] o_persisted,
    output logic [ENTRY_CNT_W-1:0] o_skipped,
    output logic [ENTRY_CNT_W-1:0] o_poisoned
);

  localparam int PER_WORD = BEAT_W / 2;
  localparam int INDEX_W = $clog2(PER_WORD);
  localparam int RAM_W = BEAT_W + PER_WORD;

  typedef struct packed {
    logic [PER_WORD-1:0]      pending;
    logic [PER_WORD-1:0][1:0] code;
  } status_word_t;

  logic clearing_r;
  logic [WORD_W-1:0] clear_word_r;

  // stage 1
  logic op_valid_r;
  logic [ENTRY_W-1:0] op_entry_r;
  entry_state_e op_state_r;
  logic [WORD_W-1:0] op_word;
  logic [INDEX_W-1:0] op_index;
  status_word_t ram_word;
  status_word_t base_word;
  status_word_t merged_word;
  entry_state_e old_state;

  // last write, for the back-to-back case
  logic last_valid_r;
  logic [WORD_W-1:0] last_word_r;
  status_word_t last_data_r;

  // RAM ports
  logic ram_we;
  logic [WORD_W-1:0] ram_waddr;
  status_word_t ram_wdata;
  logic ram_re;
  logic [WORD_W-1:0] ram_raddr;
  logic [RAM_W-1:0] ram_rdata;

  logic [ENTRY_CNT_W-1:0] persisted_r;
  logic [ENTRY_CNT_W-1:0] skipped_r;
  logic [ENTRY_CNT_W-1:0] poisoned_r;

  assign ram_re = i_op_valid || i_seal_read;
  assign ram_raddr = i_seal_read ? i_seal_word : WORD_W'(i_op_entry >> INDEX_W);
  assign ram_word = ram_rdata;
  assign o_seal_codes = ram_word.code;

  psb_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(WORDS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // merge
  // A write in the previous cycle met this word's read in the RAM, which
  // returns the old contents, so we take the word from the last write instead.
  assign op_word   = WORD_W'(op_entry_r >> INDEX_W);
  assign op_index  = op_entry_r[INDEX_W-1:0];
  assign base_word = (last_valid_r && last_word_r == op_word) ? last_data_r : ram_word;
  assign old_state = entry_state_e'({base_word.pending[op_index], base_word.code[op_index]});

  always_comb begin
    merged_word = base_word;
    merged_word.pending[op_index] = (op_state_r == ES_PENDING);
    merged_word.code[op_index] = (op_state_r == ES_PENDING) ? 2'(ES_NOT_ACKED) : op_state_r[1:0];
  end

  always_comb begin
    ram_we    = op_valid_r;
    ram_waddr = op_word;
    ram_wdata = merged_word;
    if (clearing_r) begin
      ram_we    = 1'b1;
      ram_waddr = clear_word_r;
      ram_wdata = '0;
    end
  end

  assign o_clearing = clearing_r;
  assign o_idle = !op_valid_r;
  assign o_persisted = persisted_r;
  assign o_skipped = skipped_r;
  assign o_poisoned = poisoned_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r   <= 1'b0;
      clear_word_r <= '0;
      op_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
      persisted_r  <= '0;
      skipped_r    <= '0;
      poisoned_r   <= '0;
    end else begin
      op_valid_r   <= i_op_valid;
      last_valid_r <= op_valid_r;
      if (i_clear) begin
        clearing_r   <= 1'b1;
        clear_word_r <= '0;
        persisted_r  <= '0;
        skipped_r    <= '0;
        poisoned_r   <= '0;
      end else if (clearing_r) begin
        clear_word_r <= clear_word_r + 1'b1;
        if (clear_word_r == WORD_W'(WORDS - 1)) clearing_r <= 1'b0;
      end
      if (op_valid_r) begin
        persisted_r <= persisted_r + ENTRY_CNT_W'(op_state_r == ES_PERSISTED);
        skipped_r   <= skipped_r + ENTRY_CNT_W'(op_state_r == ES_SKIPPED);
        poisoned_r  <= poisoned_r + ENTRY_CNT_W'(op_state_r == ES_POISONED);
      end
    end
  end

  // operation and forwarding registers, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      op_entry_r <= i_op_entry;
      op_state_r <= i_op_state;
    end
    if (op_valid_r) begin
      last_word_r <= op_word;
      last_data_r <= merged_word;
    end
  end

`ifndef SYNTHESIS
  // Simulation shadow of every entry's state. It checks that the merge sees
  // the true old state, the back-to-back case included.
  localparam int SVA_INDEX_W = $clog2(ENTRIES);
  entry_state_e sva_shadow[ENTRIES];
  entry_state_e sva_expected;

  assign sva_expected = sva_shadow[SVA_INDEX_W'(op_entry_r)];

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int entry = 0; entry < ENTRIES; entry++) sva_shadow[entry] <= ES_NOT_ACKED;
    end else if (i_rst_n && op_valid_r) begin
      sva_shadow[SVA_INDEX_W'(op_entry_r)] <= op_state_r;
    end
  end

  property p_merge_sees_old_state;
    @(posedge i_clk) disable iff (!i_rst_n) op_valid_r |-> old_state == sva_expected;
  endproperty
  a_merge_sees_old_state :
  assert property (p_merge_sees_old_state)
  else
    $error(
        "psb_ckpt_status entry %0d read %0d, last written %0d", op_entry_r, old_state, sva_expected
    );

  // Each entry goes from not acknowledged to skipped or pending, and from
  // pending to one final code, so it is counted exactly once.
  property p_legal_step;
    @(posedge i_clk) disable iff (!i_rst_n) op_valid_r |->
        (old_state == ES_NOT_ACKED && (op_state_r == ES_PENDING || op_state_r == ES_SKIPPED)) ||
        (old_state == ES_PENDING && op_state_r inside {ES_PERSISTED, ES_SKIPPED, ES_POISONED});
  endproperty
  a_legal_step :
  assert property (p_legal_step)
  else
    $error("psb_ckpt_status entry %0d stepped from %0d to %0d", op_entry_r, old_state, op_state_r);

  property p_no_op_while_clearing;
    @(posedge i_clk) disable iff (!i_rst_n) (clearing_r || i_clear) |-> !i_op_valid &&
        !op_valid_r && !i_seal_read;
  endproperty
  a_no_op_while_clearing :
  assert property (p_no_op_while_clearing)
  else $error("psb_ckpt_status update during the clear sweep");

  property p_seal_read_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_seal_read |-> !i_op_valid && !op_valid_r;
  endproperty
  a_seal_read_alone :
  assert property (p_seal_read_alone)
  else $error("psb_ckpt_status seal read while updates are in flight");

  property p_entry_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_op_valid |-> 32'(i_op_entry) < ENTRIES;
  endproperty
  a_entry_in_range :
  assert property (p_entry_in_range)
  else $error("psb_ckpt_status entry %0d out of range", i_op_entry);

  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r && last_valid_r && last_word_r == op_word);
`endif

endmodule
