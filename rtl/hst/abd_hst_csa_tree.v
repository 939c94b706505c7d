// Combinational carry-save reduction of a set of operands to one sum and one carry word.
module abd_hst_csa_tree #(
    parameter OPERANDS = 32,
    parameter WIDTH = 21
) (
    input  [OPERANDS*WIDTH-1:0] s_operands,
    output [         WIDTH-1:0] m_sum,
    output [         WIDTH-1:0] m_carry
);

  abd_csa_tree #(
      .OPERANDS(OPERANDS),
      .WIDTH(WIDTH),
      .LEVELS_PER_STAGE(0)
  ) u_tree (
      .clk(1'b0),
      .s_operands(s_operands),
      .m_sum(m_sum),
      .m_carry(m_carry)
  );

endmodule
