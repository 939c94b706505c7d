// Segmented prefix step: 4:2 compression of an entry's sums with those of the entry on its left.
`include "acc/abd_acc_defs.vh"

module abd_acc_segment_node (
    input  wire                          take,        // same run as the entry on the left
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] own_sum,
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] own_carry,
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] left_sum,
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] left_carry,
    output wire [`ABD_ACC_CSA_WIDTH-1:0] sum,
    output wire [`ABD_ACC_CSA_WIDTH-1:0] carry
);

  localparam WIDTH = `ABD_ACC_CSA_WIDTH;

  // Carries move up one bit inside their own field, and the carry out of a field's top bit is
  // dropped. Every field is thus kept modulo its width, which is exact because no run total
  // reaches it.
  function [WIDTH-1:0] field_shift;
    input [WIDTH-1:0] value;
    begin
      field_shift[`ABD_ACC_CSA_E] = value[`ABD_ACC_CSA_E] << 1;
      field_shift[`ABD_ACC_CSA_EX] = value[`ABD_ACC_CSA_EX] << 1;
      field_shift[`ABD_ACC_CSA_EX2] = value[`ABD_ACC_CSA_EX2] << 1;
      field_shift[`ABD_ACC_CSA_EY] = value[`ABD_ACC_CSA_EY] << 1;
      field_shift[`ABD_ACC_CSA_EY2] = value[`ABD_ACC_CSA_EY2] << 1;
      field_shift[`ABD_ACC_CSA_EL] = value[`ABD_ACC_CSA_EL] << 1;
      field_shift[`ABD_ACC_CSA_EL2] = value[`ABD_ACC_CSA_EL2] << 1;
      field_shift[`ABD_ACC_CSA_ER0] = value[`ABD_ACC_CSA_ER0] << 1;
      field_shift[`ABD_ACC_CSA_ER1] = value[`ABD_ACC_CSA_ER1] << 1;
      field_shift[`ABD_ACC_CSA_ER2] = value[`ABD_ACC_CSA_ER2] << 1;
      field_shift[`ABD_ACC_CSA_COUNT] = value[`ABD_ACC_CSA_COUNT] << 1;
      field_shift[`ABD_ACC_CSA_ET] = value[`ABD_ACC_CSA_ET] << 1;
      field_shift[`ABD_ACC_CSA_ETT] = value[`ABD_ACC_CSA_ETT] << 1;
      field_shift[`ABD_ACC_CSA_SHARED] = value[`ABD_ACC_CSA_SHARED] << 1;
    end
  endfunction

  wire [WIDTH-1:0] left_sum_taken = take ? left_sum : {WIDTH{1'b0}};
  wire [WIDTH-1:0] left_carry_taken = take ? left_carry : {WIDTH{1'b0}};

  // 4:2 COMPRESSION
  wire [WIDTH-1:0] first_sum = own_sum ^ own_carry ^ left_sum_taken;
  wire [WIDTH-1:0] first_carry = (own_sum & own_carry) | (own_sum & left_sum_taken) |
      (own_carry & left_sum_taken);
  wire [WIDTH-1:0] first_shifted = field_shift(first_carry);
  wire [WIDTH-1:0] second_carry = (first_sum & first_shifted) | (first_sum & left_carry_taken) |
      (first_shifted & left_carry_taken);

  assign sum   = first_sum ^ first_shifted ^ left_carry_taken;
  assign carry = field_shift(second_carry);

endmodule
