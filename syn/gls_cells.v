// Sequential UDPs update their outputs like blocking assignments when built
// with verilator, so a chain of library flops shifts through in one clock.
// The flops that the netlist uses are modelled here with nonblocking
// assignments instead.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule
