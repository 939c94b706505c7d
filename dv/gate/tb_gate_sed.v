// Reset of the sed netlist from an unknown state with idle inputs.
`include "abd_ctp_defs.vh"
`timescale 1ns / 1ps

module tb_gate_sed;

  wire                        clk;
  wire                        rst;
  wire                        cfg_hit;
  wire                        m_sed_valid;
  wire [`ABD_SEED_WINDOW-1:0] m_sed_seed_valid;
  wire                        m_sed_event_end;

  abd_sed u_dut (
      .clk(clk),
      .rst(rst),
      .s_hst_valid(1'b0),
      .s_hst_first(1'b0),
      .s_hst_seq({`ABD_SEQ_WIDTH{1'b0}}),
      .s_hst_epoch(1'b0),
      .s_hst_row_valid(2'b00),
      .s_hst_row(8'd0),
      .s_hst_smooth({(2 * `ABD_PHI_BINS * `ABD_SMOOTH_WIDTH) {1'b0}}),
      .s_hst_event_end(1'b0),
      .cfg_valid(1'b0),
      .cfg_write(1'b0),
      .cfg_addr({`ABD_CFG_ADDR_WIDTH{1'b0}}),
      .stat_clear(1'b0),
      .cfg_rdata(),
      .cfg_hit(cfg_hit),
      .cfg_scalars0({`ABD_CS_WIDTH{1'b0}}),
      .cfg_scalars1({`ABD_CS_WIDTH{1'b0}}),
      .m_sed_valid(m_sed_valid),
      .m_sed_seq(),
      .m_sed_seed_valid(m_sed_seed_valid),
      .m_sed_seed_pos(),
      .m_sed_seed_weight(),
      .m_sed_first_id(),
      .m_sed_rows_done(),
      .m_sed_event_end(m_sed_event_end),
      .m_sed_seed_count(),
      .m_sed_seed_cap(),
      .m_sed_window_cap()
  );

  tb_gate_watch #(
      .NAME("tb_gate_sed"),
      .WIDTH(3 + `ABD_SEED_WINDOW)
  ) u_watch (
      .clk(clk),
      .rst(rst),
      .control({cfg_hit, m_sed_valid, m_sed_seed_valid, m_sed_event_end})
  );

endmodule
