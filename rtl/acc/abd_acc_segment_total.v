// Carry-save registers and final adds of one entry's run sums.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_segment_total (
    input  wire                          clk,
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] sum,
    input  wire [`ABD_ACC_CSA_WIDTH-1:0] carry,
    input  wire [  `ABD_LAYER_WIDTH-1:0] first_layer,
    input  wire [  `ABD_LAYER_WIDTH-1:0] last_layer,
    output wire [`ABD_ACC_INC_WIDTH-1:0] increment     // one cycle after sum and carry
);

  localparam WIDTH = `ABD_ACC_CSA_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam EX2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_ROW_WIDTH + 5;
  localparam EY2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_PHI_WIDTH + 5;
  localparam EL2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_LAYER_WIDTH + 5;

  // CARRY-SAVE REGISTERS
  reg [WIDTH-1:0] sum_reg;
  reg [WIDTH-1:0] carry_reg;
  reg [LAYER_WIDTH-1:0] first_layer_reg;
  reg [LAYER_WIDTH-1:0] last_layer_reg;

  always @(posedge clk) begin
    sum_reg <= sum;
    carry_reg <= carry;
    first_layer_reg <= first_layer;
    last_layer_reg <= last_layer;
  end

  // FIELDS UP TO 32 BITS
  assign increment[`ABD_ACC_INC_E] = sum_reg[`ABD_ACC_CSA_E] + carry_reg[`ABD_ACC_CSA_E];
  assign increment[`ABD_ACC_INC_EX] = sum_reg[`ABD_ACC_CSA_EX] + carry_reg[`ABD_ACC_CSA_EX];
  assign increment[`ABD_ACC_INC_EY] = sum_reg[`ABD_ACC_CSA_EY] + carry_reg[`ABD_ACC_CSA_EY];
  assign increment[`ABD_ACC_INC_EL] = sum_reg[`ABD_ACC_CSA_EL] + carry_reg[`ABD_ACC_CSA_EL];
  assign increment[`ABD_ACC_INC_ER0] = sum_reg[`ABD_ACC_CSA_ER0] + carry_reg[`ABD_ACC_CSA_ER0];
  assign increment[`ABD_ACC_INC_ER1] = sum_reg[`ABD_ACC_CSA_ER1] + carry_reg[`ABD_ACC_CSA_ER1];
  assign increment[`ABD_ACC_INC_ER2] = sum_reg[`ABD_ACC_CSA_ER2] + carry_reg[`ABD_ACC_CSA_ER2];
  assign increment[`ABD_ACC_INC_COUNT] =
      sum_reg[`ABD_ACC_CSA_COUNT] + carry_reg[`ABD_ACC_CSA_COUNT];
  assign increment[`ABD_ACC_INC_ET] = sum_reg[`ABD_ACC_CSA_ET] + carry_reg[`ABD_ACC_CSA_ET];
  assign increment[`ABD_ACC_INC_ETT] = sum_reg[`ABD_ACC_CSA_ETT] + carry_reg[`ABD_ACC_CSA_ETT];
  assign increment[`ABD_ACC_INC_SHARED] =
      sum_reg[`ABD_ACC_CSA_SHARED] + carry_reg[`ABD_ACC_CSA_SHARED];

  // FIELDS ABOVE 32 BITS
  // These keep the carry out of bit 31 on top, so no add is wider than 32 bits
  wire [EX2_WIDTH-1:0] ex2_sum = sum_reg[`ABD_ACC_CSA_EX2];
  wire [EX2_WIDTH-1:0] ex2_carry = carry_reg[`ABD_ACC_CSA_EX2];
  wire [32:0] ex2_low = {1'b0, ex2_sum[31:0]} + {1'b0, ex2_carry[31:0]};
  wire [EX2_WIDTH-33:0] ex2_high = ex2_sum[EX2_WIDTH-1:32] + ex2_carry[EX2_WIDTH-1:32];

  wire [EY2_WIDTH-1:0] ey2_sum = sum_reg[`ABD_ACC_CSA_EY2];
  wire [EY2_WIDTH-1:0] ey2_carry = carry_reg[`ABD_ACC_CSA_EY2];
  wire [32:0] ey2_low = {1'b0, ey2_sum[31:0]} + {1'b0, ey2_carry[31:0]};
  wire [EY2_WIDTH-33:0] ey2_high = ey2_sum[EY2_WIDTH-1:32] + ey2_carry[EY2_WIDTH-1:32];

  wire [EL2_WIDTH-1:0] el2_sum = sum_reg[`ABD_ACC_CSA_EL2];
  wire [EL2_WIDTH-1:0] el2_carry = carry_reg[`ABD_ACC_CSA_EL2];
  wire [32:0] el2_low = {1'b0, el2_sum[31:0]} + {1'b0, el2_carry[31:0]};
  wire [EL2_WIDTH-33:0] el2_high = el2_sum[EL2_WIDTH-1:32] + el2_carry[EL2_WIDTH-1:32];

  assign increment[`ABD_ACC_INC_EX2]   = {ex2_low[32], ex2_high, ex2_low[31:0]};
  assign increment[`ABD_ACC_INC_EY2]   = {ey2_low[32], ey2_high, ey2_low[31:0]};
  assign increment[`ABD_ACC_INC_EL2]   = {el2_low[32], el2_high, el2_low[31:0]};

  // LAYER RANGE
  assign increment[`ABD_ACC_INC_FIRST] = first_layer_reg;
  assign increment[`ABD_ACC_INC_LAST]  = last_layer_reg;

endmodule
