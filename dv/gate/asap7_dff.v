// ASAP7 flop for two-state simulation

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);

  always @(posedge CLK) Q <= D;

endmodule
