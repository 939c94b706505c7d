// One tree of depth 4 for one cluster, one level per cycle.
`include "abd_ctp_defs.vh"
`include "bdt/abd_bdt_defs.vh"

module abd_bdt_tree (
    input wire clk,
    input wire [`ABD_BDT_FEATURES*`ABD_BDT_FEATURE_WIDTH-1:0] features0,  // record at level 0
    input wire [`ABD_BDT_FEATURES*`ABD_BDT_FEATURE_WIDTH-1:0] features1,
    input wire [`ABD_BDT_FEATURES*`ABD_BDT_FEATURE_WIDTH-1:0] features2,
    input wire [`ABD_BDT_FEATURES*`ABD_BDT_FEATURE_WIDTH-1:0] features3,
    input wire [`ABD_BDT_NODE_WIDTH-1:0] level0,  // node 0
    input wire [2*`ABD_BDT_NODE_WIDTH-1:0] level1,  // nodes 1 and 2
    input wire [4*`ABD_BDT_NODE_WIDTH-1:0] level2,  // nodes 3 to 6
    input wire [8*`ABD_BDT_NODE_WIDTH-1:0] level3,  // nodes 7 to 14
    input wire [`ABD_BDT_LEAVES*`ABD_BDT_LEAF_WIDTH-1:0] leaves,
    input wire enable,  // tree in use, at level 3
    output reg [`ABD_BDT_LEAF_WIDTH-1:0] leaf_reg
);

  localparam FEATURE_WIDTH = `ABD_BDT_FEATURE_WIDTH;
  localparam NODE_WIDTH = `ABD_BDT_NODE_WIDTH;
  localparam LEAF_WIDTH = `ABD_BDT_LEAF_WIDTH;

  // A node sends the cluster right when its feature is above the threshold
  function goes_right;
    input [`ABD_BDT_FEATURES*`ABD_BDT_FEATURE_WIDTH-1:0] features;
    input [`ABD_BDT_NODE_WIDTH-1:0] node;
    reg [`ABD_BDT_FEATURE_WIDTH-1:0] value;
    begin
      case (node[`ABD_BDT_NODE_FEATURE])
        4'd0: value = features[0*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd1: value = features[1*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd2: value = features[2*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd3: value = features[3*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd4: value = features[4*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd5: value = features[5*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd6: value = features[6*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd7: value = features[7*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd8: value = features[8*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd9: value = features[9*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd10: value = features[10*FEATURE_WIDTH+:FEATURE_WIDTH];
        4'd11: value = features[11*FEATURE_WIDTH+:FEATURE_WIDTH];
        default: value = {FEATURE_WIDTH{1'b0}};
      endcase
      goes_right = value > node[`ABD_BDT_NODE_THRESHOLD];
    end
  endfunction

  // LEVELS 0 TO 2
  reg        path1_reg;
  reg  [1:0] path2_reg;
  reg  [2:0] path3_reg;

  wire       right0 = goes_right(features0, level0);
  wire       right1 = goes_right(features1, level1[NODE_WIDTH*path1_reg+:NODE_WIDTH]);
  wire       right2 = goes_right(features2, level2[NODE_WIDTH*path2_reg+:NODE_WIDTH]);

  always @(posedge clk) begin
    path1_reg <= right0;
    path2_reg <= {path1_reg, right1};
    path3_reg <= {path2_reg, right2};
  end

  // LEVEL 3 AND LEAF
  // Both candidate leaves are picked in parallel with the last compare, which then only chooses.
  wire right3 = goes_right(features3, level3[NODE_WIDTH*path3_reg+:NODE_WIDTH]);
  wire [LEAF_WIDTH-1:0] leaf_left = leaves[LEAF_WIDTH*{path3_reg, 1'b0}+:LEAF_WIDTH];
  wire [LEAF_WIDTH-1:0] leaf_right = leaves[LEAF_WIDTH*{path3_reg, 1'b1}+:LEAF_WIDTH];

  always @(posedge clk) begin
    if (!enable) leaf_reg <= {LEAF_WIDTH{1'b0}};
    else if (right3) leaf_reg <= leaf_right;
    else leaf_reg <= leaf_left;
  end

endmodule
