// Energy-weighted moments of one sorted cell, as the carry-save operand of the segmented merge.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_moments (
    input  wire                          clk,
    input  wire [    `ABD_ROW_WIDTH-1:0] row,
    input  wire [    `ABD_PHI_WIDTH-1:0] phi,
    input  wire [ `ABD_ENERGY_WIDTH-1:0] energy,
    input  wire [  `ABD_LAYER_WIDTH-1:0] layer,
    input  wire [                   1:0] region,
    input  wire [    `ABD_TOA_WIDTH-1:0] toa,          // zero for an untimed cell
    input  wire                          shared,       // a part of a cell shared by two clusters
    output wire [`ABD_ACC_CSA_WIDTH-1:0] moment,       // two cycles after the cell
    output wire [  `ABD_LAYER_WIDTH-1:0] moment_layer
);

  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam ROW_WIDTH = `ABD_ROW_WIDTH;
  localparam PHI_WIDTH = `ABD_PHI_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam EX_WIDTH = ENERGY_WIDTH + ROW_WIDTH;
  localparam EX2_WIDTH = ENERGY_WIDTH + 2 * ROW_WIDTH;
  localparam EY_WIDTH = ENERGY_WIDTH + PHI_WIDTH;
  localparam EY2_WIDTH = ENERGY_WIDTH + 2 * PHI_WIDTH;
  localparam EL_WIDTH = ENERGY_WIDTH + LAYER_WIDTH;
  localparam EL2_WIDTH = ENERGY_WIDTH + 2 * LAYER_WIDTH;
  localparam TOA_WIDTH = `ABD_TOA_WIDTH;
  localparam ETT_WIDTH = ENERGY_WIDTH + TOA_WIDTH;

  // STAGE A: SQUARES
  reg [ROW_WIDTH-1:0] row_a_reg;
  reg [PHI_WIDTH-1:0] phi_a_reg;
  reg [ENERGY_WIDTH-1:0] energy_a_reg;
  reg [LAYER_WIDTH-1:0] layer_a_reg;
  reg [1:0] region_a_reg;
  reg [TOA_WIDTH-1:0] toa_a_reg;
  reg shared_a_reg;
  reg [2*ROW_WIDTH-1:0] row_square_a_reg;
  reg [2*PHI_WIDTH-1:0] phi_square_a_reg;
  reg [2*LAYER_WIDTH-1:0] layer_square_a_reg;

  always @(posedge clk) begin
    row_a_reg <= row;
    phi_a_reg <= phi;
    energy_a_reg <= energy;
    layer_a_reg <= layer;
    region_a_reg <= region;
    toa_a_reg <= toa;
    shared_a_reg <= shared;
    row_square_a_reg <= row * row;
    phi_square_a_reg <= phi * phi;
    layer_square_a_reg <= layer * layer;
  end

  // STAGE B: PRODUCTS
  reg [ENERGY_WIDTH-1:0] energy_b_reg;
  reg [EX_WIDTH-1:0] ex_b_reg;
  reg [EX2_WIDTH-1:0] ex2_b_reg;
  reg [EY_WIDTH-1:0] ey_b_reg;
  reg [EY2_WIDTH-1:0] ey2_b_reg;
  reg [EL_WIDTH-1:0] el_b_reg;
  reg [EL2_WIDTH-1:0] el2_b_reg;
  reg [3*ENERGY_WIDTH-1:0] region_energy_b_reg;
  reg [ENERGY_WIDTH-1:0] et_b_reg;
  reg [ETT_WIDTH-1:0] ett_b_reg;
  reg [LAYER_WIDTH-1:0] layer_b_reg;
  reg shared_b_reg;

  always @(posedge clk) begin
    energy_b_reg <= energy_a_reg;
    ex_b_reg <= energy_a_reg * row_a_reg;
    ex2_b_reg <= energy_a_reg * row_square_a_reg;
    ey_b_reg <= energy_a_reg * phi_a_reg;
    ey2_b_reg <= energy_a_reg * phi_square_a_reg;
    el_b_reg <= energy_a_reg * layer_a_reg;
    el2_b_reg <= energy_a_reg * layer_square_a_reg;
    region_energy_b_reg[0*ENERGY_WIDTH+:ENERGY_WIDTH] <=
        region_a_reg == 2'd0 ? energy_a_reg : {ENERGY_WIDTH{1'b0}};
    region_energy_b_reg[1*ENERGY_WIDTH+:ENERGY_WIDTH] <=
        region_a_reg == 2'd1 ? energy_a_reg : {ENERGY_WIDTH{1'b0}};
    region_energy_b_reg[2*ENERGY_WIDTH+:ENERGY_WIDTH] <=
        region_a_reg == 2'd2 ? energy_a_reg : {ENERGY_WIDTH{1'b0}};
    et_b_reg <= toa_a_reg != {TOA_WIDTH{1'b0}} ? energy_a_reg : {ENERGY_WIDTH{1'b0}};
    ett_b_reg <= energy_a_reg * toa_a_reg;
    layer_b_reg <= layer_a_reg;
    shared_b_reg <= shared_a_reg;
  end

  // CARRY-SAVE OPERAND
  assign moment[`ABD_ACC_CSA_E] = {5'd0, energy_b_reg};
  assign moment[`ABD_ACC_CSA_EX] = {5'd0, ex_b_reg};
  assign moment[`ABD_ACC_CSA_EX2] = {5'd0, ex2_b_reg};
  assign moment[`ABD_ACC_CSA_EY] = {5'd0, ey_b_reg};
  assign moment[`ABD_ACC_CSA_EY2] = {5'd0, ey2_b_reg};
  assign moment[`ABD_ACC_CSA_EL] = {5'd0, el_b_reg};
  assign moment[`ABD_ACC_CSA_EL2] = {5'd0, el2_b_reg};
  assign moment[`ABD_ACC_CSA_ER0] = {5'd0, region_energy_b_reg[0*ENERGY_WIDTH+:ENERGY_WIDTH]};
  assign moment[`ABD_ACC_CSA_ER1] = {5'd0, region_energy_b_reg[1*ENERGY_WIDTH+:ENERGY_WIDTH]};
  assign moment[`ABD_ACC_CSA_ER2] = {5'd0, region_energy_b_reg[2*ENERGY_WIDTH+:ENERGY_WIDTH]};
  assign moment[`ABD_ACC_CSA_COUNT] = 6'd1;
  assign moment[`ABD_ACC_CSA_ET] = {5'd0, et_b_reg};
  assign moment[`ABD_ACC_CSA_ETT] = {5'd0, ett_b_reg};
  assign moment[`ABD_ACC_CSA_SHARED] = {5'd0, shared_b_reg};
  assign moment_layer = layer_b_reg;

endmodule
