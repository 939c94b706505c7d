// Ratio of a cluster sum to an energy sum (E or Et), rounded to a 16-bit property.
`include "abd_ctp_defs.vh"

module abd_prp_ratio #(
    parameter SUM_WIDTH = 35,
    parameter SHIFT     = 16   // 16 for a u8.8 mean, 23 for a u1.15 fraction, 14 for the u10.6 time
) (
    input  wire                 clk,
    input  wire [SUM_WIDTH-1:0] sum,         // stage 0
    input  wire [          4:0] exponent,    // stage 1
    input  wire [         19:0] reciprocal,  // stage 6
    output reg  [         15:0] ratio_reg    // stage 9
);

  localparam SCALED_WIDTH = SUM_WIDTH + SHIFT;
  localparam PRODUCT_WIDTH = 46;

  // STAGE 1
  reg [SUM_WIDTH-1:0] sum1_reg;

  always @(posedge clk) begin
    sum1_reg <= sum;
  end

  // STAGE 2: NORMALIZE BY THE ENERGY EXPONENT
  // A real cluster keeps A below 2^25. Larger values are clamped so that the result saturates.
  wire [SCALED_WIDTH-1:0] scaled = {sum1_reg, {SHIFT{1'b0}}} >> exponent;
  wire                    scaled_over = |scaled[SCALED_WIDTH-1:25];
  reg  [            24:0] scaled2_reg;

  always @(posedge clk) begin
    scaled2_reg <= scaled_over ? {25{1'b1}} : scaled[24:0];
  end

  // STAGES 3 TO 6: ALIGN WITH THE RECIPROCAL
  reg [24:0] scaled3_reg;
  reg [24:0] scaled4_reg;
  reg [24:0] scaled5_reg;
  reg [24:0] scaled6_reg;

  always @(posedge clk) begin
    scaled3_reg <= scaled2_reg;
    scaled4_reg <= scaled3_reg;
    scaled5_reg <= scaled4_reg;
    scaled6_reg <= scaled5_reg;
  end

  // STAGE 7: PARTIAL PRODUCTS
  reg [31:0] product_ll_reg;
  reg [19:0] product_lh_reg;
  reg [24:0] product_hl_reg;
  reg [12:0] product_hh_reg;

  always @(posedge clk) begin
    product_ll_reg <= scaled6_reg[15:0] * reciprocal[15:0];
    product_lh_reg <= scaled6_reg[15:0] * reciprocal[19:16];
    product_hl_reg <= scaled6_reg[24:16] * reciprocal[15:0];
    product_hh_reg <= scaled6_reg[24:16] * reciprocal[19:16];
  end

  // STAGE 8: CARRY-SAVE SUM AND LOW 28 BITS
  wire [PRODUCT_WIDTH-1:0] term0 = {14'd0, product_ll_reg};
  wire [PRODUCT_WIDTH-1:0] term1 = {10'd0, product_lh_reg, 16'd0};
  wire [PRODUCT_WIDTH-1:0] term2 = {5'd0, product_hl_reg, 16'd0};
  wire [PRODUCT_WIDTH-1:0] term3 = {1'b0, product_hh_reg, 32'd0} | (46'd1 << 27);
  wire [PRODUCT_WIDTH-1:0] level1_sum = term0 ^ term1 ^ term2;
  wire [PRODUCT_WIDTH-1:0] level1_carry = {
    (term0[PRODUCT_WIDTH-2:0] & term1[PRODUCT_WIDTH-2:0]) |
    (term0[PRODUCT_WIDTH-2:0] & term2[PRODUCT_WIDTH-2:0]) |
    (term1[PRODUCT_WIDTH-2:0] & term2[PRODUCT_WIDTH-2:0]),
    1'b0
  };
  wire [PRODUCT_WIDTH-1:0] level2_sum = level1_sum ^ level1_carry ^ term3;
  wire [PRODUCT_WIDTH-1:0] level2_carry = {
    (level1_sum[PRODUCT_WIDTH-2:0] & level1_carry[PRODUCT_WIDTH-2:0]) |
    (level1_sum[PRODUCT_WIDTH-2:0] & term3[PRODUCT_WIDTH-2:0]) |
    (level1_carry[PRODUCT_WIDTH-2:0] & term3[PRODUCT_WIDTH-2:0]),
    1'b0
  };
  wire [28:0] low_sum = {1'b0, level2_sum[27:0]} + {1'b0, level2_carry[27:0]};
  reg [17:0] high_sum_reg;
  reg [17:0] high_carry_reg;
  reg low_carry_reg;

  always @(posedge clk) begin
    high_sum_reg   <= level2_sum[PRODUCT_WIDTH-1:28];
    high_carry_reg <= level2_carry[PRODUCT_WIDTH-1:28];
    low_carry_reg  <= low_sum[28];
  end

  wire unused_bits = ^low_sum[27:0];

  // STAGE 9: HIGH BITS AND SATURATION
  wire [17:0] rounded = high_sum_reg + high_carry_reg + {17'd0, low_carry_reg};

  always @(posedge clk) begin
    ratio_reg <= |rounded[17:16] ? 16'hFFFF : rounded[15:0];
  end

endmodule
