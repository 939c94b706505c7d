// Seed weight G of a smoothed value, in sixteenths of a binary order.
`include "abd_ctp_defs.vh"

module abd_sed_weight (
    input                               clk,
    input  [     `ABD_SMOOTH_WIDTH-1:0] s_value,
    output [`ABD_SEED_WEIGHT_WIDTH-1:0] m_weight
);

  localparam WIDTH = `ABD_SMOOTH_WIDTH;
  localparam FRAC_BITS = `ABD_LOG2_FRAC_BITS;
  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam [4:0] TOP = WIDTH - 1;

  // SIZE CHECK
  // The five normalizing shifts cover 17 to 32 bits.
  generate
    if (WIDTH < 17 || WIDTH > 32 || FRAC_BITS != 6) begin : g_size_check
      abd_sed_weight_size_not_supported u_stop ();
    end
  endgenerate

  // LEADING ONE
  // Shifts of 16, 8, 4, 2 and 1 bring the leading one to the top bit, so the shifts taken add up
  // to TOP - msb and the six bits below the top are the table index, zero-filled from below.
  wire zero16 = ~|s_value[WIDTH-1-:16];
  wire [WIDTH-1:0] shifted16 = zero16 ? s_value << 16 : s_value;
  wire zero8 = ~|shifted16[WIDTH-1-:8];
  wire [WIDTH-1:0] shifted8 = zero8 ? shifted16 << 8 : shifted16;
  wire zero4 = ~|shifted8[WIDTH-1-:4];
  wire [WIDTH-1:0] shifted4 = zero4 ? shifted8 << 4 : shifted8;
  wire zero2 = ~|shifted4[WIDTH-1-:2];
  wire [WIDTH-1:0] shifted2 = zero2 ? shifted4 << 2 : shifted4;
  wire zero1 = ~shifted2[WIDTH-1];
  wire [WIDTH-1:0] normalized = zero1 ? shifted2 << 1 : shifted2;

  // A value of 0 leaves msb meaningless, so values below two are forced to 0
  wire below_two = ~|s_value[WIDTH-1:1];

  // STAGE REGISTER
  // The table and the add run in the next stage, so neither half is longer than a comparator.
  reg [4:0] msb_reg;
  reg [FRAC_BITS-1:0] index_reg;
  reg below_two_reg;

  always @(posedge clk) begin
    msb_reg <= TOP - {zero16, zero8, zero4, zero2, zero1};
    index_reg <= normalized[WIDTH-2-:FRAC_BITS];
    below_two_reg <= below_two;
  end

  // FRACTION
  wire [4:0] fraction;

  abd_sed_log2_table u_table (
      .index(index_reg),
      .value(fraction)
  );

  // WEIGHT
  wire [WEIGHT_WIDTH-1:0] weight = {msb_reg, 4'd0} + {4'd0, fraction};

  assign m_weight = below_two_reg ? {WEIGHT_WIDTH{1'b0}} : weight;

  wire unused_normalized = &{1'b0, normalized[WIDTH-1], normalized[WIDTH-FRAC_BITS-2:0]};

endmodule
