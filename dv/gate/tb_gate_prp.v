// Reset of the prp netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_prp;

  wire       clk;
  wire       rst;
  wire       m_prp_valid;
  wire [3:0] m_prp_lane_valid;
  wire       m_prp_event_end;

  abd_prp u_dut (
      .clk(clk),
      .rst(rst),
      .s_acc_valid(1'b0),
      .s_acc_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_acc_base_id({`ABD_SEED_ID_WIDTH{1'b0}}),
      .s_acc_lane_valid(4'd0),
      .s_acc_csum({(4 * `ABD_CSUM_WIDTH) {1'b0}}),
      .s_acc_event_end(1'b0),
      .s_acc_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_acc_cluster_count(8'd0),
      .s_acc_unclustered({`ABD_EVENT_E_WIDTH{1'b0}}),
      .s_acc_event_flags({`ABD_FLAG_WIDTH{1'b0}}),
      .m_prp_valid(m_prp_valid),
      .m_prp_seq(),
      .m_prp_base_id(),
      .m_prp_lane_valid(m_prp_lane_valid),
      .m_prp_record(),
      .m_prp_event_end(m_prp_event_end),
      .m_prp_event_seq(),
      .m_prp_cluster_count(),
      .m_prp_unclustered(),
      .m_prp_event_flags()
  );

  tb_gate_watch #(
      .NAME("tb_gate_prp"),
      .WIDTH(6)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({m_prp_valid, m_prp_lane_valid, m_prp_event_end})
  );

endmodule
