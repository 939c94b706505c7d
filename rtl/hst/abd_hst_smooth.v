// Phi and r/z smoothing of up to two closed histogram rows per cycle.
`include "abd_ctp_defs.vh"

module abd_hst_smooth (
    input                                              clk,
    input                                              rst,
    input                                              s_valid,
    input                                              s_first,
    input                                              s_end,
    input      [                                  1:0] s_count,
    input      [                                  6:0] s_row,
    input      [                   `ABD_SEQ_WIDTH-1:0] s_seq,
    input                                              s_epoch,
    input      [  2*`ABD_PHI_BINS*`ABD_HIST_WIDTH-1:0] s_hist,
    input      [          2*`ABD_HALF_WIDTH_WIDTH-1:0] s_half_width,
    input      [                                  6:0] s_rows,
    input      [                   `ABD_PHI_WIDTH-1:0] s_phi_bins,
    output reg                                         m_valid,
    output reg                                         m_first,
    output reg                                         m_end,
    output reg [                                  1:0] m_row_valid,
    output reg [                                  7:0] m_row,
    output reg [                   `ABD_SEQ_WIDTH-1:0] m_seq,
    output reg                                         m_epoch,
    output reg [2*`ABD_PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] m_smooth
);

  localparam BINS = `ABD_PHI_BINS;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam SMOOTH_WIDTH = `ABD_SMOOTH_WIDTH;
  localparam REACH = 6;  // largest half-width
  localparam TERMS = 2 * REACH + 1;
  localparam SUM_WIDTH = SMOOTH_WIDTH + 2;  // S1[r-1] + 2 S1[r] + S1[r+1] before the shift
  localparam PAIR_WIDTH = 2 * SUM_WIDTH;  // carry-save value, {carry, sum}

  // CARRY-SAVE ARITHMETIC
  // Values are kept modulo 2^SUM_WIDTH; every true sum here is below that, so dropping the top
  // carry is exact.
  function [PAIR_WIDTH-1:0] csa;
    input [SUM_WIDTH-1:0] a;
    input [SUM_WIDTH-1:0] b;
    input [SUM_WIDTH-1:0] c;
    reg [SUM_WIDTH-1:0] sum;
    reg [SUM_WIDTH-1:0] carry;
    begin
      sum   = a ^ b ^ c;
      carry = ((a & b) | (a & c) | (b & c)) << 1;
      csa   = {carry, sum};
    end
  endfunction

  // Wallace reduction of the thirteen phi terms to a carry-save pair, five full-adder levels
  function [PAIR_WIDTH-1:0] reduce_terms;
    input [TERMS*SUM_WIDTH-1:0] terms;
    reg [PAIR_WIDTH-1:0] level1_0, level1_1, level1_2, level1_3;
    reg [PAIR_WIDTH-1:0] level2_0, level2_1, level2_2;
    reg [PAIR_WIDTH-1:0] level3_0, level3_1;
    reg [PAIR_WIDTH-1:0] level4_0;
    begin
      level1_0 = csa(
          terms[0*SUM_WIDTH+:SUM_WIDTH],
          terms[1*SUM_WIDTH+:SUM_WIDTH],
          terms[2*SUM_WIDTH+:SUM_WIDTH]
      );
      level1_1 = csa(
          terms[3*SUM_WIDTH+:SUM_WIDTH],
          terms[4*SUM_WIDTH+:SUM_WIDTH],
          terms[5*SUM_WIDTH+:SUM_WIDTH]
      );
      level1_2 = csa(
          terms[6*SUM_WIDTH+:SUM_WIDTH],
          terms[7*SUM_WIDTH+:SUM_WIDTH],
          terms[8*SUM_WIDTH+:SUM_WIDTH]
      );
      level1_3 = csa(
          terms[9*SUM_WIDTH+:SUM_WIDTH],
          terms[10*SUM_WIDTH+:SUM_WIDTH],
          terms[11*SUM_WIDTH+:SUM_WIDTH]
      );

      level2_0 =
          csa(level1_0[0+:SUM_WIDTH], level1_0[SUM_WIDTH+:SUM_WIDTH], level1_1[0+:SUM_WIDTH]);
      level2_1 = csa(level1_1[SUM_WIDTH+:SUM_WIDTH], level1_2[0+:SUM_WIDTH],
                     level1_2[SUM_WIDTH+:SUM_WIDTH]);
      level2_2 = csa(level1_3[0+:SUM_WIDTH], level1_3[SUM_WIDTH+:SUM_WIDTH],
                     terms[12*SUM_WIDTH+:SUM_WIDTH]);

      level3_0 =
          csa(level2_0[0+:SUM_WIDTH], level2_0[SUM_WIDTH+:SUM_WIDTH], level2_1[0+:SUM_WIDTH]);
      level3_1 = csa(level2_1[SUM_WIDTH+:SUM_WIDTH], level2_2[0+:SUM_WIDTH],
                     level2_2[SUM_WIDTH+:SUM_WIDTH]);

      level4_0 =
          csa(level3_0[0+:SUM_WIDTH], level3_0[SUM_WIDTH+:SUM_WIDTH], level3_1[0+:SUM_WIDTH]);

      reduce_terms = csa(level4_0[0+:SUM_WIDTH], level4_0[SUM_WIDTH+:SUM_WIDTH],
                         level3_1[SUM_WIDTH+:SUM_WIDTH]);
    end
  endfunction

  // (above + 2 centre + below) >> 2 from three carry-save rows, one carry-propagate add
  function [SMOOTH_WIDTH-1:0] vertical;
    input [PAIR_WIDTH-1:0] above;
    input [PAIR_WIDTH-1:0] centre;
    input [PAIR_WIDTH-1:0] below;
    reg [PAIR_WIDTH-1:0] first_pair, second_pair, third_pair, fourth_pair;
    reg [SUM_WIDTH-1:0] total;
    reg [1:0] unused_fraction;
    begin
      first_pair = csa(above[0+:SUM_WIDTH], above[SUM_WIDTH+:SUM_WIDTH], centre[0+:SUM_WIDTH] << 1);
      second_pair =
          csa(centre[SUM_WIDTH+:SUM_WIDTH] << 1, below[0+:SUM_WIDTH], below[SUM_WIDTH+:SUM_WIDTH]);
      third_pair = csa(first_pair[0+:SUM_WIDTH], first_pair[SUM_WIDTH+:SUM_WIDTH],
                       second_pair[0+:SUM_WIDTH]);
      fourth_pair = csa(
          third_pair[0+:SUM_WIDTH],
          third_pair[SUM_WIDTH+:SUM_WIDTH],
          second_pair[SUM_WIDTH+:SUM_WIDTH]
      );
      total = fourth_pair[0+:SUM_WIDTH] + fourth_pair[SUM_WIDTH+:SUM_WIDTH];
      {vertical, unused_fraction} = total;
    end
  endfunction

  // PHI SMOOTHING, CARRY-SAVE
  wire [2*BINS*PAIR_WIDTH-1:0] phi_pair;

  genvar lane;
  genvar bin;
  genvar offset;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [`ABD_HALF_WIDTH_WIDTH-1:0] half_width =
          s_half_width[lane*`ABD_HALF_WIDTH_WIDTH+:`ABD_HALF_WIDTH_WIDTH];

      for (bin = 0; bin < BINS; bin = bin + 1) begin : g_bin
        wire [TERMS*SUM_WIDTH-1:0] terms;

        for (offset = -REACH; offset <= REACH; offset = offset + 1) begin : g_term
          localparam DISTANCE = offset < 0 ? -offset : offset;
          localparam SOURCE = bin + offset;
          localparam SLOT = offset + REACH;

          if (SOURCE >= 0 && SOURCE < BINS) begin : g_inside
            wire [HIST_WIDTH-1:0] value = s_hist[(lane*BINS+SOURCE)*HIST_WIDTH+:HIST_WIDTH];

            if (DISTANCE == 0) begin : g_centre
              assign terms[SLOT*SUM_WIDTH+:SUM_WIDTH] = {{(SUM_WIDTH - HIST_WIDTH) {1'b0}}, value};
            end else begin : g_side
              localparam [`ABD_HALF_WIDTH_WIDTH-1:0] REQUIRED = DISTANCE[`ABD_HALF_WIDTH_WIDTH-1:0];

              assign terms[SLOT*SUM_WIDTH+:SUM_WIDTH] = half_width >= REQUIRED ?
                  {{(SUM_WIDTH - HIST_WIDTH) {1'b0}}, value >> DISTANCE} : {SUM_WIDTH{1'b0}};
            end
          end else begin : g_outside
            assign terms[SLOT*SUM_WIDTH+:SUM_WIDTH] = {SUM_WIDTH{1'b0}};
          end
        end

        // Bins past the geometry are zero after smoothing as well
        assign phi_pair[(lane*BINS+bin)*PAIR_WIDTH+:PAIR_WIDTH] = bin < s_phi_bins ? reduce_terms(
            terms
        ) : {PAIR_WIDTH{1'b0}};
      end
    end
  endgenerate

  // ROW WINDOW
  // The two previous rows of the event in carry-save form; the first rows of an event see zero.
  reg [BINS*PAIR_WIDTH-1:0] previous_reg;  // row s_row - 1
  reg [BINS*PAIR_WIDTH-1:0] before_previous_reg;  // row s_row - 2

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

  // R/Z SMOOTHING
  // Lane 0 yields row s_row - 1 and lane 1 row s_row; rows outside the geometry are zero.
  wire [7:0] lane0_row = {1'b0, s_row} - 8'd1;
  wire lane0_inside = s_row != 7'd0 && lane0_row[6:0] < s_rows;
  wire lane1_inside = s_row < s_rows;

  reg [2*BINS*SMOOTH_WIDTH-1:0] smooth_next;

  integer index;

  always @(*) begin
    for (index = 0; index < BINS; index = index + 1) begin
      smooth_next[index*SMOOTH_WIDTH+:SMOOTH_WIDTH] = lane0_inside ? vertical(
        before_previous[index*PAIR_WIDTH+:PAIR_WIDTH],
        previous[index*PAIR_WIDTH+:PAIR_WIDTH],
        lane0_pair[index*PAIR_WIDTH+:PAIR_WIDTH]
      ) : {SMOOTH_WIDTH{1'b0}};
      smooth_next[(BINS+index)*SMOOTH_WIDTH+:SMOOTH_WIDTH] = lane1_inside ? vertical(
        previous[index*PAIR_WIDTH+:PAIR_WIDTH],
        lane0_pair[index*PAIR_WIDTH+:PAIR_WIDTH],
        lane1_pair[index*PAIR_WIDTH+:PAIR_WIDTH]
      ) : {SMOOTH_WIDTH{1'b0}};
    end
  end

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
    m_row <= lane0_row;
    m_seq <= s_seq;
    m_epoch <= s_epoch;
    m_smooth <= smooth_next;
  end

endmodule
