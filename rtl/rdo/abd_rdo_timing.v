// Readout cycle count and the L1A latency and throttle depth of the active epoch.
`include "abd_ctp_defs.vh"

module abd_rdo_timing (
    input                               clk,
    input                               rst,
    input                               active_epoch,
    input  [`ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency0,
    input  [`ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency1,
    input  [                       3:0] throttle_depth0,
    input  [                       3:0] throttle_depth1,
    output [   `ABD_RDO_TIME_WIDTH-1:0] time_now,
    output [`ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency,
    output [                       3:0] throttle_depth
);

  // CYCLE COUNT
  reg [`ABD_RDO_TIME_WIDTH-1:0] time_reg;

  always @(posedge clk) begin
    if (rst) time_reg <= {`ABD_RDO_TIME_WIDTH{1'b0}};
    else time_reg <= time_reg + 1'b1;
  end

  assign time_now = time_reg;

  // ACTIVE SETTINGS
  assign l1a_latency    = active_epoch ? l1a_latency1 : l1a_latency0;
  assign throttle_depth = active_epoch ? throttle_depth1 : throttle_depth0;

endmodule
