// Reset of the out netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_out;

  wire clk;
  wire rst;
  wire cfg_hit;
  wire m_out_valid;
  wire m_out_sof;

  abd_out u_dut (
      .clk(clk),
      .rst(rst),
      .s_prp_valid(1'b0),
      .s_prp_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_prp_base_id({`ABD_SEED_ID_WIDTH{1'b0}}),
      .s_prp_lane_valid(4'd0),
      .s_prp_record({(4 * `ABD_OUT_WIDTH) {1'b0}}),
      .s_prp_event_end(1'b0),
      .s_prp_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_prp_cluster_count(8'd0),
      .s_prp_unclustered({`ABD_EVENT_E_WIDTH{1'b0}}),
      .s_prp_event_flags({`ABD_FLAG_WIDTH{1'b0}}),
      .s_unp_event_valid(1'b0),
      .s_unp_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_unp_event_epoch(1'b0),
      .s_unp_event_p({`ABD_P_WIDTH{1'b0}}),
      .s_unp_event_bunch({`ABD_BUNCH_WIDTH{1'b0}}),
      .s_unp_event_orbit({`ABD_ORBIT_WIDTH{1'b0}}),
      .s_unp_event_total({`ABD_EVENT_E_WIDTH{1'b0}}),
      .s_unp_event_flags({`ABD_FLAG_WIDTH{1'b0}}),
      .s_unp_event_usable({`ABD_LANES{1'b0}}),
      .s_unp_event_error_lanes({`ABD_LANES{1'b0}}),
      .s_twr_event_valid(1'b0),
      .s_twr_event_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_twr_event_flags({`ABD_FLAG_WIDTH{1'b0}}),
      .frm_start(1'b0),
      .frm_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .stat_clear(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .m_out_data(),
      .m_out_valid(m_out_valid),
      .m_out_sof(m_out_sof)
  );

  tb_gate_watch #(
      .NAME ("tb_gate_out"),
      .WIDTH(3)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_out_valid, m_out_sof})
  );

endmodule
