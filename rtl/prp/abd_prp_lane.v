// Property pipeline of one cluster lane.
`include "abd_ctp_defs.vh"

module abd_prp_lane #(
    parameter COORDINATES = 3,  // row, phi and layer
    parameter REGIONS     = 3
) (
    input  wire                             clk,
    input  wire [      `ABD_CSUM_WIDTH-1:0] csum,              // stage 0
    output reg  [                     15:0] mean_row_reg,      // stage 12, like every output
    output reg  [                     15:0] mean_phi_reg,
    output reg  [                     15:0] mean_layer_reg,
    output reg  [                     15:0] fraction0_reg,
    output reg  [                     15:0] fraction1_reg,
    output reg  [                     15:0] fraction2_reg,
    output wire [                     15:0] width_row,
    output wire [                     15:0] width_phi,
    output wire [                     15:0] width_layer,
    output wire [     `ABD_SUM_E_WIDTH-1:0] energy,
    output wire [`ABD_CELL_COUNT_WIDTH-1:0] cell_count,
    output wire [     `ABD_LAYER_WIDTH-1:0] first_layer,
    output wire [     `ABD_LAYER_WIDTH-1:0] last_layer,
    output wire [    `ABD_SHARED_WIDTH-1:0] shared,
    output reg  [                     15:0] cluster_time_reg,
    output reg                              time_valid_reg
);

  localparam RATIOS = 6;
  localparam OUT_STAGE = 12;

  // SUMS PASSED THROUGH
  localparam SIDE_WIDTH = `ABD_SUM_E_WIDTH + `ABD_CELL_COUNT_WIDTH + 2 * `ABD_LAYER_WIDTH +
      `ABD_SHARED_WIDTH;

  reg [SIDE_WIDTH-1:0] side_pipe_reg[1:OUT_STAGE];
  integer stage;

  always @(posedge clk) begin
    side_pipe_reg[1] <= {
      csum[`ABD_CSUM_E],
      csum[`ABD_CSUM_COUNT],
      csum[`ABD_CSUM_FIRST],
      csum[`ABD_CSUM_LAST],
      csum[`ABD_CSUM_SHARED]
    };
    for (stage = 2; stage <= OUT_STAGE; stage = stage + 1) begin
      side_pipe_reg[stage] <= side_pipe_reg[stage-1];
    end
  end

  assign {energy, cell_count, first_layer, last_layer, shared} = side_pipe_reg[OUT_STAGE];

  // RECIPROCAL
  wire [ 4:0] exponent;
  wire        zero;
  wire [19:0] reciprocal;

  abd_prp_recip u_recip (
      .clk(clk),
      .energy(csum[`ABD_CSUM_E]),
      .exponent_reg(exponent),
      .zero_reg(zero),
      .reciprocal_reg(reciprocal)
  );

  // ALIGNMENT OF SHARED VALUES
  reg [4:0] exponent2_reg;
  reg [19:0] reciprocal7_reg;
  reg [19:0] reciprocal8_reg;
  reg [19:0] reciprocal9_reg;
  reg [19:0] reciprocal10_reg;
  reg [OUT_STAGE-1:2] zero_pipe_reg;  // bit k holds the zero flag of stage k

  always @(posedge clk) begin
    exponent2_reg    <= exponent;
    reciprocal7_reg  <= reciprocal;
    reciprocal8_reg  <= reciprocal7_reg;
    reciprocal9_reg  <= reciprocal8_reg;
    reciprocal10_reg <= reciprocal9_reg;
    zero_pipe_reg    <= {zero_pipe_reg[OUT_STAGE-2:2], zero};
  end

  // MEANS AND FRACTIONS
  // A lane built with fewer coordinates or regions gives zero for the properties it lacks.
  wire [16*RATIOS-1:0] ratio;

  abd_prp_ratio #(
      .SUM_WIDTH(`ABD_SUM_EX_WIDTH),
      .SHIFT(16)
  ) u_mean_row (
      .clk(clk),
      .sum(csum[`ABD_CSUM_EX]),
      .exponent(exponent),
      .reciprocal(reciprocal),
      .ratio_reg(ratio[0+:16])
  );

  generate
    if (COORDINATES > 1) begin : g_mean_phi
      abd_prp_ratio #(
          .SUM_WIDTH(`ABD_SUM_EY_WIDTH),
          .SHIFT(16)
      ) u_mean_phi (
          .clk(clk),
          .sum(csum[`ABD_CSUM_EY]),
          .exponent(exponent),
          .reciprocal(reciprocal),
          .ratio_reg(ratio[16+:16])
      );
    end else begin : g_no_mean_phi
      assign ratio[16+:16] = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_EY];
    end
  endgenerate

  generate
    if (COORDINATES > 2) begin : g_mean_layer
      abd_prp_ratio #(
          .SUM_WIDTH(`ABD_SUM_EL_WIDTH),
          .SHIFT(16)
      ) u_mean_layer (
          .clk(clk),
          .sum(csum[`ABD_CSUM_EL]),
          .exponent(exponent),
          .reciprocal(reciprocal),
          .ratio_reg(ratio[32+:16])
      );
    end else begin : g_no_mean_layer
      assign ratio[32+:16] = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_EL];
    end
  endgenerate

  abd_prp_ratio #(
      .SUM_WIDTH(`ABD_SUM_E_WIDTH),
      .SHIFT(23)
  ) u_fraction0 (
      .clk(clk),
      .sum(csum[`ABD_CSUM_ER0]),
      .exponent(exponent),
      .reciprocal(reciprocal),
      .ratio_reg(ratio[48+:16])
  );

  generate
    if (REGIONS > 1) begin : g_fraction1
      abd_prp_ratio #(
          .SUM_WIDTH(`ABD_SUM_E_WIDTH),
          .SHIFT(23)
      ) u_fraction1 (
          .clk(clk),
          .sum(csum[`ABD_CSUM_ER1]),
          .exponent(exponent),
          .reciprocal(reciprocal),
          .ratio_reg(ratio[64+:16])
      );
    end else begin : g_no_fraction1
      assign ratio[64+:16] = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_ER1];
    end
  endgenerate

  generate
    if (REGIONS > 2) begin : g_fraction2
      abd_prp_ratio #(
          .SUM_WIDTH(`ABD_SUM_E_WIDTH),
          .SHIFT(23)
      ) u_fraction2 (
          .clk(clk),
          .sum(csum[`ABD_CSUM_ER2]),
          .exponent(exponent),
          .reciprocal(reciprocal),
          .ratio_reg(ratio[80+:16])
      );
    end else begin : g_no_fraction2
      assign ratio[80+:16] = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_ER2];
    end
  endgenerate

  // Ratios finish at stage 9 and wait for the widths
  reg [16*RATIOS-1:0] ratio10_reg;
  reg [16*RATIOS-1:0] ratio11_reg;

  always @(posedge clk) begin
    ratio10_reg <= ratio;
    ratio11_reg <= ratio10_reg;
  end

  always @(posedge clk) begin
    if (zero_pipe_reg[OUT_STAGE-1]) begin
      mean_row_reg   <= 16'd0;
      mean_phi_reg   <= 16'd0;
      mean_layer_reg <= 16'd0;
      fraction0_reg  <= 16'd0;
      fraction1_reg  <= 16'd0;
      fraction2_reg  <= 16'd0;
    end else begin
      mean_row_reg   <= ratio11_reg[0+:16];
      mean_phi_reg   <= ratio11_reg[16+:16];
      mean_layer_reg <= ratio11_reg[32+:16];
      fraction0_reg  <= ratio11_reg[48+:16];
      fraction1_reg  <= ratio11_reg[64+:16];
      fraction2_reg  <= ratio11_reg[80+:16];
    end
  end

  // CLUSTER TIME
  // A second reciprocal on the timed energy runs beside the first, so T adds no stage.
  wire [ 4:0] time_exponent;
  wire        time_zero;
  wire [19:0] time_reciprocal;
  wire [15:0] time_ratio;

  abd_prp_recip u_time_recip (
      .clk(clk),
      .energy(csum[`ABD_CSUM_ET]),
      .exponent_reg(time_exponent),
      .zero_reg(time_zero),
      .reciprocal_reg(time_reciprocal)
  );

  abd_prp_ratio #(
      .SUM_WIDTH(`ABD_SUM_ETT_WIDTH),
      .SHIFT(`ABD_TIME_K)
  ) u_time (
      .clk(clk),
      .sum(csum[`ABD_CSUM_ETT]),
      .exponent(time_exponent),
      .reciprocal(time_reciprocal),
      .ratio_reg(time_ratio)
  );

  reg [OUT_STAGE-1:2] time_zero_pipe_reg;  // bit k holds the zero flag of stage k
  reg [         15:0] time_ratio10_reg;
  reg [         15:0] time_ratio11_reg;

  always @(posedge clk) begin
    time_zero_pipe_reg <= {time_zero_pipe_reg[OUT_STAGE-2:2], time_zero};
    time_ratio10_reg   <= time_ratio;
    time_ratio11_reg   <= time_ratio10_reg;
  end

  always @(posedge clk) begin
    cluster_time_reg <= time_zero_pipe_reg[OUT_STAGE-1] ? 16'd0 : time_ratio11_reg;
    time_valid_reg   <= !time_zero_pipe_reg[OUT_STAGE-1];
  end

  // WIDTHS
  abd_prp_width #(
      .FIRST_MOMENT_WIDTH (`ABD_SUM_EX_WIDTH),
      .SECOND_MOMENT_WIDTH(`ABD_SUM_EX2_WIDTH)
  ) u_width_row (
      .clk(clk),
      .energy(csum[`ABD_CSUM_E]),
      .first_moment(csum[`ABD_CSUM_EX]),
      .second_moment(csum[`ABD_CSUM_EX2]),
      .exponent(exponent2_reg),
      .reciprocal(reciprocal10_reg),
      .clear(zero_pipe_reg[OUT_STAGE-2]),
      .width_reg(width_row)
  );

  generate
    if (COORDINATES > 1) begin : g_width_phi
      abd_prp_width #(
          .FIRST_MOMENT_WIDTH (`ABD_SUM_EY_WIDTH),
          .SECOND_MOMENT_WIDTH(`ABD_SUM_EY2_WIDTH)
      ) u_width_phi (
          .clk(clk),
          .energy(csum[`ABD_CSUM_E]),
          .first_moment(csum[`ABD_CSUM_EY]),
          .second_moment(csum[`ABD_CSUM_EY2]),
          .exponent(exponent2_reg),
          .reciprocal(reciprocal10_reg),
          .clear(zero_pipe_reg[OUT_STAGE-2]),
          .width_reg(width_phi)
      );
    end else begin : g_no_width_phi
      assign width_phi = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_EY2];
    end
  endgenerate

  generate
    if (COORDINATES > 2) begin : g_width_layer
      abd_prp_width #(
          .FIRST_MOMENT_WIDTH (`ABD_SUM_EL_WIDTH),
          .SECOND_MOMENT_WIDTH(`ABD_SUM_EL2_WIDTH)
      ) u_width_layer (
          .clk(clk),
          .energy(csum[`ABD_CSUM_E]),
          .first_moment(csum[`ABD_CSUM_EL]),
          .second_moment(csum[`ABD_CSUM_EL2]),
          .exponent(exponent2_reg),
          .reciprocal(reciprocal10_reg),
          .clear(zero_pipe_reg[OUT_STAGE-2]),
          .width_reg(width_layer)
      );
    end else begin : g_no_width_layer
      assign width_layer = 16'd0;
      wire unused_sums = ^csum[`ABD_CSUM_EL2];
    end
  endgenerate

endmodule
