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

  // A 3:2 level turns n operands into n - floor(n/3)
  function integer count_after;
    input integer levels;
    integer level;
    begin
      count_after = OPERANDS;
      for (level = 0; level < levels; level = level + 1) begin
        count_after = count_after - count_after / 3;
      end
    end
  endfunction

  function integer level_count;
    input integer unused;
    begin
      level_count = 0;
      while (count_after(level_count) > 2) level_count = level_count + 1;
    end
  endfunction

  localparam LEVELS = level_count(0);

  // LEVEL 0
  wire [OPERANDS*SUM_WIDTH-1:0] level0;

  genvar index;
  genvar level;
  generate
    for (index = 0; index < OPERANDS; index = index + 1) begin : g_extend
      assign level0[index*SUM_WIDTH+:SUM_WIDTH] = {
        {(SUM_WIDTH - OPERAND_WIDTH) {1'b0}}, operands[index*OPERAND_WIDTH+:OPERAND_WIDTH]
      };
    end

    // CARRY-SAVE LEVELS
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam IN_COUNT = count_after(level - 1);
      localparam GROUPS = IN_COUNT / 3;
      localparam OUT_COUNT = IN_COUNT - GROUPS;

      wire [ IN_COUNT*SUM_WIDTH-1:0] in_terms;
      wire [OUT_COUNT*SUM_WIDTH-1:0] out_terms;
      wire [OUT_COUNT*SUM_WIDTH-1:0] terms;

      if (level == 1) begin : g_first
        assign in_terms = level0;
      end else begin : g_next
        assign in_terms = g_level[level-1].terms;
      end

      for (index = 0; index < GROUPS; index = index + 1) begin : g_group
        wire [SUM_WIDTH-1:0] a = in_terms[(3*index)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] b = in_terms[(3*index+1)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] c = in_terms[(3*index+2)*SUM_WIDTH+:SUM_WIDTH];
        wire [SUM_WIDTH-1:0] carry = (a & b) | (a & c) | (b & c);

        assign out_terms[(2*index)*SUM_WIDTH+:SUM_WIDTH]   = a ^ b ^ c;
        assign out_terms[(2*index+1)*SUM_WIDTH+:SUM_WIDTH] = {carry[SUM_WIDTH-2:0], 1'b0};

        // The sum is taken modulo 2^SUM_WIDTH
        wire unused_carry = carry[SUM_WIDTH-1];
      end

      if (IN_COUNT > 3 * GROUPS) begin : g_pass
        assign out_terms[OUT_COUNT*SUM_WIDTH-1:2*GROUPS*SUM_WIDTH] =
            in_terms[IN_COUNT*SUM_WIDTH-1:3*GROUPS*SUM_WIDTH];
      end

      // Registered every few levels, and never after the last, which feeds the final add
      if (level % LEVELS_PER_STAGE == 0 && level != LEVELS) begin : g_register
        reg [OUT_COUNT*SUM_WIDTH-1:0] terms_reg;

        always @(posedge clk) terms_reg <= out_terms;

        assign terms = terms_reg;
      end else begin : g_wire
        assign terms = out_terms;
      end
    end
  endgenerate

  // FINAL ADD
  wire [2*SUM_WIDTH-1:0] last_terms = g_level[LEVELS].terms;

  always @(posedge clk) begin
    sum_reg <= last_terms[SUM_WIDTH-1:0] + last_terms[2*SUM_WIDTH-1:SUM_WIDTH];
  end

endmodule
