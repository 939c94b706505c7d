// Reset of the tfc netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_tfc;

  wire clk;
  wire rst;
  wire cfg_hit;
  wire commit_pending;
  wire commit_busy;
  wire commit_done;
  wire active_epoch;
  wire sched_locked;
  wire phase0;
  wire m_sch_valid;
  wire m_sch_first;
  wire m_sch_last;
  wire [`ABD_SCH_COPIES-1:0] m_sch_lane_valid;
  wire [`ABD_SCH_COPIES-1:0] m_sch_lane_bc0;
  wire frm_start;
  wire m_l1a_valid;

  abd_tfc u_dut (
      .clk(clk),
      .rst(rst),
      .s_fc_valid(1'b0),
      .s_fc_bc0(1'b0),
      .s_fc_l1a(1'b0),
      .s_fc_resync(1'b0),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .stat_clear(1'b0),
      .commit_req(1'b0),
      .commit_pending(commit_pending),
      .commit_busy(commit_busy),
      .commit_done(commit_done),
      .active_epoch(active_epoch),
      .sched_locked(sched_locked),
      .phase0(phase0),
      .m_sch_valid(m_sch_valid),
      .m_sch_word(),
      .m_sch_first(m_sch_first),
      .m_sch_last(m_sch_last),
      .m_sch_seq(),
      .m_sch_epoch(),
      .m_sch_p(),
      .m_sch_bunch(),
      .m_sch_orbit(),
      .m_sch_lane_valid(m_sch_lane_valid),
      .m_sch_lane_bc0(m_sch_lane_bc0),
      .frm_start(frm_start),
      .frm_seq(),
      .m_l1a_valid(m_l1a_valid),
      .m_l1a_bunch(),
      .m_l1a_orbit(),
      .m_l1a_event()
  );

  tb_gate_watch #(
      .NAME("tb_gate_tfc"),
      .WIDTH(12 + 2 * `ABD_SCH_COPIES)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({
        cfg_hit,
        commit_pending,
        commit_busy,
        commit_done,
        active_epoch,
        sched_locked,
        phase0,
        m_sch_valid,
        m_sch_first,
        m_sch_last,
        m_sch_lane_valid,
        m_sch_lane_bc0,
        frm_start,
        m_l1a_valid
      })
  );

endmodule
