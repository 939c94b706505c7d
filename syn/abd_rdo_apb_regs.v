// Layout vehicle for rdo's APB slave and register file together, so that their clock crossings are timed.
`include "abd_ctp_defs.vh"

module abd_rdo_apb_regs (
    input                                           pclk,
    input                                           presetn,
    input                                           s_apb_psel,
    input                                           s_apb_penable,
    input                                           s_apb_pwrite,
    input  [                                  15:0] s_apb_paddr,
    input  [                                  31:0] s_apb_pwdata,
    output [                                  31:0] s_apb_prdata,
    output                                          s_apb_pready,
    output                                          s_apb_pslverr,
    input                                           clk,
    input                                           rst,
    output                                          cfg_valid,
    output                                          cfg_write,
    output [               `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output                                          stat_clear,
    output [                    `ABD_CFG_UNITS-1:0] unit_cfg_valid,
    output [                    `ABD_CFG_UNITS-1:0] unit_cfg_write,
    output [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] unit_cfg_addr,
    output [         `ABD_CFG_WDATA_COPY_WIDTH-1:0] unit_cfg_wdata,
    output [               `ABD_CFG_BANK_UNITS-1:0] unit_cfg_bank,
    output [               `ABD_CFG_BANK_UNITS-1:0] unit_cfg_copy,
    output [              `ABD_CFG_CLEAR_UNITS-1:0] unit_stat_clear,
    input  [               `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input                                           cfg_hit,
    output [                     `ABD_CS_WIDTH-1:0] cfg_scalars0,
    output [                     `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output                                          commit_req,
    input                                           commit_pending,
    input                                           commit_busy,
    input                                           commit_done,
    input                                           active_epoch,
    input                                           sched_locked
);

  // CROSSING
  wire                           req;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] req_addr;
  wire [`ABD_CFG_DATA_WIDTH-1:0] req_wdata;
  wire                           req_write;
  wire                           ack;
  wire [`ABD_CFG_DATA_WIDTH-1:0] ack_rdata;
  wire                           ack_error;
  wire                           core_reset_seen;
  wire                           apb_busy;

  // APB SIDE
  abd_rdo_apb u_apb (
      .pclk             (pclk),
      .presetn          (presetn),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .rst              (rst),
      .m_core_reset_seen(core_reset_seen),
      .m_busy           (apb_busy),
      .m_req            (req),
      .m_addr           (req_addr),
      .m_wdata          (req_wdata),
      .m_write          (req_write),
      .s_ack            (ack),
      .s_rdata          (ack_rdata),
      .s_error          (ack_error)
  );

  // CORE SIDE
  abd_rdo_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .presetn          (presetn),
      .s_core_reset_seen(core_reset_seen),
      .s_busy           (apb_busy),
      .s_req            (req),
      .s_addr           (req_addr),
      .s_wdata          (req_wdata),
      .s_write          (req_write),
      .m_ack            (ack),
      .m_rdata          (ack_rdata),
      .m_error          (ack_error),
      .cfg_valid        (cfg_valid),
      .cfg_write        (cfg_write),
      .cfg_addr         (cfg_addr),
      .stat_clear       (stat_clear),
      .unit_cfg_valid   (unit_cfg_valid),
      .unit_cfg_write   (unit_cfg_write),
      .unit_cfg_addr    (unit_cfg_addr),
      .unit_cfg_wdata   (unit_cfg_wdata),
      .unit_cfg_bank    (unit_cfg_bank),
      .unit_cfg_copy    (unit_cfg_copy),
      .unit_stat_clear  (unit_stat_clear),
      .cfg_rdata        (cfg_rdata),
      .cfg_hit          (cfg_hit),
      .cfg_scalars0     (cfg_scalars0),
      .cfg_scalars1     (cfg_scalars1),
      .commit_req       (commit_req),
      .commit_pending   (commit_pending),
      .commit_busy      (commit_busy),
      .commit_done      (commit_done),
      .active_epoch     (active_epoch),
      .sched_locked     (sched_locked)
  );

endmodule
