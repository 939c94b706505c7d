// Energy parts of one cell shared by its two nearest seeds.
`include "abd_ctp_defs.vh"

module abd_clu_split_cell (
    input  wire                              clk,
    input  wire [`ABD_SEED_WEIGHT_WIDTH-1:0] weight_first,
    input  wire [`ABD_SEED_WEIGHT_WIDTH-1:0] weight_second,
    input  wire [`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_first,
    input  wire [`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_second,
    input  wire [     `ABD_ENERGY_WIDTH-1:0] energy,
    input  wire                              share,
    output wire [     `ABD_ENERGY_WIDTH-1:0] part_first_next,  // stage 3, registered by the caller
    output wire [     `ABD_ENERGY_WIDTH-1:0] part_second_next
);

  localparam D_WIDTH = `ABD_SPLIT_D_WIDTH;
  localparam F_WIDTH = `ABD_SPLIT_F_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam PRODUCT_WIDTH = ENERGY_WIDTH + 8;  // f is at most 256
  localparam WEIGHT_PAD = D_WIDTH - `ABD_SEED_WEIGHT_WIDTH;
  localparam ATTEN_PAD = D_WIDTH - `ABD_SPLIT_ATTEN_WIDTH;
  localparam [F_WIDTH-1:0] F_ONE = `ABD_SPLIT_F_ONE;
  localparam [F_WIDTH-1:0] F_ZERO = {F_WIDTH{1'b0}};
  localparam [PRODUCT_WIDTH-1:0] ROUND_FIRST = 128;
  localparam [PRODUCT_WIDTH-1:0] ROUND_SECOND = 127;

  // STAGE 1: WEIGHT DIFFERENCE
  // D and -D are summed side by side, so the table index needs no negation in stage 2.
  wire [D_WIDTH-1:0] gain_first = {{WEIGHT_PAD{1'b0}}, weight_first};
  wire [D_WIDTH-1:0] gain_second = {{WEIGHT_PAD{1'b0}}, weight_second};
  wire [D_WIDTH-1:0] loss_first = {{ATTEN_PAD{1'b0}}, atten_first};
  wire [D_WIDTH-1:0] loss_second = {{ATTEN_PAD{1'b0}}, atten_second};
  wire [D_WIDTH-1:0] difference = gain_first - loss_first - gain_second + loss_second;
  wire [D_WIDTH-1:0] negated = gain_second - loss_second - gain_first + loss_first;
  wire negative = difference[D_WIDTH-1];
  wire [D_WIDTH-1:0] magnitude = negative ? negated : difference;
  wire beyond = |magnitude[D_WIDTH-1:7];  // |D| of 128 or more

  reg whole_first1_reg;
  reg whole_second1_reg;
  reg negative1_reg;
  reg [6:0] index1_reg;
  reg [ENERGY_WIDTH-1:0] energy1_reg;

  always @(posedge clk) begin
    whole_first1_reg  <= !share || (beyond && !negative);
    whole_second1_reg <= share && beyond && negative;
    negative1_reg     <= negative;
    index1_reg        <= magnitude[6:0];
    energy1_reg       <= energy;
  end

  // STAGE 2: FRACTIONS OF BOTH SEEDS
  wire [F_WIDTH-1:0] table_fraction;
  wire [F_WIDTH-1:0] table_complement;

  abd_clu_split_table u_table (
      .index     (index1_reg),
      .fraction  (table_fraction),
      .complement(table_complement)
  );

  reg [     F_WIDTH-1:0] fraction_first2_reg;
  reg [     F_WIDTH-1:0] fraction_second2_reg;
  reg [ENERGY_WIDTH-1:0] energy2_reg;

  always @(posedge clk) begin
    if (whole_first1_reg) begin
      fraction_first2_reg  <= F_ONE;
      fraction_second2_reg <= F_ZERO;
    end else if (whole_second1_reg) begin
      fraction_first2_reg  <= F_ZERO;
      fraction_second2_reg <= F_ONE;
    end else if (negative1_reg) begin
      fraction_first2_reg  <= table_complement;
      fraction_second2_reg <= table_fraction;
    end else begin
      fraction_first2_reg  <= table_fraction;
      fraction_second2_reg <= table_complement;
    end
    energy2_reg <= energy1_reg;
  end

  // STAGE 3: PARTS
  // The rounded products add to 256 * E + 255 and their low bytes can only add to 255, so the
  // parts add to E exactly without a subtraction.
  wire [PRODUCT_WIDTH-1:0] product_first = energy2_reg * fraction_first2_reg + ROUND_FIRST;
  wire [PRODUCT_WIDTH-1:0] product_second = energy2_reg * fraction_second2_reg + ROUND_SECOND;

  assign part_first_next  = product_first[8+:ENERGY_WIDTH];
  assign part_second_next = product_second[8+:ENERGY_WIDTH];

endmodule
