// Carry-save 3:2 reduction of a set of operands to one sum and one carry word.
module abd_csa_tree #(
    parameter OPERANDS = 32,
    parameter WIDTH = 21,
    parameter LEVELS_PER_STAGE = 0  // 0 for a tree without registers
) (
    input                       clk,
    input  [OPERANDS*WIDTH-1:0] s_operands,
    output [         WIDTH-1:0] m_sum,
    output [         WIDTH-1:0] m_carry
);

  // LEVEL COUNTS
  // A level turns every group of three operands into two and passes the rest on.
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
    begin
      level_count = 0;
      while (operands_at(level_count) > 2) level_count = level_count + 1;
    end
  endfunction

  localparam LEVELS = level_count(0);

  // The last level is never registered, because it feeds the final add of the user
  function registered;
    input integer level;
    begin
      registered = 1'b0;
      if (LEVELS_PER_STAGE > 0 && level < LEVELS) begin
        if (level % LEVELS_PER_STAGE == 0) registered = 1'b1;
      end
    end
  endfunction

  localparam STAGES = LEVELS_PER_STAGE > 0 && LEVELS > 0 ? (LEVELS - 1) / LEVELS_PER_STAGE : 0;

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
        wire [   COUNT*WIDTH-1:0] reduced;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [WIDTH-1:0] a = previous[(3*group)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = previous[(3*group+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = previous[(3*group+2)*WIDTH+:WIDTH];
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
              (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);

          assign reduced[(2*group)*WIDTH+:WIDTH]   = a ^ b ^ c;
          assign reduced[(2*group+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end

        for (rest = 3 * GROUPS; rest < PREVIOUS; rest = rest + 1) begin : g_pass
          assign reduced[(rest-GROUPS)*WIDTH+:WIDTH] = previous[rest*WIDTH+:WIDTH];
        end

        if (registered(level)) begin : g_register
          reg [COUNT*WIDTH-1:0] operands_reg;

          always @(posedge clk) operands_reg <= reduced;

          assign operands = operands_reg;
        end else begin : g_wire
          assign operands = reduced;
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

    if (STAGES == 0) begin : g_no_clock
      wire unused_clk = clk;
    end
  endgenerate

endmodule
