// Port-level invariants of abd_ctp: frame placement, readout handshake and throttle phase.
`include "abd_ctp_defs.vh"
module abd_ctp_checker (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  s_fc_valid,
    input logic [           `ABD_OUT_WIDTH-1:0] m_out_data,
    input logic                                  m_out_valid,
    input logic                                  m_out_sof,
    input logic [                          63:0] m_rdo_data,
    input logic                                  m_rdo_valid,
    input logic                                  m_rdo_last,
    input logic                                  m_rdo_ready,
    input logic                                  m_throttle,
    input logic                                  pclk,
    input logic                                  presetn,
    input logic                                  s_apb_psel,
    input logic                                  s_apb_penable,
    input logic                                  s_apb_pready,
    input logic                                  s_apb_pslverr
);

  // BX PHASE
  // The first fast-control slot after a core reset is phase 0, and the phase then runs freely.
  logic       phase_known_reg;
  logic [3:0] phase_reg;
  logic       phase_known;
  logic [3:0] phase;

  assign phase_known = phase_known_reg || s_fc_valid;
  assign phase = phase_known_reg ? phase_reg : 4'd0;

  always_ff @(posedge clk) begin
    if (rst) begin
      phase_known_reg <= 1'b0;
      phase_reg <= '0;
    end else if (phase_known) begin
      phase_known_reg <= 1'b1;
      phase_reg <= phase == `ABD_CYCLES_PER_BX - 1 ? 4'd0 : phase + 4'd1;
    end
  end

  // FRAME TRACKING
  logic                         frame_reg;  // a header has been seen since reset
  logic [                  7:0] frame_offset_reg;
  logic [`ABD_P_WIDTH-1:0]      frame_p_reg;
  logic [                  7:0] frame_n_reg;
  logic                         frame_epoch_reg;
  logic [                  3:0] frame_phase_reg;
  logic                         frame_phase_known_reg;
  logic [                  8:0] frame_length;

  assign frame_length = 9'(`ABD_CYCLES_PER_BX) * 9'(frame_p_reg);

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_reg <= 1'b0;
      frame_offset_reg <= '0;
      frame_phase_known_reg <= 1'b0;
    end else if (m_out_sof) begin
      frame_reg <= 1'b1;
      frame_offset_reg <= 8'd1;
      frame_p_reg <= m_out_data[`ABD_FH_P];
      frame_n_reg <= m_out_data[`ABD_FH_SLOTS];
      frame_epoch_reg <= m_out_data[`ABD_FH_EPOCH];
      frame_phase_reg <= phase;
      frame_phase_known_reg <= phase_known;
    end else if (frame_reg && frame_offset_reg != 8'hFF) begin
      frame_offset_reg <= frame_offset_reg + 8'd1;
    end
  end

  // OUTPUT FRAME
  a_out_idle_zero :
  assert property (@(posedge clk) disable iff (rst) !m_out_valid |-> m_out_data == '0);

  a_sof_valid :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> m_out_valid);

  a_sof_marker :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> m_out_data[`ABD_FH_MARKER] == `ABD_OUT_MARKER);

  a_slots_valid :
  assert property (@(posedge clk) disable iff (rst)
      frame_reg && frame_offset_reg <= frame_n_reg && 9'(frame_offset_reg) < frame_length
      |-> m_out_valid && !m_out_sof);

  a_words_in_slots :
  assert property (@(posedge clk) disable iff (rst)
      m_out_valid && !m_out_sof |-> frame_reg && frame_offset_reg <= frame_n_reg);

  a_frame_length :
  assert property (@(posedge clk) disable iff (rst)
      frame_reg && 9'(frame_offset_reg) < frame_length |-> !m_out_sof);

  // Every frame of one configuration starts on the same BX phase, L cycles after a phase 8
  a_frame_phase :
  assert property (@(posedge clk) disable iff (rst)
      m_out_sof && frame_reg && frame_phase_known_reg && m_out_data[`ABD_FH_EPOCH] == frame_epoch_reg
      |-> phase == frame_phase_reg);

  // READOUT HANDSHAKE
  a_rdo_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rdo_valid && !m_rdo_ready |=> m_rdo_valid && $stable(m_rdo_data) && $stable(m_rdo_last));

  a_rdo_last_valid :
  assert property (@(posedge clk) disable iff (rst) m_rdo_last |-> m_rdo_valid);

  // RESET
  a_reset_idle :
  assert property (@(posedge clk) rst |=> !m_out_valid && !m_rdo_valid && m_throttle);

  // THROTTLE
  a_throttle_phase :
  assert property (@(posedge clk) disable iff (rst || !phase_known_reg)
      $changed(m_throttle) |-> phase == 4'd0);

  // APB
  a_apb_error_ready :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && s_apb_penable && s_apb_pslverr |-> s_apb_pready);

  a_apb_reset_idle :
  assert property (@(posedge pclk) !presetn |=> !s_apb_pready);

  // COVER POINTS
  cover_reset_during_frame :
  cover property (@(posedge clk) m_out_valid && !m_out_sof ##1 rst);

  cover_reset_during_packet :
  cover property (@(posedge clk) m_rdo_valid && !m_rdo_last ##1 rst);

endmodule

bind abd_ctp abd_ctp_checker u_abd_ctp_checker (.*);
