// One radix-4 digit of the integer square root.
module abd_prp_root_digit #(
    parameter DIGIT = 2  // root bits after this digit are 2*DIGIT
) (
    input  wire [2*DIGIT-3:0] root_in,
    input  wire [2*DIGIT-2:0] rest_in,   // radicand so far minus root_in squared
    input  wire [        3:0] bits_in,   // next four radicand bits
    output wire [2*DIGIT-1:0] root_out,
    output wire [  2*DIGIT:0] rest_out
);

  localparam WIDTH = 2 * DIGIT + 4;
  localparam [WIDTH-1:0] ONE = 1;
  localparam [WIDTH-1:0] FOUR = 4;
  localparam [WIDTH-1:0] MINUS_SIX = -6;

  // Trial remainders for digits 1, 2 and 3: 16r + b - (8q + 1), - (16q + 4), - (24q + 9)
  wire [WIDTH-1:0] base = {1'b0, rest_in, bits_in};
  wire [WIDTH-1:0] root_x8 = {3'd0, root_in, 3'd0};
  wire [WIDTH-1:0] root_x16 = {2'd0, root_in, 4'd0};

  wire [WIDTH-1:0] trial1 = base + ~root_x8;
  wire [WIDTH-1:0] trial2 = base + ~(root_x16 | FOUR) + ONE;

  // The third trial adds ~16q, ~(8q + 1) and a constant of -6 in carry-save form first
  wire [WIDTH-1:0] minus_x16 = ~root_x16;
  wire [WIDTH-1:0] minus_x8 = ~(root_x8 | ONE);
  wire [WIDTH-1:0] partial_sum = base ^ minus_x16 ^ minus_x8;
  wire [WIDTH-1:0] partial_carry = ((base & minus_x16) | (base & minus_x8) |
                                    (minus_x16 & minus_x8)) << 1;
  wire [WIDTH-1:0] final_sum = partial_sum ^ partial_carry ^ MINUS_SIX;
  wire [WIDTH-1:0] final_carry = ((partial_sum & partial_carry) | (partial_sum & MINUS_SIX) |
                                  (partial_carry & MINUS_SIX)) << 1;
  wire [WIDTH-1:0] trial3 = final_sum + final_carry;

  // DIGIT SELECT
  wire [1:0] digit = !trial3[WIDTH-1] ? 2'd3 : !trial2[WIDTH-1] ? 2'd2 :
                     !trial1[WIDTH-1] ? 2'd1 : 2'd0;
  wire [WIDTH-1:0] rest_next = !trial3[WIDTH-1] ? trial3 : !trial2[WIDTH-1] ? trial2 :
                               !trial1[WIDTH-1] ? trial1 : base;

  // The remainder never exceeds twice the root
  wire unused_bits = ^rest_next[WIDTH-1:2*DIGIT+1];

  assign root_out = {root_in, digit};
  assign rest_out = rest_next[2*DIGIT:0];

endmodule
