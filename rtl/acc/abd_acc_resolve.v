// Conversion of held sums to the cluster sum format by adding back the held carries.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_resolve (
    input  wire [`ABD_ACC_RAW_WIDTH-1:0] raw,
    output wire [   `ABD_CSUM_WIDTH-1:0] csum
);

  wire [ `ABD_SUM_EX_WIDTH:0] ex = raw[`ABD_ACC_RAW_EX];
  wire [`ABD_SUM_EX2_WIDTH:0] ex2 = raw[`ABD_ACC_RAW_EX2];
  wire [ `ABD_SUM_EY_WIDTH:0] ey = raw[`ABD_ACC_RAW_EY];
  wire [`ABD_SUM_EY2_WIDTH:0] ey2 = raw[`ABD_ACC_RAW_EY2];
  wire [ `ABD_SUM_EL_WIDTH:0] el = raw[`ABD_ACC_RAW_EL];
  wire [`ABD_SUM_EL2_WIDTH:0] el2 = raw[`ABD_ACC_RAW_EL2];
  wire [`ABD_SUM_ETT_WIDTH:0] ett = raw[`ABD_ACC_RAW_ETT];

  // HELD CARRIES
  assign csum[`ABD_CSUM_EX] = {
    ex[`ABD_SUM_EX_WIDTH-1:32] + {{(`ABD_SUM_EX_WIDTH - 33) {1'b0}}, ex[`ABD_SUM_EX_WIDTH]},
    ex[31:0]
  };
  assign csum[`ABD_CSUM_EX2] = {
    ex2[`ABD_SUM_EX2_WIDTH-1:32] + {{(`ABD_SUM_EX2_WIDTH - 33) {1'b0}}, ex2[`ABD_SUM_EX2_WIDTH]},
    ex2[31:0]
  };
  assign csum[`ABD_CSUM_EY] = {
    ey[`ABD_SUM_EY_WIDTH-1:32] + {{(`ABD_SUM_EY_WIDTH - 33) {1'b0}}, ey[`ABD_SUM_EY_WIDTH]},
    ey[31:0]
  };
  assign csum[`ABD_CSUM_EY2] = {
    ey2[`ABD_SUM_EY2_WIDTH-1:32] + {{(`ABD_SUM_EY2_WIDTH - 33) {1'b0}}, ey2[`ABD_SUM_EY2_WIDTH]},
    ey2[31:0]
  };
  assign csum[`ABD_CSUM_EL] = {
    el[`ABD_SUM_EL_WIDTH-1:32] + {{(`ABD_SUM_EL_WIDTH - 33) {1'b0}}, el[`ABD_SUM_EL_WIDTH]},
    el[31:0]
  };
  assign csum[`ABD_CSUM_EL2] = {
    el2[`ABD_SUM_EL2_WIDTH-1:32] + {{(`ABD_SUM_EL2_WIDTH - 33) {1'b0}}, el2[`ABD_SUM_EL2_WIDTH]},
    el2[31:0]
  };
  assign csum[`ABD_CSUM_ETT] = {
    ett[`ABD_SUM_ETT_WIDTH-1:32] + {{(`ABD_SUM_ETT_WIDTH - 33) {1'b0}}, ett[`ABD_SUM_ETT_WIDTH]},
    ett[31:0]
  };

  // DIRECT FIELDS
  assign csum[`ABD_CSUM_E] = raw[`ABD_ACC_RAW_E];
  assign csum[`ABD_CSUM_ER0] = raw[`ABD_ACC_RAW_ER0];
  assign csum[`ABD_CSUM_ER1] = raw[`ABD_ACC_RAW_ER1];
  assign csum[`ABD_CSUM_ER2] = raw[`ABD_ACC_RAW_ER2];
  assign csum[`ABD_CSUM_COUNT] = raw[`ABD_ACC_RAW_COUNT];
  assign csum[`ABD_CSUM_FIRST] = raw[`ABD_ACC_RAW_FIRST];
  assign csum[`ABD_CSUM_LAST] = raw[`ABD_ACC_RAW_LAST];
  assign csum[`ABD_CSUM_ET] = raw[`ABD_ACC_RAW_ET];
  assign csum[`ABD_CSUM_SHARED] = raw[`ABD_ACC_RAW_SHARED];

endmodule
