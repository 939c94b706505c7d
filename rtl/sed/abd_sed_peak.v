// 3x3 local-maximum test of up to two smoothed rows per cycle.
`include "abd_ctp_defs.vh"

module abd_sed_peak #(
    parameter PHI_BINS = `ABD_PHI_BINS
) (
    input                                              clk,
    input                                              rst,
    input                                              s_valid,
    input                                              s_first,
    input                                              s_end,
    input      [                                  1:0] s_row_valid,
    input      [                                  7:0] s_row,
    input      [                   `ABD_SEQ_WIDTH-1:0] s_seq,
    input      [     2*PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] s_smooth,
    input      [                `ABD_SMOOTH_WIDTH-1:0] s_threshold,
    output reg                                         m_valid,
    output reg                                         m_first,
    output reg                                         m_end,
    output reg [                                  1:0] m_row_valid,
    output reg [                                  7:0] m_row,
    output reg [                   `ABD_SEQ_WIDTH-1:0] m_seq,
    output reg [                       2*PHI_BINS-1:0] m_candidate,
    output     [2*PHI_BINS*`ABD_SEED_WEIGHT_WIDTH-1:0] m_weight
);

  localparam BINS = PHI_BINS;
  localparam WIDTH = `ABD_SMOOTH_WIDTH;
  localparam ROW_BUS = BINS * WIDTH;
  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;

  // LOCAL MAXIMUM
  // Strictly above the four earlier neighbours in raster order and at least equal to the four
  // later ones, so a plateau gives its first bin only. Bins past either phi edge count as zero.
  function [BINS-1:0] peaks;
    input [ROW_BUS-1:0] above;
    input [ROW_BUS-1:0] centre;
    input [ROW_BUS-1:0] below;
    input [WIDTH-1:0] threshold;
    integer bin;
    reg [WIDTH-1:0] value;
    reg [WIDTH-1:0] above_left, above_middle, above_right;
    reg [WIDTH-1:0] left, right;
    reg [WIDTH-1:0] below_left, below_middle, below_right;
    begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        value = centre[bin*WIDTH+:WIDTH];
        above_middle = above[bin*WIDTH+:WIDTH];
        below_middle = below[bin*WIDTH+:WIDTH];
        above_left = bin > 0 ? above[(bin-1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        left = bin > 0 ? centre[(bin-1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        below_left = bin > 0 ? below[(bin-1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        above_right = bin < BINS - 1 ? above[(bin+1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        right = bin < BINS - 1 ? centre[(bin+1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        below_right = bin < BINS - 1 ? below[(bin+1)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
        peaks[bin] = value >= threshold && value > above_left && value > above_middle &&
            value > above_right && value > left && value >= right && value >= below_left &&
            value >= below_middle && value >= below_right;
      end
    end
  endfunction

  // ROW WINDOW
  // old_reg is cleared on reset and at each event end instead of being muxed with s_first, which
  // fanned out to every comparator input. A zero old_reg makes the lane 0 centre of an event's
  // first message zero, so older_reg needs no clear.
  reg  [ROW_BUS-1:0] older_reg;  // smoothed row s_row - 2
  reg  [ROW_BUS-1:0] old_reg;  // smoothed row s_row - 1

  wire [ROW_BUS-1:0] lane0 = s_smooth[0+:ROW_BUS];
  wire [ROW_BUS-1:0] lane1 = s_smooth[ROW_BUS+:ROW_BUS];

  always @(posedge clk) begin
    if (s_valid && s_row_valid == 2'b01) older_reg <= old_reg;
    else if (s_valid && s_row_valid == 2'b11) older_reg <= lane0;
  end

  always @(posedge clk) begin
    if (rst || (s_valid && s_end)) old_reg <= {ROW_BUS{1'b0}};
    else if (s_valid && s_row_valid == 2'b01) old_reg <= lane0;
    else if (s_valid && s_row_valid == 2'b11) old_reg <= lane1;
  end

  // CANDIDATES
  // Lane 0 tests row s_row - 1, lane 1 tests row s_row.
  wire [BINS-1:0] lane0_peaks = peaks(older_reg, old_reg, lane0, s_threshold);
  wire [BINS-1:0] lane1_peaks = peaks(old_reg, lane0, lane1, s_threshold);

  // SEED WEIGHTS
  // Every centre bin gets its weight beside the comparators, so a kept seed finds its weight
  // selected with its phi and the seed bus keeps its timing. The weight modules hold the stage
  // register, and their table and add run beside the rank stage.
  genvar weight_bin;

  generate
    for (weight_bin = 0; weight_bin < BINS; weight_bin = weight_bin + 1) begin : g_weight
      abd_sed_weight u_lane0 (
          .clk(clk),
          .s_value(old_reg[weight_bin*WIDTH+:WIDTH]),
          .m_weight(m_weight[weight_bin*WEIGHT_WIDTH+:WEIGHT_WIDTH])
      );

      abd_sed_weight u_lane1 (
          .clk(clk),
          .s_value(lane0[weight_bin*WIDTH+:WIDTH]),
          .m_weight(m_weight[(BINS+weight_bin)*WEIGHT_WIDTH+:WEIGHT_WIDTH])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
      m_first <= 1'b0;
      m_end <= 1'b0;
      m_row_valid <= 2'b00;
    end else begin
      m_valid <= s_valid;
      m_first <= s_valid && s_first;
      m_end <= s_valid && s_end;
      m_row_valid <= s_valid ? s_row_valid : 2'b00;
    end
  end

  always @(posedge clk) begin
    m_row <= s_row - 8'd1;
    m_seq <= s_seq;
    m_candidate <= {
      s_row_valid[1] ? lane1_peaks : {BINS{1'b0}}, s_row_valid[0] ? lane0_peaks : {BINS{1'b0}}
    };
  end

endmodule
