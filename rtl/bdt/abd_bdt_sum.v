// Saturated sum of the leaves of one cluster over two cycles.
`include "abd_ctp_defs.vh"
`include "bdt/abd_bdt_defs.vh"

module abd_bdt_sum #(
    parameter TREES = `ABD_BDT_TREES
) (
    input  wire                                 clk,
    input  wire [TREES*`ABD_BDT_LEAF_WIDTH-1:0] leaves,  // one per tree, zero when unused
    output wire [     `ABD_BDT_SCORE_WIDTH-1:0] score    // one cycle after leaves
);

  localparam LEAF_WIDTH = `ABD_BDT_LEAF_WIDTH;
  localparam GROUPS = `ABD_BDT_TREES / 8;
  localparam SLOTS = 8 * GROUPS;
  localparam SUM_WIDTH = LEAF_WIDTH + 5;  // 32 leaves never overflow it

  function [SUM_WIDTH-1:0] extend;
    input [LEAF_WIDTH-1:0] value;
    extend = {{(SUM_WIDTH - LEAF_WIDTH) {value[LEAF_WIDTH-1]}}, value};
  endfunction

  function [SUM_WIDTH-1:0] sum_of_eight;
    input [8*LEAF_WIDTH-1:0] values;
    sum_of_eight = ((extend(
        values[0*LEAF_WIDTH+:LEAF_WIDTH]
    ) + extend(
        values[1*LEAF_WIDTH+:LEAF_WIDTH]
    )) + (extend(
        values[2*LEAF_WIDTH+:LEAF_WIDTH]
    ) + extend(
        values[3*LEAF_WIDTH+:LEAF_WIDTH]
    ))) + ((extend(
        values[4*LEAF_WIDTH+:LEAF_WIDTH]
    ) + extend(
        values[5*LEAF_WIDTH+:LEAF_WIDTH]
    )) + (extend(
        values[6*LEAF_WIDTH+:LEAF_WIDTH]
    ) + extend(
        values[7*LEAF_WIDTH+:LEAF_WIDTH]
    )));
  endfunction

  // ZERO LEAVES
  // The adder tree always has room for every tree of the register map. A smaller unit feeds
  // zero into the slots it lacks.
  wire [SLOTS*LEAF_WIDTH-1:0] slots;

  generate
    if (TREES < SLOTS) begin : g_pad
      assign slots = {{((SLOTS - TREES) * LEAF_WIDTH) {1'b0}}, leaves};
    end else begin : g_full
      assign slots = leaves;
    end
  endgenerate

  // GROUPS OF EIGHT TREES
  reg     [GROUPS*SUM_WIDTH-1:0] group_reg;
  integer                        group;

  always @(posedge clk) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_reg[SUM_WIDTH*group+:SUM_WIDTH] <=
          sum_of_eight(slots[8*LEAF_WIDTH*group+:8*LEAF_WIDTH]);
    end
  end

  // TOTAL AND SATURATION
  wire [SUM_WIDTH-1:0] total = (group_reg[0*SUM_WIDTH+:SUM_WIDTH] +
                                group_reg[1*SUM_WIDTH+:SUM_WIDTH]) +
                               (group_reg[2*SUM_WIDTH+:SUM_WIDTH] +
                                group_reg[3*SUM_WIDTH+:SUM_WIDTH]);
  wire positive_overflow = !total[SUM_WIDTH-1] && |total[SUM_WIDTH-2:15];
  wire negative_overflow = total[SUM_WIDTH-1] && !(&total[SUM_WIDTH-2:15]);

  assign score = positive_overflow ? 16'h7FFF : negative_overflow ? 16'h8000 : total[15:0];

endmodule
