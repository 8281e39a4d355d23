// flip-flop used by the synthesized netlists, for Verilator, which does not take the UDP tables
// of the ASAP7 sequential models
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule
