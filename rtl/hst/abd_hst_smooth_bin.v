// Phi and r/z smoothing of one bin of one row lane, with its output register.
`include "abd_ctp_defs.vh"

module abd_hst_smooth_bin (
    input                                    clk,
    input      [     13*`ABD_HIST_WIDTH-1:0] s_window,
    input      [  `ABD_HALF_WIDTH_WIDTH-1:0] s_half_width,
    input                                    s_next_bin_inside,
    input                                    s_row_inside,
    input      [2*(`ABD_SMOOTH_WIDTH+2)-1:0] s_above,
    input      [2*(`ABD_SMOOTH_WIDTH+2)-1:0] s_centre,
    output     [2*(`ABD_SMOOTH_WIDTH+2)-1:0] m_pair,
    output reg [      `ABD_SMOOTH_WIDTH-1:0] m_smooth
);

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

  // BIN CONTROL
  // The row controls arrive registered, and the inside flag of the bin a cycle early.
  reg bin_inside_reg;

  always @(posedge clk) begin
    bin_inside_reg <= s_next_bin_inside;
  end

  // PHI TERMS
  // The window is centred on the bin, and a term at distance d counts only when the row's
  // half-width reaches d.
  wire [TERMS*SUM_WIDTH-1:0] terms;

  genvar offset;

  generate
    for (offset = -REACH; offset <= REACH; offset = offset + 1) begin : g_term
      localparam DISTANCE = offset < 0 ? -offset : offset;
      localparam SLOT = offset + REACH;

      wire [HIST_WIDTH-1:0] value = s_window[SLOT*HIST_WIDTH+:HIST_WIDTH];

      if (DISTANCE == 0) begin : g_centre
        assign terms[SLOT*SUM_WIDTH+:SUM_WIDTH] = {{(SUM_WIDTH - HIST_WIDTH) {1'b0}}, value};
      end else begin : g_side
        localparam [`ABD_HALF_WIDTH_WIDTH-1:0] REQUIRED = DISTANCE[`ABD_HALF_WIDTH_WIDTH-1:0];

        assign terms[SLOT*SUM_WIDTH+:SUM_WIDTH] = s_half_width >= REQUIRED ?
            {{(SUM_WIDTH - HIST_WIDTH) {1'b0}}, value >> DISTANCE} : {SUM_WIDTH{1'b0}};
      end
    end
  endgenerate

  // PHI SUM
  // Bins past the geometry are zero after smoothing as well
  assign m_pair = bin_inside_reg ? reduce_terms(terms) : {PAIR_WIDTH{1'b0}};

  // R/Z KERNEL
  wire [SMOOTH_WIDTH-1:0] smooth_next = s_row_inside ? vertical(
      s_above, s_centre, m_pair
  ) : {SMOOTH_WIDTH{1'b0}};

  always @(posedge clk) begin
    m_smooth <= smooth_next;
  end

endmodule
