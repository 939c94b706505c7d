`include "abd_ctp_defs.vh"

module abd_unp_checker #(
    parameter int LANES = `ABD_LANES
) (
    input logic clk,
    input logic rst,
    input logic [LANES-1:0] m_unp_lane_misaligned,
    input logic m_unp_valid,
    input logic m_unp_first,
    input logic m_unp_last,
    input logic m_unp_tc,
    input logic m_unp_tc_end,
    input logic [6:0] m_unp_open_row,
    input logic [6:0] m_unp_open_next,
    input logic [5:0] m_unp_pair,
    input logic [2*LANES-1:0] m_unp_cell_valid,
    input logic [2*LANES*`ABD_CELL_WIDTH-1:0] m_unp_cell,
    input logic [2*LANES*`ABD_TOA_WIDTH-1:0] m_unp_cell_toa,
    input logic s_lnk_valid,
    input logic [LANES/4-1:0] time_lane_usable,
    input logic [LANES/4-1:0] time_lane_tc,
    input logic time_mode,
    input logic [LANES/4-1:0] time_fail,
    input logic [LANES/4-1:0] time_failed,
    input logic time_first,
    input logic [LANES/4-1:0] time_lane_checked,
    input logic [LANES/4-1:0] time_timed,
    input logic [2*LANES-1:0] m_unp_tower_valid,
    input logic m_unp_event_valid,
    input logic event_dropped,
    input logic cfg_valid,
    input logic cfg_hit,
    input logic [31:0] cfg_rdata
);

  // Word markers
  first_valid :
  assert property (@(posedge clk) disable iff (rst) m_unp_first |-> m_unp_valid);
  last_valid :
  assert property (@(posedge clk) disable iff (rst) m_unp_last |-> m_unp_valid);
  event_on_last :
  assert property (@(posedge clk) disable iff (rst) m_unp_event_valid == m_unp_last);
  tc_valid :
  assert property (@(posedge clk) disable iff (rst) (m_unp_tc || m_unp_tc_end) |-> m_unp_valid);

  // Open row moves up by at most two rows, or closes at the end of the TC section
  open_start :
  assert property (@(posedge clk) disable iff (rst) m_unp_first |-> m_unp_open_row == 7'd0);
  open_step :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_valid && !m_unp_tc_end |->
      m_unp_open_next >= m_unp_open_row && m_unp_open_next <= m_unp_open_row + 7'd2);
  open_closed :
  assert property (@(posedge clk) disable iff (rst) m_unp_tc_end |-> m_unp_open_next == 7'd64);
  open_chain :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_valid ##1 m_unp_valid && !m_unp_first |->
      m_unp_open_row == $past(m_unp_open_next));
  pair_in_window :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_tc |-> {1'b0, m_unp_pair} == m_unp_open_row ||
                   {1'b0, m_unp_pair} == m_unp_open_row + 7'd1);

  // Cells only on TC cycles, in the pair, and towers never on a TC lane slot of the same cycle
  cells_on_tc :
  assert property (@(posedge clk) disable iff (rst) |m_unp_cell_valid |-> m_unp_tc);
  for (genvar slot = 0; slot < 2 * LANES; slot++) begin : g_slot
    wire [5:0] row = m_unp_cell[slot*`ABD_CELL_WIDTH+:6];
    cell_in_pair :
    assert property (@(posedge clk) disable iff (rst)
        m_unp_cell_valid[slot] |-> row == m_unp_pair || row == m_unp_pair + 6'd1);
    empty_cell_zero :
    assert property (@(posedge clk) disable iff (rst)
        !m_unp_cell_valid[slot] |-> m_unp_cell[slot*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH] == '0);
    cell_or_tower :
    assert property (@(posedge clk) disable iff (rst)
        !(m_unp_cell_valid[slot] && m_unp_tower_valid[slot]));
    empty_cell_untimed :
    assert property (@(posedge clk) disable iff (rst)
        !m_unp_cell_valid[slot] |-> m_unp_cell_toa[slot*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH] == '0);
  end

  // Time mode. The word on the output left the link bus five cycles earlier.
  logic [4:0] time_mode_history;

  always_ff @(posedge clk) time_mode_history <= {time_mode_history[3:0], s_lnk_valid && time_mode};

  untimed_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_valid && !time_mode_history[4] |-> m_unp_cell_toa == '0);
  time_lanes_carry_no_cell :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_valid && time_mode_history[4] |-> m_unp_cell_valid[2*LANES-1:3*LANES/2] == '0);
  time_lanes_carry_no_toa :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_cell_toa[2*LANES*`ABD_TOA_WIDTH-1:3*LANES/2*`ABD_TOA_WIDTH] == '0);

  // Time lanes inside their TC section, and usable, on the link word of each output word. A group
  // is timed only on a word that its time lane carries, and a record word of a group past a usable
  // time lane's TC section is a time section shorter than its record lanes'.
  localparam int GROUPS = LANES / 4;
  localparam int GROUP_SLOTS = 6;
  logic [GROUPS-1:0] time_word_history[5];
  logic [GROUPS-1:0] time_usable_history[5];
  logic [GROUPS-1:0] group_timed;
  logic [GROUPS-1:0] group_has_cell;

  always_ff @(posedge clk) begin
    time_word_history[0] <= s_lnk_valid ? time_lane_tc : '0;
    time_usable_history[0] <= s_lnk_valid ? time_lane_usable : '0;
    for (int stage = 1; stage < 5; stage++) begin
      time_word_history[stage] <= time_word_history[stage-1];
      time_usable_history[stage] <= time_usable_history[stage-1];
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      group_timed[group] =
          m_unp_cell_toa[group*GROUP_SLOTS*`ABD_TOA_WIDTH+:GROUP_SLOTS*`ABD_TOA_WIDTH] != '0;
      group_has_cell[group] = m_unp_cell_valid[group*GROUP_SLOTS+:GROUP_SLOTS] != '0;
    end
  end

  timed_only_on_time_word :
  assert property (@(posedge clk) disable iff (rst)
      m_unp_valid |-> (group_timed & ~time_word_history[4]) == '0);

  // A group fails its pairing check at most once per event
  for (genvar group = 0; group < LANES / 4; group++) begin : g_group
    fail_once :
    assert property (@(posedge clk) disable iff (rst)
        time_fail[group] |-> time_first || !time_failed[group]);
  end

  // A group is timed only on a word whose time lane was checked in the stage before
  for (genvar group = 0; group < LANES / 4; group++) begin : g_timed
    timed_after_check :
    assert property (@(posedge clk) disable iff (rst)
        time_timed[group] |-> $past(time_lane_checked[group]));
  end

  // Misalignment is reported once per lane per event
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    misaligned_once :
    assert property (@(posedge clk) disable iff (rst)
        m_unp_lane_misaligned[lane] |=> !m_unp_lane_misaligned[lane]);
  end

  // Configuration answers come one cycle after the request and are zero otherwise
  cfg_answer :
  assert property (@(posedge clk) disable iff (rst) cfg_hit |-> $past(cfg_valid));
  cfg_quiet :
  assert property (@(posedge clk) disable iff (rst) !cfg_hit |-> cfg_rdata == 32'd0);

  // COVER POINTS
  cover_vote_misaligned :
  cover property (@(posedge clk) disable iff (rst) m_unp_lane_misaligned != 0);

  cover_two_rows_close :
  cover property (@(posedge clk) disable iff (rst)
      m_unp_tc && !m_unp_tc_end && m_unp_open_next == m_unp_open_row + 7'd2);

  cover_pair_raised :
  cover property (@(posedge clk) disable iff (rst)
      m_unp_tc && {1'b0, m_unp_pair} == m_unp_open_row + 7'd1);

  cover_full_cycle :
  cover property (@(posedge clk) disable iff (rst) m_unp_tc && m_unp_cell_valid == '1);

  cover_timed_cell :
  cover property (@(posedge clk) disable iff (rst) m_unp_cell_toa != '0);

  cover_time_check_failed :
  cover property (@(posedge clk) disable iff (rst) time_fail != '0);

  cover_group_past_time_section :
  cover property (@(posedge clk) disable iff (rst)
      m_unp_valid && time_mode_history[4] &&
      (group_has_cell & time_usable_history[4] & ~time_word_history[4]) != '0);

  cover_record_dropped :
  cover property (@(posedge clk) disable iff (rst)
      m_unp_event_valid && event_dropped);

endmodule

bind abd_unp abd_unp_checker #(
    .LANES(LANES)
) u_checker (
    .clk(clk),
    .rst(rst),
    .m_unp_lane_misaligned(m_unp_lane_misaligned),
    .m_unp_valid(m_unp_valid),
    .m_unp_first(m_unp_first),
    .m_unp_last(m_unp_last),
    .m_unp_tc(m_unp_tc),
    .m_unp_tc_end(m_unp_tc_end),
    .m_unp_open_row(m_unp_open_row),
    .m_unp_open_next(m_unp_open_next),
    .m_unp_pair(m_unp_pair),
    .m_unp_cell_valid(m_unp_cell_valid),
    .m_unp_cell(m_unp_cell),
    .m_unp_cell_toa(m_unp_cell_toa),
    .s_lnk_valid(s_lnk_valid),
    .time_lane_usable(s_lnk_lane_usable[LANES-1:3*LANES/4]),
    .time_lane_tc(s_lnk_lane_tc[LANES-1:3*LANES/4]),
    .time_mode(s_lnk_epoch ? cfg_scalars1[`ABD_CS_TIME_MODE] : cfg_scalars0[`ABD_CS_TIME_MODE]),
    .time_fail(time_fail),
    .time_failed(u_time.failed_reg),
    .time_first(u_time.first1_reg),
    .time_lane_checked(u_time.time_lane1_reg),
    .time_timed(u_time.m_timed),
    .m_unp_tower_valid(m_unp_tower_valid),
    .m_unp_event_valid(m_unp_event_valid),
    .event_dropped(m_unp_event_flags[`ABD_FLAG_DROP]),
    .cfg_valid(cfg_valid),
    .cfg_hit(cfg_hit),
    .cfg_rdata(cfg_rdata)
);
