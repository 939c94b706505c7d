// Word side band of the accumulator: sort masks, unclustered energy and word fields up to the bank update.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_word #(
    parameter CELLS = `ABD_RECORDS_PER_CYCLE,
    parameter UPDATE_DELAY = 9,  // cycles from the released word to the bank update
    parameter TAG_COPIES = 4
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  s_clu_valid,
    input  wire [            `ABD_SEQ_WIDTH-1:0] s_clu_seq,
    input  wire [                     CELLS-1:0] s_clu_cell_valid,
    input  wire [     CELLS*`ABD_CELL_WIDTH-1:0] s_clu_cell,
    input  wire [                     CELLS-1:0] s_clu_cell_clustered,
    input  wire [                     CELLS-1:0] s_clu_cell_shared,
    input  wire [                           6:0] s_clu_floor,
    input  wire                                  s_clu_event_end,
    input  wire [            `ABD_SEQ_WIDTH-1:0] s_clu_event_seq,
    input  wire [        `ABD_EVENT_E_WIDTH-1:0] s_clu_dropped_energy,
    input  wire                                  s_clu_q_cap,
    output wire [                     CELLS-1:0] sort_valid,
    output wire [                     CELLS-1:0] second_sort_valid,
    output wire                                  word_valid,
    output wire [            `ABD_SEQ_WIDTH-1:0] word_seq,
    output wire [                           6:0] word_floor,
    output wire [     `ABD_ENERGY_WIDTH+4:0]     word_unclustered,
    output wire                                  end_valid,
    output wire [            `ABD_SEQ_WIDTH-1:0] end_seq,
    output wire [        `ABD_EVENT_E_WIDTH-1:0] end_dropped_energy,
    output wire                                  end_q_cap,
    output wire [TAG_COPIES*`ABD_ACC_TAG_WIDTH-1:0] bank_tag  // the word's tag, one copy per eight banks
);

  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam E_WIDTH = `ABD_EVENT_E_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam TAG_WIDTH = `ABD_ACC_TAG_WIDTH;
  localparam TREE_LEVELS = $clog2(CELLS);

  genvar position;
  genvar level;

  // SORT MASKS
  // The primary and the secondary parts of the clustered cells
  assign sort_valid = {CELLS{s_clu_valid}} & s_clu_cell_valid & s_clu_cell_clustered;
  assign second_sort_valid = sort_valid & s_clu_cell_shared;

  // UNCLUSTERED ENERGY
  // One adder level per stage, then a delay to meet the word at the bank update. Level l starts
  // at node 2*CELLS - 2*(CELLS >> l) of the chain.
  localparam SUM_WIDTH = ENERGY_WIDTH + 5;

  wire [(2*CELLS-1)*SUM_WIDTH-1:0] tree_chain;

  generate
    for (position = 0; position < CELLS; position = position + 1) begin : g_tree_input
      wire [`ABD_CELL_WIDTH-1:0] record = s_clu_cell[position*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      wire [ENERGY_WIDTH-1:0] energy = record[`ABD_CELL_ENERGY];
      wire unclustered = s_clu_valid && s_clu_cell_valid[position] && !s_clu_cell_clustered[position];

      assign tree_chain[position*SUM_WIDTH+:SUM_WIDTH] = unclustered ? {5'd0, energy} : {SUM_WIDTH{1'b0}};
    end

    for (level = 0; level < TREE_LEVELS; level = level + 1) begin : g_tree_level
      localparam NODES = CELLS >> (level + 1);
      localparam IN = 2 * CELLS - 2 * (CELLS >> level);
      localparam OUT = 2 * CELLS - 2 * (CELLS >> (level + 1));

      for (position = 0; position < NODES; position = position + 1) begin : g_node
        reg [SUM_WIDTH-1:0] node_reg;

        always @(posedge clk) begin
          node_reg <= tree_chain[(IN+2*position)*SUM_WIDTH+:SUM_WIDTH] +
              tree_chain[(IN+2*position+1)*SUM_WIDTH+:SUM_WIDTH];
        end

        assign tree_chain[(OUT+position)*SUM_WIDTH+:SUM_WIDTH] = node_reg;
      end
    end
  endgenerate

  // WORD SIDE BAND
  localparam SIDE_WIDTH = SEQ_WIDTH + 7 + SEQ_WIDTH + E_WIDTH + 1;

  reg [UPDATE_DELAY-1:0] word_valid_reg;
  reg [UPDATE_DELAY-1:0] end_valid_reg;
  reg [UPDATE_DELAY*SIDE_WIDTH-1:0] side_reg;
  reg [(UPDATE_DELAY-TREE_LEVELS)*(ENERGY_WIDTH+5)-1:0] unclustered_delay_reg;

  always @(posedge clk) begin
    if (rst) begin
      word_valid_reg <= {UPDATE_DELAY{1'b0}};
      end_valid_reg  <= {UPDATE_DELAY{1'b0}};
    end else begin
      word_valid_reg <= {word_valid_reg[UPDATE_DELAY-2:0], s_clu_valid};
      end_valid_reg  <= {end_valid_reg[UPDATE_DELAY-2:0], s_clu_event_end};
    end
  end

  always @(posedge clk) begin
    side_reg <= {
      side_reg[(UPDATE_DELAY-1)*SIDE_WIDTH-1:0],
      s_clu_seq,
      s_clu_floor,
      s_clu_event_seq,
      s_clu_dropped_energy,
      s_clu_q_cap
    };
    unclustered_delay_reg <= {
      unclustered_delay_reg[(UPDATE_DELAY-TREE_LEVELS-1)*(ENERGY_WIDTH+5)-1:0],
      tree_chain[(2*CELLS-2)*SUM_WIDTH+:SUM_WIDTH]
    };
  end

  wire [SIDE_WIDTH-1:0] side = side_reg[(UPDATE_DELAY-1)*SIDE_WIDTH+:SIDE_WIDTH];

  assign word_valid = word_valid_reg[UPDATE_DELAY-1];
  assign end_valid = end_valid_reg[UPDATE_DELAY-1];
  assign word_seq = side[SIDE_WIDTH-1-:SEQ_WIDTH];
  assign word_floor = side[SIDE_WIDTH-SEQ_WIDTH-1-:7];
  assign end_seq = side[E_WIDTH+1+:SEQ_WIDTH];
  assign end_dropped_energy = side[1+:E_WIDTH];
  assign end_q_cap = side[0];
  assign word_unclustered =
      unclustered_delay_reg[(UPDATE_DELAY-TREE_LEVELS-1)*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5];

  // BANK TAG COPIES
  // Every eight banks take their own copy of the word's tag, because one register cannot reach
  // the kept banks in a cycle. The copies load with the last side band stage, so they add no
  // latency.

  // The tag of the word in the stage before the last
  wire [TAG_WIDTH-1:0] tag_before = side_reg[(UPDATE_DELAY-1)*SIDE_WIDTH-SEQ_WIDTH+:TAG_WIDTH];

  (* keep *) reg [TAG_COPIES*TAG_WIDTH-1:0] bank_tag_copy_reg;

  (* keep *)
  always @(posedge clk) begin
    bank_tag_copy_reg <= {TAG_COPIES{tag_before}};
  end

  assign bank_tag = bank_tag_copy_reg;

endmodule
