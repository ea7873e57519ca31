// Event log. Every pulse waits in its own pending slot with the mode, time
// and argument of its cycle, and the slots drain one per cycle, in rounds by
// ascending event number, into a 64-entry FIFO. The oldest entry sits in a
// head register so a pop is answered from flops, and the rest sit in a
// two-port RAM that refills the head after each pop.
module psb_regs_log
  import psb_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic  [       EVENTS-1:0]                 i_events,
    input  mode_e                                     i_mode,
    input  logic  [LISTED_EVENTS-1:0][APB_DATA_W-1:0] i_args,
    input  logic                                      i_read,
    input  logic                                      i_write,
    input  logic  [             11:0]                 i_offset,
    output logic                                      o_hit,
    output logic                                      o_writable,
    output logic  [   APB_DATA_W-1:0]                 o_rdata
);

  localparam logic [11:0] OFS_LOG_STATUS = 12'h0C0;
  localparam logic [11:0] OFS_LOG_DROPPED = 12'h0C4;
  localparam logic [11:0] OFS_LOG_CYCLE = 12'h0C8;
  localparam logic [11:0] OFS_LOG_POP = 12'h0D0;
  localparam logic [11:0] OFS_LOG_TIME = 12'h0D4;
  localparam logic [11:0] OFS_LOG_ARG = 12'h0D8;

  localparam int DEPTH = 64;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int DROPPED_W = 16;
  localparam int DROPS_W = $clog2(LISTED_EVENTS + 2);
  localparam int LOG_ENTRY_W = $bits(log_entry_t);

  // time base
  logic [LOG_TIME_W-1:0] cycle_r;

  // pending slots
  logic [LISTED_EVENTS-1:0] pending_r;
  logic [LISTED_EVENTS-1:0] pending_nxt;
  logic [LISTED_EVENTS-1:0] round_r;
  logic [LISTED_EVENTS-1:0] round_nxt;
  mode_e slot_mode_r[LISTED_EVENTS];
  logic [LOG_TIME_W-1:0] slot_stamp_r[LISTED_EVENTS];
  logic [APB_DATA_W-1:0] slot_arg_r[LISTED_EVENTS];
  logic [LISTED_EVENTS-1:0] pulses;
  logic [LISTED_EVENTS-1:0] selected;
  logic [LISTED_EVENTS-1:0] pick;
  logic [LISTED_EVENTS-1:0] taken;
  logic [LISTED_EVENTS-1:0] refused;
  logic push_valid;
  log_entry_t push_entry;

  // FIFO
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic head_valid_r;
  log_entry_t head_r;
  logic fill_r;
  logic fill_nxt;
  logic pop_request;
  logic pop;
  logic full;
  logic push;
  logic drop_full;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [LOG_ENTRY_W-1:0] ram_rdata;

  // firmware side
  logic [LOG_TIME_W-1:0] time_r;
  logic [APB_DATA_W-1:0] arg_r;
  logic [DROPPED_W-1:0] dropped_r;
  logic [DROPPED_W-1:0] dropped_nxt;
  logic [DROPS_W-1:0] drops;
  logic dropped_clear;

  // time base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // A round is the pending set taken when the last one finished, so events
  // that keep pulsing cannot starve a higher-numbered one.
  assign pulses   = i_events[LISTED_EVENTS-1:0];
  assign selected = (round_r != '0) ? round_r : pending_r;

  always_comb begin
    pick = '0;
    for (int e = LISTED_EVENTS - 1; e >= 0; e--) begin
      if (selected[e]) begin
        pick = LISTED_EVENTS'(1) << e;
      end
    end
  end

  always_comb begin
    push_entry = '0;
    for (int e = 0; e < LISTED_EVENTS; e++) begin
      if (pick[e]) begin
        push_entry.code  = EVENT_CODE_W'(e);
        push_entry.mode  = slot_mode_r[e];
        push_entry.stamp = slot_stamp_r[e];
        push_entry.arg   = slot_arg_r[e];
      end
    end
  end

  assign push_valid  = (selected != '0);
  assign taken       = pulses & (~pending_r | pick);
  assign refused     = pulses & ~taken;
  assign pending_nxt = (pending_r & ~pick) | pulses;
  assign round_nxt   = selected & ~pick;

  // FIFO handshake
  assign pop_request = i_read && (i_offset == OFS_LOG_POP);
  assign pop         = pop_request && head_valid_r;
  assign full        = (count_r == COUNT_W'(DEPTH)) && !pop;
  assign push        = push_valid && !full;
  assign drop_full   = push_valid && full;

  // The head register takes a push directly only when nothing older is in
  // the RAM or on its way out of it.
  assign bypass      = push && (ram_count_r == '0) && !fill_r && (!head_valid_r || pop);
  assign ram_write   = push && !bypass;
  assign fill_nxt    = (ram_count_r != '0) && !fill_r && (!head_valid_r || pop);

  // The RAM reads its oldest word every cycle it holds one, so the read
  // enable does not wait for the APB decode. The word lands one cycle later,
  // when fill_r moves it into the head.
  assign ram_read    = (ram_count_r != '0);

  always_comb begin
    count_nxt     = count_r + COUNT_W'(push) - COUNT_W'(pop);
    ram_count_nxt = ram_count_r + COUNT_W'(ram_write) - COUNT_W'(fill_nxt);
  end

  psb_ram_1r1w #(
      .WIDTH(LOG_ENTRY_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(push_entry),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  // drop count
  always_comb begin
    drops = DROPS_W'(drop_full);
    for (int e = 0; e < LISTED_EVENTS; e++) begin
      drops = drops + DROPS_W'(refused[e]);
    end
  end

  assign dropped_clear = i_write && (i_offset == OFS_LOG_DROPPED);

  always_comb begin
    logic [DROPPED_W:0] sum;
    sum = (DROPPED_W + 1)'(dropped_clear ? '0 : dropped_r) + (DROPPED_W + 1)'(drops);
    dropped_nxt = sum[DROPPED_W] ? '1 : sum[DROPPED_W-1:0];
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      round_r      <= '0;
      count_r      <= '0;
      ram_count_r  <= '0;
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      head_valid_r <= 1'b0;
      fill_r       <= 1'b0;
      time_r       <= '0;
      arg_r        <= '0;
      dropped_r    <= '0;
    end else begin
      pending_r   <= pending_nxt;
      round_r     <= round_nxt;
      count_r     <= count_nxt;
      ram_count_r <= ram_count_nxt;
      fill_r      <= fill_nxt;
      dropped_r   <= dropped_nxt;
      if (ram_write) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (fill_nxt) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      if (fill_r || bypass) begin
        head_valid_r <= 1'b1;
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end
      if (pop) begin
        time_r <= head_r.stamp;
        arg_r  <= head_r.arg;
      end
    end
  end

  // slot and head contents, guarded by pending_r and head_valid_r
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < LISTED_EVENTS; e++) begin
      if (taken[e]) begin
        slot_mode_r[e]  <= i_mode;
        slot_stamp_r[e] <= cycle_r;
        slot_arg_r[e]   <= i_args[e];
      end
    end
    if (fill_r) begin
      head_r <= log_entry_t'(ram_rdata);
    end else if (bypass) begin
      head_r <= push_entry;
    end
  end

  // register reads
  always_comb begin
    o_hit      = 1'b1;
    o_writable = 1'b0;
    o_rdata    = '0;
    unique case (i_offset)
      OFS_LOG_STATUS: o_rdata = APB_DATA_W'(count_r);
      OFS_LOG_DROPPED: begin
        o_writable = 1'b1;
        o_rdata    = APB_DATA_W'(dropped_r);
      end
      OFS_LOG_CYCLE: o_rdata = APB_DATA_W'(cycle_r);
      OFS_LOG_POP: begin
        if (head_valid_r) begin
          o_rdata = {1'b1, 19'd0, head_r.mode, 3'd0, head_r.code};
        end
      end
      OFS_LOG_TIME: o_rdata = APB_DATA_W'(time_r);
      OFS_LOG_ARG: o_rdata = arg_r;
      default: o_hit = 1'b0;
    endcase
  end

`ifndef SYNTHESIS
  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("psb_regs_log count above depth");

  property p_count_parts;
    @(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_count_r + COUNT_W'(head_valid_r) + COUNT_W'(fill_r);
  endproperty
  a_count_parts :
  assert property (p_count_parts)
  else $error("psb_regs_log count disagrees with head, fill and RAM");

  // a RAM word is read only while it is not being written
  property p_ram_pointers_apart;
    @(posedge i_clk) disable iff (!i_rst_n) ram_read |-> 32'(ram_count_r) < DEPTH;
  endproperty
  a_ram_pointers_apart :
  assert property (p_ram_pointers_apart)
  else $error("psb_regs_log RAM read and write meet on one word");

  property p_fill_empty_head;
    @(posedge i_clk) disable iff (!i_rst_n) fill_r |-> !head_valid_r;
  endproperty
  a_fill_empty_head :
  assert property (p_fill_empty_head)
  else $error("psb_regs_log head filled twice");

  property p_head_first;
    @(posedge i_clk) disable iff (!i_rst_n) !head_valid_r && !fill_r |-> ram_count_r == '0;
  endproperty
  a_head_first :
  assert property (p_head_first)
  else $error("psb_regs_log RAM holds entries behind an empty head");

  // a pop always finds the head when the log holds anything
  property p_pop_sees_count;
    @(posedge i_clk) disable iff (!i_rst_n) pop_request |-> head_valid_r == (count_r != '0);
  endproperty
  a_pop_sees_count :
  assert property (p_pop_sees_count)
  else $error("psb_regs_log pop of a log whose head is still loading");

  property p_pop_empty_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) pop_request && !head_valid_r |=> $stable(
        {time_r, arg_r}
    ) && (count_r == $past(
        count_r
    ) + COUNT_W'($past(
        push
    )));
  endproperty
  a_pop_empty_quiet :
  assert property (p_pop_empty_quiet)
  else $error("psb_regs_log pop of an empty log changed its state");

  property p_round_pending;
    @(posedge i_clk) disable iff (!i_rst_n) (round_r & ~pending_r) == '0;
  endproperty
  a_round_pending :
  assert property (p_round_pending)
  else $error("psb_regs_log round holds an event that is not pending");

  // every pulse is held or counted, and every pick is logged or counted
  property p_pick_logged;
    @(posedge i_clk) disable iff (!i_rst_n) push_valid |-> push != drop_full;
  endproperty
  a_pick_logged :
  assert property (p_pick_logged)
  else $error("psb_regs_log pending event neither logged nor dropped");

  property p_pulse_held;
    @(posedge i_clk) disable iff (!i_rst_n) (pulses != '0) |=> (pending_r & $past(
        pulses
    )) == $past(
        pulses
    );
  endproperty
  a_pulse_held :
  assert property (p_pulse_held)
  else $error("psb_regs_log pulse not held as pending");

  property p_drops_counted;
    @(posedge i_clk) disable iff (!i_rst_n) (drops != '0) && !dropped_clear |=> (dropped_r == '1) ||
        (32'(dropped_r) == 32'($past(
        dropped_r
    )) + 32'($past(
        drops
    )));
  endproperty
  a_drops_counted :
  assert property (p_drops_counted)
  else $error("psb_regs_log drop not counted");

  // Sequencer events carry the mode they enter, while the resume engine's
  // events pulse in the last cycle of RESUME.
  property p_sealed_mode;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_SEALED] || i_events[EV_SEAL_FAIL] |->
        i_mode == MODE_SEALED;
  endproperty
  a_sealed_mode :
  assert property (p_sealed_mode)
  else $error("psb_regs_log seal event outside SEALED");

  property p_resume_mode;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_RESUME_DONE] ||
        i_events[EV_RESUME_STOPPED] |-> i_mode == MODE_RESUME;
  endproperty
  a_resume_mode :
  assert property (p_resume_mode)
  else $error("psb_regs_log resume event outside RESUME");

  property p_resume_ends;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EV_RESUME_DONE] ||
        i_events[EV_RESUME_STOPPED] |=> i_mode == MODE_IDLE;
  endproperty
  a_resume_ends :
  assert property (p_resume_ends)
  else $error("psb_regs_log resume event not followed by IDLE");

  property p_unlisted_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) i_events[EVENTS-1:LISTED_EVENTS] == '0;
  endproperty
  a_unlisted_quiet :
  assert property (p_unlisted_quiet)
  else $error("psb_regs_log pulse on an unlisted event");
`endif

endmodule
