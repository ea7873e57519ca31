// Two-state model of the platform's one flop cell in the netlist, for Verilator
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
