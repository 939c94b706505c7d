// Carry-save reduction of a set of operands to one sum and one carry word.
module abd_hst_csa_tree #(
    parameter OPERANDS = 32,
    parameter WIDTH = 21
) (
    input  [OPERANDS*WIDTH-1:0] s_operands,
    output [         WIDTH-1:0] m_sum,
    output [         WIDTH-1:0] m_carry
);

  // LEVEL COUNTS
  // Each level turns every group of three operands into two and passes the rest on.
  function integer operands_at;
    input integer level;
    integer index;
    begin
      operands_at = OPERANDS;
      for (index = 0; index < level; index = index + 1) begin
        operands_at = operands_at - operands_at / 3;
      end
    end
  endfunction

  function integer level_count;
    input integer unused;
    integer count;
    begin
      level_count = 0;
      count = OPERANDS;
      while (count > 2) begin
        count = count - count / 3;
        level_count = level_count + 1;
      end
    end
  endfunction

  localparam LEVELS = level_count(0);

  // REDUCTION
  // Sums are kept modulo 2^WIDTH, so the carry out of the top bit is dropped.
  genvar level;
  genvar group;
  genvar rest;

  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam COUNT = operands_at(level);

      wire [COUNT*WIDTH-1:0] operands;

      if (level == 0) begin : g_input
        assign operands = s_operands;
      end else begin : g_reduce
        localparam PREVIOUS = operands_at(level - 1);
        localparam GROUPS = PREVIOUS / 3;

        wire [PREVIOUS*WIDTH-1:0] previous = g_level[level-1].operands;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [WIDTH-1:0] a = previous[(3*group)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = previous[(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = previous[(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
              (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

          assign operands[(2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
          assign operands[(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end

        for (rest = 3 * GROUPS; rest < PREVIOUS; rest = rest + 1) begin : g_pass
          assign operands[(rest-GROUPS)*WIDTH+:WIDTH] = previous[rest*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  // RESULT
  localparam LAST_COUNT = operands_at(LEVELS);

  wire [LAST_COUNT*WIDTH-1:0] result = g_level[LEVELS].operands;

  generate
    if (LAST_COUNT == 1) begin : g_single
      assign m_sum   = result;
      assign m_carry = {WIDTH{1'b0}};
    end else begin : g_pair
      assign m_sum   = result[0+:WIDTH];
      assign m_carry = result[WIDTH+:WIDTH];
    end
  endgenerate

endmodule
