// Double-banked tree tables of the tree unit, on the configuration port.
`include "abd_ctp_defs.vh"
`include "bdt/abd_bdt_defs.vh"

module abd_bdt_tables #(
    parameter TREES = `ABD_BDT_TREES
) (
    input  wire                                                 clk,
    input  wire                                                 rst,
    input  wire                                                 cfg_valid,
    input  wire                                                 cfg_write,
    input  wire [                      `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire [                           `ABD_CFG_WDATA_BDT] cfg_wdata,
    input  wire                                                 cfg_bank,
    input  wire                                                 cfg_copy,
    output reg  [                      `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                                  cfg_hit,
    output wire [ TREES*`ABD_BDT_NODES*`ABD_BDT_NODE_WIDTH-1:0] m_node0,
    output wire [ TREES*`ABD_BDT_NODES*`ABD_BDT_NODE_WIDTH-1:0] m_node1,
    output wire [TREES*`ABD_BDT_LEAVES*`ABD_BDT_LEAF_WIDTH-1:0] m_leaf0,
    output wire [TREES*`ABD_BDT_LEAVES*`ABD_BDT_LEAF_WIDTH-1:0] m_leaf1
);

  localparam NODES = `ABD_BDT_NODES;
  localparam LEAVES = `ABD_BDT_LEAVES;
  localparam NODE_WIDTH = `ABD_BDT_NODE_WIDTH;
  localparam LEAF_WIDTH = `ABD_BDT_LEAF_WIDTH;
  localparam ADDR_WIDTH = `ABD_CFG_ADDR_WIDTH;
  localparam DATA_WIDTH = `ABD_CFG_DATA_WIDTH;
  localparam TREE_WORDS = 32 * TREES;

  // ADDRESS DECODE
  // Each tree owns 32 words: nodes at 0 to 14, leaves at 16 to 31, and word 15 unmapped.
  wire [ADDR_WIDTH-1:0] tree_offset = cfg_addr - `ABD_ADDR_TREE_BASE;
  wire in_trees = tree_offset < TREE_WORDS[ADDR_WIDTH-1:0];
  wire [4:0] word = tree_offset[4:0];
  wire [4:0] tree = tree_offset[9:5];
  wire node_hit = in_trees && word < NODES;
  wire leaf_hit = in_trees && word[4];
  wire [8:0] node_index = {tree, 4'd0} - {4'd0, tree} + {4'd0, word};
  wire [8:0] leaf_index = {tree, word[3:0]};
  wire table_write = cfg_valid && cfg_write && !cfg_copy;

  // NODE ENTRIES
  genvar entry;

  generate
    for (entry = 0; entry < TREES * NODES; entry = entry + 1) begin : g_node
      reg [NODE_WIDTH-1:0] bank0_reg;
      reg [NODE_WIDTH-1:0] bank1_reg;
      wire selected = node_hit && node_index == entry;

      always @(posedge clk) begin
        if (rst) begin
          bank0_reg <= {NODE_WIDTH{1'b0}};
          bank1_reg <= {NODE_WIDTH{1'b0}};
        end else if (cfg_copy) begin
          if (cfg_bank) bank1_reg <= bank0_reg;
          else bank0_reg <= bank1_reg;
        end else if (table_write && selected) begin
          if (cfg_bank) bank1_reg <= cfg_wdata[NODE_WIDTH-1:0];
          else bank0_reg <= cfg_wdata[NODE_WIDTH-1:0];
        end
      end

      assign m_node0[NODE_WIDTH*entry+:NODE_WIDTH] = bank0_reg;
      assign m_node1[NODE_WIDTH*entry+:NODE_WIDTH] = bank1_reg;
    end
  endgenerate

  // LEAF ENTRIES
  generate
    for (entry = 0; entry < TREES * LEAVES; entry = entry + 1) begin : g_leaf
      reg [LEAF_WIDTH-1:0] bank0_reg;
      reg [LEAF_WIDTH-1:0] bank1_reg;
      wire selected = leaf_hit && leaf_index == entry;

      always @(posedge clk) begin
        if (rst) begin
          bank0_reg <= {LEAF_WIDTH{1'b0}};
          bank1_reg <= {LEAF_WIDTH{1'b0}};
        end else if (cfg_copy) begin
          if (cfg_bank) bank1_reg <= bank0_reg;
          else bank0_reg <= bank1_reg;
        end else if (table_write && selected) begin
          if (cfg_bank) bank1_reg <= cfg_wdata[LEAF_WIDTH-1:0];
          else bank0_reg <= cfg_wdata[LEAF_WIDTH-1:0];
        end
      end

      assign m_leaf0[LEAF_WIDTH*entry+:LEAF_WIDTH] = bank0_reg;
      assign m_leaf1[LEAF_WIDTH*entry+:LEAF_WIDTH] = bank1_reg;
    end
  endgenerate

  // READ BACK
  wire [ TREES*NODES*NODE_WIDTH-1:0] node_bank = cfg_bank ? m_node1 : m_node0;
  wire [TREES*LEAVES*LEAF_WIDTH-1:0] leaf_bank = cfg_bank ? m_leaf1 : m_leaf0;
  reg  [             DATA_WIDTH-1:0] read_data;

  always @* begin
    read_data = {DATA_WIDTH{1'b0}};
    if (node_hit) read_data[NODE_WIDTH-1:0] = node_bank[NODE_WIDTH*node_index+:NODE_WIDTH];
    if (leaf_hit) read_data[LEAF_WIDTH-1:0] = leaf_bank[LEAF_WIDTH*leaf_index+:LEAF_WIDTH];
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit   <= 1'b0;
      cfg_rdata <= {DATA_WIDTH{1'b0}};
    end else begin
      cfg_hit   <= cfg_valid && (node_hit || leaf_hit);
      cfg_rdata <= cfg_valid && !cfg_write ? read_data : {DATA_WIDTH{1'b0}};
    end
  end

endmodule
