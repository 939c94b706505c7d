// Two-flop level synchronizer for independent bits into the destination clock domain.
module abd_sync_bits #(
    parameter WIDTH = 1
) (
    input clk,
    input rst,
    input [WIDTH-1:0] s_bits,
    output [WIDTH-1:0] m_bits
);

  reg [WIDTH-1:0] capture_reg;
  reg [WIDTH-1:0] stable_reg;

  always @(posedge clk) begin
    if (rst) begin
      capture_reg <= {WIDTH{1'b0}};
      stable_reg  <= {WIDTH{1'b0}};
    end else begin
      capture_reg <= s_bits;
      stable_reg  <= capture_reg;
    end
  end

  assign m_bits = stable_reg;

endmodule
