// The platform's model of this flop is built from tables that Verilator
// cannot read and timing checks that Icarus refuses, so both use this one.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
