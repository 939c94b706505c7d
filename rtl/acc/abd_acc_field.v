// Accumulation of one cluster sum, with the carry out of bit 31 held back for fields above 32 bits.
module abd_acc_field #(
    parameter WIDTH = 45,
    parameter INCREMENT_WIDTH = 37,
    parameter RAW_WIDTH = WIDTH > 32 ? WIDTH + 1 : WIDTH,
    parameter INCREMENT_RAW_WIDTH = INCREMENT_WIDTH > 32 ? INCREMENT_WIDTH + 1 : INCREMENT_WIDTH
) (
    input  wire                           install,    // first contribution of the cluster
    input  wire [          RAW_WIDTH-1:0] held,
    input  wire [INCREMENT_RAW_WIDTH-1:0] increment,
    output wire [          RAW_WIDTH-1:0] updated
);

  generate
    if (WIDTH > 32) begin : g_split
      localparam HIGH_WIDTH = WIDTH - 32;

      wire [31:0] increment_low;
      wire [HIGH_WIDTH-1:0] increment_high;
      wire increment_carry;

      if (INCREMENT_WIDTH > 32) begin : g_wide_increment
        assign increment_low = increment[31:0];
        assign increment_high = {
          {(WIDTH - INCREMENT_WIDTH) {1'b0}}, increment[INCREMENT_WIDTH-1:32]
        };
        assign increment_carry = increment[INCREMENT_WIDTH];
      end else begin : g_narrow_increment
        assign increment_low   = {{(32 - INCREMENT_WIDTH) {1'b0}}, increment};
        assign increment_high  = {HIGH_WIDTH{1'b0}};
        assign increment_carry = 1'b0;
      end

      // Both held carries enter the high half one add later, so neither half waits for the other
      wire [32:0] low_sum = {1'b0, held[31:0]} + {1'b0, increment_low};
      wire [HIGH_WIDTH-1:0] high_sum = held[WIDTH-1:32] + increment_high +
          {{(HIGH_WIDTH - 1) {1'b0}}, held[WIDTH]} + {{(HIGH_WIDTH - 1) {1'b0}}, increment_carry};

      assign updated = install ? {increment_carry, increment_high, increment_low} :
          {low_sum[32], high_sum, low_sum[31:0]};
    end else begin : g_direct
      wire [WIDTH-1:0] increment_wide = {{(WIDTH - INCREMENT_WIDTH) {1'b0}}, increment};

      assign updated = install ? increment_wide : held + increment_wide;
    end
  endgenerate

endmodule
