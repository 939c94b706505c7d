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
    input logic [`ABD_SEQ_WIDTH-1:0]     s_unp_event_seq,
    input logic                          frm_start,
    input logic [`ABD_SEQ_WIDTH-1:0]     frm_seq,
    input logic                          sum_read,         // a sent-energy sum reads its energies
    input logic [1:0]                    sum_read_set,
    input logic                          rank_update,
    input logic [1:0]                    rank_update_set,
    input logic [`ABD_OUT_WIDTH-1:0]     m_out_data,
    input logic                          m_out_valid,
    input logic                          m_out_sof
);

  logic [1:0] s_unp_event_set;
  logic [1:0] frm_set;

  assign s_unp_event_set = s_unp_event_seq[1:0];
  assign frm_set = frm_seq[1:0];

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

  assign frame_done = m_out_sof ? m_out_data[`ABD_FH_SLOTS] == 8'd0 : slots_left_reg == 8'd1;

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
      if (m_out_sof) slots_left_reg <= m_out_data[`ABD_FH_SLOTS];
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

  no_tag_write_during_frame :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_event_valid |-> !frame_busy_reg[s_unp_event_set]);

  no_rank_update_during_frame :
  assert property (@(posedge clk) disable iff (rst) rank_update |-> !frame_busy_reg[rank_update_set]);

  // ENTRY OWNERSHIP
  // An entry is taken by the first of an event's clusters, tags and event end, and is free again
  // once the last slot of its frame has left the lanes.
  logic [3:0]                owned_reg;
  logic [`ABD_SEQ_WIDTH-1:0] owner_reg[4];
  logic [3:0]                tags_reg;
  logic [3:0]                ended_reg;
  logic [3:0]                clusters_reg;
  logic [3:0]                summed_reg;
  logic [2:0]                age_reg[4];  // cycles with tags and event end both held, saturating
  logic [3:0]                arrival;
  logic [`ABD_SEQ_WIDTH-1:0] arrival_seq[4];
  logic [3:0]                taken;

  always_comb begin
    arrival = '0;
    for (int set = 0; set < 4; set++) arrival_seq[set] = '0;
    if (s_unp_event_valid) begin
      arrival[s_unp_event_set] = 1'b1;
      arrival_seq[s_unp_event_set] = s_unp_event_seq;
    end
    if (s_prp_event_end) begin
      arrival[s_prp_event_seq[1:0]] = 1'b1;
      arrival_seq[s_prp_event_seq[1:0]] = s_prp_event_seq;
    end
    if (s_prp_valid) begin
      arrival[s_prp_seq[1:0]] = 1'b1;
      arrival_seq[s_prp_seq[1:0]] = s_prp_seq;
    end
    for (int set = 0; set < 4; set++) begin
      taken[set] = arrival[set] && !(owned_reg[set] && owner_reg[set] == arrival_seq[set]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      owned_reg    <= '0;
      tags_reg     <= '0;
      ended_reg    <= '0;
      clusters_reg <= '0;
      summed_reg   <= '0;
    end else begin
      if (frame_done) owned_reg[m_out_sof ? start_set_reg[`ABD_FRAME_LEAD-1] : sending_set_reg] <= 1'b0;
      for (int set = 0; set < 4; set++) begin
        if (tags_reg[set] && ended_reg[set] && age_reg[set] != 3'd7) age_reg[set] <= age_reg[set] + 3'd1;
        if (taken[set]) begin
          owned_reg[set]    <= 1'b1;
          owner_reg[set]    <= arrival_seq[set];
          tags_reg[set]     <= 1'b0;
          ended_reg[set]    <= 1'b0;
          clusters_reg[set] <= 1'b0;
          summed_reg[set]   <= 1'b0;
          age_reg[set]      <= '0;
        end
      end
      if (s_unp_event_valid) tags_reg[s_unp_event_set] <= 1'b1;
      if (s_prp_event_end) ended_reg[s_prp_event_seq[1:0]] <= 1'b1;
      if (s_prp_valid) clusters_reg[s_prp_seq[1:0]] <= 1'b1;
      if (sum_read) summed_reg[sum_read_set] <= 1'b1;
    end
  end

  entry_free_when_taken :
  assert property (@(posedge clk) disable iff (rst) (taken & owned_reg) == 4'd0);

  clusters_before_event_end :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_valid |-> !(owned_reg[s_prp_seq[1:0]] && owner_reg[s_prp_seq[1:0]] == s_prp_seq &&
                      ended_reg[s_prp_seq[1:0]]));

  // Tags and event end are both in by five cycles before the frame start, that is nine cycles
  // before the header is on the lanes
  event_complete_before_frame :
  assert property (@(posedge clk) disable iff (rst)
    frm_start |-> owned_reg[frm_set] && owner_reg[frm_set] == frm_seq && tags_reg[frm_set] &&
                  ended_reg[frm_set] && age_reg[frm_set] >= 3'd4)
  else $error("late frame: event seq %0d is not complete five cycles before its frame start",
              frm_seq);

  // Two events share an energy bank, so an event must not write its first cluster energies
  // before the other event of the bank has taken its sent-energy sum
  no_energy_write_under_sum :
  assert property (@(posedge clk) disable iff (rst)
    s_prp_valid |-> !(owned_reg[s_prp_seq[1:0] ^ 2'd2] && clusters_reg[s_prp_seq[1:0] ^ 2'd2] &&
                      !summed_reg[s_prp_seq[1:0] ^ 2'd2] &&
                      !(sum_read && sum_read_set == (s_prp_seq[1:0] ^ 2'd2))));

  // EVENT END MARGIN
  // Cycles between an event's end and the last cycle that event_complete_before_frame allows,
  // five cycles before its frame start. A late event prints how far it missed, and the run ends
  // with the smallest margin, so a case shows how close it came to the limit. +out_margins
  // prints the margin of every event.
  int clock_count;
  int end_cycle[int];  // by seq, cleared at each reset because seq restarts
  int start_cycle[int];
  int smallest_margin;
  int margins;
  int late_events;
  bit show_margins;

  initial begin
    show_margins = $test$plusargs("out_margins");
    clock_count = 0;
    smallest_margin = 0;
    margins = 0;
    late_events = 0;
  end

  task automatic take_margin(input int seq, input int margin);
    if (margins == 0 || margin < smallest_margin) smallest_margin = margin;
    margins++;
    if (margin < 0) begin
      late_events++;
      $display("out checker: event seq %0d ended %0d cycles after its deadline", seq, -margin);
    end else if (show_margins) begin
      $display("out checker: event seq %0d ended %0d cycles before its deadline", seq, margin);
    end
  endtask

  // A loop rather than an always block, so that the bookkeeping can use blocking assignments
  initial begin
    forever begin
      @(posedge clk);
      margin_cycle();
    end
  end

  task automatic margin_cycle();
    clock_count++;
    if (rst) begin
      end_cycle.delete();
      start_cycle.delete();
      return;
    end
    if (s_prp_event_end) begin
      if (start_cycle.exists(int'(s_prp_event_seq))) begin
        take_margin(int'(s_prp_event_seq), start_cycle[int'(s_prp_event_seq)] - 5 - clock_count);
        start_cycle.delete(int'(s_prp_event_seq));
      end else begin
        end_cycle[int'(s_prp_event_seq)] = clock_count;
      end
    end
    if (frm_start) begin
      if (end_cycle.exists(int'(frm_seq)))
        take_margin(int'(frm_seq), clock_count - 5 - end_cycle[int'(frm_seq)]);
      else start_cycle[int'(frm_seq)] = clock_count;
      end_cycle.delete(int'(frm_seq));
    end
  endtask

  final begin
    if (margins > 0)
      $display("out checker: smallest event end margin %0d cycles over %0d frames, %0d late",
               smallest_margin, margins, late_events);
  end

  // FRAME TIMING
  header_after_frame_start :
  assert property (@(posedge clk) disable iff (rst) frm_start |-> ##`ABD_FRAME_LEAD m_out_sof);

  header_only_after_frame_start :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> $past(frm_start, `ABD_FRAME_LEAD));

  header_carries_marker :
  assert property (@(posedge clk) disable iff (rst)
    m_out_sof |-> m_out_valid && m_out_data[`ABD_FH_MARKER] == `ABD_OUT_MARKER);

  frame_never_late :
  assert property (@(posedge clk) disable iff (rst) m_out_sof |-> !m_out_data[`ABD_FLAG_LATE])
  else $error("late frame: header of seq %0d with flag 9 set", m_out_data[`ABD_FH_SEQ]);

  slots_follow_header :
  assert property (@(posedge clk) disable iff (rst)
    !m_out_sof |-> m_out_valid == (slots_left_reg != 0));

  idle_lanes_are_zero :
  assert property (@(posedge clk) disable iff (rst) !m_out_valid |-> m_out_data == '0);

  // COVER POINTS
  cover_truncated :
  cover property (@(posedge clk) disable iff (rst) m_out_sof && m_out_data[`ABD_FLAG_OUT_TRUNC]);

  cover_all_slots :
  cover property (@(posedge clk) disable iff (rst) m_out_sof && m_out_data[`ABD_FH_SLOTS] == 8'd128);

  cover_below_threshold :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && m_out_data[`ABD_FH_CLUSTERS] > m_out_data[`ABD_FH_ELIGIBLE]);

  cover_clusters_before_tags :
  cover property (@(posedge clk) disable iff (rst) s_prp_valid && taken[s_prp_seq[1:0]]);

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
    .s_unp_event_seq(s_unp_event_seq),
    .frm_start(frm_start),
    .frm_seq(frm_seq),
    .sum_read(u_rank.q2_valid_reg),
    .sum_read_set(u_rank.q2_set_reg),
    .rank_update(u_rank.b2_valid_reg),
    .rank_update_set(u_rank.b2_set_reg),
    .m_out_data(m_out_data),
    .m_out_valid(m_out_valid),
    .m_out_sof(m_out_sof)
);

// Reset for the RAM wrapper checkers
bind abd_out abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
