// Readout statistics, CHIP_STAT 9 to 15, read on the configuration port.
`include "abd_ctp_defs.vh"

module abd_rdo_stats (
    input                            clk,
    input                            rst,
    input                            stat_clear,
    input                            accepted,
    input                            throttled,
    input                            refused,
    input                            not_held,
    input                            overflow,
    input                            sent_word,
    input                            sent_packet,
    input                            cfg_valid,
    input                            cfg_write,
    input  [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  [`ABD_CFG_DATA_WIDTH-1:0] s_cfg_rdata,
    input                            s_cfg_hit,
    output [`ABD_CFG_DATA_WIDTH-1:0] m_cfg_rdata,
    output                           m_cfg_hit
);

  localparam COUNTERS = 7;
  localparam FIRST = `ABD_CSTAT_L1A;
  localparam STAT_WIDTH = `ABD_CFG_DATA_WIDTH;
  localparam [`ABD_CFG_ADDR_WIDTH-1:0] BASE = `ABD_ADDR_CHIP_STAT_BASE + FIRST;

  // COUNTERS
  // Order follows the register map: accepted, throttled, refused, not held, overflow, packets,
  // words with the CRC words included
  wire [COUNTERS-1:0] events = {
    sent_word || sent_packet, sent_packet, overflow, not_held, refused, throttled, accepted
  };

  reg [STAT_WIDTH-1:0] count_reg[0:COUNTERS-1];
  integer index;

  always @(posedge clk) begin
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (rst || stat_clear) count_reg[index] <= {STAT_WIDTH{1'b0}};
      else if (events[index] && ~&count_reg[index]) count_reg[index] <= count_reg[index] + 1'b1;
    end
  end

  // CONFIGURATION PORT
  wire [`ABD_CFG_ADDR_WIDTH-1:0] offset = cfg_addr - BASE;
  wire select = offset < COUNTERS;
  reg cfg_hit_reg;
  reg [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit_reg   <= 1'b0;
      cfg_rdata_reg <= {`ABD_CFG_DATA_WIDTH{1'b0}};
    end else begin
      cfg_hit_reg <= cfg_valid && select;
      cfg_rdata_reg <= cfg_valid && select && !cfg_write ? count_reg[offset[2:0]] :
                                                           {`ABD_CFG_DATA_WIDTH{1'b0}};
    end
  end

  // The counters' answer joins those of the other units on the port
  assign m_cfg_rdata = s_cfg_rdata | cfg_rdata_reg;
  assign m_cfg_hit   = s_cfg_hit | cfg_hit_reg;

endmodule
