// Clock, reset and the X check on the control outputs of a unit netlist.
`timescale 1ns / 1ps

module tb_gate_watch #(
    parameter NAME = "tb_gate",
    parameter WIDTH = 1,
    parameter RESET_CYCLES = 4,
    parameter CHECK_CYCLES = 200
) (
    output reg             clk,
    output reg             rst,
    input      [WIDTH-1:0] control
);

  integer cycle;
  integer bad_cycles;

  initial begin
    clk = 1'b0;
    forever #1.39 clk = ~clk;
  end

  // RESET WITH IDLE INPUTS
  initial begin
    rst = 1'b1;
    bad_cycles = 0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst = 1'b0;

    // CHECK
    // Sampled at each falling edge, starting half a cycle after the last reset edge
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      if (cycle > 0) @(negedge clk);
      #0.1;
      if (^control === 1'bx) begin
        if (bad_cycles < 10) begin
          $display("FAIL %0s cycle %0d after reset: control outputs %b", NAME, cycle, control);
        end
        bad_cycles = bad_cycles + 1;
      end
    end
    if (bad_cycles == 0) $display("PASS %0s", NAME);
    else $display("FAIL %0s: %0d of %0d cycles with an unknown control output", NAME, bad_cycles,
                  CHECK_CYCLES);
    $finish;
  end

endmodule
