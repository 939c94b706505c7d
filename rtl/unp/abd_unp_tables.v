// Banked calibration tables and dropped-record counters of the unpacker, on the configuration port.
`include "abd_ctp_defs.vh"

module abd_unp_tables #(
    parameter LANES  = `ABD_LANES,
    parameter LAYERS = `ABD_LAYERS,
    parameter ROWS   = `ABD_ROWS
) (
    input                                     clk,
    input                                     rst,
    input                                     cfg_valid,
    input                                     cfg_write,
    input      [     `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input      [          `ABD_CFG_WDATA_UNP] cfg_wdata,
    input                                     cfg_bank,
    input                                     cfg_copy,
    input                                     stat_clear,
    output reg [     `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                cfg_hit,
    input      [                 2*LANES-1:0] s_drop,
    input      [                 LANES/4-1:0] s_time_fail,
    output reg [  LAYERS*`ABD_GAIN_WIDTH-1:0] m_gain0,
    output reg [  LAYERS*`ABD_GAIN_WIDTH-1:0] m_gain1,
    output reg [LAYERS*`ABD_REGION_WIDTH-1:0] m_region0,
    output reg [LAYERS*`ABD_REGION_WIDTH-1:0] m_region1,
    output reg [4*`ABD_TYPE_WEIGHT_WIDTH-1:0] m_weight0,
    output reg [4*`ABD_TYPE_WEIGHT_WIDTH-1:0] m_weight1,
    output reg [ROWS*`ABD_PRESCALE_WIDTH-1:0] m_prescale0,
    output reg [ROWS*`ABD_PRESCALE_WIDTH-1:0] m_prescale1
);

  localparam LANE_WIDTH = $clog2(LANES);
  localparam TYPES = 4;
  localparam GAIN_WIDTH = `ABD_GAIN_WIDTH;
  localparam REGION_WIDTH = `ABD_REGION_WIDTH;
  localparam WEIGHT_WIDTH = `ABD_TYPE_WEIGHT_WIDTH;
  localparam PRESCALE_WIDTH = `ABD_PRESCALE_WIDTH;
  localparam ADDR_WIDTH = `ABD_CFG_ADDR_WIDTH;
  localparam DATA_WIDTH = `ABD_CFG_DATA_WIDTH;
  localparam STAT_DROPPED = 5;
  localparam STAT_TIME_CHECK = `ABD_LSTAT_TIME_CHECK;
  localparam GROUPS = LANES / 4;
  localparam TIME_BASE_LANE = 3 * GROUPS;  // first time lane
  localparam [LANE_WIDTH-1:0] TIME_BASE = TIME_BASE_LANE[LANE_WIDTH-1:0];
  localparam [ADDR_WIDTH-1:0] LAYER_END = LAYERS[ADDR_WIDTH-1:0];
  localparam [ADDR_WIDTH-1:0] ROW_END = ROWS[ADDR_WIDTH-1:0];
  localparam [ADDR_WIDTH-1:0] STAT_END = {LANES[ADDR_WIDTH-4:0], 3'd0};  // eight words per lane

  // Reset values: unity gain, regions 0, 1 and 2 for layers 0-12, 13-25 and 26-46
  function [LAYERS*REGION_WIDTH-1:0] region_reset;
    input integer unused;
    integer layer;
    begin
      for (layer = 0; layer < LAYERS; layer = layer + 1)
      region_reset[REGION_WIDTH*layer+:REGION_WIDTH] = layer < 13 ? 2'd0 : layer < 26 ? 2'd1 : 2'd2;
    end
  endfunction

  localparam [LAYERS*GAIN_WIDTH-1:0] GAIN_RESET = {LAYERS{12'd256}};
  localparam [LAYERS*REGION_WIDTH-1:0] REGION_RESET = region_reset(0);
  localparam [TYPES*WEIGHT_WIDTH-1:0] WEIGHT_RESET = {TYPES{8'd64}};
  localparam [ROWS*PRESCALE_WIDTH-1:0] PRESCALE_RESET = {ROWS{8'd128}};

  // ADDRESS DECODE
  wire [ADDR_WIDTH-1:0] layer_offset = cfg_addr - `ABD_ADDR_LAYER_BASE;
  wire [ADDR_WIDTH-1:0] type_offset = cfg_addr - `ABD_ADDR_TYPE_BASE;
  wire [ADDR_WIDTH-1:0] row_offset = cfg_addr - `ABD_ADDR_ROW_BASE;
  wire [ADDR_WIDTH-1:0] stat_offset = cfg_addr - `ABD_ADDR_LANE_STAT_BASE;
  wire layer_hit = layer_offset < LAYER_END;
  wire type_hit = type_offset < TYPES;
  wire row_hit = row_offset < ROW_END;
  wire stat_hit = (stat_offset < STAT_END) && (stat_offset[2:0] == STAT_DROPPED);
  wire check_hit = (stat_offset < STAT_END) && (stat_offset[2:0] == STAT_TIME_CHECK);
  wire [5:0] layer_index = layer_offset[5:0];
  wire [1:0] type_index = type_offset[1:0];
  wire [5:0] row_index = row_offset[5:0];
  wire [LANE_WIDTH-1:0] stat_lane = stat_offset[3+:LANE_WIDTH];
  wire table_write = cfg_valid && cfg_write && !cfg_copy;

  // TABLES
  always @(posedge clk) begin
    if (rst) begin
      m_gain0     <= GAIN_RESET;
      m_gain1     <= GAIN_RESET;
      m_region0   <= REGION_RESET;
      m_region1   <= REGION_RESET;
      m_weight0   <= WEIGHT_RESET;
      m_weight1   <= WEIGHT_RESET;
      m_prescale0 <= PRESCALE_RESET;
      m_prescale1 <= PRESCALE_RESET;
    end else if (cfg_copy) begin
      if (cfg_bank) begin
        m_gain1     <= m_gain0;
        m_region1   <= m_region0;
        m_weight1   <= m_weight0;
        m_prescale1 <= m_prescale0;
      end else begin
        m_gain0     <= m_gain1;
        m_region0   <= m_region1;
        m_weight0   <= m_weight1;
        m_prescale0 <= m_prescale1;
      end
    end else if (table_write) begin
      if (layer_hit && cfg_bank) begin
        m_gain1[GAIN_WIDTH*layer_index+:GAIN_WIDTH]       <= cfg_wdata[`ABD_LAYER_GAIN];
        m_region1[REGION_WIDTH*layer_index+:REGION_WIDTH] <= cfg_wdata[`ABD_LAYER_REGION];
      end
      if (layer_hit && !cfg_bank) begin
        m_gain0[GAIN_WIDTH*layer_index+:GAIN_WIDTH]       <= cfg_wdata[`ABD_LAYER_GAIN];
        m_region0[REGION_WIDTH*layer_index+:REGION_WIDTH] <= cfg_wdata[`ABD_LAYER_REGION];
      end
      if (type_hit && cfg_bank)
        m_weight1[WEIGHT_WIDTH*type_index+:WEIGHT_WIDTH] <= cfg_wdata[WEIGHT_WIDTH-1:0];
      if (type_hit && !cfg_bank)
        m_weight0[WEIGHT_WIDTH*type_index+:WEIGHT_WIDTH] <= cfg_wdata[WEIGHT_WIDTH-1:0];
      if (row_hit && cfg_bank)
        m_prescale1[PRESCALE_WIDTH*row_index+:PRESCALE_WIDTH] <= cfg_wdata[`ABD_ROWREG_PRESCALE];
      if (row_hit && !cfg_bank)
        m_prescale0[PRESCALE_WIDTH*row_index+:PRESCALE_WIDTH] <= cfg_wdata[`ABD_ROWREG_PRESCALE];
    end
  end

  // DROPPED RECORD COUNTERS
  reg     [32*LANES-1:0] dropped_reg;
  reg     [32*LANES-1:0] dropped_next;
  reg     [        32:0] dropped_sum;
  integer                lane;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      dropped_sum = {1'b0, dropped_reg[32*lane+:32]} + {32'd0, s_drop[2*lane]} +
                    {32'd0, s_drop[2*lane+1]};
      if (stat_clear) dropped_next[32*lane+:32] = 32'd0;
      else if (dropped_sum[32]) dropped_next[32*lane+:32] = 32'hFFFF_FFFF;
      else dropped_next[32*lane+:32] = dropped_sum[31:0];
    end
  end

  always @(posedge clk) begin
    if (rst) dropped_reg <= {32 * LANES{1'b0}};
    else dropped_reg <= dropped_next;
  end

  // TIME CHECK ERROR COUNTERS
  reg     [32*GROUPS-1:0] check_reg;
  reg     [32*GROUPS-1:0] check_next;
  reg     [         32:0] check_sum;
  integer                 group;
  integer                 read_group;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      check_sum = {1'b0, check_reg[32*group+:32]} + {32'd0, s_time_fail[group]};
      if (stat_clear) check_next[32*group+:32] = 32'd0;
      else if (check_sum[32]) check_next[32*group+:32] = 32'hFFFF_FFFF;
      else check_next[32*group+:32] = check_sum[31:0];
    end
  end

  always @(posedge clk) begin
    if (rst) check_reg <= {32 * GROUPS{1'b0}};
    else check_reg <= check_next;
  end

  // Only the time lanes count, the others read zero
  reg [31:0] check_count;

  always @* begin
    check_count = 32'd0;
    for (read_group = 0; read_group < GROUPS; read_group = read_group + 1)
    if (stat_lane == TIME_BASE + read_group[LANE_WIDTH-1:0])
      check_count = check_reg[32*read_group+:32];
  end

  // READ BACK
  reg [DATA_WIDTH-1:0] read_data;

  always @* begin
    read_data = {DATA_WIDTH{1'b0}};
    if (layer_hit) begin
      read_data[`ABD_LAYER_GAIN] = cfg_bank ? m_gain1[GAIN_WIDTH*layer_index+:GAIN_WIDTH] :
                                              m_gain0[GAIN_WIDTH*layer_index+:GAIN_WIDTH];
      read_data[`ABD_LAYER_REGION] = cfg_bank ? m_region1[REGION_WIDTH*layer_index+:REGION_WIDTH] :
                                                m_region0[REGION_WIDTH*layer_index+:REGION_WIDTH];
    end
    if (type_hit)
      read_data[WEIGHT_WIDTH-1:0] = cfg_bank ? m_weight1[WEIGHT_WIDTH*type_index+:WEIGHT_WIDTH] :
                                               m_weight0[WEIGHT_WIDTH*type_index+:WEIGHT_WIDTH];
    if (row_hit)
      read_data[`ABD_ROWREG_PRESCALE] = cfg_bank ?
          m_prescale1[PRESCALE_WIDTH*row_index+:PRESCALE_WIDTH] :
          m_prescale0[PRESCALE_WIDTH*row_index+:PRESCALE_WIDTH];
    if (stat_hit) read_data = dropped_reg[32*stat_lane+:32];
    if (check_hit) read_data = check_count;
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit   <= 1'b0;
      cfg_rdata <= {DATA_WIDTH{1'b0}};
    end else begin
      cfg_hit   <= cfg_valid && (layer_hit || type_hit || row_hit || stat_hit || check_hit);
      cfg_rdata <= cfg_valid && !cfg_write ? read_data : {DATA_WIDTH{1'b0}};
    end
  end

endmodule
