// Reset of the acc netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_acc;

  wire       clk;
  wire       rst;
  wire       m_acc_valid;
  wire [3:0] m_acc_lane_valid;
  wire       m_acc_event_end;

  abd_acc u_dut (
      .clk(clk),
      .rst(rst),
      .s_clu_valid(1'b0),
      .s_clu_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_clu_cell_valid({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_clu_cell({(`ABD_RECORDS_PER_CYCLE * `ABD_CELL_WIDTH) {1'b0}}),
      .s_clu_cell_clustered({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_clu_cell_id({(`ABD_RECORDS_PER_CYCLE * `ABD_SEED_ID_WIDTH) {1'b0}}),
      .s_clu_cell_shared({`ABD_RECORDS_PER_CYCLE{1'b0}}),
      .s_clu_cell_second_id({(`ABD_RECORDS_PER_CYCLE * `ABD_SEED_ID_WIDTH) {1'b0}}),
      .s_clu_cell_second_energy({(`ABD_RECORDS_PER_CYCLE * `ABD_ENERGY_WIDTH) {1'b0}}),
      .s_clu_floor(7'd0),
      .s_clu_event_end(1'b0),
      .s_clu_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_clu_dropped_energy({`ABD_EVENT_E_WIDTH{1'b0}}),
      .s_clu_q_cap(1'b0),
      .s_sed_valid(1'b0),
      .s_sed_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_sed_seed_valid({`ABD_SEED_WINDOW{1'b0}}),
      .s_sed_seed_pos({(`ABD_SEED_WINDOW * `ABD_SEED_POS_WIDTH) {1'b0}}),
      .s_sed_first_id(8'd0),
      .s_sed_rows_done(7'd0),
      .s_sed_event_end(1'b0),
      .s_sed_seed_count(8'd0),
      .s_sed_seed_cap(1'b0),
      .s_sed_window_cap(1'b0),
      .m_acc_valid(m_acc_valid),
      .m_acc_seq(),
      .m_acc_base_id(),
      .m_acc_lane_valid(m_acc_lane_valid),
      .m_acc_csum(),
      .m_acc_event_end(m_acc_event_end),
      .m_acc_event_seq(),
      .m_acc_cluster_count(),
      .m_acc_unclustered(),
      .m_acc_event_flags()
  );

  tb_gate_watch #(
      .NAME ("tb_gate_acc"),
      .WIDTH(6)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({m_acc_valid, m_acc_lane_valid, m_acc_event_end})
  );

endmodule
