// Unpacker: row vote, per-cell calibration and weighting, tower partials and the event summary.
`include "abd_ctp_defs.vh"

module abd_unp #(
    parameter LANES  = `ABD_LANES,
    parameter LAYERS = `ABD_LAYERS,  // calibration table entries
    parameter ROWS   = `ABD_ROWS     // prescale table entries
) (
    input                                           clk,
    input                                           rst,
    input                                           s_lnk_valid,
    input      [         `ABD_WORD_INDEX_WIDTH-1:0] s_lnk_word,
    input                                           s_lnk_first,
    input                                           s_lnk_last,
    input      [                `ABD_SEQ_WIDTH-1:0] s_lnk_seq,
    input                                           s_lnk_epoch,
    input      [                  `ABD_P_WIDTH-1:0] s_lnk_p,
    input      [              `ABD_BUNCH_WIDTH-1:0] s_lnk_bunch,
    input      [              `ABD_ORBIT_WIDTH-1:0] s_lnk_orbit,
    input      [         LANES*`ABD_LANE_WIDTH-1:0] s_lnk_data,
    input      [                         LANES-1:0] s_lnk_lane_usable,
    input      [                         LANES-1:0] s_lnk_lane_tc,
    input      [                         LANES-1:0] s_lnk_lane_tower,
    input      [         `ABD_WORD_INDEX_WIDTH-1:0] s_lnk_tc_max,
    input      [                         LANES-1:0] s_lnk_lane_header_error,
    input      [                         LANES-1:0] s_lnk_lane_crc_error,
    input      [                         LANES-1:0] s_lnk_lane_align_error,
    input                                           cfg_valid,
    input                                           cfg_write,
    input      [           `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input      [                `ABD_CFG_WDATA_UNP] cfg_wdata,
    input                                           cfg_bank,
    input                                           cfg_copy,
    input                                           stat_clear,
    output     [           `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output                                          cfg_hit,
    input      [                 `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input      [                 `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output     [                         LANES-1:0] m_unp_lane_misaligned,
    output reg                                      m_unp_valid,
    output reg [         `ABD_WORD_INDEX_WIDTH-1:0] m_unp_word,
    output reg                                      m_unp_first,
    output reg                                      m_unp_last,
    output reg [                `ABD_SEQ_WIDTH-1:0] m_unp_seq,
    output reg                                      m_unp_epoch,
    output reg                                      m_unp_tc,
    output reg                                      m_unp_tc_end,
    output reg [                               6:0] m_unp_open_row,
    output reg [                               6:0] m_unp_open_next,
    output reg [                `ABD_ROW_WIDTH-1:0] m_unp_pair,
    output     [                       2*LANES-1:0] m_unp_cell_valid,
    output     [       2*LANES*`ABD_CELL_WIDTH-1:0] m_unp_cell,
    output     [        2*LANES*`ABD_TOA_WIDTH-1:0] m_unp_cell_toa,
    output     [                       2*LANES-1:0] m_unp_tower_valid,
    output     [2*LANES*`ABD_TOWER_INDEX_WIDTH-1:0] m_unp_tower_index,
    output     [                    2*LANES*16-1:0] m_unp_tower_energy,
    output reg                                      m_unp_event_valid,
    output reg [                `ABD_SEQ_WIDTH-1:0] m_unp_event_seq,
    output reg                                      m_unp_event_epoch,
    output reg [                  `ABD_P_WIDTH-1:0] m_unp_event_p,
    output reg [              `ABD_BUNCH_WIDTH-1:0] m_unp_event_bunch,
    output reg [              `ABD_ORBIT_WIDTH-1:0] m_unp_event_orbit,
    output reg [            `ABD_EVENT_E_WIDTH-1:0] m_unp_event_total,
    output reg [               `ABD_FLAG_WIDTH-1:0] m_unp_event_flags,
    output reg [                         LANES-1:0] m_unp_event_usable,
    output reg [                         LANES-1:0] m_unp_event_error_lanes
);

  localparam SLOTS = 2 * LANES;
  localparam GAIN_WIDTH = `ABD_GAIN_WIDTH;
  localparam REGION_WIDTH = `ABD_REGION_WIDTH;
  localparam WEIGHT_WIDTH = `ABD_TYPE_WEIGHT_WIDTH;
  localparam PRESCALE_WIDTH = `ABD_PRESCALE_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam RAW_WIDTH = `ABD_RAW_ENERGY_WIDTH;
  localparam CALIBRATED_WIDTH = RAW_WIDTH + GAIN_WIDTH - 8;  // E1, 14 bits
  localparam CELL_WIDTH = `ABD_CELL_WIDTH;
  localparam TOWER_INDEX_WIDTH = `ABD_TOWER_INDEX_WIDTH;
  localparam TOTAL_WIDTH = `ABD_EVENT_E_WIDTH;
  localparam [`ABD_LAYER_WIDTH-1:0] LAYER_END = LAYERS[`ABD_LAYER_WIDTH-1:0];
  localparam QUADS = SLOTS / 4;
  localparam QUAD_WIDTH = ENERGY_WIDTH + 2;  // sum of four cell energies
  localparam HALF_WIDTH = ENERGY_WIDTH + $clog2(SLOTS / 2);  // sum of half the slots
  localparam GROUPS = LANES / 4;  // time groups, three record lanes and a time lane each
  localparam TIME_BASE = 3 * GROUPS;  // first time lane
  localparam TOA_WIDTH = `ABD_TOA_WIDTH;
  localparam TOA_BITS = `ABD_TOA_FIELDS * TOA_WIDTH;  // ToA fields of a time word

  // SIZE CHECK
  // A size the slot layout cannot take names a missing module, which stops elaboration.
  generate
    if (LANES < 4 || (LANES & (LANES - 1)) != 0 || LANES > `ABD_LANES || LAYERS < 2 ||
        LAYERS > `ABD_LAYERS || ROWS < 2 || ROWS > `ABD_ROWS) begin : g_size_check
      abd_unp_size_not_supported u_size_check ();
    end
  endgenerate

  // TABLES AND CONFIGURATION
  wire [  LAYERS*GAIN_WIDTH-1:0] gain0;
  wire [  LAYERS*GAIN_WIDTH-1:0] gain1;
  wire [LAYERS*REGION_WIDTH-1:0] region0;
  wire [LAYERS*REGION_WIDTH-1:0] region1;
  wire [     4*WEIGHT_WIDTH-1:0] weight0;
  wire [     4*WEIGHT_WIDTH-1:0] weight1;
  wire [ROWS*PRESCALE_WIDTH-1:0] prescale0;
  wire [ROWS*PRESCALE_WIDTH-1:0] prescale1;
  wire [              SLOTS-1:0] vote_drop;
  wire [             GROUPS-1:0] time_fail;

  abd_unp_tables #(
      .LANES (LANES),
      .LAYERS(LAYERS),
      .ROWS  (ROWS)
  ) u_tables (
      .clk        (clk),
      .rst        (rst),
      .cfg_valid  (cfg_valid),
      .cfg_write  (cfg_write),
      .cfg_addr   (cfg_addr),
      .cfg_wdata  (cfg_wdata),
      .cfg_bank   (cfg_bank),
      .cfg_copy   (cfg_copy),
      .stat_clear (stat_clear),
      .cfg_rdata  (cfg_rdata),
      .cfg_hit    (cfg_hit),
      .s_drop     (vote_drop),
      .s_time_fail(time_fail),
      .m_gain0    (gain0),
      .m_gain1    (gain1),
      .m_region0  (region0),
      .m_region1  (region1),
      .m_weight0  (weight0),
      .m_weight1  (weight1),
      .m_prescale0(prescale0),
      .m_prescale1(prescale1)
  );

  wire [`ABD_CS_WIDTH-1:0] scalars = s_lnk_epoch ? cfg_scalars1 : cfg_scalars0;

  // TIME GROUPS
  wire [        LANES-1:0] time_lanes;
  wire [        LANES-1:0] vote_usable;
  wire [       GROUPS-1:0] timed2;

  abd_unp_time #(
      .LANES(LANES)
  ) u_time (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (s_lnk_valid),
      .s_first      (s_lnk_first),
      .s_index      (s_lnk_word[1:0]),
      .s_time_mode  (scalars[`ABD_CS_TIME_MODE]),
      .s_data       (s_lnk_data),
      .s_lane_usable(s_lnk_lane_usable),
      .s_lane_tc    (s_lnk_lane_tc),
      .s_usable     (vote_usable),
      .m_time_lanes (time_lanes),
      .m_fail       (time_fail),
      .m_timed      (timed2)
  );

  // ROW VOTE, STAGE 1
  wire                      vote_tc;
  wire                      vote_tc_end;
  wire [               6:0] vote_open_row;
  wire [               6:0] vote_open_next;
  wire [`ABD_ROW_WIDTH-1:0] vote_pair;
  wire [         SLOTS-1:0] vote_cell_valid;
  wire [         SLOTS-1:0] vote_tower_valid;

  abd_unp_vote #(
      .LANES (LANES),
      .LAYERS(LAYERS)
  ) u_vote (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (s_lnk_valid),
      .s_first      (s_lnk_first),
      .s_word       (s_lnk_word),
      .s_tc_max     (s_lnk_tc_max),
      .s_data       (s_lnk_data),
      .s_lane_usable(s_lnk_lane_usable),
      .s_lane_tc    (s_lnk_lane_tc),
      .s_lane_tower (s_lnk_lane_tower),
      .s_time_lanes (time_lanes),
      .s_rows       (scalars[`ABD_CS_ROWS]),
      .s_phi_bins   (scalars[`ABD_CS_PHI_BINS]),
      .m_misaligned (m_unp_lane_misaligned),
      .m_tc         (vote_tc),
      .m_tc_end     (vote_tc_end),
      .m_open_row   (vote_open_row),
      .m_open_next  (vote_open_next),
      .m_pair       (vote_pair),
      .m_cell_valid (vote_cell_valid),
      .m_tower_valid(vote_tower_valid),
      .m_drop       (vote_drop),
      .m_usable     (vote_usable)
  );

  // WORD PIPELINE
  reg                             valid1_reg;
  reg                             valid2_reg;
  reg                             valid3_reg;
  reg                             valid4_reg;
  reg                             first1_reg;
  reg                             first2_reg;
  reg                             first3_reg;
  reg                             first4_reg;
  reg                             last1_reg;
  reg                             last2_reg;
  reg                             last3_reg;
  reg                             last4_reg;
  reg                             tc2_reg;
  reg                             tc3_reg;
  reg                             tc4_reg;
  reg                             tc_end2_reg;
  reg                             tc_end3_reg;
  reg                             tc_end4_reg;
  reg [`ABD_WORD_INDEX_WIDTH-1:0] word1_reg;
  reg [`ABD_WORD_INDEX_WIDTH-1:0] word2_reg;
  reg [`ABD_WORD_INDEX_WIDTH-1:0] word3_reg;
  reg [`ABD_WORD_INDEX_WIDTH-1:0] word4_reg;
  reg [       `ABD_SEQ_WIDTH-1:0] seq1_reg;
  reg [       `ABD_SEQ_WIDTH-1:0] seq2_reg;
  reg [       `ABD_SEQ_WIDTH-1:0] seq3_reg;
  reg [       `ABD_SEQ_WIDTH-1:0] seq4_reg;
  reg                             epoch1_reg;
  reg                             epoch2_reg;
  reg                             epoch3_reg;
  reg                             epoch4_reg;
  reg [                      6:0] open_row2_reg;
  reg [                      6:0] open_row3_reg;
  reg [                      6:0] open_row4_reg;
  reg [                      6:0] open_next2_reg;
  reg [                      6:0] open_next3_reg;
  reg [                      6:0] open_next4_reg;
  reg [       `ABD_ROW_WIDTH-1:0] pair2_reg;
  reg [       `ABD_ROW_WIDTH-1:0] pair3_reg;
  reg [       `ABD_ROW_WIDTH-1:0] pair4_reg;
  reg [               GROUPS-1:0] timed3_reg;
  reg [               GROUPS-1:0] timed4_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid1_reg  <= 1'b0;
      valid2_reg  <= 1'b0;
      valid3_reg  <= 1'b0;
      valid4_reg  <= 1'b0;
      first1_reg  <= 1'b0;
      first2_reg  <= 1'b0;
      first3_reg  <= 1'b0;
      first4_reg  <= 1'b0;
      last1_reg   <= 1'b0;
      last2_reg   <= 1'b0;
      last3_reg   <= 1'b0;
      last4_reg   <= 1'b0;
      tc2_reg     <= 1'b0;
      tc3_reg     <= 1'b0;
      tc4_reg     <= 1'b0;
      tc_end2_reg <= 1'b0;
      tc_end3_reg <= 1'b0;
      tc_end4_reg <= 1'b0;
      timed3_reg  <= {GROUPS{1'b0}};
      timed4_reg  <= {GROUPS{1'b0}};
    end else begin
      valid1_reg  <= s_lnk_valid;
      valid2_reg  <= valid1_reg;
      valid3_reg  <= valid2_reg;
      valid4_reg  <= valid3_reg;
      first1_reg  <= s_lnk_valid && s_lnk_first;
      first2_reg  <= first1_reg;
      first3_reg  <= first2_reg;
      first4_reg  <= first3_reg;
      last1_reg   <= s_lnk_valid && s_lnk_last;
      last2_reg   <= last1_reg;
      last3_reg   <= last2_reg;
      last4_reg   <= last3_reg;
      tc2_reg     <= vote_tc;
      tc3_reg     <= tc2_reg;
      tc4_reg     <= tc3_reg;
      tc_end2_reg <= vote_tc_end;
      tc_end3_reg <= tc_end2_reg;
      tc_end4_reg <= tc_end3_reg;
      timed3_reg  <= timed2;
      timed4_reg  <= timed3_reg;
    end
  end

  always @(posedge clk) begin
    word1_reg      <= s_lnk_word;
    word2_reg      <= word1_reg;
    word3_reg      <= word2_reg;
    word4_reg      <= word3_reg;
    seq1_reg       <= s_lnk_seq;
    seq2_reg       <= seq1_reg;
    seq3_reg       <= seq2_reg;
    seq4_reg       <= seq3_reg;
    epoch1_reg     <= s_lnk_epoch;
    epoch2_reg     <= epoch1_reg;
    epoch3_reg     <= epoch2_reg;
    epoch4_reg     <= epoch3_reg;
    open_row2_reg  <= vote_open_row;
    open_row3_reg  <= open_row2_reg;
    open_row4_reg  <= open_row3_reg;
    open_next2_reg <= vote_open_next;
    open_next3_reg <= open_next2_reg;
    open_next4_reg <= open_next3_reg;
    pair2_reg      <= vote_pair;
    pair3_reg      <= pair2_reg;
    pair4_reg      <= pair3_reg;
  end

  // Bank selection per stage by the epoch of the word in it
  wire [  LAYERS*GAIN_WIDTH-1:0] gain = s_lnk_epoch ? gain1 : gain0;
  wire [     4*WEIGHT_WIDTH-1:0] weight = epoch1_reg ? weight1 : weight0;
  wire [ROWS*PRESCALE_WIDTH-1:0] prescale = epoch2_reg ? prescale1 : prescale0;
  wire [LAYERS*REGION_WIDTH-1:0] region = epoch3_reg ? region1 : region0;

  // CELL PIPELINE
  // Stage 1 looks up the gain, stage 2 forms E1 and looks up the weight, stage 3 forms E and looks
  // up the prescale, stage 4 forms H and looks up the region, stage 5 is the output register.
  wire [ SLOTS*ENERGY_WIDTH-1:0] cell_energy3;
  wire [              SLOTS-1:0] cell_valid3;
  wire [    TOA_BITS*GROUPS-1:0] toa4;  // ToA fields of the time lanes at stage 4

  genvar k;
  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
      wire [31:0] record = s_lnk_data[32*k+:32];
      wire [`ABD_LAYER_WIDTH-1:0] layer = record[`ABD_TC_LAYER_RANGE];
      reg [31:0] record1_reg;
      reg [31:0] record2_reg;
      reg [31:0] record3_reg;
      reg [31:0] record4_reg;
      reg cell2_reg;
      reg cell3_reg;
      reg cell4_reg;
      reg cell_out_reg;
      reg tower2_reg;
      reg tower3_reg;
      reg tower4_reg;
      reg tower_out_reg;
      reg [GAIN_WIDTH-1:0] gain1_reg;
      reg [CALIBRATED_WIDTH-1:0] calibrated2_reg;
      reg [WEIGHT_WIDTH-1:0] weight2_reg;
      reg [ENERGY_WIDTH-1:0] energy3_reg;
      reg [PRESCALE_WIDTH-1:0] prescale3_reg;
      reg [ENERGY_WIDTH-1:0] energy4_reg;
      reg [ENERGY_WIDTH-1:0] hist4_reg;
      reg [REGION_WIDTH-1:0] region4_reg;
      reg [CELL_WIDTH-1:0] cell_out_data_reg;
      reg [TOWER_INDEX_WIDTH-1:0] tower_index_out_reg;
      reg [15:0] tower_energy_out_reg;
      wire [`ABD_TYPE_WIDTH-1:0] type1 = record1_reg[`ABD_TC_TYPE_RANGE];
      wire [`ABD_ROW_WIDTH-1:0] row2 = record2_reg[`ABD_TC_ROW_RANGE];
      wire [`ABD_LAYER_WIDTH-1:0] layer3 = record3_reg[`ABD_TC_LAYER_RANGE];
      wire [RAW_WIDTH+GAIN_WIDTH-1:0] product1 = record1_reg[`ABD_TC_ENERGY_RANGE] * gain1_reg;
      wire [CALIBRATED_WIDTH+WEIGHT_WIDTH-1:0] product2 = calibrated2_reg * weight2_reg;
      wire [ENERGY_WIDTH+PRESCALE_WIDTH-1:0] product3 = energy3_reg * prescale3_reg;
      wire [CELL_WIDTH-1:0] cell_data;
      wire [PRESCALE_WIDTH-1:0] row_prescale2;

      // A prescale table shorter than the row field returns zero past its end
      if (ROWS < (1 << `ABD_ROW_WIDTH)) begin : g_short_prescale
        localparam [`ABD_ROW_WIDTH-1:0] ROW_END = ROWS[`ABD_ROW_WIDTH-1:0];

        assign row_prescale2 = row2 < ROW_END ? prescale[PRESCALE_WIDTH*row2+:PRESCALE_WIDTH] :
                                             {PRESCALE_WIDTH{1'b0}};
      end else begin : g_full_prescale
        assign row_prescale2 = prescale[PRESCALE_WIDTH*row2+:PRESCALE_WIDTH];
      end

      // Layers past the tables never make a cell, so their lookups return zero
      always @(posedge clk) begin
        record1_reg <= record;
        gain1_reg <= layer < LAYER_END ? gain[GAIN_WIDTH*layer+:GAIN_WIDTH] : {GAIN_WIDTH{1'b0}};
        record2_reg <= record1_reg;
        calibrated2_reg <= product1[RAW_WIDTH+GAIN_WIDTH-1:8];
        weight2_reg <= weight[WEIGHT_WIDTH*type1+:WEIGHT_WIDTH];
        record3_reg <= record2_reg;
        energy3_reg <= product2[CALIBRATED_WIDTH+WEIGHT_WIDTH-1:6];
        prescale3_reg <= row_prescale2;
        record4_reg <= record3_reg;
        energy4_reg <= energy3_reg;
        hist4_reg <= product3[ENERGY_WIDTH+PRESCALE_WIDTH-1:8];
        region4_reg <= layer3 < LAYER_END ? region[REGION_WIDTH*layer3+:REGION_WIDTH] :
                                         {REGION_WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (rst) begin
          cell2_reg     <= 1'b0;
          cell3_reg     <= 1'b0;
          cell4_reg     <= 1'b0;
          cell_out_reg  <= 1'b0;
          tower2_reg    <= 1'b0;
          tower3_reg    <= 1'b0;
          tower4_reg    <= 1'b0;
          tower_out_reg <= 1'b0;
        end else begin
          cell2_reg     <= vote_cell_valid[k];
          cell3_reg     <= cell2_reg;
          cell4_reg     <= cell3_reg;
          cell_out_reg  <= cell4_reg;
          tower2_reg    <= vote_tower_valid[k];
          tower3_reg    <= tower2_reg;
          tower4_reg    <= tower3_reg;
          tower_out_reg <= tower4_reg;
        end
      end

      // Output slots carry zeros when empty
      assign cell_data[`ABD_CELL_ROW] = record4_reg[`ABD_TC_ROW_RANGE];
      assign cell_data[`ABD_CELL_PHI] = record4_reg[`ABD_TC_PHI_RANGE];
      assign cell_data[`ABD_CELL_LAYER] = record4_reg[`ABD_TC_LAYER_RANGE];
      assign cell_data[`ABD_CELL_ENERGY] = energy4_reg;
      assign cell_data[`ABD_CELL_HIST] = hist4_reg;
      assign cell_data[`ABD_CELL_REGION] = region4_reg;

      always @(posedge clk) begin
        cell_out_data_reg <= cell4_reg ? cell_data : {CELL_WIDTH{1'b0}};
        tower_index_out_reg <= tower4_reg ? record4_reg[`ABD_TW_INDEX_RANGE] :
                                            {TOWER_INDEX_WIDTH{1'b0}};
        tower_energy_out_reg <= tower4_reg ? record4_reg[`ABD_TW_ENERGY_RANGE] : 16'd0;
      end

      // ToA of a record slot, from its time lane's word of the same cycle
      if (k < 2 * TIME_BASE) begin : g_toa
        localparam GROUP = k / 6;
        localparam FIELD = k % 6;
        wire [TOA_WIDTH-1:0] toa = toa4[TOA_BITS*GROUP+TOA_WIDTH*FIELD+:TOA_WIDTH];
        reg  [TOA_WIDTH-1:0] toa_out_reg;

        always @(posedge clk) begin
          toa_out_reg <= cell4_reg && timed4_reg[GROUP] ? toa : {TOA_WIDTH{1'b0}};
        end

        assign m_unp_cell_toa[TOA_WIDTH*k+:TOA_WIDTH] = toa_out_reg;
      end else begin : g_no_toa
        assign m_unp_cell_toa[TOA_WIDTH*k+:TOA_WIDTH] = {TOA_WIDTH{1'b0}};
      end

      if (k >= 2 * TIME_BASE && k % 2 == 0) begin : g_toa_low
        assign toa4[TOA_BITS*((k-2*TIME_BASE)/2)+:32] = record4_reg;
      end
      if (k >= 2 * TIME_BASE && k % 2 == 1) begin : g_toa_high
        assign toa4[TOA_BITS*((k-2*TIME_BASE)/2)+32+:TOA_BITS-32] = record4_reg[TOA_BITS-33:0];
      end

      assign cell_energy3[ENERGY_WIDTH*k+:ENERGY_WIDTH] = energy3_reg;
      assign cell_valid3[k] = cell3_reg;
      assign m_unp_cell_valid[k] = cell_out_reg;
      assign m_unp_cell[CELL_WIDTH*k+:CELL_WIDTH] = cell_out_data_reg;
      assign m_unp_tower_valid[k] = tower_out_reg;
      assign m_unp_tower_index[TOWER_INDEX_WIDTH*k+:TOWER_INDEX_WIDTH] = tower_index_out_reg;
      assign m_unp_tower_energy[16*k+:16] = tower_energy_out_reg;
    end
  endgenerate

  // OUTPUT WORD
  always @(posedge clk) begin
    if (rst) begin
      m_unp_valid  <= 1'b0;
      m_unp_first  <= 1'b0;
      m_unp_last   <= 1'b0;
      m_unp_tc     <= 1'b0;
      m_unp_tc_end <= 1'b0;
    end else begin
      m_unp_valid  <= valid4_reg;
      m_unp_first  <= first4_reg;
      m_unp_last   <= last4_reg;
      m_unp_tc     <= tc4_reg;
      m_unp_tc_end <= tc_end4_reg;
    end
  end

  always @(posedge clk) begin
    m_unp_word      <= word4_reg;
    m_unp_seq       <= seq4_reg;
    m_unp_epoch     <= epoch4_reg;
    m_unp_open_row  <= open_row4_reg;
    m_unp_open_next <= open_next4_reg;
    m_unp_pair      <= pair4_reg;
  end

  // WEIGHTED INPUT TOTAL
  // Quarter sums in stage 4, half sums in stage 5, accumulation one word behind the output stage.
  reg     [QUADS*QUAD_WIDTH-1:0] quad_sum_reg;
  reg     [    2*HALF_WIDTH-1:0] half_sum_reg;
  reg     [     TOTAL_WIDTH-1:0] total_reg;
  reg     [     TOTAL_WIDTH-1:0] total_next;
  reg     [    ENERGY_WIDTH-1:0] masked_energy[0:SLOTS-1];
  reg     [QUADS*QUAD_WIDTH-1:0] quad_sum;
  reg     [    2*HALF_WIDTH-1:0] half_sum;
  integer                        slot;
  integer                        group;
  integer                        quad;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1)
    masked_energy[slot] = cell_valid3[slot] ? cell_energy3[ENERGY_WIDTH*slot+:ENERGY_WIDTH] :
                                                {ENERGY_WIDTH{1'b0}};
    for (group = 0; group < QUADS; group = group + 1)
    quad_sum[QUAD_WIDTH*group+:QUAD_WIDTH] =
          {2'b00, masked_energy[4*group]} + {2'b00, masked_energy[4*group+1]} +
          {2'b00, masked_energy[4*group+2]} + {2'b00, masked_energy[4*group+3]};
    for (group = 0; group < 2; group = group + 1) begin
      half_sum[HALF_WIDTH*group+:HALF_WIDTH] = {HALF_WIDTH{1'b0}};
      for (quad = QUADS / 2 * group; quad < QUADS / 2 * (group + 1); quad = quad + 1)
      half_sum[HALF_WIDTH*group+:HALF_WIDTH] = half_sum[HALF_WIDTH*group+:HALF_WIDTH] +
          {{(HALF_WIDTH - QUAD_WIDTH) {1'b0}}, quad_sum_reg[QUAD_WIDTH*quad+:QUAD_WIDTH]};
    end
    total_next = (m_unp_first ? {TOTAL_WIDTH{1'b0}} : total_reg) +
                 {{TOTAL_WIDTH - HALF_WIDTH{1'b0}}, half_sum_reg[0+:HALF_WIDTH]} +
                 {{TOTAL_WIDTH - HALF_WIDTH{1'b0}}, half_sum_reg[HALF_WIDTH+:HALF_WIDTH]};
  end

  always @(posedge clk) begin
    quad_sum_reg <= quad_sum;
    half_sum_reg <= half_sum;
  end

  always @(posedge clk) begin
    if (rst) total_reg <= {TOTAL_WIDTH{1'b0}};
    else total_reg <= total_next;
  end

  // EVENT SUMMARY
  // Collected at stage 2 and closed on the last word, so the next event can start behind it.
  reg     [           LANES-1:0] usable1_reg;
  reg     [           LANES-1:0] header_error1_reg;
  reg     [           LANES-1:0] crc_error1_reg;
  reg     [           LANES-1:0] align_error1_reg;
  reg     [           LANES-1:0] active1_reg;
  reg     [    `ABD_P_WIDTH-1:0] p1_reg;
  reg     [`ABD_BUNCH_WIDTH-1:0] bunch1_reg;
  reg     [`ABD_ORBIT_WIDTH-1:0] orbit1_reg;
  reg     [           LANES-1:0] drop_lanes;
  reg     [           LANES-1:0] event_usable_reg;
  reg     [           LANES-1:0] event_header_reg;
  reg     [           LANES-1:0] event_active_reg;
  reg     [           LANES-1:0] event_drop_reg;
  reg     [           LANES-1:0] event_misaligned_reg;
  reg     [           LANES-1:0] event_drop_next;
  reg     [           LANES-1:0] event_misaligned_next;
  reg     [           LANES-1:0] event_time_reg;
  reg     [           LANES-1:0] event_time_next;
  reg     [           LANES-1:0] close_time_reg;
  reg     [           LANES-1:0] close_usable_reg;
  reg     [           LANES-1:0] close_header_reg;
  reg     [           LANES-1:0] close_crc_reg;
  reg     [           LANES-1:0] close_align_reg;
  reg     [           LANES-1:0] close_unusable_reg;
  reg     [           LANES-1:0] close_drop_reg;
  reg     [           LANES-1:0] close_misaligned_reg;
  reg     [  `ABD_SEQ_WIDTH-1:0] close_seq_reg;
  reg                            close_epoch_reg;
  reg     [    `ABD_P_WIDTH-1:0] close_p_reg;
  reg     [`ABD_BUNCH_WIDTH-1:0] close_bunch_reg;
  reg     [`ABD_ORBIT_WIDTH-1:0] close_orbit_reg;
  reg     [ `ABD_FLAG_WIDTH-1:0] event_flags;
  wire    [      `ABD_LANES-1:0] lane_mask = scalars[`ABD_CS_LANE_MASK];
  integer                        lane;

  always @(posedge clk) begin
    usable1_reg       <= s_lnk_lane_usable;
    header_error1_reg <= s_lnk_lane_header_error;
    crc_error1_reg    <= s_lnk_lane_crc_error;
    align_error1_reg  <= s_lnk_lane_align_error;
    active1_reg       <= lane_mask[LANES-1:0];
    p1_reg            <= s_lnk_p;
    bunch1_reg        <= s_lnk_bunch;
    orbit1_reg        <= s_lnk_orbit;
  end

  generate
    if (LANES < `ABD_LANES) begin : g_unused_mask
      wire unused_mask_bits = &{1'b0, lane_mask[`ABD_LANES-1:LANES]};
    end
  endgenerate

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    drop_lanes[lane] = vote_drop[2*lane] || vote_drop[2*lane+1];
    event_drop_next = (first1_reg ? {LANES{1'b0}} : event_drop_reg) | drop_lanes;
    event_misaligned_next = (first1_reg ? {LANES{1'b0}} : event_misaligned_reg) |
                            m_unp_lane_misaligned;
    event_time_next = (first1_reg ? {LANES{1'b0}} : event_time_reg) |
                      {time_fail, {TIME_BASE{1'b0}}};
  end

  always @(posedge clk) begin
    if (rst) begin
      event_drop_reg       <= {LANES{1'b0}};
      event_misaligned_reg <= {LANES{1'b0}};
      event_time_reg       <= {LANES{1'b0}};
    end else begin
      event_drop_reg       <= event_drop_next;
      event_misaligned_reg <= event_misaligned_next;
      event_time_reg       <= event_time_next;
    end
  end

  always @(posedge clk) begin
    if (first1_reg) begin
      event_usable_reg <= usable1_reg;
      event_header_reg <= header_error1_reg;
      event_active_reg <= active1_reg;
    end
    if (last1_reg) begin
      close_usable_reg     <= event_usable_reg;
      close_header_reg     <= event_header_reg;
      close_unusable_reg   <= event_active_reg & ~event_usable_reg;
      close_crc_reg        <= crc_error1_reg;
      close_align_reg      <= align_error1_reg;
      close_drop_reg       <= event_drop_next;
      close_misaligned_reg <= event_misaligned_next;
      close_time_reg       <= event_time_next;
      close_seq_reg        <= seq1_reg;
      close_epoch_reg      <= epoch1_reg;
      close_p_reg          <= p1_reg;
      close_bunch_reg      <= bunch1_reg;
      close_orbit_reg      <= orbit1_reg;
    end
  end

  always @* begin
    event_flags = {`ABD_FLAG_WIDTH{1'b0}};
    event_flags[`ABD_FLAG_CRC] = |close_crc_reg;
    event_flags[`ABD_FLAG_HEADER] = |close_header_reg;
    event_flags[`ABD_FLAG_ALIGN] = |(close_unusable_reg | close_align_reg | close_misaligned_reg);
    event_flags[`ABD_FLAG_DROP] = |close_drop_reg;
  end

  // The event bus is loaded with the last word. That word is the CRC word and carries no
  // record, so the total one word behind it is already complete.
  always @(posedge clk) begin
    if (rst) begin
      m_unp_event_valid       <= 1'b0;
      m_unp_event_seq         <= {`ABD_SEQ_WIDTH{1'b0}};
      m_unp_event_epoch       <= 1'b0;
      m_unp_event_p           <= {`ABD_P_WIDTH{1'b0}};
      m_unp_event_bunch       <= {`ABD_BUNCH_WIDTH{1'b0}};
      m_unp_event_orbit       <= {`ABD_ORBIT_WIDTH{1'b0}};
      m_unp_event_total       <= {TOTAL_WIDTH{1'b0}};
      m_unp_event_flags       <= {`ABD_FLAG_WIDTH{1'b0}};
      m_unp_event_usable      <= {LANES{1'b0}};
      m_unp_event_error_lanes <= {LANES{1'b0}};
    end else if (last4_reg) begin
      m_unp_event_valid <= 1'b1;
      m_unp_event_seq <= close_seq_reg;
      m_unp_event_epoch <= close_epoch_reg;
      m_unp_event_p <= close_p_reg;
      m_unp_event_bunch <= close_bunch_reg;
      m_unp_event_orbit <= close_orbit_reg;
      m_unp_event_total <= total_next;
      m_unp_event_flags <= event_flags;
      m_unp_event_usable <= close_usable_reg;
      m_unp_event_error_lanes <= close_header_reg | close_crc_reg | close_align_reg |
                                 close_misaligned_reg | close_drop_reg | close_time_reg;
    end else begin
      m_unp_event_valid       <= 1'b0;
      m_unp_event_seq         <= {`ABD_SEQ_WIDTH{1'b0}};
      m_unp_event_epoch       <= 1'b0;
      m_unp_event_p           <= {`ABD_P_WIDTH{1'b0}};
      m_unp_event_bunch       <= {`ABD_BUNCH_WIDTH{1'b0}};
      m_unp_event_orbit       <= {`ABD_ORBIT_WIDTH{1'b0}};
      m_unp_event_total       <= {TOTAL_WIDTH{1'b0}};
      m_unp_event_flags       <= {`ABD_FLAG_WIDTH{1'b0}};
      m_unp_event_usable      <= {LANES{1'b0}};
      m_unp_event_error_lanes <= {LANES{1'b0}};
    end
  end

endmodule
