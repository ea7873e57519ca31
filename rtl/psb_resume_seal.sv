// Seal check of one candidate. We read its seal copies in full, one at a
// time, in two rounds: each copy once at the level its trailer decoded at in
// pass 1, then each copy whose first attempt had an uncorrectable codeword at
// the rest of its levels. A copy that passes at level 0 ends the check, and
// one that passes at a shifted level is kept while we look on, so the seal
// records have two banks and a kept copy's bank is not written again.
module psb_resume_seal
  import psb_pkg::*;
  import psb_resume_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_start,
    input logic                                i_stop,
    input logic [   LEVEL_W-1:0]               i_retry_count,
    input logic [RETRY_LEVELS:1][OFFSET_W-1:0] i_retry_offset,
    input logic [     GEN_W-1:0]               i_candidate,

    // the candidate's copies, lowest position first
    input logic        [COPY_W-1:0]              i_copy_count,
    input flash_addr_t [COPIES-1:0]              i_copy_addr,
    input position_t   [COPIES-1:0]              i_copy_position,
    input logic        [COPIES-1:0][LEVEL_W-1:0] i_copy_level,

    // seal copy reads
    output logic      o_rreq_valid,
    input  logic      i_rreq_ready,
    output read_req_t o_rreq,

    // seal verdicts; page reads and trailer fields go unused
    input logic i_res_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input verdict_t i_res,
    /* verilator lint_on UNUSEDSIGNAL */

    // bank the seal records are written to, and read from once a copy is used
    output logic o_bank,

    // end of the check, with the copy used if found
    output logic                        o_done,
    output logic                        o_found,
    output logic        [    SEQ_W-1:0] o_pages,
    output logic        [SEQ_CNT_W-1:0] o_unplaced,
    output flash_addr_t                 o_addr,
    output logic        [  LEVEL_W-1:0] o_level,
    output logic        [   COPY_W-1:0] o_tried,

    // failed copies, and each copy read once its read has ended
    output logic        [COPY_W-1:0] o_fails,
    output logic                     o_retried,
    output logic                     o_recovered,
    output position_t                o_read_position,
    output flash_addr_t              o_read_addr
);

  typedef enum logic [1:0] {
    S_IDLE,
    S_NEXT,
    S_WAIT,
    S_END
  } state_e;

  // check
  state_e                      state_r;
  state_e                      state_nxt;
  logic                        round_r;
  logic                        round_nxt;
  logic        [   COPY_W-1:0] copy_r;
  logic        [   COPY_W-1:0] copy_nxt;
  logic        [   COPIES-1:0] again_r;
  logic        [   COPIES-1:0] again_nxt;
  logic        [   COPY_W-1:0] tried_r;
  logic        [   COPY_W-1:0] tried_nxt;
  logic                        bank_r;
  logic                        bank_nxt;
  logic        [   COPIES-1:0] copy_bit;
  logic                        copy_left;
  logic        [  LEVEL_W-1:0] start_level;

  // copy being read
  logic                        read_valid_r;
  logic                        read_valid_nxt;
  flash_addr_t                 read_addr_r;
  logic        [  LEVEL_W-1:0] read_level_r;
  logic        [  LEVEL_W-1:0] read_level_nxt;
  logic        [ OFFSET_W-1:0] offset_of       [RETRY_LEVELS+1];

  // verdict of an attempt
  logic                        take;
  logic                        decoded;
  logic                        passed;
  logic                        first;
  logic        [  LEVEL_W-1:0] next;
  logic                        last;

  // kept copy that passed at a shifted level
  logic                        kept_r;
  logic                        kept_nxt;
  logic        [   COPY_W-1:0] kept_copy_r;
  logic        [  LEVEL_W-1:0] kept_level_r;
  logic        [    SEQ_W-1:0] kept_pages_r;
  logic        [SEQ_CNT_W-1:0] kept_unplaced_r;
  flash_addr_t                 kept_addr_r;
  logic                        keep;

  // copy used
  logic                        use_read;
  logic                        use_read_r;
  logic                        use_kept;
  logic                        done_r;
  logic                        found_r;
  logic        [    SEQ_W-1:0] pages_r;
  logic        [SEQ_CNT_W-1:0] unplaced_r;
  flash_addr_t                 addr_r;
  logic        [  LEVEL_W-1:0] level_r;

  assign copy_left = copy_r < i_copy_count;
  assign copy_bit = COPIES'(1) << copy_r[1:0];
  assign start_level = i_copy_level[copy_r[1:0]];

  assign take = i_res_valid && (i_res.kind == RK_SEAL) && (state_r == S_WAIT);
  assign decoded = (i_res.chunk_fails == '0) && !i_res.trailer_fail;
  assign passed = decoded && i_res.header_ok && i_res.crc_match && i_res.seal_ok &&
      (i_res.page_type == PT_SEAL) && (i_res.generation == i_candidate);
  assign first = read_level_r == start_level;
  assign next = next_level(read_level_r, start_level);
  assign last = next > i_retry_count;

  // Only a copy below the kept one replaces it. In the first round the
  // positions rise, so only the second round can bring a lower one.
  assign keep = take && passed && (read_level_r != '0) && (!kept_r || copy_r < kept_copy_r);

  always_comb begin
    state_nxt      = state_r;
    round_nxt      = round_r;
    copy_nxt       = copy_r;
    again_nxt      = again_r;
    tried_nxt      = tried_r;
    bank_nxt       = bank_r;
    kept_nxt       = kept_r;
    read_valid_nxt = read_valid_r && !i_rreq_ready;
    read_level_nxt = read_level_r;
    use_read       = 1'b0;
    use_kept       = 1'b0;
    o_fails        = '0;
    o_retried      = 1'b0;
    o_recovered    = 1'b0;

    unique case (state_r)
      S_IDLE: begin
        if (i_start) begin
          round_nxt = 1'b0;
          copy_nxt  = '0;
          again_nxt = '0;
          tried_nxt = '0;
          kept_nxt  = 1'b0;
          state_nxt = S_NEXT;
        end
      end

      // First round: every copy at its start level. Second round: the
      // copies marked again, from the level after their start.
      S_NEXT: begin
        if (!copy_left && !round_r && again_r != '0) begin
          round_nxt = 1'b1;
          copy_nxt  = '0;
        end else if (!copy_left) begin
          state_nxt = S_END;
        end else if (!round_r) begin
          tried_nxt      = tried_r + 1'b1;
          read_valid_nxt = 1'b1;
          read_level_nxt = start_level;
          state_nxt      = S_WAIT;
        end else if ((again_r & copy_bit) != '0) begin
          read_valid_nxt = 1'b1;
          read_level_nxt = next_level(start_level, start_level);
          state_nxt      = S_WAIT;
        end else begin
          copy_nxt = copy_r + 1'b1;
        end
      end

      S_WAIT: begin
        if (take) begin
          copy_nxt  = copy_r + 1'b1;
          state_nxt = S_NEXT;
          again_nxt = again_r & ~copy_bit;
          if (passed && read_level_r == '0) begin
            // copies still marked for the second round have not passed
            use_read  = 1'b1;
            o_fails   = COPY_W'($countones(again_r & ~copy_bit));
            state_nxt = S_END;
          end else if (passed) begin
            if (keep) begin
              kept_nxt = 1'b1;
              bank_nxt = !bank_r;
            end
          end else if (!decoded && !last && !round_r) begin
            again_nxt = again_r | copy_bit;
          end else if (!decoded && !last) begin
            copy_nxt       = copy_r;
            again_nxt      = again_r;
            read_valid_nxt = 1'b1;
            read_level_nxt = next;
            state_nxt      = S_WAIT;
          end else begin
            o_fails = COPY_W'(1);
          end

          // a copy's read ends unless it goes on to another attempt
          if (!first && (decoded || last)) begin
            o_retried   = 1'b1;
            o_recovered = decoded;
          end
        end
      end

      // the kept copy's bank is the one not being written
      S_END: begin
        use_kept = !use_read_r && kept_r;
        if (use_kept) bank_nxt = !bank_r;
        state_nxt = S_IDLE;
      end

      default: state_nxt = S_IDLE;
    endcase

    // a stop drops the check; a request already offered stays until taken
    if (i_stop && state_r != S_IDLE) begin
      state_nxt      = S_IDLE;
      read_valid_nxt = read_valid_r && !i_rreq_ready;
      bank_nxt       = bank_r;
      o_fails        = '0;
      o_retried      = 1'b0;
      o_recovered    = 1'b0;
      use_read       = 1'b0;
      use_kept       = 1'b0;
    end
  end

  // the copy to use, from the read that passed at level 0 or the kept one
  always_ff @(posedge i_clk) begin
    if (state_r == S_NEXT) begin
      read_addr_r <= i_copy_addr[copy_r[1:0]];
    end
    if (keep) begin
      kept_copy_r     <= copy_r;
      kept_level_r    <= read_level_r;
      kept_pages_r    <= i_res.pages;
      kept_unplaced_r <= i_res.unplaced;
      kept_addr_r     <= read_addr_r;
    end
    if (use_read) begin
      pages_r    <= i_res.pages;
      unplaced_r <= i_res.unplaced;
      addr_r     <= read_addr_r;
      level_r    <= '0;
    end else if (use_kept) begin
      pages_r    <= kept_pages_r;
      unplaced_r <= kept_unplaced_r;
      addr_r     <= kept_addr_r;
      level_r    <= kept_level_r;
    end
    read_level_r <= read_level_nxt;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      round_r      <= 1'b0;
      copy_r       <= '0;
      again_r      <= '0;
      tried_r      <= '0;
      bank_r       <= 1'b0;
      kept_r       <= 1'b0;
      read_valid_r <= 1'b0;
      use_read_r   <= 1'b0;
      done_r       <= 1'b0;
      found_r      <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      round_r      <= round_nxt;
      copy_r       <= copy_nxt;
      again_r      <= again_nxt;
      tried_r      <= tried_nxt;
      bank_r       <= bank_nxt;
      kept_r       <= kept_nxt;
      read_valid_r <= read_valid_nxt;
      if (i_start && state_r == S_IDLE) begin
        use_read_r <= 1'b0;
      end else if (use_read) begin
        use_read_r <= 1'b1;
      end
      done_r <= (state_r == S_END) && !i_stop;
      if (state_r == S_END) found_r <= use_read_r || kept_r;
    end
  end

  // Outputs
  always_comb begin
    offset_of[0] = '0;
    for (int level = 1; level <= RETRY_LEVELS; level++) begin
      offset_of[level] = i_retry_offset[level];
    end
  end

  assign o_done = done_r;
  assign o_found = found_r;
  assign o_rreq_valid = read_valid_r;
  assign o_rreq = '{addr: read_addr_r, kind: RK_SEAL, read_offset: offset_of[read_level_r]};
  assign o_bank = bank_r;
  assign o_pages = pages_r;
  assign o_unplaced = unplaced_r;
  assign o_addr = addr_r;
  assign o_level = level_r;
  assign o_tried = tried_r;
  assign o_read_position = i_copy_position[copy_r[1:0]];
  assign o_read_addr = read_addr_r;

`ifndef SYNTHESIS
  // levels tried by the copy being read
  logic [RETRY_LEVELS:0] sva_tried_r[COPIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_start && state_r == S_IDLE)) begin
      for (int copy = 0; copy < COPIES; copy++) sva_tried_r[copy] <= '0;
    end else if (read_valid_nxt && !read_valid_r) begin
      sva_tried_r[copy_nxt[1:0]][read_level_nxt] <= 1'b1;
    end
  end

  property p_levels_once;
    @(posedge i_clk) disable iff (!i_rst_n) read_valid_nxt && !read_valid_r && !i_stop |->
        read_level_nxt <= i_retry_count && !sva_tried_r[copy_nxt[1:0]][read_level_nxt] &&
        $countones(
        sva_tried_r[copy_nxt[1:0]]
    ) <= 32'(i_retry_count);
  endproperty
  a_levels_once :
  assert property (p_levels_once)
  else $error("psb_resume_seal copy %0d read again at level %0d", copy_nxt, read_level_nxt);

  property p_first_round_start;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == S_NEXT && !round_r && read_valid_nxt |->
        read_level_nxt == start_level;
  endproperty
  a_first_round_start :
  assert property (p_first_round_start)
  else $error("psb_resume_seal first round read a copy away from its start level");

  property p_offset_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rreq_valid && (read_level_r == '0 || i_retry_count == '0) |-> o_rreq.read_offset == '0;
  endproperty
  a_offset_zero :
  assert property (p_offset_zero)
  else $error("psb_resume_seal read at level 0 or with retry off carries an offset");

  property p_one_read;
    @(posedge i_clk) disable iff (!i_rst_n) read_valid_nxt && !read_valid_r |-> state_nxt == S_WAIT;
  endproperty
  a_one_read :
  assert property (p_one_read)
  else $error("psb_resume_seal copy requested outside its wait");

  property p_rreq_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rreq_valid && !i_rreq_ready |=> o_rreq_valid &&
        $stable(
        o_rreq
    );
  endproperty
  a_rreq_held :
  assert property (p_rreq_held)
  else $error("psb_resume_seal request dropped or changed while waiting");

  property p_kept_shifted;
    @(posedge i_clk) disable iff (!i_rst_n) kept_r |-> kept_level_r != '0;
  endproperty
  a_kept_shifted :
  assert property (p_kept_shifted)
  else $error("psb_resume_seal kept a copy that passed at level 0");

  // With retry off every copy is read once, at level 0, and none is kept.
  // The round and kept copy of the check before stay until the next start.
  property p_retry_off;
    @(posedge i_clk) disable iff (!i_rst_n) i_retry_count == '0 && state_r != S_IDLE |->
        !round_r && !kept_r && (!o_rreq_valid || read_level_r == '0);
  endproperty
  a_retry_off :
  assert property (p_retry_off)
  else $error("psb_resume_seal retried a copy with retry off");

  property p_start_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE && !o_rreq_valid;
  endproperty
  a_start_idle :
  assert property (p_start_idle)
  else $error("psb_resume_seal check started while busy");

  c_kept_then_level0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) kept_r && use_read);

  c_kept_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) use_kept);

  c_kept_replaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) keep && kept_r);

  c_second_round_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && round_r && !decoded && !last);
`endif

endmodule
