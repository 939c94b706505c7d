// Reset of the lnk netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_lnk;

  wire                  clk;
  wire                  rst;
  wire                  cfg_hit;
  wire                  m_lnk_valid;
  wire                  m_lnk_first;
  wire                  m_lnk_last;
  wire [`ABD_LANES-1:0] m_lnk_lane_usable;

  abd_lnk u_dut (
      .clk(clk),
      .rst(rst),
      .s_lane_data({(`ABD_LANES * `ABD_LANE_WIDTH) {1'b0}}),
      .s_lane_valid({`ABD_LANES{1'b0}}),
      .s_sch_valid(1'b0),
      .s_sch_word({`ABD_WORD_INDEX_WIDTH{1'b0}}),
      .s_sch_first(1'b0),
      .s_sch_last(1'b0),
      .s_sch_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_sch_epoch(1'b0),
      .s_sch_p({`ABD_P_WIDTH{1'b0}}),
      .s_sch_bunch({`ABD_BUNCH_WIDTH{1'b0}}),
      .s_sch_orbit({`ABD_ORBIT_WIDTH{1'b0}}),
      .s_sch_lane_valid({`ABD_SCH_COPIES{1'b0}}),
      .s_sch_lane_bc0({`ABD_SCH_COPIES{1'b0}}),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .stat_clear(1'b0),
      .s_unp_lane_misaligned({`ABD_LANES{1'b0}}),
      .m_lnk_valid(m_lnk_valid),
      .m_lnk_word(),
      .m_lnk_first(m_lnk_first),
      .m_lnk_last(m_lnk_last),
      .m_lnk_seq(),
      .m_lnk_epoch(),
      .m_lnk_p(),
      .m_lnk_bunch(),
      .m_lnk_orbit(),
      .m_lnk_data(),
      .m_lnk_lane_usable(m_lnk_lane_usable),
      .m_lnk_lane_tc(),
      .m_lnk_lane_tower(),
      .m_lnk_tc_max(),
      .m_lnk_lane_header_error(),
      .m_lnk_lane_crc_error(),
      .m_lnk_lane_align_error()
  );

  tb_gate_watch #(
      .NAME("tb_gate_lnk"),
      .WIDTH(4 + `ABD_LANES)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_lnk_valid, m_lnk_first, m_lnk_last, m_lnk_lane_usable})
  );

endmodule
