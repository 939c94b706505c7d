module abd_bdt_checker #(
    parameter int LATENCY = 6,
    parameter int LANES = 4
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           s_prp_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]      s_prp_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0]  s_prp_base_id,
    input logic [LANES-1:0]               s_prp_lane_valid,
    input logic [LANES*`ABD_OUT_WIDTH-1:0] s_prp_record,
    input logic                           s_prp_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]      s_prp_event_seq,
    input logic [7:0]                     s_prp_cluster_count,
    input logic [`ABD_EVENT_E_WIDTH-1:0]  s_prp_unclustered,
    input logic [`ABD_FLAG_WIDTH-1:0]     s_prp_event_flags,
    input logic [5:0]                     input_count,
    input logic                           cfg_valid,
    input logic                           cfg_write,
    input logic [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input logic [3:0]                     cfg_feature,   // cfg_wdata[19:16]
    input logic                           cfg_copy,
    input logic [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input logic                           cfg_hit,
    input logic                           m_bdt_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]      m_bdt_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0]  m_bdt_base_id,
    input logic [LANES-1:0]               m_bdt_lane_valid,
    input logic [LANES*`ABD_OUT_WIDTH-1:0] m_bdt_record,
    input logic                           m_bdt_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]      m_bdt_event_seq,
    input logic [7:0]                     m_bdt_cluster_count,
    input logic [`ABD_EVENT_E_WIDTH-1:0]  m_bdt_unclustered,
    input logic [`ABD_FLAG_WIDTH-1:0]     m_bdt_event_flags
);

  // FIXED LATENCY
  // The whole bus is compared with its input LATENCY cycles earlier, so order is kept as well.
  typedef struct packed {
    logic                          valid;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [LANES-1:0]              lane_valid;
    logic [LANES*`ABD_OUT_WIDTH-1:0] record;
    logic [5:0]                    count;
    logic                          event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     event_seq;
    logic [7:0]                    cluster_count;
    logic [`ABD_EVENT_E_WIDTH-1:0] unclustered;
    logic [`ABD_FLAG_WIDTH-1:0]    event_flags;
  } transfer_t;

  transfer_t          delay_reg[LATENCY];
  logic [LATENCY-1:0] clean_reg;   // bit k: no reset in the last k+1 cycles

  always_ff @(posedge clk) begin
    clean_reg <= rst ? '0 : {clean_reg[LATENCY-2:0], 1'b1};
    delay_reg[0] <= '{s_prp_valid, s_prp_seq, s_prp_base_id, s_prp_valid ? s_prp_lane_valid : '0,
                      s_prp_record, input_count, s_prp_event_end, s_prp_event_seq,
                      s_prp_cluster_count, s_prp_unclustered, s_prp_event_flags};
    for (int stage = 1; stage < LATENCY; stage++) delay_reg[stage] <= delay_reg[stage-1];
  end

  transfer_t delayed;
  assign delayed = delay_reg[LATENCY-1];

  // Every record bit except the score of a valid lane
  logic [LANES*`ABD_OUT_WIDTH-1:0] kept_mask;

  always_comb begin
    kept_mask = '1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (delayed.lane_valid[lane]) kept_mask[lane*`ABD_OUT_WIDTH+64+:16] = '0;
    end
  end

  group_latency_fixed :
  assert property (@(posedge clk) disable iff (rst)
    clean_reg[LATENCY-1] |-> m_bdt_valid == delayed.valid);

  event_end_latency_fixed :
  assert property (@(posedge clk) disable iff (rst)
    clean_reg[LATENCY-1] |-> m_bdt_event_end == delayed.event_end);

  group_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_bdt_valid |-> m_bdt_seq == delayed.seq && m_bdt_base_id == delayed.base_id &&
      m_bdt_lane_valid == delayed.lane_valid);

  records_kept_but_for_score :
  assert property (@(posedge clk) disable iff (rst)
    m_bdt_valid |-> (m_bdt_record & kept_mask) == (delayed.record & kept_mask));

  no_trees_no_score :
  assert property (@(posedge clk) disable iff (rst)
    m_bdt_valid && delayed.count == 6'd0 |->
      (m_bdt_record & ~kept_mask) == '0);

  event_end_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_bdt_event_end |-> m_bdt_event_seq == delayed.event_seq &&
      m_bdt_cluster_count == delayed.cluster_count && m_bdt_unclustered == delayed.unclustered &&
      m_bdt_event_flags == delayed.event_flags);

  nothing_out_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !clean_reg[LATENCY-1] |-> !m_bdt_valid && !m_bdt_event_end);

  tree_count_in_range :
  assert property (@(posedge clk) disable iff (rst) s_prp_valid |-> input_count <= 6'd32);

  // CONFIGURATION PORT
  logic [`ABD_CFG_ADDR_WIDTH-1:0] tree_offset;
  logic                           node_address;
  logic                           read_reg;

  assign tree_offset = cfg_addr - `ABD_ADDR_TREE_BASE;
  assign node_address = tree_offset < 14'h0400 && tree_offset[4:0] < 5'd15;

  always_ff @(posedge clk) read_reg <= !rst && cfg_valid && !cfg_write;

  // The register file refuses a feature above 11, so none may arrive here
  node_feature_in_range :
  assert property (@(posedge clk) disable iff (rst)
    cfg_valid && cfg_write && node_address |-> cfg_feature <= 4'd11);

  no_write_beside_copy :
  assert property (@(posedge clk) disable iff (rst) cfg_copy |-> !(cfg_valid && cfg_write));

  hit_answers_an_access :
  assert property (@(posedge clk) disable iff (rst) cfg_hit |-> $past(cfg_valid));

  read_data_only_for_reads :
  assert property (@(posedge clk) disable iff (rst) !read_reg |-> cfg_rdata == '0);

  // COVER POINTS
  logic score_max;
  logic score_min;
  logic zero_energy;

  always_comb begin
    score_max   = 1'b0;
    score_min   = 1'b0;
    zero_energy = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (m_bdt_lane_valid[lane] && m_bdt_record[lane*`ABD_OUT_WIDTH+64+:16] == 16'h7FFF)
        score_max = 1'b1;
      if (m_bdt_lane_valid[lane] && m_bdt_record[lane*`ABD_OUT_WIDTH+64+:16] == 16'h8000)
        score_min = 1'b1;
      if (s_prp_lane_valid[lane] && s_prp_record[lane*`ABD_OUT_WIDTH+:32] == 32'd0)
        zero_energy = 1'b1;
    end
  end

  cover_score_max :
  cover property (@(posedge clk) disable iff (rst) m_bdt_valid && score_max);

  cover_score_min :
  cover property (@(posedge clk) disable iff (rst) m_bdt_valid && score_min);

  cover_zero_energy_cluster :
  cover property (@(posedge clk) disable iff (rst) s_prp_valid && zero_energy);

  cover_all_trees :
  cover property (@(posedge clk) disable iff (rst) s_prp_valid && input_count == 6'd32);

  cover_table_write_in_traffic :
  cover property (@(posedge clk) disable iff (rst) cfg_valid && cfg_write && s_prp_valid);

endmodule

bind abd_bdt abd_bdt_checker #(
    .LATENCY(LATENCY),
    .LANES  (LANES)
) u_checker (
    .clk(clk),
    .rst(rst),
    .s_prp_valid(s_prp_valid),
    .s_prp_seq(s_prp_seq),
    .s_prp_base_id(s_prp_base_id),
    .s_prp_lane_valid(s_prp_lane_valid),
    .s_prp_record(s_prp_record),
    .s_prp_event_end(s_prp_event_end),
    .s_prp_event_seq(s_prp_event_seq),
    .s_prp_cluster_count(s_prp_cluster_count),
    .s_prp_unclustered(s_prp_unclustered),
    .s_prp_event_flags(s_prp_event_flags),
    .input_count(input_count),
    .cfg_valid(cfg_valid),
    .cfg_write(cfg_write),
    .cfg_addr(cfg_addr),
    .cfg_feature(cfg_wdata[19:16]),
    .cfg_copy(cfg_copy),
    .cfg_rdata(cfg_rdata),
    .cfg_hit(cfg_hit),
    .m_bdt_valid(m_bdt_valid),
    .m_bdt_seq(m_bdt_seq),
    .m_bdt_base_id(m_bdt_base_id),
    .m_bdt_lane_valid(m_bdt_lane_valid),
    .m_bdt_record(m_bdt_record),
    .m_bdt_event_end(m_bdt_event_end),
    .m_bdt_event_seq(m_bdt_event_seq),
    .m_bdt_cluster_count(m_bdt_cluster_count),
    .m_bdt_unclustered(m_bdt_unclustered),
    .m_bdt_event_flags(m_bdt_event_flags)
);
