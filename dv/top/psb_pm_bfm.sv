// Power manager model: load-shed acknowledgment per domain
module psb_pm_bfm
  import psb_pkg::*;
  import psb_tb_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic [SHED_DOMAINS-1:0] i_shed_req,
    output logic [SHED_DOMAINS-1:0] o_shed_ack
);

  // Cycles from request to acknowledgment, negative for never
  int ack_delay[SHED_DOMAINS];
  int waited[SHED_DOMAINS];
  bit [SHED_DOMAINS-1:0] allowed = '1;

  initial begin
    o_shed_ack = '0;
    foreach (ack_delay[domain]) ack_delay[domain] = 10 + 7 * domain;
  end

  task automatic set_delay(int domain, int cycles);
    ack_delay[domain] = cycles;
  endtask

  task automatic set_all(int cycles);
    foreach (ack_delay[domain]) ack_delay[domain] = cycles;
  endtask

  always @(posedge i_clk) begin
    for (int domain = 0; domain < SHED_DOMAINS; domain++) begin
      if (i_rst_n && i_shed_req[domain] && !allowed[domain])
        tb_error($sformatf("shed request for domain %0d outside SHED_MASK", domain));
      if (!i_shed_req[domain]) begin
        waited[domain] = 0;
        o_shed_ack[domain] <= 0;
      end else begin
        if (ack_delay[domain] >= 0 && waited[domain] >= ack_delay[domain]) o_shed_ack[domain] <= 1;
        waited[domain]++;
      end
    end
  end

endmodule
