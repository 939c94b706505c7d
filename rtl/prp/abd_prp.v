// Cluster property calculator, four clusters per cycle at fixed latency.
`include "abd_ctp_defs.vh"

module abd_prp #(
    parameter LANES       = 4,
    parameter COORDINATES = 3,  // row, phi and layer
    parameter REGIONS     = 3
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             s_acc_valid,
    input  wire [       `ABD_SEQ_WIDTH-1:0] s_acc_seq,
    input  wire [   `ABD_SEED_ID_WIDTH-1:0] s_acc_base_id,
    input  wire [                LANES-1:0] s_acc_lane_valid,
    input  wire [LANES*`ABD_CSUM_WIDTH-1:0] s_acc_csum,
    input  wire                             s_acc_event_end,
    input  wire [       `ABD_SEQ_WIDTH-1:0] s_acc_event_seq,
    input  wire [                      7:0] s_acc_cluster_count,
    input  wire [   `ABD_EVENT_E_WIDTH-1:0] s_acc_unclustered,
    input  wire [      `ABD_FLAG_WIDTH-1:0] s_acc_event_flags,
    output wire                             m_prp_valid,
    output wire [       `ABD_SEQ_WIDTH-1:0] m_prp_seq,
    output wire [   `ABD_SEED_ID_WIDTH-1:0] m_prp_base_id,
    output wire [                LANES-1:0] m_prp_lane_valid,
    output wire [ LANES*`ABD_OUT_WIDTH-1:0] m_prp_record,
    output wire                             m_prp_event_end,
    output wire [       `ABD_SEQ_WIDTH-1:0] m_prp_event_seq,
    output wire [                      7:0] m_prp_cluster_count,
    output wire [   `ABD_EVENT_E_WIDTH-1:0] m_prp_unclustered,
    output wire [      `ABD_FLAG_WIDTH-1:0] m_prp_event_flags
);

  localparam LATENCY = 13;  // s_acc_* to m_prp_*, in cycles
  localparam OUT_STAGE = LATENCY - 1;

  // SIZE CHECK
  // An unsupported size instantiates a module that does not exist, which stops elaboration.
  generate
    if (LANES < 1 || COORDINATES < 1 || COORDINATES > 3 || REGIONS < 1 || REGIONS > 3)
    begin : g_size_check
      abd_prp_size_not_supported u_stop ();
    end
  endgenerate

  // STAGE 0: INPUT REGISTERS
  reg                                 valid_pipe_reg     [0:OUT_STAGE];
  reg     [                LANES-1:0] lane_valid_pipe_reg[0:OUT_STAGE];
  reg     [       `ABD_SEQ_WIDTH-1:0] seq_pipe_reg       [0:OUT_STAGE];
  reg     [   `ABD_SEED_ID_WIDTH-1:0] base_id_pipe_reg   [0:OUT_STAGE];
  reg     [LANES*`ABD_CSUM_WIDTH-1:0] csum_reg;
  integer                             stage;
  integer                             data_stage;
  integer                             id_lane;

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage <= OUT_STAGE; stage = stage + 1) begin
        valid_pipe_reg[stage]      <= 1'b0;
        lane_valid_pipe_reg[stage] <= {LANES{1'b0}};
      end
    end else begin
      valid_pipe_reg[0]      <= s_acc_valid;
      lane_valid_pipe_reg[0] <= s_acc_valid ? s_acc_lane_valid : {LANES{1'b0}};
      for (stage = 1; stage <= OUT_STAGE; stage = stage + 1) begin
        valid_pipe_reg[stage]      <= valid_pipe_reg[stage-1];
        lane_valid_pipe_reg[stage] <= lane_valid_pipe_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    csum_reg            <= s_acc_csum;
    seq_pipe_reg[0]     <= s_acc_seq;
    base_id_pipe_reg[0] <= s_acc_base_id;
    for (data_stage = 1; data_stage <= OUT_STAGE; data_stage = data_stage + 1) begin
      seq_pipe_reg[data_stage]     <= seq_pipe_reg[data_stage-1];
      base_id_pipe_reg[data_stage] <= base_id_pipe_reg[data_stage-1];
    end
  end

  // EVENT END
  // The event fields travel down the pipeline beside the end marker. Event ends can then come on
  // any cycle, back to back or beside another event's clusters, and leave in the order they came.
  localparam EVENT_WIDTH = `ABD_SEQ_WIDTH + 8 + `ABD_EVENT_E_WIDTH + `ABD_FLAG_WIDTH;

  reg     [    OUT_STAGE:0] event_end_pipe_reg;
  reg     [EVENT_WIDTH-1:0] event_pipe_reg     [0:OUT_STAGE];
  wire    [EVENT_WIDTH-1:0] event_in;
  integer                   event_stage;

  assign event_in = {s_acc_event_seq, s_acc_cluster_count, s_acc_unclustered, s_acc_event_flags};

  always @(posedge clk) begin
    if (rst) begin
      event_end_pipe_reg <= {(OUT_STAGE + 1) {1'b0}};
    end else begin
      event_end_pipe_reg <= {event_end_pipe_reg[OUT_STAGE-1:0], s_acc_event_end};
    end
  end

  // Stage 0 loads only on an event end to keep the rest of the line quiet between ends
  always @(posedge clk) begin
    if (s_acc_event_end) event_pipe_reg[0] <= event_in;
    for (event_stage = 1; event_stage <= OUT_STAGE; event_stage = event_stage + 1) begin
      event_pipe_reg[event_stage] <= event_pipe_reg[event_stage-1];
    end
  end

  // PROPERTY LANES
  genvar lane;
  reg [`ABD_SEED_ID_WIDTH-1:0] lane_id_reg[0:LANES-1];

  always @(posedge clk) begin
    for (id_lane = 0; id_lane < LANES; id_lane = id_lane + 1) begin
      lane_id_reg[id_lane] <= base_id_pipe_reg[OUT_STAGE-1] + id_lane[`ABD_SEED_ID_WIDTH-1:0];
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [15:0] mean_row;
      wire [15:0] mean_phi;
      wire [15:0] mean_layer;
      wire [15:0] fraction0;
      wire [15:0] fraction1;
      wire [15:0] fraction2;
      wire [15:0] width_row;
      wire [15:0] width_phi;
      wire [15:0] width_layer;
      wire [`ABD_SUM_E_WIDTH-1:0] energy;
      wire [`ABD_CELL_COUNT_WIDTH-1:0] cell_count;
      wire [`ABD_LAYER_WIDTH-1:0] first_layer;
      wire [`ABD_LAYER_WIDTH-1:0] last_layer;
      wire [`ABD_SHARED_WIDTH-1:0] shared;
      wire [15:0] cluster_time;
      wire time_valid;

      abd_prp_lane #(
          .COORDINATES(COORDINATES),
          .REGIONS(REGIONS)
      ) u_lane (
          .clk(clk),
          .csum(csum_reg[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH]),
          .mean_row_reg(mean_row),
          .mean_phi_reg(mean_phi),
          .mean_layer_reg(mean_layer),
          .fraction0_reg(fraction0),
          .fraction1_reg(fraction1),
          .fraction2_reg(fraction2),
          .width_row(width_row),
          .width_phi(width_phi),
          .width_layer(width_layer),
          .energy(energy),
          .cell_count(cell_count),
          .first_layer(first_layer),
          .last_layer(last_layer),
          .shared(shared),
          .cluster_time_reg(cluster_time),
          .time_valid_reg(time_valid)
      );

      // RECORD
      wire [`ABD_OUT_WIDTH-1:0] record;

      assign record[`ABD_REC_VALID] = lane_valid_pipe_reg[OUT_STAGE][lane];
      assign record[`ABD_REC_ID] = lane_id_reg[lane];
      assign record[`ABD_REC_TIME_VALID] = time_valid;
      assign record[`ABD_REC_SHARED] = shared;
      assign record[`ABD_REC_COUNT] = {3'd0, cell_count};
      assign record[`ABD_REC_ENERGY] = {3'd0, energy};
      assign record[`ABD_REC_MEAN_ROW] = mean_row;
      assign record[`ABD_REC_MEAN_PHI] = mean_phi;
      assign record[`ABD_REC_MEAN_LAYER] = mean_layer;
      assign record[`ABD_REC_SCORE] = 16'd0;
      assign record[`ABD_REC_FRAC0] = fraction0;
      assign record[`ABD_REC_FRAC1] = fraction1;
      assign record[`ABD_REC_FRAC2] = fraction2;
      assign record[143:140] = 4'd0;
      assign record[`ABD_REC_FIRST_LAYER] = first_layer;
      assign record[`ABD_REC_LAST_LAYER] = last_layer;
      assign record[`ABD_REC_WIDTH_ROW] = width_row;
      assign record[`ABD_REC_WIDTH_PHI] = width_phi;
      assign record[`ABD_REC_WIDTH_LAYER] = width_layer;
      assign record[`ABD_REC_TIME] = cluster_time;

      assign m_prp_record[lane*`ABD_OUT_WIDTH+:`ABD_OUT_WIDTH] = record;
    end
  endgenerate

  // OUTPUTS
  assign m_prp_valid = valid_pipe_reg[OUT_STAGE];
  assign m_prp_seq = seq_pipe_reg[OUT_STAGE];
  assign m_prp_base_id = base_id_pipe_reg[OUT_STAGE];
  assign m_prp_lane_valid = lane_valid_pipe_reg[OUT_STAGE];
  assign m_prp_event_end = event_end_pipe_reg[OUT_STAGE];
  assign {m_prp_event_seq, m_prp_cluster_count, m_prp_unclustered, m_prp_event_flags} =
      event_pipe_reg[OUT_STAGE];

endmodule
