// Two-flop synchronizer that brings another domain's reset level into this clock domain.
module abd_reset_sync (
    input  clk,
    input  s_rst,
    output m_rst
);

  // Both edges are delayed by two cycles of clk. The source must hold reset for longer than one
  // period of clk plus setup time, or it can be missed.
  reg capture_reg;
  reg stable_reg;

  always @(posedge clk) begin
    capture_reg <= s_rst;
    stable_reg  <= capture_reg;
  end

  assign m_rst = stable_reg;

endmodule
