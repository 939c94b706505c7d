// Reciprocal of an energy sum (E or Et) from a seed table and one Newton step.
`include "abd_ctp_defs.vh"

module abd_prp_recip (
    input  wire                        clk,
    input  wire [`ABD_SUM_E_WIDTH-1:0] energy,         // stage 0
    output reg  [                 4:0] exponent_reg,   // stage 1
    output reg                         zero_reg,       // stage 1
    output reg  [                19:0] reciprocal_reg  // stage 6
);

  // STAGE 1: NORMALIZE
  reg [4:0] leading_one;
  integer bit_index;

  always @(*) begin
    leading_one = 5'd0;
    for (bit_index = 0; bit_index < `ABD_SUM_E_WIDTH; bit_index = bit_index + 1) begin
      if (energy[bit_index]) leading_one = bit_index[4:0];
    end
  end

  wire [`ABD_SUM_E_WIDTH+22:0] energy_scaled = {energy, 23'd0} >> leading_one;
  reg  [                 23:0] mantissa_reg;

  always @(posedge clk) begin
    exponent_reg <= leading_one;
    zero_reg     <= energy == {`ABD_SUM_E_WIDTH{1'b0}};
    mantissa_reg <= energy_scaled[23:0];
  end

  // STAGE 2: SEED
  wire [15:0] seed;
  reg  [15:0] seed2_reg;
  reg  [23:0] mantissa2_reg;

  abd_prp_recip_table u_table (
      .index(mantissa_reg[22:15]),
      .value(seed)
  );

  always @(posedge clk) begin
    seed2_reg     <= seed;
    mantissa2_reg <= mantissa_reg;
  end

  // STAGE 3: MANTISSA TIMES SEED
  reg [31:0] product_high_reg;
  reg [23:0] product_low_reg;
  reg [15:0] seed3_reg;

  always @(posedge clk) begin
    product_high_reg <= mantissa2_reg[23:8] * seed2_reg;
    product_low_reg  <= mantissa2_reg[7:0] * seed2_reg;
    seed3_reg        <= seed2_reg;
  end

  // STAGE 4: NEWTON RESIDUAL
  // d = 2^39 - M*T fits 32 signed bits, so only the low 32 bits of the product are formed,
  // negated as ~a + ~b + 2 in one carry-save step.
  wire [31:0] residual_a = ~{product_high_reg[23:0], 8'd0};
  wire [31:0] residual_b = ~{8'd0, product_low_reg};
  wire [31:0] residual_c = 32'd2;
  wire [31:0] residual_sum = residual_a ^ residual_b ^ residual_c;
  wire [31:0] residual_carry = {
    (residual_a[30:0] & residual_b[30:0]) |
    (residual_a[30:0] & residual_c[30:0]) |
    (residual_b[30:0] & residual_c[30:0]),
    1'b0
  };
  wire [31:0] residual = residual_sum + residual_carry;
  reg [15:0] residual_top_reg;
  reg [15:0] seed4_reg;

  always @(posedge clk) begin
    residual_top_reg <= residual[31:16];
    seed4_reg        <= seed3_reg;
  end

  // STAGE 5: CORRECTION PRODUCT
  reg signed [32:0] correction_reg;
  reg        [15:0] seed5_reg;

  always @(posedge clk) begin
    correction_reg <= $signed({1'b0, seed4_reg}) * $signed(residual_top_reg);
    seed5_reg      <= seed4_reg;
  end

  // Bits dropped by design: the normalized energy is below 2^24 and d needs 32 bits
  wire unused_bits = ^{energy_scaled[`ABD_SUM_E_WIDTH+22:24], product_high_reg[31:24],
                       residual[15:0], correction_reg[18:0]};

  // STAGE 6: REFINED RECIPROCAL
  wire signed [13:0] correction_shifted = correction_reg[32:19];

  always @(posedge clk) begin
    reciprocal_reg <= {seed5_reg, 4'd0} + {{6{correction_shifted[13]}}, correction_shifted};
  end

endmodule
