// Pipelined carry-save sum of the energies of one event.
module abd_out_energy_sum #(
    parameter OPERANDS = 128,
    parameter OPERAND_WIDTH = 29,
    parameter SUM_WIDTH = 32,
    parameter LEVELS_PER_STAGE = 4,
    parameter STAGES = 2  // tree registers before the final add
) (
    input  wire                              clk,
    input  wire [OPERANDS*OPERAND_WIDTH-1:0] operands,
    output reg  [             SUM_WIDTH-1:0] sum_reg
);

  // LATENCY CHECK
  // The caller counts on a fixed latency, so a tree that would register a different number of
  // levels stops elaboration. The level count follows abd_csa_tree.
  function integer level_count;
    input integer operand_count;
    integer count;
    begin
      count = operand_count;
      level_count = 0;
      while (count > 2) begin
        count = count - count / 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam LEVELS = level_count(OPERANDS);
  localparam TREE_STAGES = LEVELS_PER_STAGE > 0 && LEVELS > 0 ? (LEVELS - 1) / LEVELS_PER_STAGE : 0;

  generate
    if (TREE_STAGES != STAGES) begin : g_bad_stages
      abd_out_energy_sum_stages_must_match u_stop ();
    end
  endgenerate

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
