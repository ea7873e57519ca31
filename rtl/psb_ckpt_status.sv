// Entry status of the current dump. One RAM word holds 32 entries: their 2-bit
// seal codes, their pending bits and the 2-bit codes that a repeat dump
// inherits. Updates are read-modify-write in two stages, read then merge and
// write, and the counts of final codes follow the writes one cycle later. A
// completed or dropped data page is applied slot by slot ahead of the record
// updates. The freeze sweep rewrites every word and fills a one-bit-per-entry
// copy of the inherited flags, which the sequencer reads before it decides an
// entry.
module psb_ckpt_status
  import psb_pkg::*;
#(
    parameter  int ENTRIES = 2048,
    localparam int WORDS   = ENTRIES * 2 / BEAT_W,
    localparam int WORD_W  = $clog2(WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // freeze sweep, at every dump that goes on into DRAIN
    input  logic        i_clear,
    input  sweep_mode_e i_clear_mode,
    output logic        o_clearing,

    // record updates, taken only while no page is being applied
    input logic                       i_rec_valid,
    input logic         [ENTRY_W-1:0] i_rec_entry,
    input entry_state_e               i_rec_state,

    // page updates, one slot a cycle
    input  logic                                  i_page_load,
    input  logic         [SLOTS-1:0]              i_page_mask,
    input  logic         [SLOTS-1:0][ENTRY_W-1:0] i_page_entry,
    input  entry_state_e [SLOTS-1:0]              i_page_state,
    output logic                                  o_page_busy,

    // seal read, one-cycle latency
    input  logic              i_seal_read,
    input  logic [WORD_W-1:0] i_seal_word,
    output logic [BEAT_W-1:0] o_seal_codes,

    // inherited flag lookup, one-cycle latency
    input  logic               i_inherit_read,
    input  logic [ENTRY_W-1:0] i_inherit_entry,
    output logic               o_inherited,

    output logic                   o_idle,
    output logic [ENTRY_CNT_W-1:0] o_persisted,
    output logic [ENTRY_CNT_W-1:0] o_skipped,
    output logic [ENTRY_CNT_W-1:0] o_poisoned
);

  localparam int PER_WORD = BEAT_W / 2;
  localparam int INDEX_W = $clog2(PER_WORD);

  typedef struct packed {
    logic [PER_WORD-1:0][1:0] inherit;
    logic [PER_WORD-1:0]      pending;
    logic [PER_WORD-1:0][1:0] code;
  } status_word_t;

  localparam int RAM_W = $bits(status_word_t);

  // slot sequencer
  logic page_busy_r;
  logic [SLOT_W-1:0] page_slot_r;
  logic [SLOTS-1:0] page_mask_r;
  logic [SLOTS-1:0][ENTRY_W-1:0] page_entry_r;
  entry_state_e [SLOTS-1:0] page_state_r;
  logic op_valid;
  logic [ENTRY_W-1:0] op_entry;
  entry_state_e op_state;

  // sweep
  logic clearing_r;
  sweep_mode_e clear_mode_r;
  logic [WORD_W-1:0] clear_word_r;
  logic sweep_valid_r;
  logic [WORD_W-1:0] sweep_word_r;
  status_word_t swept_word;
  logic [PER_WORD-1:0] swept_flags;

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
  logic [1:0] new_code;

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
  logic [PER_WORD-1:0] flags_rdata;
  logic [INDEX_W-1:0] inherit_index_r;

  // counts, one cycle behind the writes
  logic count_valid_r;
  logic [1:0] count_code_r;
  logic [ENTRY_CNT_W-1:0] persisted_r;
  logic [ENTRY_CNT_W-1:0] skipped_r;
  logic [ENTRY_CNT_W-1:0] poisoned_r;

  // updates: the page on hand first, then the record
  always_comb begin
    if (page_busy_r) begin
      op_valid = page_mask_r[page_slot_r];
      op_entry = page_entry_r[page_slot_r];
      op_state = page_state_r[page_slot_r];
    end else begin
      op_valid = i_rec_valid;
      op_entry = i_rec_entry;
      op_state = i_rec_state;
    end
  end

  assign o_page_busy = page_busy_r;

  assign ram_re = op_valid || i_seal_read || (clearing_r && clear_mode_r != SWEEP_FRESH);
  always_comb begin
    ram_raddr = WORD_W'(op_entry >> INDEX_W);
    if (i_seal_read) ram_raddr = i_seal_word;
    if (clearing_r) ram_raddr = clear_word_r;
  end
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

  // inherited flags
  psb_ram_1r1w #(
      .WIDTH(PER_WORD),
      .DEPTH(WORDS)
  ) u_flags (
      .i_clk  (i_clk),
      .i_we   (sweep_valid_r),
      .i_waddr(sweep_word_r),
      .i_wdata(swept_flags),
      .i_re   (i_inherit_read),
      .i_raddr(WORD_W'(i_inherit_entry >> INDEX_W)),
      .o_rdata(flags_rdata)
  );

  assign o_inherited = flags_rdata[inherit_index_r];

  // sweep rewrite
  // A sealed dump's persisted and poisoned codes become inherited. After a
  // freeze that never reached DRAIN the codes are already cleared, so the
  // inherited codes stay as they are.
  always_comb begin
    swept_word = '0;
    unique case (clear_mode_r)
      SWEEP_INHERIT: begin
        for (int index = 0; index < PER_WORD; index++) begin
          if (ram_word.code[index] == 2'(ES_PERSISTED) || ram_word.code[index] == 2'(ES_POISONED))
          begin
            swept_word.inherit[index] = ram_word.code[index];
          end
        end
      end
      SWEEP_KEEP: swept_word.inherit = ram_word.inherit;
      default: ;
    endcase
    for (int index = 0; index < PER_WORD; index++) begin
      swept_flags[index] = (swept_word.inherit[index] != 2'(ES_NOT_ACKED));
    end
  end

  // merge
  // A write in the previous cycle met this word's read in the RAM, which
  // returns the old contents, so we take the word from the last write instead.
  assign op_word   = WORD_W'(op_entry_r >> INDEX_W);
  assign op_index  = op_entry_r[INDEX_W-1:0];
  assign base_word = (last_valid_r && last_word_r == op_word) ? last_data_r : ram_word;
  assign old_state = entry_state_e'({base_word.pending[op_index], base_word.code[op_index]});

  always_comb begin
    unique case (op_state_r)
      ES_PENDING:   new_code = 2'(ES_NOT_ACKED);
      ES_INHERITED: new_code = base_word.inherit[op_index];
      default:      new_code = op_state_r[1:0];
    endcase
  end

  always_comb begin
    merged_word = base_word;
    merged_word.pending[op_index] = (op_state_r == ES_PENDING);
    merged_word.code[op_index] = new_code;
  end

  always_comb begin
    ram_we    = op_valid_r;
    ram_waddr = op_word;
    ram_wdata = merged_word;
    if (sweep_valid_r) begin
      ram_we    = 1'b1;
      ram_waddr = sweep_word_r;
      ram_wdata = swept_word;
    end
  end

  assign o_clearing = clearing_r || sweep_valid_r;
  assign o_idle = !op_valid_r && !count_valid_r;
  assign o_persisted = persisted_r;
  assign o_skipped = skipped_r;
  assign o_poisoned = poisoned_r;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clearing_r    <= 1'b0;
      clear_mode_r  <= SWEEP_FRESH;
      clear_word_r  <= '0;
      sweep_valid_r <= 1'b0;
      sweep_word_r  <= '0;
      op_valid_r    <= 1'b0;
      last_valid_r  <= 1'b0;
      page_busy_r   <= 1'b0;
      page_slot_r   <= '0;
      count_valid_r <= 1'b0;
      count_code_r  <= '0;
      persisted_r   <= '0;
      skipped_r     <= '0;
      poisoned_r    <= '0;
    end else begin
      op_valid_r   <= op_valid;
      last_valid_r <= op_valid_r;
      if (i_page_load) begin
        page_busy_r <= 1'b1;
        page_slot_r <= '0;
      end else if (page_busy_r) begin
        page_slot_r <= page_slot_r + 1'b1;
        if (page_slot_r == SLOT_W'(SLOTS - 1)) page_busy_r <= 1'b0;
      end
      sweep_valid_r <= clearing_r;
      sweep_word_r  <= clear_word_r;
      if (i_clear) begin
        clearing_r   <= 1'b1;
        clear_mode_r <= i_clear_mode;
        clear_word_r <= '0;
      end else if (clearing_r) begin
        clear_word_r <= clear_word_r + 1'b1;
        if (clear_word_r == WORD_W'(WORDS - 1)) clearing_r <= 1'b0;
      end

      count_valid_r <= op_valid_r && (op_state_r != ES_PENDING);
      count_code_r  <= new_code;
      if (i_clear) begin
        persisted_r <= '0;
        skipped_r   <= '0;
        poisoned_r  <= '0;
      end else if (count_valid_r) begin
        persisted_r <= persisted_r + ENTRY_CNT_W'(count_code_r == 2'(ES_PERSISTED));
        skipped_r   <= skipped_r + ENTRY_CNT_W'(count_code_r == 2'(ES_SKIPPED));
        poisoned_r  <= poisoned_r + ENTRY_CNT_W'(count_code_r == 2'(ES_POISONED));
      end
    end
  end

  // operation and forwarding registers, qualified by their valid bits
  always_ff @(posedge i_clk) begin
    if (op_valid) begin
      op_entry_r <= op_entry;
      op_state_r <= op_state;
    end
    if (i_page_load) begin
      page_mask_r  <= i_page_mask;
      page_entry_r <= i_page_entry;
      page_state_r <= i_page_state;
    end
    if (op_valid_r) begin
      last_word_r <= op_word;
      last_data_r <= merged_word;
    end
    if (i_inherit_read) begin
      inherit_index_r <= i_inherit_entry[INDEX_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // Simulation shadow of every entry's state and inherited code. It checks
  // that the merge sees the true old state, the back-to-back case included.
  localparam int SVA_INDEX_W = $clog2(ENTRIES);
  entry_state_e sva_shadow[ENTRIES];
  logic [1:0] sva_inherit[ENTRIES];
  entry_state_e sva_expected;

  assign sva_expected = sva_shadow[SVA_INDEX_W'(op_entry_r)];

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        sva_shadow[entry] <= ES_NOT_ACKED;
        if (i_clear_mode == SWEEP_FRESH) begin
          sva_inherit[entry] <= 2'(ES_NOT_ACKED);
        end else if (i_clear_mode == SWEEP_INHERIT) begin
          sva_inherit[entry] <= (sva_shadow[entry] inside {ES_PERSISTED, ES_POISONED}) ?
              sva_shadow[entry][1:0] : 2'(ES_NOT_ACKED);
        end
      end
    end else if (i_rst_n && op_valid_r) begin
      sva_shadow[SVA_INDEX_W'(op_entry_r)] <= (op_state_r == ES_INHERITED) ?
          entry_state_e'({1'b0, sva_inherit[SVA_INDEX_W'(op_entry_r)]}) : op_state_r;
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

  property p_inherit_code_kept;
    @(posedge i_clk) disable iff (!i_rst_n) op_valid_r && op_state_r == ES_INHERITED |->
        new_code == sva_inherit[SVA_INDEX_W'(op_entry_r)] &&
        new_code inside {2'(ES_PERSISTED), 2'(ES_POISONED)};
  endproperty
  a_inherit_code_kept :
  assert property (p_inherit_code_kept)
  else $error("psb_ckpt_status entry %0d inherited code %0d lost", op_entry_r, new_code);

  // Each entry goes from not acknowledged to skipped, pending or its
  // inherited code, and from pending to one final code, so it is counted
  // exactly once.
  property p_legal_step;
    @(posedge i_clk) disable iff (!i_rst_n) op_valid_r |->
        (old_state == ES_NOT_ACKED && op_state_r inside {ES_PENDING, ES_SKIPPED, ES_INHERITED}) ||
        (old_state == ES_PENDING && op_state_r inside {ES_PERSISTED, ES_SKIPPED, ES_POISONED});
  endproperty
  a_legal_step :
  assert property (p_legal_step)
  else
    $error("psb_ckpt_status entry %0d stepped from %0d to %0d", op_entry_r, old_state, op_state_r);

  property p_no_op_while_clearing;
    @(posedge i_clk) disable iff (!i_rst_n) (o_clearing || i_clear) |-> !op_valid &&
        !op_valid_r && !i_seal_read && !i_inherit_read;
  endproperty
  a_no_op_while_clearing :
  assert property (p_no_op_while_clearing)
  else $error("psb_ckpt_status update during the clear sweep");

  property p_seal_read_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_seal_read |-> !op_valid && !op_valid_r;
  endproperty
  a_seal_read_alone :
  assert property (p_seal_read_alone)
  else $error("psb_ckpt_status seal read while updates are in flight");

  property p_page_load_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_page_load |-> !page_busy_r && !o_clearing;
  endproperty
  a_page_load_idle :
  assert property (p_page_load_idle)
  else $error("psb_ckpt_status page loaded while another is applied");

  property p_entry_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) op_valid |-> 32'(op_entry) < ENTRIES;
  endproperty
  a_entry_in_range :
  assert property (p_entry_in_range)
  else $error("psb_ckpt_status entry %0d out of range", op_entry);

  property p_flag_matches_code;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_inherit_read
    ) && !$past(
        o_clearing
    ) |-> o_inherited == (sva_inherit[SVA_INDEX_W'($past(
        i_inherit_entry
    ))] != 2'(ES_NOT_ACKED));
  endproperty
  a_flag_matches_code :
  assert property (p_flag_matches_code)
  else $error("psb_ckpt_status inherited flag differs from the inherited code");

  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      op_valid_r && last_valid_r && last_word_r == op_word);
  cover property (@(posedge i_clk) disable iff (!i_rst_n) op_valid_r && op_state_r == ES_INHERITED);
`endif

endmodule
