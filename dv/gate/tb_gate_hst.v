// Reset of the hst netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_hst;

  wire                      clk;
  wire                      rst;
  wire                      cfg_hit;
  wire                      m_hst_valid;
  wire                      m_hst_first;
  wire [               1:0] m_hst_row_valid;
  wire                      m_hst_event_end;

  wire [`ABD_CFG_WDATA_HST] cfg_wdata = 0;

  abd_hst u_dut (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(1'b0),
      .s_unp_first(1'b0),
      .s_unp_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_unp_epoch(1'b0),
      .s_unp_tc(1'b0),
      .s_unp_tc_end(1'b0),
      .s_unp_open_row(7'd0),
      .s_unp_open_next(7'd0),
      .s_unp_pair({`ABD_ROW_WIDTH{1'b0}}),
      .s_unp_cell_valid({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_unp_cell({(`ABD_RECORDS_PER_CYCLE * `ABD_CELL_WIDTH) {1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(1'b0),
      .cfg_copy(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .m_hst_valid(m_hst_valid),
      .m_hst_first(m_hst_first),
      .m_hst_seq(),
      .m_hst_epoch(),
      .m_hst_row_valid(m_hst_row_valid),
      .m_hst_row(),
      .m_hst_smooth(),
      .m_hst_event_end(m_hst_event_end)
  );

  tb_gate_watch #(
      .NAME ("tb_gate_hst"),
      .WIDTH(6)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_hst_valid, m_hst_first, m_hst_row_valid, m_hst_event_end})
  );

endmodule
