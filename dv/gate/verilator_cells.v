// Flop cell of the ASAP7 library for the Verilator gate-level build.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // The library models this flop with a sequential UDP, which Verilator turns into a blocking
  // update, so a flop that reads another flop's output may see the value of the same edge. A
  // nonblocking assignment keeps every flop on the value from before the edge.
  always @(posedge CLK) Q <= D;

endmodule
