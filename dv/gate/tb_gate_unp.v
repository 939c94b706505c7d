// Reset of the unp netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_unp;

  wire                              clk;
  wire                              rst;
  wire                              cfg_hit;
  wire [           `ABD_LANES-1:0] m_unp_lane_misaligned;
  wire                              m_unp_valid;
  wire                              m_unp_first;
  wire                              m_unp_last;
  wire                              m_unp_tc;
  wire                              m_unp_tc_end;
  wire [`ABD_RECORDS_PER_CYCLE-1:0] m_unp_cell_valid;
  wire [`ABD_RECORDS_PER_CYCLE-1:0] m_unp_tower_valid;
  wire                              m_unp_event_valid;

  wire [`ABD_CFG_WDATA_UNP] cfg_wdata = 0;

  abd_unp u_dut (
      .clk(clk),
      .rst(rst),
      .s_lnk_valid(1'b0),
      .s_lnk_word({`ABD_WORD_INDEX_WIDTH{1'b0}}),
      .s_lnk_first(1'b0),
      .s_lnk_last(1'b0),
      .s_lnk_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_lnk_epoch(1'b0),
      .s_lnk_p({`ABD_P_WIDTH{1'b0}}),
      .s_lnk_bunch({`ABD_BUNCH_WIDTH{1'b0}}),
      .s_lnk_orbit({`ABD_ORBIT_WIDTH{1'b0}}),
      .s_lnk_data({(`ABD_LANES * `ABD_LANE_WIDTH) {1'b0}}),
      .s_lnk_lane_usable({`ABD_LANES{1'b0}}),
      .s_lnk_lane_tc({`ABD_LANES{1'b0}}),
      .s_lnk_lane_tower({`ABD_LANES{1'b0}}),
      .s_lnk_tc_max({`ABD_WORD_INDEX_WIDTH{1'b0}}),
      .s_lnk_lane_header_error({`ABD_LANES{1'b0}}),
      .s_lnk_lane_crc_error({`ABD_LANES{1'b0}}),
      .s_lnk_lane_align_error({`ABD_LANES{1'b0}}),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(1'b0),
      .cfg_copy(1'b0),
      .stat_clear(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .m_unp_lane_misaligned(m_unp_lane_misaligned),
      .m_unp_valid(m_unp_valid),
      .m_unp_word(),
      .m_unp_first(m_unp_first),
      .m_unp_last(m_unp_last),
      .m_unp_seq(),
      .m_unp_epoch(),
      .m_unp_tc(m_unp_tc),
      .m_unp_tc_end(m_unp_tc_end),
      .m_unp_open_row(),
      .m_unp_open_next(),
      .m_unp_pair(),
      .m_unp_cell_valid(m_unp_cell_valid),
      .m_unp_cell(),
      .m_unp_tower_valid(m_unp_tower_valid),
      .m_unp_tower_index(),
      .m_unp_tower_energy(),
      .m_unp_event_valid(m_unp_event_valid),
      .m_unp_event_seq(),
      .m_unp_event_epoch(),
      .m_unp_event_p(),
      .m_unp_event_bunch(),
      .m_unp_event_orbit(),
      .m_unp_event_total(),
      .m_unp_event_flags(),
      .m_unp_event_usable(),
      .m_unp_event_error_lanes()
  );

  tb_gate_watch #(
      .NAME("tb_gate_unp"),
      .WIDTH(7 + `ABD_LANES + 2 * `ABD_RECORDS_PER_CYCLE)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({
        cfg_hit,
        m_unp_lane_misaligned,
        m_unp_valid,
        m_unp_first,
        m_unp_last,
        m_unp_tc,
        m_unp_tc_end,
        m_unp_cell_valid,
        m_unp_tower_valid,
        m_unp_event_valid
      })
  );

endmodule
