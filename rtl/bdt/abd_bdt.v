// Boosted-tree score of four clusters per cycle at fixed latency.
`include "abd_ctp_defs.vh"
`include "bdt/abd_bdt_defs.vh"

module abd_bdt #(
    parameter LANES = 4,
    parameter TREES = `ABD_BDT_TREES
) (
    input  wire                            clk,
    input  wire                            rst,
    // event epochs
    input  wire                            s_sch_valid,
    input  wire                            s_sch_first,
    input  wire [      `ABD_SEQ_WIDTH-1:0] s_sch_seq,
    input  wire                            s_sch_epoch,
    // clusters with properties
    input  wire                            s_prp_valid,
    input  wire [      `ABD_SEQ_WIDTH-1:0] s_prp_seq,
    input  wire [  `ABD_SEED_ID_WIDTH-1:0] s_prp_base_id,
    input  wire [               LANES-1:0] s_prp_lane_valid,
    input  wire [LANES*`ABD_OUT_WIDTH-1:0] s_prp_record,
    input  wire                            s_prp_event_end,
    input  wire [      `ABD_SEQ_WIDTH-1:0] s_prp_event_seq,
    input  wire [                     7:0] s_prp_cluster_count,
    input  wire [  `ABD_EVENT_E_WIDTH-1:0] s_prp_unclustered,
    input  wire [     `ABD_FLAG_WIDTH-1:0] s_prp_event_flags,
    // configuration
    input  wire [       `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [       `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input  wire                            cfg_valid,
    input  wire                            cfg_write,
    input  wire [ `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire [      `ABD_CFG_WDATA_BDT] cfg_wdata,
    input  wire                            cfg_bank,
    input  wire                            cfg_copy,
    output wire [ `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output wire                            cfg_hit,
    // scored clusters
    output wire                            m_bdt_valid,
    output wire [      `ABD_SEQ_WIDTH-1:0] m_bdt_seq,
    output wire [  `ABD_SEED_ID_WIDTH-1:0] m_bdt_base_id,
    output wire [               LANES-1:0] m_bdt_lane_valid,
    output wire [LANES*`ABD_OUT_WIDTH-1:0] m_bdt_record,
    output wire                            m_bdt_event_end,
    output wire [      `ABD_SEQ_WIDTH-1:0] m_bdt_event_seq,
    output wire [                     7:0] m_bdt_cluster_count,
    output wire [  `ABD_EVENT_E_WIDTH-1:0] m_bdt_unclustered,
    output wire [     `ABD_FLAG_WIDTH-1:0] m_bdt_event_flags
);

  localparam LATENCY = `ABD_BDT_LATENCY;
  localparam NODES = `ABD_BDT_NODES;
  localparam LEAVES = `ABD_BDT_LEAVES;
  localparam NODE_WIDTH = `ABD_BDT_NODE_WIDTH;
  localparam LEAF_WIDTH = `ABD_BDT_LEAF_WIDTH;
  localparam FEATURE_BITS = `ABD_BDT_FEATURES * `ABD_BDT_FEATURE_WIDTH;
  localparam RECORD_WIDTH = `ABD_OUT_WIDTH;
  localparam RECORDS_WIDTH = LANES * RECORD_WIDTH;
  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam COUNT_WIDTH = 6;
  localparam EVENT_WIDTH = `ABD_SEQ_WIDTH + 8 + `ABD_EVENT_E_WIDTH + `ABD_FLAG_WIDTH;
  localparam SCORE_LOW = 64;  // low bit of the score field, lane 1
  localparam LEVELS = 4;  // stages 1 to 4 hold the tree levels, 5 and 6 the sum
  localparam NODE_BITS = TREES * NODES * NODE_WIDTH;
  localparam LEAF_BITS = TREES * LEAVES * LEAF_WIDTH;

  // SIZE CHECK
  // A size the register map cannot address instantiates a module that does not exist, which
  // stops elaboration.
  generate
    if (LANES < 1 || TREES < 1 || TREES > `ABD_BDT_TREES) begin : g_size_check
      abd_bdt_size_not_supported u_stop ();
    end
  endgenerate

  // EPOCH BY SEQ
  // An event's clusters are all scored before the first word of the event four slots later, even
  // at P = 6 and L = 126, so four entries indexed by seq mod 4 are enough.
  localparam EPOCH_SLOTS = 4;

  reg [EPOCH_SLOTS-1:0] epoch_table_reg;

  always @(posedge clk) begin
    if (rst) epoch_table_reg <= {EPOCH_SLOTS{1'b0}};
    else if (s_sch_valid && s_sch_first) epoch_table_reg[s_sch_seq[1:0]] <= s_sch_epoch;
  end

  wire input_epoch = epoch_table_reg[s_prp_seq[1:0]];
  wire [COUNT_WIDTH-1:0] input_count = input_epoch ? cfg_scalars1[`ABD_CS_TREE_COUNT] :
                                                     cfg_scalars0[`ABD_CS_TREE_COUNT];

  // BUS PIPELINE
  // Bit groups of stage k sit at index k-1 of each packed line.
  reg [LATENCY-1:0] valid_pipe_reg;
  reg [LANES*LATENCY-1:0] lane_pipe_reg;
  reg [SEQ_WIDTH*LATENCY-1:0] seq_pipe_reg;
  reg [ID_WIDTH*LATENCY-1:0] base_id_pipe_reg;
  reg [RECORDS_WIDTH*(LATENCY-1)-1:0] record_pipe_reg;
  reg [LEVELS-2:0] epoch_pipe_reg;
  reg [COUNT_WIDTH*(LEVELS-1)-1:0] count_pipe_reg;
  reg [LATENCY-1:0] end_pipe_reg;
  reg [EVENT_WIDTH*LATENCY-1:0] event_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
      lane_pipe_reg  <= {LANES * LATENCY{1'b0}};
      end_pipe_reg   <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], s_prp_valid};
      lane_pipe_reg <= {
        lane_pipe_reg[LANES*(LATENCY-1)-1:0], s_prp_valid ? s_prp_lane_valid : {LANES{1'b0}}
      };
      end_pipe_reg <= {end_pipe_reg[LATENCY-2:0], s_prp_event_end};
    end
  end

  always @(posedge clk) begin
    seq_pipe_reg <= {seq_pipe_reg[SEQ_WIDTH*(LATENCY-1)-1:0], s_prp_seq};
    base_id_pipe_reg <= {base_id_pipe_reg[ID_WIDTH*(LATENCY-1)-1:0], s_prp_base_id};
    record_pipe_reg <= {record_pipe_reg[RECORDS_WIDTH*(LATENCY-2)-1:0], s_prp_record};
    epoch_pipe_reg <= {epoch_pipe_reg[LEVELS-3:0], input_epoch};
    count_pipe_reg <= {count_pipe_reg[COUNT_WIDTH*(LEVELS-2)-1:0], input_count};
    event_pipe_reg <= {
      event_pipe_reg[EVENT_WIDTH*(LATENCY-1)-1:0],
      s_prp_event_seq,
      s_prp_cluster_count,
      s_prp_unclustered,
      s_prp_event_flags
    };
  end

  // FEATURES
  // Features 0 to 8 are record fields as sent, 9 to 11 are derived here.
  function [FEATURE_BITS-1:0] features_of;
    input [RECORD_WIDTH-1:0] record;
    reg [`ABD_LAYER_WIDTH:0] difference;
    reg [`ABD_LAYER_WIDTH-1:0] spread;
    reg [15:0] energy;
    reg unused_fields;
    begin
      unused_fields = ^{record[207:192], record[143:140], record[79:48]};

      // Layer spread, 0 when the last layer is below the first
      difference = {1'b0, record[`ABD_REC_LAST_LAYER]} - {1'b0, record[`ABD_REC_FIRST_LAYER]};
      spread = difference[`ABD_LAYER_WIDTH] ? {`ABD_LAYER_WIDTH{1'b0}}
                                            : difference[`ABD_LAYER_WIDTH-1:0];
      energy = |record[31:16] ? 16'hFFFF : record[15:0];
      features_of = {
        {{(16 - `ABD_LAYER_WIDTH) {1'b0}}, spread},
        record[`ABD_REC_COUNT],
        energy,
        record[`ABD_REC_WIDTH_LAYER],
        record[`ABD_REC_WIDTH_PHI],
        record[`ABD_REC_WIDTH_ROW],
        record[`ABD_REC_FRAC2],
        record[`ABD_REC_FRAC1],
        record[`ABD_REC_FRAC0],
        record[`ABD_REC_MEAN_LAYER],
        record[`ABD_REC_MEAN_PHI],
        record[`ABD_REC_MEAN_ROW]
      };
    end
  endfunction

  // TABLES
  wire [NODE_BITS-1:0] node0;
  wire [NODE_BITS-1:0] node1;
  wire [LEAF_BITS-1:0] leaf0;
  wire [LEAF_BITS-1:0] leaf1;

  abd_bdt_tables #(
      .TREES(TREES)
  ) u_tables (
      .clk(clk),
      .rst(rst),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .cfg_rdata(cfg_rdata),
      .cfg_hit(cfg_hit),
      .m_node0(node0),
      .m_node1(node1),
      .m_leaf0(leaf0),
      .m_leaf1(leaf1)
  );

  // Each level reads the bank of the event it holds, so two epochs can meet in the pipeline
  wire [COUNT_WIDTH-1:0] level3_count = count_pipe_reg[COUNT_WIDTH*2+:COUNT_WIDTH];
  wire [TREES*NODE_WIDTH-1:0] level0_nodes;
  wire [TREES*2*NODE_WIDTH-1:0] level1_nodes;
  wire [TREES*4*NODE_WIDTH-1:0] level2_nodes;
  wire [TREES*8*NODE_WIDTH-1:0] level3_nodes;
  wire [LEAF_BITS-1:0] leaves_used = epoch_pipe_reg[2] ? leaf1 : leaf0;
  genvar bank_tree;

  generate
    for (bank_tree = 0; bank_tree < TREES; bank_tree = bank_tree + 1) begin : g_bank
      localparam BASE = NODE_WIDTH * NODES * bank_tree;

      assign level0_nodes[NODE_WIDTH*bank_tree+:NODE_WIDTH] =
          input_epoch ? node1[BASE+:NODE_WIDTH] : node0[BASE+:NODE_WIDTH];
      assign level1_nodes[2*NODE_WIDTH*bank_tree+:2*NODE_WIDTH] =
          epoch_pipe_reg[0] ? node1[BASE+NODE_WIDTH+:2*NODE_WIDTH] :
                              node0[BASE+NODE_WIDTH+:2*NODE_WIDTH];
      assign level2_nodes[4*NODE_WIDTH*bank_tree+:4*NODE_WIDTH] =
          epoch_pipe_reg[1] ? node1[BASE+3*NODE_WIDTH+:4*NODE_WIDTH] :
                              node0[BASE+3*NODE_WIDTH+:4*NODE_WIDTH];
      assign level3_nodes[8*NODE_WIDTH*bank_tree+:8*NODE_WIDTH] =
          epoch_pipe_reg[2] ? node1[BASE+7*NODE_WIDTH+:8*NODE_WIDTH] :
                              node0[BASE+7*NODE_WIDTH+:8*NODE_WIDTH];
    end
  endgenerate

  // TREES AND SUMS
  genvar lane;
  genvar tree;
  reg [RECORDS_WIDTH-1:0] record_out_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [FEATURE_BITS-1:0] features0 = features_of(
          s_prp_record[RECORD_WIDTH*lane+:RECORD_WIDTH]
      );
      wire [FEATURE_BITS-1:0] features1 = features_of(
          record_pipe_reg[RECORDS_WIDTH*0+RECORD_WIDTH*lane+:RECORD_WIDTH]
      );
      wire [FEATURE_BITS-1:0] features2 = features_of(
          record_pipe_reg[RECORDS_WIDTH*1+RECORD_WIDTH*lane+:RECORD_WIDTH]
      );
      wire [FEATURE_BITS-1:0] features3 = features_of(
          record_pipe_reg[RECORDS_WIDTH*2+RECORD_WIDTH*lane+:RECORD_WIDTH]
      );
      wire [TREES*LEAF_WIDTH-1:0] leaves;
      wire [`ABD_BDT_SCORE_WIDTH-1:0] score;

      for (tree = 0; tree < TREES; tree = tree + 1) begin : g_tree
        abd_bdt_tree u_tree (
            .clk(clk),
            .features0(features0),
            .features1(features1),
            .features2(features2),
            .features3(features3),
            .level0(level0_nodes[NODE_WIDTH*tree+:NODE_WIDTH]),
            .level1(level1_nodes[2*NODE_WIDTH*tree+:2*NODE_WIDTH]),
            .level2(level2_nodes[4*NODE_WIDTH*tree+:4*NODE_WIDTH]),
            .level3(level3_nodes[8*NODE_WIDTH*tree+:8*NODE_WIDTH]),
            .leaves(leaves_used[LEAVES*LEAF_WIDTH*tree+:LEAVES*LEAF_WIDTH]),
            .enable(level3_count > tree),
            .leaf_reg(leaves[LEAF_WIDTH*tree+:LEAF_WIDTH])
        );
      end

      abd_bdt_sum #(
          .TREES(TREES)
      ) u_sum (
          .clk(clk),
          .leaves(leaves),
          .score(score)
      );

      // A lane without a cluster passes its record unchanged
      wire [RECORD_WIDTH-1:0] record5 = record_pipe_reg[RECORDS_WIDTH*4+RECORD_WIDTH*lane+:RECORD_WIDTH];
      wire lane_valid5 = lane_pipe_reg[LANES*4+lane];

      always @(posedge clk) begin
        record_out_reg[RECORD_WIDTH*lane+:RECORD_WIDTH] <= record5;
        if (lane_valid5) record_out_reg[RECORD_WIDTH*lane+SCORE_LOW+:`ABD_BDT_SCORE_WIDTH] <= score;
      end
    end
  endgenerate

  // OUTPUTS
  assign m_bdt_valid = valid_pipe_reg[LATENCY-1];
  assign m_bdt_seq = seq_pipe_reg[SEQ_WIDTH*(LATENCY-1)+:SEQ_WIDTH];
  assign m_bdt_base_id = base_id_pipe_reg[ID_WIDTH*(LATENCY-1)+:ID_WIDTH];
  assign m_bdt_lane_valid = lane_pipe_reg[LANES*(LATENCY-1)+:LANES];
  assign m_bdt_record = record_out_reg;
  assign m_bdt_event_end = end_pipe_reg[LATENCY-1];
  assign {m_bdt_event_seq, m_bdt_cluster_count, m_bdt_unclustered, m_bdt_event_flags} =
      event_pipe_reg[EVENT_WIDTH*(LATENCY-1)+:EVENT_WIDTH];

  // Only TREE_COUNT is read from the scalars, and only seq mod 4 from the schedule
  wire unused_inputs = ^{cfg_scalars0, cfg_scalars1, s_sch_seq};

endmodule
