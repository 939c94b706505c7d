// Reset of the rdo netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_rdo;

  wire clk;
  wire rst;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire [`ABD_CFG_UNITS-1:0] cfg_valid;
  wire [`ABD_CFG_BANK_UNITS-1:0] cfg_copy;
  wire [`ABD_CFG_CLEAR_UNITS-1:0] stat_clear;
  wire commit_req;
  wire m_rdo_valid;
  wire m_rdo_last;
  wire m_throttle;

  // Both domains run on one clock here and leave reset together
  abd_rdo u_dut (
      .pclk(clk),
      .presetn(~rst),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr(16'd0),
      .s_apb_pwdata(32'd0),
      .s_apb_prdata(),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .clk(clk),
      .rst(rst),
      .cfg_valid(cfg_valid),
      .cfg_write(),
      .cfg_addr(),
      .cfg_wdata(),
      .cfg_bank(),
      .cfg_copy(cfg_copy),
      .stat_clear(stat_clear),
      .cfg_rdata({`ABD_CFG_DATA_WIDTH{1'b0}}),
      .cfg_hit(1'b0),
      .cfg_scalars0(),
      .cfg_scalars1(),
      .commit_req(commit_req),
      .commit_pending(1'b0),
      .commit_busy(1'b0),
      .commit_done(1'b0),
      .active_epoch(1'b0),
      .sched_locked(1'b0),
      .phase0(1'b0),
      .s_l1a_valid(1'b0),
      .s_l1a_bunch({`ABD_BUNCH_WIDTH{1'b0}}),
      .s_l1a_orbit({`ABD_ORBIT_WIDTH{1'b0}}),
      .s_l1a_event({`ABD_EVENT_COUNT_WIDTH{1'b0}}),
      .s_sch_valid(1'b0),
      .s_sch_first(1'b0),
      .s_sch_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_out_data({`ABD_OUT_WIDTH{1'b0}}),
      .s_out_valid(1'b0),
      .s_out_sof(1'b0),
      .s_twr_valid(1'b0),
      .s_twr_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_twr_row({`ABD_TOWER_ROW_WIDTH{1'b0}}),
      .s_twr_sums({`ABD_RDO_TOWER_ROW_WIDTH{1'b0}}),
      .s_twr_nonzero({`ABD_TOWER_NONZERO_WIDTH{1'b0}}),
      .s_twr_saturated(1'b0),
      .m_rdo_data(),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last(m_rdo_last),
      .m_rdo_ready(1'b1),
      .m_throttle(m_throttle)
  );

  tb_gate_watch #(
      .NAME("tb_gate_rdo"),
      .WIDTH(9)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({
        s_apb_pready,
        s_apb_pslverr,
        cfg_valid[0],
        cfg_copy[0],
        stat_clear[0],
        commit_req,
        m_rdo_valid,
        m_rdo_last,
        m_throttle
      })
  );

endmodule
