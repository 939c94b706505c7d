// Phi and r/z smoothing of up to two closed histogram rows per cycle.
`include "abd_ctp_defs.vh"

module abd_hst_smooth #(
    parameter PHI_BINS = `ABD_PHI_BINS
) (
    input                                         clk,
    input                                         rst,
    input                                         s_valid,
    input                                         s_first,
    input                                         s_end,
    input      [                             1:0] s_count,
    input      [                             6:0] s_row,
    input      [              `ABD_SEQ_WIDTH-1:0] s_seq,
    input                                         s_epoch,
    input      [  2*PHI_BINS*`ABD_HIST_WIDTH-1:0] s_hist,
    input      [                             6:0] s_next_row,
    input      [     2*`ABD_HALF_WIDTH_WIDTH-1:0] s_next_half_width,
    input      [                             6:0] s_next_rows,
    input      [              `ABD_PHI_WIDTH-1:0] s_next_phi_bins,
    output reg                                    m_valid,
    output reg                                    m_first,
    output reg                                    m_end,
    output reg [                             1:0] m_row_valid,
    output reg [                             7:0] m_row,
    output reg [              `ABD_SEQ_WIDTH-1:0] m_seq,
    output reg                                    m_epoch,
    output     [2*PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] m_smooth
);

  localparam BINS = PHI_BINS;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam SMOOTH_WIDTH = `ABD_SMOOTH_WIDTH;
  localparam REACH = 6;  // largest half-width
  localparam TERMS = 2 * REACH + 1;
  localparam PAIR_WIDTH = 2 * (SMOOTH_WIDTH + 2);  // carry-save value, {carry, sum}

  wire [2*BINS*PAIR_WIDTH-1:0] phi_pair;  // from the bin slices, carry-save

  // ROW WINDOW
  // The two previous rows of the event in carry-save form; the first rows of an event see zero.
  reg  [  BINS*PAIR_WIDTH-1:0] previous_reg;  // row s_row - 1
  reg  [  BINS*PAIR_WIDTH-1:0] before_previous_reg;  // row s_row - 2

  localparam [BINS*PAIR_WIDTH-1:0] ZERO_ROW = 0;

  wire [BINS*PAIR_WIDTH-1:0] previous = s_first ? ZERO_ROW : previous_reg;
  wire [BINS*PAIR_WIDTH-1:0] before_previous = s_first ? ZERO_ROW : before_previous_reg;
  wire [BINS*PAIR_WIDTH-1:0] lane0_pair = phi_pair[0+:BINS*PAIR_WIDTH];
  wire [BINS*PAIR_WIDTH-1:0] lane1_pair = phi_pair[BINS*PAIR_WIDTH+:BINS*PAIR_WIDTH];

  always @(posedge clk) begin
    if (s_valid && s_count == 2'd1) begin
      before_previous_reg <= previous;
      previous_reg <= lane0_pair;
    end else if (s_valid && s_count == 2'd2) begin
      before_previous_reg <= lane0_pair;
      previous_reg <= lane1_pair;
    end
  end

  // ROW CONTROL COPIES
  // Lane 0 yields row s_row - 1 and lane 1 row s_row; rows outside the geometry are zero. The row
  // controls come one cycle ahead, and every group of bin slices of a lane gets its own register
  // copy of them, because one driver cannot reach every slice across the kept slice boundaries in
  // a cycle. A control enters up to four cells of a slice, so a copy serves eight slices. The
  // copies share their input, so Yosys merges them unless each is its own register with its
  // always block marked keep (bits of one register with the same input are merged even then).
  localparam SLICES_PER_COPY = 8;
  localparam ROW_COPIES = (BINS + SLICES_PER_COPY - 1) / SLICES_PER_COPY;  // per lane
  localparam HALF_WIDTH_WIDTH = `ABD_HALF_WIDTH_WIDTH;

  wire [7:0] lane0_row = {1'b0, s_row} - 8'd1;
  wire [6:0] next_lane0_row = s_next_row - 7'd1;
  wire next_lane0_inside = s_next_row != 7'd0 && next_lane0_row < s_next_rows;
  wire next_lane1_inside = s_next_row < s_next_rows;

  wire [1:0] next_row_inside = {next_lane1_inside, next_lane0_inside};
  // lane l, copy c at index l*ROW_COPIES + c
  wire [2*ROW_COPIES*HALF_WIDTH_WIDTH-1:0] half_width_copy;
  wire [2*ROW_COPIES-1:0] row_inside_copy;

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

      assign half_width_copy[row_copy*HALF_WIDTH_WIDTH+:HALF_WIDTH_WIDTH] = half_width_reg;
      assign row_inside_copy[row_copy] = row_inside_reg;
    end
  endgenerate

  // BIN SLICES
  // Every slice is the same module, and the bins near the ends see zero past the row.

  genvar lane;
  genvar bin;
  genvar offset;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [BINS*PAIR_WIDTH-1:0] above = lane == 0 ? before_previous : previous;
      wire [BINS*PAIR_WIDTH-1:0] centre = lane == 0 ? previous : lane0_pair;

      for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
        localparam COPY = lane * ROW_COPIES + bin / SLICES_PER_COPY;

        wire [TERMS*HIST_WIDTH-1:0] window;

        for (offset = -REACH; offset <= REACH; offset = offset + 1) begin : g_term
          localparam SOURCE = bin + offset;
          localparam SLOT = offset + REACH;

          if (SOURCE >= 0 && SOURCE < BINS) begin : g_inside
            assign window[SLOT*HIST_WIDTH+:HIST_WIDTH] =
                s_hist[(lane*BINS+SOURCE)*HIST_WIDTH+:HIST_WIDTH];
          end else begin : g_outside
            assign window[SLOT*HIST_WIDTH+:HIST_WIDTH] = {HIST_WIDTH{1'b0}};
          end
        end

        abd_hst_smooth_bin u_bin (
            .clk(clk),
            .s_window(window),
            .s_half_width(half_width_copy[COPY*HALF_WIDTH_WIDTH+:HALF_WIDTH_WIDTH]),
            .s_next_bin_inside(bin < s_next_phi_bins),
            .s_row_inside(row_inside_copy[COPY]),
            .s_above(above[bin*PAIR_WIDTH+:PAIR_WIDTH]),
            .s_centre(centre[bin*PAIR_WIDTH+:PAIR_WIDTH]),
            .m_pair(phi_pair[(lane*BINS+bin)*PAIR_WIDTH+:PAIR_WIDTH]),
            .m_smooth(m_smooth[(lane*BINS+bin)*SMOOTH_WIDTH+:SMOOTH_WIDTH])
        );
      end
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
