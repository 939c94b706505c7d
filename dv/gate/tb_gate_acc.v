// Reset of the acc netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"
`timescale 1ns / 1ps

// The sizes must be those the netlist was synthesized with (make gate-reset GATE_PARAMS)
module tb_gate_acc #(
    parameter CELLS = `ABD_RECORDS_PER_CYCLE,
    parameter SEED_LANES = `ABD_SEED_WINDOW,
    parameter SEND_LANES = `ABD_ACC_SEND_LANES
);

  wire                  clk;
  wire                  rst;
  wire                  m_acc_valid;
  wire [SEND_LANES-1:0] m_acc_lane_valid;
  wire                  m_acc_event_end;

  abd_acc u_dut (
      .clk(clk),
      .rst(rst),
      .s_clu_valid(1'b0),
      .s_clu_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_clu_cell_valid({CELLS{1'b0}}),
      .s_clu_cell({(CELLS * `ABD_CELL_WIDTH) {1'b0}}),
      .s_clu_cell_toa({(CELLS * `ABD_TOA_WIDTH) {1'b0}}),
      .s_clu_cell_clustered({CELLS{1'b0}}),
      .s_clu_cell_id({(CELLS * `ABD_SEED_ID_WIDTH) {1'b0}}),
      .s_clu_cell_shared({CELLS{1'b0}}),
      .s_clu_cell_second_id({(CELLS * `ABD_SEED_ID_WIDTH) {1'b0}}),
      .s_clu_cell_second_energy({(CELLS * `ABD_ENERGY_WIDTH) {1'b0}}),
      .s_clu_floor(7'd0),
      .s_clu_event_end(1'b0),
      .s_clu_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_clu_dropped_energy({`ABD_EVENT_E_WIDTH{1'b0}}),
      .s_clu_q_cap(1'b0),
      .s_sed_valid(1'b0),
      .s_sed_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_sed_seed_valid({SEED_LANES{1'b0}}),
      .s_sed_seed_pos({(SEED_LANES * `ABD_SEED_POS_WIDTH) {1'b0}}),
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
      .WIDTH(SEND_LANES + 2)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({m_acc_valid, m_acc_lane_valid, m_acc_event_end})
  );

endmodule
