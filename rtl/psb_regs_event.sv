// Event status, per-event counters and the interrupt
module psb_regs_event
  import psb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    EVENTS-1:0] i_events,
    input  logic                  i_write,
    input  logic [          11:0] i_offset,
    input  logic [APB_DATA_W-1:0] i_wdata,
    output logic                  o_hit,
    output logic [APB_DATA_W-1:0] o_rdata,
    output logic                  o_irq
);

  localparam logic [11:0] OFS_EVENT_STATUS = 12'h0A0;
  localparam logic [11:0] OFS_IRQ_ENABLE = 12'h0A4;
  localparam logic [11:0] OFS_IRQ_STATUS = 12'h0A8;
  localparam logic [11:0] OFS_EVENT_COUNT = 12'h100;
  localparam int EVENT_W = $clog2(EVENTS);
  localparam int COUNT_W = 16;

  // every listed event is an interrupt source
  localparam logic [EVENTS-1:0] IRQ_SOURCES = EVENTS'((64'(1) << LISTED_EVENTS) - 1);

  logic [EVENTS-1:0] event_status_r;
  logic [EVENTS-1:0] event_status_nxt;
  logic [EVENTS-1:0] irq_enable_r;
  logic [EVENTS-1:0] irq_enable_nxt;
  logic [EVENTS-1:0] irq_status_r;
  logic [EVENTS-1:0] irq_status_nxt;
  logic [COUNT_W-1:0] count_r[EVENTS];
  logic [COUNT_W-1:0] count_nxt[EVENTS];
  logic irq_r;
  logic count_hit;
  logic [EVENT_W-1:0] count_index;
  logic status_write;
  logic enable_write;
  logic irq_write;
  logic [APB_DATA_W-1:0] rdata;

  // decode
  assign count_index = i_offset[EVENT_W+1:2];
  assign count_hit = (i_offset[11:EVENT_W+2] == OFS_EVENT_COUNT[11:EVENT_W+2]);
  assign status_write = i_write && (i_offset == OFS_EVENT_STATUS);
  assign enable_write = i_write && (i_offset == OFS_IRQ_ENABLE);
  assign irq_write = i_write && (i_offset == OFS_IRQ_STATUS);

  always_comb begin
    o_hit = 1'b1;
    rdata = '0;
    if (count_hit) begin
      rdata = APB_DATA_W'(count_r[count_index]);
    end else begin
      unique case (i_offset)
        OFS_EVENT_STATUS: rdata = APB_DATA_W'(event_status_r);
        OFS_IRQ_ENABLE:   rdata = APB_DATA_W'(irq_enable_r);
        OFS_IRQ_STATUS:   rdata = APB_DATA_W'(irq_status_r);
        default:          o_hit = 1'b0;
      endcase
    end
  end

  assign o_rdata = rdata;

  // sticky bits, a new event beats a clear
  always_comb begin
    event_status_nxt = event_status_r & ~(status_write ? i_wdata[EVENTS-1:0] : '0);
    event_status_nxt = event_status_nxt | i_events;
    irq_status_nxt   = irq_status_r & ~(irq_write ? i_wdata[EVENTS-1:0] : '0);
    irq_status_nxt   = irq_status_nxt | (i_events & IRQ_SOURCES);
    irq_enable_nxt   = enable_write ? (i_wdata[EVENTS-1:0] & IRQ_SOURCES) : irq_enable_r;
  end

  // counters, cleared by any write
  always_comb begin
    for (int e = 0; e < EVENTS; e++) begin
      count_nxt[e] = count_r[e];
      if (i_write && count_hit && (32'(count_index) == e)) begin
        count_nxt[e] = '0;
      end
      if (i_events[e] && (count_nxt[e] != '1)) begin
        count_nxt[e] = count_nxt[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_status_r <= '0;
      irq_enable_r   <= '0;
      irq_status_r   <= '0;
      irq_r          <= 1'b0;
      for (int e = 0; e < EVENTS; e++) begin
        count_r[e] <= '0;
      end
    end else begin
      event_status_r <= event_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      irq_status_r   <= irq_status_nxt;
      irq_r          <= |(irq_status_r & irq_enable_r);
      count_r        <= count_nxt;
    end
  end

  assign o_irq = i_rst_n && irq_r;

`ifndef SYNTHESIS
  property p_irq_bits_sourced;
    @(posedge i_clk) disable iff (!i_rst_n) ((irq_status_r | irq_enable_r) & ~IRQ_SOURCES) == '0;
  endproperty
  a_irq_bits_sourced :
  assert property (p_irq_bits_sourced)
  else $error("psb_regs_event interrupt bit outside the sources");

  property p_event_sticks;
    @(posedge i_clk) disable iff (!i_rst_n) (i_events != '0) |=> ((event_status_r & $past(
        i_events
    )) == $past(
        i_events
    ));
  endproperty
  a_event_sticks :
  assert property (p_event_sticks)
  else $error("psb_regs_event event lost against a clear");

  property p_irq_follows;
    @(posedge i_clk) disable iff (!i_rst_n) ##1 o_irq == $past(
        |(irq_status_r & irq_enable_r)
    );
  endproperty
  a_irq_follows :
  assert property (p_irq_follows)
  else $error("psb_regs_event irq out of step");

  property p_irq_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_irq;
  endproperty
  a_irq_low_in_reset :
  assert property (p_irq_low_in_reset)
  else $error("psb_regs_event irq high in reset");
`endif

endmodule
