// Reset of the twr netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_twr;

  wire clk;
  wire rst;
  wire cfg_hit;
  wire m_twr_valid;
  wire m_twr_saturated;
  wire m_twr_event_valid;

  abd_twr u_dut (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(1'b0),
      .s_unp_first(1'b0),
      .s_unp_last(1'b0),
      .s_unp_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_unp_tower_valid({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_unp_tower_index({(`ABD_RECORDS_PER_CYCLE * `ABD_TOWER_INDEX_WIDTH) {1'b0}}),
      .s_unp_tower_energy({(`ABD_RECORDS_PER_CYCLE * `ABD_TOWER_OUT_WIDTH) {1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .stat_clear(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .m_twr_valid(m_twr_valid),
      .m_twr_seq(),
      .m_twr_row(),
      .m_twr_sums(),
      .m_twr_nonzero(),
      .m_twr_saturated(m_twr_saturated),
      .m_twr_event_valid(m_twr_event_valid),
      .m_twr_event_seq(),
      .m_twr_event_flags()
  );

  tb_gate_watch #(
      .NAME("tb_gate_twr"),
      .WIDTH(4)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_twr_valid, m_twr_saturated, m_twr_event_valid})
  );

endmodule
