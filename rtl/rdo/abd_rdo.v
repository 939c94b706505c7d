// Readout unit: APB slave, register file and configuration master; the readout path is held idle.
`include "abd_ctp_defs.vh"

module abd_rdo (
    input                                   pclk,
    input                                   presetn,
    input                                   s_apb_psel,
    input                                   s_apb_penable,
    input                                   s_apb_pwrite,
    input      [                      15:0] s_apb_paddr,
    input      [                      31:0] s_apb_pwdata,
    output     [                      31:0] s_apb_prdata,
    output                                  s_apb_pready,
    output                                  s_apb_pslverr,
    input                                   clk,
    input                                   rst,
    output                                  cfg_valid,
    output                                  cfg_write,
    output     [   `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output     [   `ABD_CFG_DATA_WIDTH-1:0] cfg_wdata,
    output                                  cfg_bank,
    output                                  cfg_copy,
    output                                  stat_clear,
    input      [   `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input                                   cfg_hit,
    output     [         `ABD_CS_WIDTH-1:0] cfg_scalars0,
    output     [         `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output                                  commit_req,
    input                                   commit_pending,
    input                                   commit_busy,
    input                                   commit_done,
    input                                   active_epoch,
    input                                   sched_locked,
    input                                   phase0,
    input                                   s_l1a_valid,
    input      [      `ABD_BUNCH_WIDTH-1:0] s_l1a_bunch,
    input      [      `ABD_ORBIT_WIDTH-1:0] s_l1a_orbit,
    input      [`ABD_EVENT_COUNT_WIDTH-1:0] s_l1a_event,
    output     [                      63:0] m_rdo_data,
    output                                  m_rdo_valid,
    output                                  m_rdo_last,
    input                                   m_rdo_ready,
    output reg                              m_throttle
);

  // APB SIDE
  wire                           req;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] req_addr;
  wire [`ABD_CFG_DATA_WIDTH-1:0] req_wdata;
  wire                           req_write;
  wire                           ack;
  wire [`ABD_CFG_DATA_WIDTH-1:0] ack_rdata;
  wire                           ack_error;
  wire                           core_reset_seen;
  wire                           apb_busy;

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
      .cfg_wdata        (cfg_wdata),
      .cfg_bank         (cfg_bank),
      .cfg_copy         (cfg_copy),
      .stat_clear       (stat_clear),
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

  // READOUT
  // Idle until the readout path lands. Throttle follows the core reset so that no L1A is sent
  // into a block that cannot take it.
  assign m_rdo_data  = 64'd0;
  assign m_rdo_valid = 1'b0;
  assign m_rdo_last  = 1'b0;

  always @(posedge clk) m_throttle <= rst;

endmodule
