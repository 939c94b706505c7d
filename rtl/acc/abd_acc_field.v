// Accumulation of one cluster sum, with the carry out of bit 31 held back for fields above 32 bits.
module abd_acc_field #(
    parameter WIDTH = 45,
    parameter INCREMENT_WIDTH = 37,
    parameter RAW_WIDTH = WIDTH > 32 ? WIDTH + 1 : WIDTH
) (
    input  wire                       install,    // first contribution of the cluster
    input  wire [      RAW_WIDTH-1:0] held,
    input  wire [INCREMENT_WIDTH-1:0] increment,
    output wire [      RAW_WIDTH-1:0] updated
);

  wire [WIDTH-1:0] increment_wide = {{(WIDTH - INCREMENT_WIDTH) {1'b0}}, increment};

  generate
    if (WIDTH > 32) begin : g_split
      localparam HIGH_WIDTH = WIDTH - 32;

      // The held carry enters the high half one add later, so neither half waits for the other
      wire [32:0] low_sum = {1'b0, held[31:0]} + {1'b0, increment_wide[31:0]};
      wire [HIGH_WIDTH-1:0] high_sum = held[WIDTH-1:32] + increment_wide[WIDTH-1:32] +
          {{(HIGH_WIDTH - 1) {1'b0}}, held[WIDTH]};

      assign updated = install ? {1'b0, increment_wide} : {low_sum[32], high_sum, low_sum[31:0]};
    end else begin : g_direct
      assign updated = install ? increment_wide : held + increment_wide;
    end
  endgenerate

endmodule
