// Banked R2 and split attenuation tables of clu, its Q cap statistic and its configuration port.
`include "abd_ctp_defs.vh"

module abd_clu_tables (
    input  wire                                                       clk,
    input  wire                                                       rst,
    input  wire                                                       cfg_valid,
    input  wire                                                       cfg_write,
    input  wire [                            `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire [                                 `ABD_CFG_WDATA_CLU] cfg_wdata,
    input  wire                                                       cfg_bank,
    input  wire                                                       cfg_copy,
    input  wire                                                       stat_clear,
    input  wire                                                       q_cap_event,
    output reg  [                            `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                                        cfg_hit,
    output wire [                      `ABD_LAYERS*`ABD_R2_WIDTH-1:0] r2_bank0,
    output wire [                      `ABD_LAYERS*`ABD_R2_WIDTH-1:0] r2_bank1,
    output wire [`ABD_SPLIT_ATTEN_ENTRIES*`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_bank0,
    output wire [`ABD_SPLIT_ATTEN_ENTRIES*`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_bank1
);

  localparam LAYERS = `ABD_LAYERS;
  localparam ATTEN_WIDTH = `ABD_SPLIT_ATTEN_WIDTH;
  localparam ATTEN_ENTRIES = `ABD_SPLIT_ATTEN_ENTRIES;
  localparam [`ABD_R2_WIDTH-1:0] R2_RESET = 5'd8;
  localparam [ATTEN_WIDTH-1:0] ATTEN_STEP = 8;
  localparam [`ABD_CFG_ADDR_WIDTH-1:0] Q_CAP_STAT_ADDR = `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_Q_CAP;
  localparam [`ABD_CFG_DATA_WIDTH-1:0] STAT_MAX = {`ABD_CFG_DATA_WIDTH{1'b1}};

  reg [`ABD_R2_WIDTH-1:0] r2_bank0_reg[0:LAYERS-1];
  reg [`ABD_R2_WIDTH-1:0] r2_bank1_reg[0:LAYERS-1];
  reg [ATTEN_WIDTH-1:0] atten_bank0_reg[0:ATTEN_ENTRIES-1];
  reg [ATTEN_WIDTH-1:0] atten_bank1_reg[0:ATTEN_ENTRIES-1];

  // DECODE
  wire layer_hit = cfg_addr >= `ABD_ADDR_LAYER_BASE && cfg_addr < `ABD_ADDR_LAYER_BASE + LAYERS;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] layer_offset = cfg_addr - `ABD_ADDR_LAYER_BASE;
  wire stat_hit = cfg_addr == Q_CAP_STAT_ADDR;
  wire layer_write = cfg_valid && cfg_write && layer_hit;
  wire atten_hit = cfg_addr >= `ABD_ADDR_SPLIT_ATTEN_BASE &&
      cfg_addr < `ABD_ADDR_SPLIT_ATTEN_BASE + ATTEN_ENTRIES;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] atten_offset = cfg_addr - `ABD_ADDR_SPLIT_ATTEN_BASE;
  wire atten_write = cfg_valid && cfg_write && atten_hit;

  // A copy and a write on one cycle leave the written entry with the new value
  always @(posedge clk) begin : radius_register
    integer layer;

    if (rst) begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        r2_bank0_reg[layer] <= R2_RESET;
        r2_bank1_reg[layer] <= R2_RESET;
      end
    end else begin
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin
        if (layer_write && !cfg_bank && layer_offset == layer[`ABD_CFG_ADDR_WIDTH-1:0]) begin
          r2_bank0_reg[layer] <= cfg_wdata[`ABD_LAYER_R2];
        end else if (cfg_copy && !cfg_bank) begin
          r2_bank0_reg[layer] <= r2_bank1_reg[layer];
        end
        if (layer_write && cfg_bank && layer_offset == layer[`ABD_CFG_ADDR_WIDTH-1:0]) begin
          r2_bank1_reg[layer] <= cfg_wdata[`ABD_LAYER_R2];
        end else if (cfg_copy && cfg_bank) begin
          r2_bank1_reg[layer] <= r2_bank0_reg[layer];
        end
      end
    end
  end

  // Both banks reset to 8d, a Gaussian profile
  always @(posedge clk) begin : atten_register
    integer entry;

    if (rst) begin
      for (entry = 0; entry < ATTEN_ENTRIES; entry = entry + 1) begin
        atten_bank0_reg[entry] <= ATTEN_STEP * entry[ATTEN_WIDTH-1:0];
        atten_bank1_reg[entry] <= ATTEN_STEP * entry[ATTEN_WIDTH-1:0];
      end
    end else begin
      for (entry = 0; entry < ATTEN_ENTRIES; entry = entry + 1) begin
        if (atten_write && !cfg_bank && atten_offset == entry[`ABD_CFG_ADDR_WIDTH-1:0]) begin
          atten_bank0_reg[entry] <= cfg_wdata[`ABD_SPLIT_ATTEN_FIELD];
        end else if (cfg_copy && !cfg_bank) begin
          atten_bank0_reg[entry] <= atten_bank1_reg[entry];
        end
        if (atten_write && cfg_bank && atten_offset == entry[`ABD_CFG_ADDR_WIDTH-1:0]) begin
          atten_bank1_reg[entry] <= cfg_wdata[`ABD_SPLIT_ATTEN_FIELD];
        end else if (cfg_copy && cfg_bank) begin
          atten_bank1_reg[entry] <= atten_bank0_reg[entry];
        end
      end
    end
  end

  // Q CAP STATISTIC
  reg [`ABD_CFG_DATA_WIDTH-1:0] q_cap_events_reg;

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      q_cap_events_reg <= {`ABD_CFG_DATA_WIDTH{1'b0}};
    end else if (q_cap_event && q_cap_events_reg != STAT_MAX) begin
      q_cap_events_reg <= q_cap_events_reg + 1'b1;
    end
  end

  // READ PORT
  reg [`ABD_CFG_DATA_WIDTH-1:0] read_value;
  reg [`ABD_R2_WIDTH-1:0] read_r2;
  reg [ATTEN_WIDTH-1:0] read_atten;

  always @* begin : read_select
    integer layer;
    integer entry;

    read_r2 = {`ABD_R2_WIDTH{1'b0}};
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin
      if (layer_offset == layer[`ABD_CFG_ADDR_WIDTH-1:0]) begin
        read_r2 = cfg_bank ? r2_bank1_reg[layer] : r2_bank0_reg[layer];
      end
    end
    read_atten = {ATTEN_WIDTH{1'b0}};
    for (entry = 0; entry < ATTEN_ENTRIES; entry = entry + 1) begin
      if (atten_offset == entry[`ABD_CFG_ADDR_WIDTH-1:0]) begin
        read_atten = cfg_bank ? atten_bank1_reg[entry] : atten_bank0_reg[entry];
      end
    end
    read_value = {`ABD_CFG_DATA_WIDTH{1'b0}};
    if (layer_hit) read_value[`ABD_LAYER_R2] = read_r2;
    if (atten_hit) read_value[`ABD_SPLIT_ATTEN_FIELD] = read_atten;
    if (stat_hit) read_value = q_cap_events_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= 1'b0;
    end else begin
      cfg_rdata <= cfg_valid && !cfg_write ? read_value : {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= cfg_valid && (layer_hit || atten_hit || stat_hit);
    end
  end

  // TABLE OUTPUTS
  genvar layer_index;
  genvar entry_index;
  generate
    for (layer_index = 0; layer_index < LAYERS; layer_index = layer_index + 1) begin : g_r2
      assign r2_bank0[layer_index*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] = r2_bank0_reg[layer_index];
      assign r2_bank1[layer_index*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] = r2_bank1_reg[layer_index];
    end
    for (
        entry_index = 0; entry_index < ATTEN_ENTRIES; entry_index = entry_index + 1
    ) begin : g_atten
      assign atten_bank0[entry_index*ATTEN_WIDTH+:ATTEN_WIDTH] = atten_bank0_reg[entry_index];
      assign atten_bank1[entry_index*ATTEN_WIDTH+:ATTEN_WIDTH] = atten_bank1_reg[entry_index];
    end
  endgenerate

  // Bits 15:8 of the written word belong to no register that clu holds
  wire unused_wdata = ^cfg_wdata[15:8];

endmodule
