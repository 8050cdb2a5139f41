// Flop of the ASAP7 netlists for Verilator, which cannot read the UDP tables of the library model
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) Q <= D;

endmodule
