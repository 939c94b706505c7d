// Row window, row control copies and output register of the hst smoothing.
`include "abd_ctp_defs.vh"

module abd_hst_smooth_window #(
    parameter PHI_BINS   = `ABD_PHI_BINS,
    parameter ROW_COPIES = (PHI_BINS + 7) / 8  // per lane, one per eight bin slices
) (
    input                                               clk,
    input                                               rst,
    input                                               s_valid,
    input                                               s_first,
    input                                               s_end,
    input      [                                   1:0] s_count,
    input      [                                   6:0] s_row,
    input      [                    `ABD_SEQ_WIDTH-1:0] s_seq,
    input                                               s_epoch,
    input      [2*PHI_BINS*2*(`ABD_SMOOTH_WIDTH+2)-1:0] s_pair,
    input      [                                   6:0] s_next_row,
    input      [           2*`ABD_HALF_WIDTH_WIDTH-1:0] s_next_half_width,
    input      [                                   6:0] s_next_rows,
    input      [                    `ABD_PHI_WIDTH-1:0] s_next_phi_bins,
    output     [  PHI_BINS*2*(`ABD_SMOOTH_WIDTH+2)-1:0] m_previous,
    output     [  PHI_BINS*2*(`ABD_SMOOTH_WIDTH+2)-1:0] m_before_previous,
    output     [2*ROW_COPIES*`ABD_HALF_WIDTH_WIDTH-1:0] m_half_width_copy,
    output     [                      2*ROW_COPIES-1:0] m_row_inside_copy,
    output     [                          PHI_BINS-1:0] m_next_bin_inside,
    output reg                                          m_valid,
    output reg                                          m_first,
    output reg                                          m_end,
    output reg [                                   1:0] m_row_valid,
    output reg [                                   7:0] m_row,
    output reg [                    `ABD_SEQ_WIDTH-1:0] m_seq,
    output reg                                          m_epoch
);

  localparam BINS = PHI_BINS;
  localparam SMOOTH_WIDTH = `ABD_SMOOTH_WIDTH;
  localparam PAIR_WIDTH = 2 * (SMOOTH_WIDTH + 2);  // carry-save value, {carry, sum}
  localparam HALF_WIDTH_WIDTH = `ABD_HALF_WIDTH_WIDTH;

  // ROW WINDOW
  // The two previous rows of the event in carry-save form; the first rows of an event see zero.
  reg [BINS*PAIR_WIDTH-1:0] previous_reg;  // row s_row - 1
  reg [BINS*PAIR_WIDTH-1:0] before_previous_reg;  // row s_row - 2

  localparam [BINS*PAIR_WIDTH-1:0] ZERO_ROW = 0;

  wire [BINS*PAIR_WIDTH-1:0] previous = s_first ? ZERO_ROW : previous_reg;
  wire [BINS*PAIR_WIDTH-1:0] before_previous = s_first ? ZERO_ROW : before_previous_reg;
  wire [BINS*PAIR_WIDTH-1:0] lane0_pair = s_pair[0+:BINS*PAIR_WIDTH];
  wire [BINS*PAIR_WIDTH-1:0] lane1_pair = s_pair[BINS*PAIR_WIDTH+:BINS*PAIR_WIDTH];

  always @(posedge clk) begin
    if (s_valid && s_count == 2'd1) begin
      before_previous_reg <= previous;
      previous_reg <= lane0_pair;
    end else if (s_valid && s_count == 2'd2) begin
      before_previous_reg <= lane0_pair;
      previous_reg <= lane1_pair;
    end
  end

  assign m_previous = previous;
  assign m_before_previous = before_previous;

  // ROW CONTROL COPIES
  // Lane 0 yields row s_row - 1 and lane 1 row s_row; rows outside the geometry are zero. The row
  // controls come one cycle ahead, and every group of bin slices of a lane gets its own register
  // copy of them, because one driver cannot reach every slice across the kept slice boundaries in
  // a cycle. The copies share their input, so Yosys merges them unless each is its own register
  // with its always block marked keep (bits of one register with the same input are merged even
  // then).
  wire [7:0] lane0_row = {1'b0, s_row} - 8'd1;
  wire [6:0] next_lane0_row = s_next_row - 7'd1;
  wire next_lane0_inside = s_next_row != 7'd0 && next_lane0_row < s_next_rows;
  wire next_lane1_inside = s_next_row < s_next_rows;

  wire [1:0] next_row_inside = {next_lane1_inside, next_lane0_inside};

  genvar row_copy;

  generate
    for (row_copy = 0; row_copy < 2 * ROW_COPIES; row_copy = row_copy + 1) begin : g_row_copy
      localparam LANE = row_copy / ROW_COPIES;

      (* keep *) reg [HALF_WIDTH_WIDTH-1:0] half_width_reg;
      (* keep *) reg row_inside_reg;

      (* keep *)
      always @(posedge clk) begin
        half_width_reg <= s_next_half_width[LANE*HALF_WIDTH_WIDTH+:HALF_WIDTH_WIDTH];
        row_inside_reg <= next_row_inside[LANE];
      end

      assign m_half_width_copy[row_copy*HALF_WIDTH_WIDTH+:HALF_WIDTH_WIDTH] = half_width_reg;
      assign m_row_inside_copy[row_copy] = row_inside_reg;
    end
  endgenerate

  // BIN INSIDE FLAGS
  // The flag of a bin is shared by its two lanes, and each slice registers it.
  genvar bin;

  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin_inside
      assign m_next_bin_inside[bin] = bin < s_next_phi_bins;
    end
  endgenerate

  // OUTPUT REGISTER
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
      m_row_valid <= s_valid ? {s_count == 2'd2, s_count != 2'd0} : 2'b00;
    end
  end

  always @(posedge clk) begin
    m_row   <= lane0_row;
    m_seq   <= s_seq;
    m_epoch <= s_epoch;
  end

endmodule
