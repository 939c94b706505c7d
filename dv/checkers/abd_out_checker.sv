module abd_out_checker (
    input logic                          clk,
    input logic                          rst,
    input logic                          s_prp_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_prp_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0] s_prp_base_id,
    input logic [3:0]                    s_prp_lane_valid,
    input logic                          s_prp_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_prp_event_seq,
    input logic                          s_unp_event_valid,
    input logic [1:0]                    s_unp_event_set,
    input logic                          frm_start,
    input logic [1:0]                    frm_set,
    input logic                          group_set_owned,  // tags of the group's event are held
    input logic                          end_set_owned,    // tags of the ended event are held
    input logic                          energy_bank_busy,  // a sum still reads the group's bank
    input logic                          rank_update,
    input logic [1:0]                    rank_update_set,
    input logic [`ABD_OUT_WIDTH-1:0]     m_out_data,
    input logic                          m_out_valid,
    input logic                          m_out_sof
);

  // EVENT ORDER
  logic                      open_reg;
  logic [`ABD_SEQ_WIDTH-1:0] open_seq_reg;
  logic [7:0]                next_id_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg    <= 1'b0;
      next_id_reg <= '0;
    end else begin
      if (s_prp_valid) begin
        open_reg     <= 1'b1;
        open_seq_reg <= s_prp_seq;
        next_id_reg  <= 8'(s_prp_base_id) + 8'(s_prp_lane_valid[3] ? 4 : s_prp_lane_valid[2] ? 3 :
                                                 s_prp_lane_valid[1] ? 2 : 1);
      end
      if (s_prp_event_end) begin
        open_reg    <= 1'b0;
        next_id_reg <= '0;
      end
    end
  end

  tags_before_clusters :
  assert property (@(posedge clk) disable iff (rst) s_prp_valid |-> group_set_owned);

  tags_before_event_end :
  assert property (@(posedge clk) disable iff (rst) s_prp_event_end |-> end_set_owned);

  group_has_a_cluster :
  assert property (@(posedge clk) disable iff (rst) s_prp_valid |-> s_prp_lane_valid != 4'd0);

  group_within_one_event :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_valid && open_reg |-> s_prp_seq == open_seq_reg);

  groups_in_id_order :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_valid |-> 8'(s_prp_base_id) >= next_id_reg &&
      8'(s_prp_base_id) + (s_prp_lane_valid[3] ? 8'd3 : s_prp_lane_valid[2] ? 8'd2 :
                           s_prp_lane_valid[1] ? 8'd1 : 8'd0) <= 8'd127);

  end_of_open_event :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_event_end && open_reg |-> s_prp_event_seq == open_seq_reg);

  no_group_with_event_end :
  assert property (@(posedge clk) disable iff (rst) !(s_prp_valid && s_prp_event_end));

  // SET OWNERSHIP
  // A set belongs to its frame from the frame start until its last slot is on the lanes. Nothing
  // may write the set meanwhile.
  logic [3:0] frame_busy_reg;
  logic [1:0] start_set_reg[`ABD_FRAME_LEAD];
  logic [1:0] sending_set_reg;
  logic [7:0] slots_left_reg;
  logic       frame_done;

  assign frame_done = m_out_sof ? m_out_data[19:12] == 8'd0 : slots_left_reg == 8'd1;

  always_ff @(posedge clk) begin
    start_set_reg[0] <= frm_set;
    for (int step = 1; step < `ABD_FRAME_LEAD; step++) start_set_reg[step] <= start_set_reg[step-1];
    if (m_out_sof) sending_set_reg <= start_set_reg[`ABD_FRAME_LEAD-1];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_busy_reg <= '0;
      slots_left_reg <= '0;
    end else begin
      if (m_out_sof) slots_left_reg <= m_out_data[19:12];
      else if (slots_left_reg != 0) slots_left_reg <= slots_left_reg - 8'd1;
      if (frame_done) frame_busy_reg[m_out_sof ? start_set_reg[`ABD_FRAME_LEAD-1] : sending_set_reg] <= 1'b0;
      if (frm_start) frame_busy_reg[frm_set] <= 1'b1;
    end
  end

  no_cluster_write_during_frame :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_valid |-> !frame_busy_reg[s_prp_seq[1:0]]);

  no_event_end_during_frame :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_event_end |-> !frame_busy_reg[s_prp_event_seq[1:0]]);

  // The energies of an event are read by its sent-energy sum after its end, so the next event that
  // shares the bank must not have started
  no_energy_write_under_sum :
  assert property (@(posedge clk) disable iff (rst) s_prp_valid |-> !energy_bank_busy);

  no_tag_write_during_frame :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_event_valid |-> !frame_busy_reg[s_unp_event_set]);

  no_rank_update_during_frame :
  assert property (@(posedge clk) disable iff (rst) rank_update |-> !frame_busy_reg[rank_update_set]);

  // FRAME TIMING
  header_after_frame_start :
  assert property (@(posedge clk) disable iff (rst) frm_start |-> ##`ABD_FRAME_LEAD m_out_sof);

  header_only_after_frame_start :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> $past(frm_start, `ABD_FRAME_LEAD));

  header_carries_marker :
  assert property (@(posedge clk) disable iff (rst)
    m_out_sof |-> m_out_valid && m_out_data[63:56] == `ABD_OUT_MARKER);

  frame_never_late :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> !m_out_data[`ABD_FLAG_LATE]);

  slots_follow_header :
  assert property (@(posedge clk) disable iff (rst)
    !m_out_sof |-> m_out_valid == (slots_left_reg != 0));

  idle_lanes_are_zero :
  assert property (@(posedge clk) disable iff (rst) !m_out_valid |-> m_out_data == '0);

endmodule

bind abd_out abd_out_checker u_checker (
    .clk(clk),
    .rst(rst),
    .s_prp_valid(s_prp_valid),
    .s_prp_seq(s_prp_seq),
    .s_prp_base_id(s_prp_base_id),
    .s_prp_lane_valid(s_prp_lane_valid),
    .s_prp_event_end(s_prp_event_end),
    .s_prp_event_seq(s_prp_event_seq),
    .s_unp_event_valid(s_unp_event_valid),
    .s_unp_event_set(s_unp_event_seq[1:0]),
    .frm_start(frm_start),
    .frm_set(frm_seq[1:0]),
    .group_set_owned(set_valid_reg[s_prp_seq[1:0]] && set_seq_reg[s_prp_seq[1:0]] == s_prp_seq),
    .end_set_owned(set_valid_reg[s_prp_event_seq[1:0]] &&
                   set_seq_reg[s_prp_event_seq[1:0]] == s_prp_event_seq),
    .energy_bank_busy(
        (s_prp_event_end && s_prp_event_seq[0] == s_prp_seq[0]) ||
        (end_pipe_reg[1] && end_bank_pipe_reg[1] == s_prp_seq[0]) ||
        (end_pipe_reg[2] && end_bank_pipe_reg[2] == s_prp_seq[0]) ||
        (end_pipe_reg[3] && end_bank_pipe_reg[3] == s_prp_seq[0])),
    .rank_update(u_rank.b2_valid_reg),
    .rank_update_set(u_rank.b2_set_reg),
    .m_out_data(m_out_data),
    .m_out_valid(m_out_valid),
    .m_out_sof(m_out_sof)
);
