// Sum of the primary and the secondary entry of one bank, registered ahead of the bank update.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_pair #(
    parameter SLOT_WIDTH = `ABD_ACC_SLOT_WIDTH
) (
    input wire clk,
    input wire rst,
    input wire s_primary_valid,
    input wire [SLOT_WIDTH-1:0] s_primary_slot,
    input wire [`ABD_ACC_INC_WIDTH-1:0] s_primary_increment,
    input wire s_second_valid,
    input wire [SLOT_WIDTH-1:0] s_second_slot,  // the primary slot when both are valid
    input wire [`ABD_ACC_INC_WIDTH-1:0] s_second_increment,
    output wire m_valid,
    output wire [SLOT_WIDTH-1:0] m_slot,
    output wire [`ABD_ACC_INC_WIDTH-1:0] m_increment
);

  localparam INC_WIDTH = `ABD_ACC_INC_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam EX2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_ROW_WIDTH + 5;
  localparam EY2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_PHI_WIDTH + 5;
  localparam EL2_WIDTH = `ABD_ENERGY_WIDTH + 2 * `ABD_LAYER_WIDTH + 5;

  wire [INC_WIDTH-1:0] primary = s_primary_valid ? s_primary_increment : {INC_WIDTH{1'b0}};
  wire [INC_WIDTH-1:0] second = s_second_valid ? s_second_increment : {INC_WIDTH{1'b0}};
  wire [INC_WIDTH-1:0] total;

  // FIELDS UP TO 32 BITS
  // A cell gives a cluster at most one part, so the two entries of a bank together hold at most
  // 32 cells and every total fits the field of one entry.
  assign total[`ABD_ACC_INC_E] = primary[`ABD_ACC_INC_E] + second[`ABD_ACC_INC_E];
  assign total[`ABD_ACC_INC_EX] = primary[`ABD_ACC_INC_EX] + second[`ABD_ACC_INC_EX];
  assign total[`ABD_ACC_INC_EY] = primary[`ABD_ACC_INC_EY] + second[`ABD_ACC_INC_EY];
  assign total[`ABD_ACC_INC_EL] = primary[`ABD_ACC_INC_EL] + second[`ABD_ACC_INC_EL];
  assign total[`ABD_ACC_INC_ER0] = primary[`ABD_ACC_INC_ER0] + second[`ABD_ACC_INC_ER0];
  assign total[`ABD_ACC_INC_ER1] = primary[`ABD_ACC_INC_ER1] + second[`ABD_ACC_INC_ER1];
  assign total[`ABD_ACC_INC_ER2] = primary[`ABD_ACC_INC_ER2] + second[`ABD_ACC_INC_ER2];
  assign total[`ABD_ACC_INC_COUNT] = primary[`ABD_ACC_INC_COUNT] + second[`ABD_ACC_INC_COUNT];
  assign total[`ABD_ACC_INC_ET] = primary[`ABD_ACC_INC_ET] + second[`ABD_ACC_INC_ET];
  assign total[`ABD_ACC_INC_ETT] = primary[`ABD_ACC_INC_ETT] + second[`ABD_ACC_INC_ETT];
  assign total[`ABD_ACC_INC_SHARED] = primary[`ABD_ACC_INC_SHARED] + second[`ABD_ACC_INC_SHARED];

  // FIELDS ABOVE 32 BITS
  // The low halves add in 32 bits and their carry out is held on top, as in the entries, so the
  // high halves take both entries' held carries in parallel and the bank adds the new one later.
  // The high halves of E*x^2 and E*l^2 are one bit wide.
  wire [EX2_WIDTH:0] ex2_primary = primary[`ABD_ACC_INC_EX2];
  wire [EX2_WIDTH:0] ex2_second = second[`ABD_ACC_INC_EX2];
  wire [32:0] ex2_low = {1'b0, ex2_primary[31:0]} + {1'b0, ex2_second[31:0]};
  wire [EX2_WIDTH-33:0] ex2_high = ex2_primary[EX2_WIDTH-1:32] + ex2_second[EX2_WIDTH-1:32] +
      ex2_primary[EX2_WIDTH] + ex2_second[EX2_WIDTH];

  wire [EY2_WIDTH:0] ey2_primary = primary[`ABD_ACC_INC_EY2];
  wire [EY2_WIDTH:0] ey2_second = second[`ABD_ACC_INC_EY2];
  wire [32:0] ey2_low = {1'b0, ey2_primary[31:0]} + {1'b0, ey2_second[31:0]};
  wire [EY2_WIDTH-33:0] ey2_high = ey2_primary[EY2_WIDTH-1:32] + ey2_second[EY2_WIDTH-1:32] +
      {{(EY2_WIDTH - 33) {1'b0}}, ey2_primary[EY2_WIDTH]} +
      {{(EY2_WIDTH - 33) {1'b0}}, ey2_second[EY2_WIDTH]};

  wire [EL2_WIDTH:0] el2_primary = primary[`ABD_ACC_INC_EL2];
  wire [EL2_WIDTH:0] el2_second = second[`ABD_ACC_INC_EL2];
  wire [32:0] el2_low = {1'b0, el2_primary[31:0]} + {1'b0, el2_second[31:0]};
  wire [EL2_WIDTH-33:0] el2_high = el2_primary[EL2_WIDTH-1:32] + el2_second[EL2_WIDTH-1:32] +
      el2_primary[EL2_WIDTH] + el2_second[EL2_WIDTH];

  assign total[`ABD_ACC_INC_EX2] = {ex2_low[32], ex2_high, ex2_low[31:0]};
  assign total[`ABD_ACC_INC_EY2] = {ey2_low[32], ey2_high, ey2_low[31:0]};
  assign total[`ABD_ACC_INC_EL2] = {el2_low[32], el2_high, el2_low[31:0]};

  // LAYER RANGE
  wire [LAYER_WIDTH-1:0] primary_first = primary[`ABD_ACC_INC_FIRST];
  wire [LAYER_WIDTH-1:0] primary_last = primary[`ABD_ACC_INC_LAST];
  wire [LAYER_WIDTH-1:0] second_first = second[`ABD_ACC_INC_FIRST];
  wire [LAYER_WIDTH-1:0] second_last = second[`ABD_ACC_INC_LAST];
  wire take_second_first = !s_primary_valid || (s_second_valid && second_first < primary_first);
  wire take_second_last = !s_primary_valid || (s_second_valid && second_last > primary_last);

  assign total[`ABD_ACC_INC_FIRST] = take_second_first ? second_first : primary_first;
  assign total[`ABD_ACC_INC_LAST]  = take_second_last ? second_last : primary_last;

  // OUTPUT REGISTERS
  reg valid_reg;
  reg [SLOT_WIDTH-1:0] slot_reg;
  reg [INC_WIDTH-1:0] increment_reg;

  always @(posedge clk) begin
    if (rst) valid_reg <= 1'b0;
    else valid_reg <= s_primary_valid || s_second_valid;
  end

  always @(posedge clk) begin
    slot_reg <= s_primary_valid ? s_primary_slot : s_second_slot;
    increment_reg <= total;
  end

  assign m_valid = valid_reg;
  assign m_slot = slot_reg;
  assign m_increment = increment_reg;

endmodule
