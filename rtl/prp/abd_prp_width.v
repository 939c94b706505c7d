// Energy-weighted width of one coordinate from its exact variance numerator.
`include "abd_ctp_defs.vh"

module abd_prp_width #(
    parameter FIRST_MOMENT_WIDTH  = 35,  // sum of E*x
    parameter SECOND_MOMENT_WIDTH = 41   // sum of E*x^2
) (
    input  wire                           clk,
    input  wire [   `ABD_SUM_E_WIDTH-1:0] energy,         // stage 0
    input  wire [ FIRST_MOMENT_WIDTH-1:0] first_moment,   // stage 0
    input  wire [SECOND_MOMENT_WIDTH-1:0] second_moment,  // stage 0
    input  wire [                    4:0] exponent,       // stage 2
    input  wire [                   19:0] reciprocal,     // stage 10
    input  wire                           clear,          // stage 10
    output reg  [                   15:0] width_reg       // stage 12
);

  localparam Z_WIDTH = 72;
  localparam DIGITS = 8;

  function [2*Z_WIDTH-1:0] csa;
    input [Z_WIDTH-1:0] a;
    input [Z_WIDTH-1:0] b;
    input [Z_WIDTH-1:0] c;
    begin
      csa = {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
    end
  endfunction

  // STAGE 1: LIMB PRODUCTS
  wire [15:0] e0 = energy[15:0];
  wire [12:0] e1 = energy[28:16];
  wire [15:0] s0 = second_moment[15:0];
  wire [15:0] s1 = second_moment[31:16];
  wire [SECOND_MOMENT_WIDTH-33:0] s2 = second_moment[SECOND_MOMENT_WIDTH-1:32];
  wire [15:0] a0 = first_moment[15:0];
  wire [15:0] a1 = first_moment[31:16];
  wire [FIRST_MOMENT_WIDTH-33:0] a2 = first_moment[FIRST_MOMENT_WIDTH-1:32];

  reg [31:0] p00_reg;
  reg [31:0] p01_reg;
  reg [28:0] p10_reg;
  reg [SECOND_MOMENT_WIDTH-17:0] p02_reg;
  reg [28:0] p11_reg;
  reg [SECOND_MOMENT_WIDTH-20:0] p12_reg;
  reg [31:0] q00_reg;
  reg [31:0] q01_reg;
  reg [FIRST_MOMENT_WIDTH-17:0] q02_reg;
  reg [31:0] q11_reg;
  reg [FIRST_MOMENT_WIDTH-17:0] q12_reg;
  reg [2*FIRST_MOMENT_WIDTH-65:0] q22_reg;

  always @(posedge clk) begin
    p00_reg <= e0 * s0;
    p01_reg <= e0 * s1;
    p10_reg <= e1 * s0;
    p02_reg <= e0 * s2;
    p11_reg <= e1 * s1;
    p12_reg <= e1 * s2;
    q00_reg <= a0 * a0;
    q01_reg <= a0 * a1;
    q02_reg <= a0 * a2;
    q11_reg <= a1 * a1;
    q12_reg <= a1 * a2;
    q22_reg <= a2 * a2;
  end

  // STAGE 2: CARRY-SAVE TREE AND CHUNK ADDS
  // Z = E*S2 - S1^2 is exact modulo 2^72 and below 2^72 for a real cluster. The six squared
  // terms are subtracted as ~x with +6 placed in the empty low bits of an E*S2 term.
  wire [Z_WIDTH-1:0] term_p00 = {{(Z_WIDTH - 32) {1'b0}}, p00_reg};
  wire [Z_WIDTH-1:0] term_p01 = ({{(Z_WIDTH - 32) {1'b0}}, p01_reg} << 16) | 72'd6;
  wire [Z_WIDTH-1:0] term_p10 = {{(Z_WIDTH - 29) {1'b0}}, p10_reg} << 16;
  wire [Z_WIDTH-1:0] term_p02 = {{(Z_WIDTH - SECOND_MOMENT_WIDTH + 16) {1'b0}}, p02_reg} << 32;
  wire [Z_WIDTH-1:0] term_p11 = {{(Z_WIDTH - 29) {1'b0}}, p11_reg} << 32;
  wire [Z_WIDTH-1:0] term_p12 = {{(Z_WIDTH - SECOND_MOMENT_WIDTH + 19) {1'b0}}, p12_reg} << 48;
  wire [Z_WIDTH-1:0] term_q00 = ~{{(Z_WIDTH - 32) {1'b0}}, q00_reg};
  wire [Z_WIDTH-1:0] term_q01 = ~({{(Z_WIDTH - 32) {1'b0}}, q01_reg} << 17);
  wire [Z_WIDTH-1:0] term_q02 = ~({{(Z_WIDTH - FIRST_MOMENT_WIDTH + 16) {1'b0}}, q02_reg} << 33);
  wire [Z_WIDTH-1:0] term_q11 = ~({{(Z_WIDTH - 32) {1'b0}}, q11_reg} << 32);
  wire [Z_WIDTH-1:0] term_q12 = ~({{(Z_WIDTH - FIRST_MOMENT_WIDTH + 16) {1'b0}}, q12_reg} << 49);
  wire [Z_WIDTH-1:0] term_q22 = ~({{(Z_WIDTH - 2 * FIRST_MOMENT_WIDTH + 64) {1'b0}}, q22_reg} << 64);

  wire [2*Z_WIDTH-1:0] level1_a = csa(term_p00, term_p01, term_p10);
  wire [2*Z_WIDTH-1:0] level1_b = csa(term_p02, term_p11, term_p12);
  wire [2*Z_WIDTH-1:0] level1_c = csa(term_q00, term_q01, term_q02);
  wire [2*Z_WIDTH-1:0] level1_d = csa(term_q11, term_q12, term_q22);
  wire [2*Z_WIDTH-1:0] level2_a = csa(
      level1_a[Z_WIDTH-1:0], level1_a[2*Z_WIDTH-1:Z_WIDTH], level1_b[Z_WIDTH-1:0]
  );
  wire [2*Z_WIDTH-1:0] level2_b = csa(
      level1_b[2*Z_WIDTH-1:Z_WIDTH], level1_c[Z_WIDTH-1:0], level1_c[2*Z_WIDTH-1:Z_WIDTH]
  );
  wire [2*Z_WIDTH-1:0] level3_a = csa(
      level2_a[Z_WIDTH-1:0], level2_a[2*Z_WIDTH-1:Z_WIDTH], level2_b[Z_WIDTH-1:0]
  );
  wire [2*Z_WIDTH-1:0] level3_b = csa(
      level2_b[2*Z_WIDTH-1:Z_WIDTH], level1_d[Z_WIDTH-1:0], level1_d[2*Z_WIDTH-1:Z_WIDTH]
  );
  wire [2*Z_WIDTH-1:0] level4 = csa(
      level3_a[Z_WIDTH-1:0], level3_a[2*Z_WIDTH-1:Z_WIDTH], level3_b[Z_WIDTH-1:0]
  );
  wire [2*Z_WIDTH-1:0] level5 = csa(
      level4[Z_WIDTH-1:0], level4[2*Z_WIDTH-1:Z_WIDTH], level3_b[2*Z_WIDTH-1:Z_WIDTH]
  );
  wire [Z_WIDTH-1:0] vector_sum = level5[Z_WIDTH-1:0];
  wire [Z_WIDTH-1:0] vector_carry = level5[2*Z_WIDTH-1:Z_WIDTH];

  // Carry select over three 24-bit chunks
  reg [24:0] chunk0_reg;
  reg [24:0] chunk1_reg;
  reg [24:0] chunk1_inc_reg;
  reg [23:0] chunk2_reg;
  reg [23:0] chunk2_inc_reg;

  always @(posedge clk) begin
    chunk0_reg     <= {1'b0, vector_sum[23:0]} + {1'b0, vector_carry[23:0]};
    chunk1_reg     <= {1'b0, vector_sum[47:24]} + {1'b0, vector_carry[47:24]};
    chunk1_inc_reg <= {1'b0, vector_sum[47:24]} + {1'b0, vector_carry[47:24]} + 25'd1;
    chunk2_reg     <= vector_sum[71:48] + vector_carry[71:48];
    chunk2_inc_reg <= vector_sum[71:48] + vector_carry[71:48] + 24'd1;
  end

  // STAGE 3: RADICAND AND FIRST DIGIT
  wire [24:0] chunk1 = chunk0_reg[24] ? chunk1_inc_reg : chunk1_reg;
  wire [23:0] chunk2 = chunk1[24] ? chunk2_inc_reg : chunk2_reg;
  wire [Z_WIDTH-1:0] numerator = {chunk2, chunk1[23:0], chunk0_reg[23:0]};
  wire [Z_WIDTH+15:0] radicand_shifted = {numerator, 16'd0} >> {exponent, 1'b0};
  wire [31:0] radicand = radicand_shifted[31:0];
  wire [3:0] top = radicand[31:28];
  wire [1:0] first_digit = top >= 4'd9 ? 2'd3 : top >= 4'd4 ? 2'd2 : top >= 4'd1 ? 2'd1 : 2'd0;

  wire [3:0] first_square = first_digit == 2'd3 ? 4'd9 : first_digit == 2'd2 ? 4'd4 :
                            {3'd0, first_digit[0]};
  wire [3:0] first_rest = top - first_square;

  reg [1:0] root1_reg;
  reg [2:0] rest1_reg;
  reg [27:0] radicand1_reg;

  always @(posedge clk) begin
    root1_reg     <= first_digit;
    rest1_reg     <= first_rest[2:0];
    radicand1_reg <= radicand[27:0];
  end

  // STAGES 4 TO 10: ROOT DIGITS
  genvar digit;
  generate
    for (digit = 2; digit <= DIGITS; digit = digit + 1) begin : g_digit
      wire [2*digit-3:0] root_in;
      wire [2*digit-2:0] rest_in;
      wire [3:0] bits_in;
      wire [2*digit-1:0] root_out;
      wire [2*digit:0] rest_out;

      if (digit == 2) begin : g_first
        assign root_in = root1_reg;
        assign rest_in = rest1_reg;
        assign bits_in = radicand1_reg[27:24];
      end else begin : g_next
        assign root_in = g_digit[digit-1].root_reg;
        assign rest_in = g_digit[digit-1].rest_reg;
        assign bits_in = g_digit[digit-1].g_radicand.radicand_reg[35-4*digit:32-4*digit];
      end

      abd_prp_root_digit #(
          .DIGIT(digit)
      ) u_digit (
          .root_in (root_in),
          .rest_in (rest_in),
          .bits_in (bits_in),
          .root_out(root_out),
          .rest_out(rest_out)
      );

      reg [2*digit-1:0] root_reg;
      reg [  2*digit:0] rest_reg;

      always @(posedge clk) begin
        root_reg <= root_out;
        rest_reg <= rest_out;
      end

      if (digit < DIGITS) begin : g_radicand
        reg [31-4*digit:0] radicand_reg;

        if (digit == 2) begin : g_first
          always @(posedge clk) radicand_reg <= radicand1_reg[23:0];
        end else begin : g_next
          always @(posedge clk)
            radicand_reg <= g_digit[digit-1].g_radicand.radicand_reg[31-4*digit:0];
        end
      end
    end
  endgenerate

  // STAGE 11: ROUNDING BIT AND PRODUCTS
  wire [15:0] root = g_digit[DIGITS].root_reg;
  wire [16:0] rest = g_digit[DIGITS].rest_reg;

  reg         round_up_reg;
  reg  [31:0] product_low_reg;
  reg  [19:0] product_high_reg;
  reg  [19:0] reciprocal11_reg;
  reg         clear_reg;

  always @(posedge clk) begin
    round_up_reg     <= rest > {1'b0, root};
    product_low_reg  <= root * reciprocal[15:0];
    product_high_reg <= root * reciprocal[19:16];
    reciprocal11_reg <= reciprocal;
    clear_reg        <= clear;
  end

  // STAGE 12: SUM, ROUND AND SATURATE
  localparam SUM_WIDTH = 37;

  wire [SUM_WIDTH-1:0] term_low = {5'd0, product_low_reg};
  wire [SUM_WIDTH-1:0] term_high = {1'b0, product_high_reg, 16'd0};
  wire [SUM_WIDTH-1:0] term_round = round_up_reg ? {17'd0, reciprocal11_reg} : {SUM_WIDTH{1'b0}};
  wire [SUM_WIDTH-1:0] term_half = 37'd1 << 19;
  wire [SUM_WIDTH-1:0] round_sum1 = term_low ^ term_high ^ term_round;
  wire [SUM_WIDTH-1:0] round_carry1 = ((term_low & term_high) | (term_low & term_round) |
                                       (term_high & term_round)) << 1;
  wire [SUM_WIDTH-1:0] round_sum2 = round_sum1 ^ round_carry1 ^ term_half;
  wire [SUM_WIDTH-1:0] round_carry2 = ((round_sum1 & round_carry1) | (round_sum1 & term_half) |
                                       (round_carry1 & term_half)) << 1;
  wire [20:0] low_part = {1'b0, round_sum2[19:0]} + {1'b0, round_carry2[19:0]};
  wire [16:0] high_part = round_sum2[36:20] + round_carry2[36:20];
  wire [16:0] high_part_inc = round_sum2[36:20] + round_carry2[36:20] + 17'd1;
  wire [16:0] scaled_width = low_part[20] ? high_part_inc : high_part;

  // The radicand of a real cluster is below 2^32, and the first remainder below 7
  wire unused_bits = ^{radicand_shifted[Z_WIDTH+15:32], first_rest[3], low_part[19:0]};

  always @(posedge clk) begin
    if (clear_reg) width_reg <= 16'd0;
    else if (scaled_width[16]) width_reg <= 16'hFFFF;
    else width_reg <= scaled_width[15:0];
  end

endmodule
