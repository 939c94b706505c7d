// Reset of the clu netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_clu;

  wire                              clk;
  wire                              rst;
  wire                              cfg_hit;
  wire                              m_clu_valid;
  wire [`ABD_RECORDS_PER_CYCLE-1:0] m_clu_cell_valid;
  wire                              m_clu_event_end;

  wire [`ABD_CFG_WDATA_CLU] cfg_wdata = 0;

  abd_clu u_dut (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(1'b0),
      .s_unp_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_unp_epoch(1'b0),
      .s_unp_tc(1'b0),
      .s_unp_tc_end(1'b0),
      .s_unp_open_row(7'd0),
      .s_unp_open_next(7'd0),
      .s_unp_pair({`ABD_ROW_WIDTH{1'b0}}),
      .s_unp_cell_valid({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_unp_cell({(`ABD_RECORDS_PER_CYCLE * `ABD_CELL_WIDTH) {1'b0}}),
      .s_unp_cell_toa({(`ABD_RECORDS_PER_CYCLE * `ABD_TOA_WIDTH) {1'b0}}),
      .s_sed_valid(1'b0),
      .s_sed_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_sed_seed_valid({`ABD_SEED_WINDOW{1'b0}}),
      .s_sed_seed_pos({(`ABD_SEED_WINDOW * `ABD_SEED_POS_WIDTH) {1'b0}}),
      .s_sed_seed_weight({(`ABD_SEED_WINDOW * `ABD_SEED_WEIGHT_WIDTH) {1'b0}}),
      .s_sed_first_id(8'd0),
      .s_sed_rows_done(7'd0),
      .s_sed_event_end(1'b0),
      .s_sed_seed_count(8'd0),
      .s_sed_seed_cap(1'b0),
      .s_sed_window_cap(1'b0),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(1'b0),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .cfg_copy(1'b0),
      .stat_clear(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .m_clu_valid(m_clu_valid),
      .m_clu_seq(),
      .m_clu_cell_valid(m_clu_cell_valid),
      .m_clu_cell(),
      .m_clu_cell_clustered(),
      .m_clu_cell_id(),
      .m_clu_cell_shared(),
      .m_clu_cell_second_id(),
      .m_clu_cell_second_energy(),
      .m_clu_floor(),
      .m_clu_event_end(m_clu_event_end),
      .m_clu_event_seq(),
      .m_clu_dropped_energy(),
      .m_clu_q_cap()
  );

  tb_gate_watch #(
      .NAME("tb_gate_clu"),
      .WIDTH(3 + `ABD_RECORDS_PER_CYCLE)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_clu_valid, m_clu_cell_valid, m_clu_event_end})
  );

endmodule
