// APB4 master model for firmware accesses
module psb_apb_bfm
  import psb_pkg::*;
  import psb_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  // What the driver checks when a transfer ends
  typedef enum {
    CHECK_NONE,
    CHECK_OK,
    CHECK_VALUE,
    CHECK_ERROR
  } check_e;

  typedef struct {
    bit              write;
    bit [15:0]       addr;
    bit [31:0]       wdata;
    bit [3:0]        strb;
    longint unsigned setup_edge;
    check_e          check;
    bit [31:0]       expected;
    bit [31:0]       mask;
  } request_t;

  typedef struct {
    bit [31:0]       data;
    bit              error;
    int              waits;
    longint unsigned setup;
  } result_t;

  int wait_limit = 100000;
  int wait_states;
  longint unsigned setup_cycle;
  longint unsigned current_setup;
  request_t requests[$];
  request_t current;
  result_t results[longint unsigned];
  longint unsigned posted;
  longint unsigned served;
  event served_event;
  bit busy;
  bit access_phase;
  int waited;
  tb_random stream = new("apb");

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // Transfers run one at a time from the request queue: a setup cycle, then
  // access cycles until PREADY
  always @(posedge i_clk) begin
    if (busy && access_phase) begin
      if (i_pready) begin
        if (o_pwrite && i_prdata != 0)
          tb_error($sformatf("PRDATA %h on a write to %h", i_prdata, o_paddr));
        if (i_pslverr && !o_pwrite && i_prdata != 0)
          tb_error($sformatf("PRDATA %h on a refused read of %h", i_prdata, o_paddr));
        case (current.check)
          CHECK_OK:
          if (i_pslverr)
            tb_error($sformatf("APB %s of %h refused", o_pwrite ? "write" : "read", o_paddr));
          CHECK_VALUE:
          if (i_pslverr || (i_prdata & current.mask) != (current.expected & current.mask))
            tb_error($sformatf(
                     "register %h reads %h (error %0d), expected %h under mask %h",
                     o_paddr,
                     i_prdata,
                     i_pslverr,
                     current.expected,
                     current.mask
                     ));
          CHECK_ERROR: begin
            if (!i_pslverr)
              tb_error($sformatf(
                       "APB %s of %h was not refused", o_pwrite ? "write" : "read", o_paddr));
          end
          default: ;
        endcase
        results[served] = '{i_prdata, i_pslverr, waited, current_setup};
        served++;
        ->served_event;
        busy = 0;
        o_psel <= 0;
        o_penable <= 0;
      end else if (++waited > wait_limit) begin
        tb_fail($sformatf("APB access to %h never completed", o_paddr));
      end
    end else if (busy) begin
      o_penable <= 1;
      access_phase = 1;
      waited = 0;
    end
    if (!busy && requests.size() != 0 && cycle >= requests[0].setup_edge) begin
      request_t request;
      request = requests.pop_front();
      current = request;
      current_setup = cycle + 1;
      o_psel <= 1;
      o_penable <= 0;
      o_pwrite <= request.write;
      o_paddr <= request.addr;
      o_pwdata <= request.write ? request.wdata : 32'h0;
      o_pstrb <= request.write ? request.strb : 4'h0;
      o_pprot <= 3'(stream.range(7, 0));
      busy = 1;
      access_phase = 0;
    end
  end

  // A wait on the counter itself would be evaluated again at every time step
  // by the simulator, for every caller, so callers sleep on an event instead
  task automatic wait_served(longint unsigned ticket);
    while (served <= ticket) @(served_event);
  endtask

  // One transfer, its setup cycle no earlier than the edge setup_edge
  task automatic access (bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                         output bit [31:0] rdata, output bit error,
                         input longint unsigned setup_edge = 0);
    longint unsigned ticket;
    ticket = posted++;
    requests.push_back('{write, addr, wdata, strb, setup_edge, CHECK_NONE, 0, 0});
    wait_served(ticket);
    rdata = results[ticket].data;
    error = results[ticket].error;
    wait_states = results[ticket].waits;
    setup_cycle = results[ticket].setup;
    results.delete(ticket);
  endtask

  // Writes queued together, so that each setup cycle follows the cycle that
  // completed the write before it
  task automatic write_burst(bit [15:0] addrs[$], bit [31:0] values[$], output bit errors[$],
                             output longint unsigned setups[$], output int waits[$]);
    longint unsigned first;
    first = posted;
    foreach (addrs[index]) begin
      requests.push_back('{1, addrs[index], values[index], 4'hF, 0, CHECK_NONE, 0, 0});
      posted++;
    end
    errors.delete();
    setups.delete();
    waits.delete();
    if (addrs.size() == 0) return;
    wait_served(first + addrs.size() - 1);
    for (longint unsigned ticket = first; ticket < first + addrs.size(); ticket++) begin
      errors.push_back(results[ticket].error);
      setups.push_back(results[ticket].setup);
      waits.push_back(results[ticket].waits);
      results.delete(ticket);
    end
  endtask

  // Checked transfers, kept small because every call site gets its own copy
  task automatic post(request_t request);
    longint unsigned ticket;
    ticket = posted++;
    requests.push_back(request);
    wait_served(ticket);
    results.delete(ticket);
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data);
    post('{1, addr, data, 4'hF, 0, CHECK_OK, 0, 0});
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data);
    longint unsigned ticket;
    ticket = posted++;
    requests.push_back('{0, addr, 0, 0, 0, CHECK_OK, 0, 0});
    wait_served(ticket);
    data = results[ticket].data;
    results.delete(ticket);
  endtask

  task automatic expect_read(bit [15:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    post('{0, addr, 0, 0, 0, CHECK_VALUE, expected, mask});
  endtask

  // Refused transfer: PSLVERR, and zero data on a read
  task automatic expect_error(bit write, bit [15:0] addr, bit [31:0] data = 0,
                              bit [3:0] strb = 4'hF);
    post('{write, addr, data, strb, 0, CHECK_ERROR, 0, 0});
  endtask

endmodule
