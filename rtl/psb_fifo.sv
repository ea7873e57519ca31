// Synchronous FIFO in flops with first-word fall-through
module psb_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] slot_r[DEPTH];
  logic [PTR_W-1:0] head_r;
  logic [PTR_W-1:0] head_nxt;
  logic [PTR_W-1:0] tail_r;
  logic [PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // Both handshakes are low from the first cycle of reset, before count_r
  // has cleared.
  assign o_push_ready = i_rst_n && (count_r != COUNT_W'(DEPTH));
  assign o_pop_valid  = i_rst_n && (count_r != '0);
  assign o_pop_data   = slot_r[head_r];
  assign o_count      = count_r;
  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_pop_valid && i_pop_ready;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    head_nxt  = pop ? ptr_inc(head_r) : head_r;
    tail_nxt  = push ? ptr_inc(tail_r) : tail_r;
    count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // storage, guarded by the count
  always_ff @(posedge i_clk) begin
    if (push) slot_r[tail_r] <= i_push_data;
  end

`ifndef SYNTHESIS
  initial
    assert (WIDTH * DEPTH <= 4096)
    else $fatal(1, "psb_fifo above 4096 bits belongs in a RAM");


  property p_pop_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_pop_valid && !i_pop_ready |=> o_pop_valid && $stable(
        o_pop_data
    );
  endproperty
  a_pop_stable :
  assert property (p_pop_stable)
  else $error("psb_fifo output changed while stalled");

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("psb_fifo count above depth");
`endif

endmodule
