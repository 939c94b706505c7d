// Pipelined carry-save sum of the energies of one event.
module abd_out_energy_sum #(
    parameter OPERANDS = 128,
    parameter OPERAND_WIDTH = 29,
    parameter SUM_WIDTH = 32,
    parameter LEVELS_PER_STAGE = 4
) (
    input  wire                              clk,
    input  wire [OPERANDS*OPERAND_WIDTH-1:0] operands,
    output reg  [             SUM_WIDTH-1:0] sum_reg
);

  // ZERO EXTENSION
  wire [OPERANDS*SUM_WIDTH-1:0] extended;

  genvar index;
  generate
    for (index = 0; index < OPERANDS; index = index + 1) begin : g_extend
      assign extended[index*SUM_WIDTH+:SUM_WIDTH] = {
        {(SUM_WIDTH - OPERAND_WIDTH) {1'b0}}, operands[index*OPERAND_WIDTH+:OPERAND_WIDTH]
      };
    end
  endgenerate

  // CARRY-SAVE LEVELS
  wire [SUM_WIDTH-1:0] tree_sum;
  wire [SUM_WIDTH-1:0] tree_carry;

  abd_csa_tree #(
      .OPERANDS(OPERANDS),
      .WIDTH(SUM_WIDTH),
      .LEVELS_PER_STAGE(LEVELS_PER_STAGE)
  ) u_tree (
      .clk(clk),
      .s_operands(extended),
      .m_sum(tree_sum),
      .m_carry(tree_carry)
  );

  // FINAL ADD
  always @(posedge clk) begin
    sum_reg <= tree_sum + tree_carry;
  end

endmodule
