// Time-mode invariants of abd_ctp across unp, acc and the output frames.
`include "abd_ctp_defs.vh"
// The checker takes whole buses by name for the bind and reads a few fields of each.
/* verilator lint_off UNUSEDSIGNAL */
module abd_ctp_time_checker (
    input logic                                             clk,
    input logic                                             rst,
    input logic                                             presetn,
    input logic [                        `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input logic [                        `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input logic                                             unp_valid,
    input logic                                             unp_first,
    input logic [                       `ABD_SEQ_WIDTH-1:0] unp_seq,
    input logic                                             unp_epoch,
    input logic [               `ABD_RECORDS_PER_CYCLE-1:0] unp_cell_valid,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] unp_cell_toa,
    input logic                                             unp_event_valid,
    input logic [                       `ABD_SEQ_WIDTH-1:0] unp_event_seq,
    input logic [                      `ABD_FLAG_WIDTH-1:0] unp_event_flags,
    input logic [                           `ABD_LANES-1:0] unp_event_usable,
    input logic [                           `ABD_LANES-1:0] unp_event_error_lanes,
    input logic                                             acc_valid,
    input logic [                       `ABD_SEQ_WIDTH-1:0] acc_seq,
    input logic [                                      3:0] acc_lane_valid,
    input logic [                    4*`ABD_CSUM_WIDTH-1:0] acc_csum,
    input logic [                       `ABD_OUT_WIDTH-1:0] m_out_data,
    input logic                                             m_out_valid,
    input logic                                             m_out_sof
);

  localparam int SEQS = 1 << `ABD_SEQ_WIDTH;
  localparam int TIMED_SLOTS = 2 * `ABD_RECORD_LANES_TIMED;
  localparam logic [`ABD_LANES-1:0] TIME_LANES = {`ABD_TIME_GROUPS{1'b1}} << `ABD_TIME_LANE_BASE;

  // EVENT TIME MODE
  // An event is in time mode when the bank of its epoch has TIME_MODE set, taken at its first word
  logic word_time_mode;
  logic event_time_mode_reg[SEQS];
  logic unp_time_mode;

  assign word_time_mode = unp_epoch ? cfg_scalars1[`ABD_CS_TIME_MODE] :
      cfg_scalars0[`ABD_CS_TIME_MODE];
  assign unp_time_mode = unp_first ? word_time_mode : event_time_mode_reg[unp_seq];

  always_ff @(posedge clk) begin
    if (!rst && unp_valid && unp_first) begin
      event_time_mode_reg[unp_seq] <= word_time_mode;
    end
  end

  // Only events that entered unp since the last core reset reach acc and out, so every entry read
  // below was written first
  function automatic logic seq_time_mode(input logic [`ABD_SEQ_WIDTH-1:0] seq);
    return event_time_mode_reg[seq];
  endfunction

  // CELL TOA ON THE UNP BUS
  logic [`ABD_RECORDS_PER_CYCLE-1:0] cell_timed;

  always_comb begin
    for (int slot = 0; slot < `ABD_RECORDS_PER_CYCLE; slot++)
    cell_timed[slot] = unp_cell_toa[slot*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH] != '0;
  end

  // A timed cell is a cell, and no cell is timed with time mode clear
  a_toa_only_on_cells :
  assert property (@(posedge clk) disable iff (rst)
      unp_valid |-> (cell_timed & ~unp_cell_valid) == '0);

  a_no_toa_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
      unp_valid && !unp_time_mode |-> cell_timed == '0);

  a_toa_zero_off_valid :
  assert property (@(posedge clk) disable iff (rst) !unp_valid |-> cell_timed == '0);

  // The time lanes of a time-mode event carry no cell
  a_time_lanes_carry_no_cell :
  assert property (@(posedge clk) disable iff (rst)
      unp_valid && unp_time_mode |-> unp_cell_valid[`ABD_RECORDS_PER_CYCLE-1:TIMED_SLOTS] == '0);

  // CLUSTER TIME SUMS
  logic [3:0] lane_et_above_e;
  logic [3:0] lane_et_nonzero;
  logic [3:0] lane_ett_nonzero;
  logic [3:0] lane_partly_timed;
  logic [3:0] lane_all_timed;
  logic       acc_time_mode;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      automatic logic [`ABD_CSUM_WIDTH-1:0] sums = acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH];
      automatic logic [`ABD_SUM_ET_WIDTH-1:0] timed_energy = sums[`ABD_CSUM_ET];
      automatic logic [`ABD_SUM_ET_WIDTH-1:0] energy = sums[`ABD_CSUM_E];
      lane_et_above_e[lane] = acc_lane_valid[lane] && timed_energy > energy;
      lane_et_nonzero[lane] = acc_lane_valid[lane] && timed_energy != '0;
      lane_ett_nonzero[lane] = acc_lane_valid[lane] && sums[`ABD_CSUM_ETT] != '0;
      lane_partly_timed[lane] = lane_et_nonzero[lane] && timed_energy < energy;
      lane_all_timed[lane] = lane_et_nonzero[lane] && timed_energy == energy;
    end
  end

  assign acc_time_mode = seq_time_mode(acc_seq);

  a_timed_energy_within_energy :
  assert property (@(posedge clk) disable iff (rst) acc_valid |-> lane_et_above_e == '0);

  a_no_time_sums_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
      acc_valid && !acc_time_mode |-> lane_et_nonzero == '0 && lane_ett_nonzero == '0);

  a_time_sum_needs_timed_energy :
  assert property (@(posedge clk) disable iff (rst)
      acc_valid |-> (lane_ett_nonzero & ~lane_et_nonzero) == '0);

  // OUTPUT RECORDS
  logic frame_reg;
  logic frame_time_mode_reg;
  logic record_word;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_reg <= 1'b0;
      frame_time_mode_reg <= 1'b0;
    end else if (m_out_sof) begin
      frame_reg <= 1'b1;
      frame_time_mode_reg <= m_out_data[`ABD_FH_TIME_MODE];
    end
  end

  assign record_word = m_out_valid && !m_out_sof && frame_reg;

  a_no_record_time_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
      record_word && !frame_time_mode_reg
      |-> !m_out_data[`ABD_REC_TIME_VALID] && m_out_data[`ABD_REC_TIME] == '0);

  a_record_time_needs_time_valid :
  assert property (@(posedge clk) disable iff (rst)
      record_word && !m_out_data[`ABD_REC_TIME_VALID] |-> m_out_data[`ABD_REC_TIME] == '0);

  // A mean ToA lies within the ToA range 1 to 1023, give or take the 1 LSB of the rounding
  a_record_time_in_range :
  assert property (@(posedge clk) disable iff (rst)
      record_word && m_out_data[`ABD_REC_TIME_VALID]
      |-> m_out_data[`ABD_REC_TIME] >= 16'd63 && m_out_data[`ABD_REC_TIME] <= 16'hFFC1);

  // COVER CONDITIONS
  // The groups with a timed cell so far in the event on the unp bus, kept by sequence number for
  // its event end
  logic [`ABD_TIME_GROUPS-1:0] word_groups_timed;
  logic [`ABD_TIME_GROUPS-1:0] groups_timed_reg;
  logic [`ABD_TIME_GROUPS-1:0] groups_timed_next;
  logic [`ABD_TIME_GROUPS-1:0] groups_timed_by_seq_reg    [SEQS];
  logic [`ABD_TIME_GROUPS-1:0] event_groups_timed;
  logic                        record_lane_unusable_timed;
  logic [      `ABD_LANES-1:0] time_lane_errors;
  logic                        group_check_failed;

  always_comb begin
    for (int group = 0; group < `ABD_TIME_GROUPS; group++) begin
      word_groups_timed[group] =
          cell_timed[group*2*`ABD_TIME_GROUP_LANES+:2*`ABD_TIME_GROUP_LANES] != '0;
    end
  end

  assign groups_timed_next = word_groups_timed | (unp_first ? '0 : groups_timed_reg);

  always_ff @(posedge clk) begin
    if (rst) groups_timed_reg <= '0;
    else if (unp_valid) groups_timed_reg <= groups_timed_next;
  end

  always_ff @(posedge clk) begin
    if (!rst && unp_valid) groups_timed_by_seq_reg[unp_seq] <= groups_timed_next;
  end

  assign event_groups_timed = unp_valid && unp_seq == unp_event_seq ? groups_timed_next :
      groups_timed_by_seq_reg[unp_event_seq];

  // A record lane not usable in the event while its group, with a usable time lane, has timed cells
  always_comb begin
    record_lane_unusable_timed = 1'b0;
    for (int lane = 0; lane < `ABD_RECORD_LANES_TIMED; lane++) begin
      if (!unp_event_usable[lane] &&
          unp_event_usable[`ABD_TIME_LANE_BASE+lane/`ABD_TIME_GROUP_LANES] &&
          event_groups_timed[lane/`ABD_TIME_GROUP_LANES])
        record_lane_unusable_timed = 1'b1;
    end
  end

  assign time_lane_errors = unp_event_error_lanes & TIME_LANES;

  always_comb begin
    group_check_failed = 1'b0;
    for (int lane = 0; lane < `ABD_RECORD_LANES_TIMED; lane++) begin
      if (unp_event_error_lanes[lane] &&
          time_lane_errors[`ABD_TIME_LANE_BASE+lane/`ABD_TIME_GROUP_LANES] &&
          unp_event_usable[`ABD_TIME_LANE_BASE+lane/`ABD_TIME_GROUP_LANES])
        group_check_failed = 1'b1;
    end
  end

  // TOA VALUES AND EVENT SIZE
  // A cell with a ToA of 0 beside a timed cell of its group on the same word is untimed by its own
  // field, since the group's time word was read and checked on that word
  logic [`ABD_TIME_GROUPS-1:0] group_toa_zero;
  logic                        toa_one;
  logic                        toa_max;

  always_comb begin
    toa_one = 1'b0;
    toa_max = 1'b0;
    for (int slot = 0; slot < TIMED_SLOTS; slot++) begin
      if (unp_cell_toa[slot*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH] == `ABD_TOA_WIDTH'd1) toa_one = 1'b1;
      if (unp_cell_toa[slot*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH] == '1) toa_max = 1'b1;
    end
    for (int group = 0; group < `ABD_TIME_GROUPS; group++) begin
      automatic int base = group * 2 * `ABD_TIME_GROUP_LANES;
      group_toa_zero[group] = word_groups_timed[group] &&
          (unp_cell_valid[base+:2*`ABD_TIME_GROUP_LANES] &
           ~cell_timed[base+:2*`ABD_TIME_GROUP_LANES]) != '0;
    end
  end

  // Cells of the event so far on the unp bus, and the most that its P allows in time mode
  localparam int CELL_COUNT_WIDTH = 13;
  logic [CELL_COUNT_WIDTH-1:0] event_cells_reg;
  logic [CELL_COUNT_WIDTH-1:0] event_cells_next;
  logic [    `ABD_P_WIDTH-1:0] word_p;
  logic [CELL_COUNT_WIDTH-1:0] time_capacity;
  logic                        event_at_capacity;

  always_comb begin
    event_cells_next = unp_first ? '0 : event_cells_reg;
    for (int slot = 0; slot < `ABD_RECORDS_PER_CYCLE; slot++)
    event_cells_next += CELL_COUNT_WIDTH'(unp_cell_valid[slot]);
  end

  always_ff @(posedge clk) begin
    if (rst) event_cells_reg <= '0;
    else if (unp_valid) event_cells_reg <= event_cells_next;
  end

  assign word_p = unp_epoch ? cfg_scalars1[`ABD_CS_P] : cfg_scalars0[`ABD_CS_P];
  assign time_capacity = CELL_COUNT_WIDTH'(2 * `ABD_RECORD_LANES_TIMED) *
      (CELL_COUNT_WIDTH'(`ABD_CYCLES_PER_BX) * CELL_COUNT_WIDTH'(word_p) - CELL_COUNT_WIDTH'(2));
  assign event_at_capacity = unp_valid && unp_event_valid && unp_time_mode &&
      event_cells_next == time_capacity;

  // EVENTS IN FLIGHT AT A CHANGE OF TIME MODE
  // An event is in flight from its first word on the unp bus to the last cycle of its frame. The
  // first word of an event whose time mode differs from that of the event before it finds the
  // three events before it in flight when the change meets a full pipeline.
  localparam int SEQ_WIDTH = `ABD_SEQ_WIDTH;
  logic                 in_flight_reg                  [SEQS];
  logic                 out_frame_reg;
  logic [SEQ_WIDTH-1:0] out_seq_reg;
  logic [          8:0] out_offset_reg;
  logic [          8:0] out_last_reg;
  logic                 out_frame_end;
  logic [SEQ_WIDTH-1:0] seq_back1;
  logic [SEQ_WIDTH-1:0] seq_back2;
  logic [SEQ_WIDTH-1:0] seq_back3;
  logic                 three_before_in_flight;
  logic                 mode_set_with_three_in_flight;
  logic                 mode_clear_with_three_in_flight;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_frame_reg <= 1'b0;
      out_offset_reg <= '0;
    end else if (m_out_sof) begin
      out_frame_reg <= 1'b1;
      out_seq_reg <= m_out_data[`ABD_FH_SEQ];
      out_offset_reg <= 9'd0;
      out_last_reg <= 9'(`ABD_CYCLES_PER_BX) * 9'(m_out_data[`ABD_FH_P]) - 9'd1;
    end else if (out_frame_reg && out_offset_reg != out_last_reg) begin
      out_offset_reg <= out_offset_reg + 9'd1;
    end else begin
      out_frame_reg <= 1'b0;
    end
  end

  assign out_frame_end = out_frame_reg && out_offset_reg == out_last_reg && !m_out_sof;

  always_ff @(posedge clk) begin
    if (!rst && out_frame_end) in_flight_reg[out_seq_reg] <= 1'b0;
    if (!rst && unp_valid && unp_first) in_flight_reg[unp_seq] <= 1'b1;
  end

  // The three events before must have entered since the last core reset, so that their entries
  // were written
  logic [1:0] events_since_reset_reg;

  always_ff @(posedge clk) begin
    if (rst) events_since_reset_reg <= '0;
    else if (unp_valid && unp_first && events_since_reset_reg != 2'd3)
      events_since_reset_reg <= events_since_reset_reg + 2'd1;
  end

  assign seq_back1 = unp_seq - SEQ_WIDTH'(1);
  assign seq_back2 = unp_seq - SEQ_WIDTH'(2);
  assign seq_back3 = unp_seq - SEQ_WIDTH'(3);
  assign three_before_in_flight = events_since_reset_reg == 2'd3 &&
      in_flight_reg[seq_back1] && in_flight_reg[seq_back2] && in_flight_reg[seq_back3] &&
      event_time_mode_reg[seq_back1] == event_time_mode_reg[seq_back2] &&
      event_time_mode_reg[seq_back2] == event_time_mode_reg[seq_back3];
  assign mode_set_with_three_in_flight = unp_valid && unp_first && word_time_mode &&
      !event_time_mode_reg[seq_back1] && three_before_in_flight;
  assign mode_clear_with_three_in_flight = unp_valid && unp_first && !word_time_mode &&
      event_time_mode_reg[seq_back1] && three_before_in_flight;

  // COVER POINTS
  cover_time_event_full :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_time_mode && unp_cell_valid[TIMED_SLOTS-1:0] == '1);

  cover_time_event_all_timed_cycle :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_time_mode && cell_timed[TIMED_SLOTS-1:0] == '1);

  cover_cluster_partly_timed :
  cover property (@(posedge clk) disable iff (rst) acc_valid && lane_partly_timed != '0);

  cover_cluster_all_timed :
  cover property (@(posedge clk) disable iff (rst) acc_valid && lane_all_timed != '0);

  cover_cluster_untimed_in_time_mode :
  cover property (@(posedge clk) disable iff (rst)
      acc_valid && acc_time_mode && (acc_lane_valid & ~lane_et_nonzero) != '0);

  // Words of a new-mode event on the unp bus while records of an old-mode frame leave the chip
  cover_time_mode_set_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_time_mode && record_word && !frame_time_mode_reg);

  cover_time_mode_clear_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && !unp_time_mode && record_word && frame_time_mode_reg);

  cover_time_frame_after_clear_frame :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && frame_reg && m_out_data[`ABD_FH_TIME_MODE] && !frame_time_mode_reg);

  cover_clear_frame_after_time_frame :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && frame_reg && !m_out_data[`ABD_FH_TIME_MODE] && frame_time_mode_reg);

  cover_time_lane_unusable :
  cover property (@(posedge clk) disable iff (rst) unp_event_valid && seq_time_mode(
      unp_event_seq
  ) && (~unp_event_usable & TIME_LANES) != '0);

  cover_time_lane_lost :
  cover property (@(posedge clk) disable iff (rst) unp_event_valid && seq_time_mode(
      unp_event_seq
  ) && unp_event_flags[`ABD_FLAG_ALIGN] && time_lane_errors != '0 &&
      (unp_event_error_lanes & ~TIME_LANES) == '0);

  // A fault on a record lane that fails its group's fold check sets the group's time lane in
  // the error lanes beside the record lane
  cover_record_fault_fails_group :
  cover property (@(posedge clk) disable iff (rst) unp_event_valid && seq_time_mode(
      unp_event_seq
  ) && group_check_failed);

  cover_time_lane_crc_error :
  cover property (@(posedge clk) disable iff (rst) unp_event_valid && seq_time_mode(
      unp_event_seq
  ) && unp_event_flags[`ABD_FLAG_CRC] && time_lane_errors != '0 &&
      (unp_event_error_lanes & ~TIME_LANES) == '0);

  cover_record_lane_unusable_group_timed :
  cover property (@(posedge clk) disable iff (rst) unp_event_valid && seq_time_mode(
      unp_event_seq
  ) && record_lane_unusable_timed);

  cover_time_record_valid :
  cover property (@(posedge clk) disable iff (rst)
      record_word && frame_time_mode_reg && m_out_data[`ABD_REC_TIME_VALID]);

  cover_toa_one :
  cover property (@(posedge clk) disable iff (rst) unp_valid && unp_time_mode && toa_one);

  cover_toa_max :
  cover property (@(posedge clk) disable iff (rst) unp_valid && unp_time_mode && toa_max);

  cover_toa_zero_beside_timed :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_time_mode && group_toa_zero != '0);

  // Every slot of the 12 record lanes filled on every TC word, 24 (9P - 2) cells, at each P
  cover_time_event_capacity_p6 :
  cover property (@(posedge clk) disable iff (rst) event_at_capacity && word_p == 5'd6);

  cover_time_event_capacity_p12 :
  cover property (@(posedge clk) disable iff (rst) event_at_capacity && word_p == 5'd12);

  cover_time_event_capacity_p24 :
  cover property (@(posedge clk) disable iff (rst) event_at_capacity && word_p == 5'd24);

  cover_time_mode_set_three_in_flight :
  cover property (@(posedge clk) disable iff (rst) mode_set_with_three_in_flight);

  cover_time_mode_clear_three_in_flight :
  cover property (@(posedge clk) disable iff (rst) mode_clear_with_three_in_flight);

  cover_core_reset_in_time_mode :
  cover property (@(posedge clk) unp_valid && unp_time_mode ##1 rst);

  cover_apb_reset_in_time_mode :
  cover property (@(posedge clk) disable iff (rst) unp_valid && unp_time_mode && !presetn);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind abd_ctp abd_ctp_time_checker u_abd_ctp_time_checker (.*);
