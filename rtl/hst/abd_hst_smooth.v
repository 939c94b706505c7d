// Phi and r/z smoothing of up to two closed histogram rows per cycle.
`include "abd_ctp_defs.vh"

module abd_hst_smooth #(
    parameter PHI_BINS = `ABD_PHI_BINS
) (
    input                                     clk,
    input                                     rst,
    input                                     s_valid,
    input                                     s_first,
    input                                     s_end,
    input  [                             1:0] s_count,
    input  [                             6:0] s_row,
    input  [              `ABD_SEQ_WIDTH-1:0] s_seq,
    input                                     s_epoch,
    input  [  2*PHI_BINS*`ABD_HIST_WIDTH-1:0] s_hist,
    input  [                             6:0] s_next_row,
    input  [     2*`ABD_HALF_WIDTH_WIDTH-1:0] s_next_half_width,
    input  [                             6:0] s_next_rows,
    input  [              `ABD_PHI_WIDTH-1:0] s_next_phi_bins,
    output                                    m_valid,
    output                                    m_first,
    output                                    m_end,
    output [                             1:0] m_row_valid,
    output [                             7:0] m_row,
    output [              `ABD_SEQ_WIDTH-1:0] m_seq,
    output                                    m_epoch,
    output [2*PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] m_smooth
);

  localparam BINS = PHI_BINS;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam SMOOTH_WIDTH = `ABD_SMOOTH_WIDTH;
  localparam REACH = 6;  // largest half-width
  localparam TERMS = 2 * REACH + 1;
  localparam PAIR_WIDTH = 2 * (SMOOTH_WIDTH + 2);  // carry-save value, {carry, sum}
  localparam HALF_WIDTH_WIDTH = `ABD_HALF_WIDTH_WIDTH;

  // A row control enters up to four cells of a bin slice, so a copy serves eight slices
  localparam SLICES_PER_COPY = 8;
  localparam ROW_COPIES = (BINS + SLICES_PER_COPY - 1) / SLICES_PER_COPY;  // per lane

  wire [2*BINS*PAIR_WIDTH-1:0] phi_pair;  // from the bin slices, carry-save
  wire [BINS*PAIR_WIDTH-1:0] previous;  // row s_row - 1
  wire [BINS*PAIR_WIDTH-1:0] before_previous;  // row s_row - 2
  wire [BINS*PAIR_WIDTH-1:0] lane0_pair = phi_pair[0+:BINS*PAIR_WIDTH];
  // lane l, copy c at index l*ROW_COPIES + c
  wire [2*ROW_COPIES*HALF_WIDTH_WIDTH-1:0] half_width_copy;
  wire [2*ROW_COPIES-1:0] row_inside_copy;
  wire [BINS-1:0] next_bin_inside;

  // ROW WINDOW AND CONTROLS
  abd_hst_smooth_window #(
      .PHI_BINS  (PHI_BINS),
      .ROW_COPIES(ROW_COPIES)
  ) u_window (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_first(s_first),
      .s_end(s_end),
      .s_count(s_count),
      .s_row(s_row),
      .s_seq(s_seq),
      .s_epoch(s_epoch),
      .s_pair(phi_pair),
      .s_next_row(s_next_row),
      .s_next_half_width(s_next_half_width),
      .s_next_rows(s_next_rows),
      .s_next_phi_bins(s_next_phi_bins),
      .m_previous(previous),
      .m_before_previous(before_previous),
      .m_half_width_copy(half_width_copy),
      .m_row_inside_copy(row_inside_copy),
      .m_next_bin_inside(next_bin_inside),
      .m_valid(m_valid),
      .m_first(m_first),
      .m_end(m_end),
      .m_row_valid(m_row_valid),
      .m_row(m_row),
      .m_seq(m_seq),
      .m_epoch(m_epoch)
  );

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
            .s_next_bin_inside(next_bin_inside[bin]),
            .s_row_inside(row_inside_copy[COPY]),
            .s_above(above[bin*PAIR_WIDTH+:PAIR_WIDTH]),
            .s_centre(centre[bin*PAIR_WIDTH+:PAIR_WIDTH]),
            .m_pair(phi_pair[(lane*BINS+bin)*PAIR_WIDTH+:PAIR_WIDTH]),
            .m_smooth(m_smooth[(lane*BINS+bin)*SMOOTH_WIDTH+:SMOOTH_WIDTH])
        );
      end
    end
  endgenerate

endmodule
