// Reset of the bdt netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_bdt;

  wire                      clk;
  wire                      rst;
  wire                      cfg_hit;
  wire                      m_bdt_valid;
  wire [               3:0] m_bdt_lane_valid;
  wire                      m_bdt_event_end;

  wire [`ABD_CFG_WDATA_BDT] cfg_wdata = 0;

  abd_bdt u_dut (
      .clk(clk),
      .rst(rst),
      .s_sch_valid(1'b0),
      .s_sch_first(1'b0),
      .s_sch_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_sch_epoch(1'b0),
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
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(1'b0),
      .cfg_copy(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .m_bdt_valid(m_bdt_valid),
      .m_bdt_seq(),
      .m_bdt_base_id(),
      .m_bdt_lane_valid(m_bdt_lane_valid),
      .m_bdt_record(),
      .m_bdt_event_end(m_bdt_event_end),
      .m_bdt_event_seq(),
      .m_bdt_cluster_count(),
      .m_bdt_unclustered(),
      .m_bdt_event_flags()
  );

  tb_gate_watch #(
      .NAME ("tb_gate_bdt"),
      .WIDTH(7)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_bdt_valid, m_bdt_lane_valid, m_bdt_event_end})
  );

endmodule
