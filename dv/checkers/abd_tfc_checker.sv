`include "abd_ctp_defs.vh"

module abd_tfc_checker (
    input logic                             clk,
    input logic                             rst,
    input logic                             commit_req,
    input logic                             commit_pending,
    input logic                             commit_busy,
    input logic                             commit_done,
    input logic                             phase0,
    input logic                             m_sch_valid,
    input logic [`ABD_WORD_INDEX_WIDTH-1:0] m_sch_word,
    input logic                             m_sch_first,
    input logic                             m_sch_last,
    input logic [       `ABD_SEQ_WIDTH-1:0] m_sch_seq,
    input logic                             m_sch_epoch,
    input logic [         `ABD_P_WIDTH-1:0] m_sch_p,
    input logic [     `ABD_BUNCH_WIDTH-1:0] m_sch_bunch,
    input logic [      `ABD_SCH_COPIES-1:0] m_sch_lane_valid,
    input logic [      `ABD_SCH_COPIES-1:0] m_sch_lane_bc0,
    input logic                             frm_start,
    input logic                             frame_push,
    input logic [                      3:0] frame_entry_valid,
    input logic [                      1:0] frame_tail,
    input logic [                      1:0] frame_head,
    input logic [                      9:0] frame_head_due,
    input logic [                      9:0] frame_time,
    input logic                             orbit_boundary,
    input logic                             last_bunch,
    input logic                             l1a_accept,
    input logic                             resync,
    input logic                             commit_now,
    input logic                             commit_flip,
    input logic [                      5:0] gap,
    input logic                             bc0_error,
    input logic                             spacing_error
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // SCHEDULE WORDS
  sch_marker_needs_valid :
  assert property (!m_sch_valid |-> !m_sch_first && !m_sch_last);

  sch_first_is_word_zero :
  assert property (m_sch_valid |-> m_sch_first == (m_sch_word == 0));

  sch_last_is_final_word :
  assert property (m_sch_valid |-> m_sch_last == (32'(m_sch_word) == 9 * 32'(m_sch_p) - 1));

  sch_p_in_range :
  assert property (m_sch_valid |-> m_sch_p >= `ABD_P_MIN && m_sch_p <= `ABD_P_MAX);

  sch_word_steps_by_one :
  assert property (m_sch_valid && !m_sch_last |=> m_sch_valid && m_sch_word == $past(
      m_sch_word
  ) + 1 && m_sch_seq == $past(
      m_sch_seq
  ) && m_sch_epoch == $past(
      m_sch_epoch
  ) && m_sch_p == $past(
      m_sch_p
  ));

  sch_slot_starts_at_word_zero :
  assert property (m_sch_valid && !$past(m_sch_valid) |-> m_sch_first);

  sch_next_slot_seq :
  assert property (m_sch_valid && m_sch_first && $past(
      m_sch_valid
  ) |-> m_sch_seq == $past(
      m_sch_seq
  ) + 1);

  sch_slot_on_crossing :
  assert property (m_sch_first |-> phase0);

  // LANE GROUP COPIES
  // Every copy equals the strobe, or the bunch 0 slot flag, from the first cycle after reset
  for (genvar copy = 0; copy < `ABD_SCH_COPIES; copy++) begin : g_copy
    sch_lane_valid_matches :
    assert property (m_sch_lane_valid[copy] == m_sch_valid);

    sch_lane_bc0_matches :
    assert property (m_sch_lane_bc0[copy] == (m_sch_first && m_sch_bunch == 0));
  end

  // CROSSING STROBE
  phase0_every_crossing :
  assert property (phase0 |=> !phase0 [* 8] ##1 phase0);

  // FRAME STARTS
  // Frames never overlap and last at least 54 cycles
  frame_start_spacing :
  assert property (frm_start |=> !frm_start [* 53]);

  // COMMIT HANDSHAKE
  commit_request_when_idle :
  assert property (commit_req |-> !commit_pending && !commit_busy);

  commit_done_ends_busy :
  assert property (commit_done |-> !commit_busy && $past(commit_busy));

  commit_pending_not_busy :
  assert property (commit_pending |-> !commit_busy);

  // FRAME START QUEUE
  frame_queue_no_push_when_full :
  assert property (frame_push |-> !frame_entry_valid[frame_tail]);

  // A due time further ahead than the longest slot-to-frame distance has been missed
  frame_queue_head_due_ahead :
  assert property (frame_entry_valid[frame_head] |-> 10'(frame_head_due - frame_time) <= 10'd343);

  frame_queue_in_order :
  assert property (frame_entry_valid != 0 |-> frame_entry_valid[frame_head]);

  // COVER POINTS
  cover_orbit_wrap :
  cover property (@(posedge clk) disable iff (rst) orbit_boundary);

  cover_l1a_last_bunch :
  cover property (@(posedge clk) disable iff (rst) l1a_accept && last_bunch);

  cover_l1a_with_resync :
  cover property (@(posedge clk) disable iff (rst) l1a_accept && resync);

  cover_commit_unlocked :
  cover property (@(posedge clk) disable iff (rst) commit_now);

  cover_transition_gap :
  cover property (@(posedge clk) disable iff (rst) commit_flip && gap != 0);

  cover_commit_busy_traffic :
  cover property (@(posedge clk) disable iff (rst) commit_busy && m_sch_valid);

  cover_bc0_error :
  cover property (@(posedge clk) disable iff (rst) bc0_error);

  cover_spacing_error :
  cover property (@(posedge clk) disable iff (rst) spacing_error);

endmodule

bind abd_tfc abd_tfc_checker u_checker (
    .clk(clk),
    .rst(rst),
    .commit_req(commit_req),
    .commit_pending(commit_pending),
    .commit_busy(commit_busy),
    .commit_done(commit_done),
    .phase0(phase0),
    .m_sch_valid(m_sch_valid),
    .m_sch_word(m_sch_word),
    .m_sch_first(m_sch_first),
    .m_sch_last(m_sch_last),
    .m_sch_seq(m_sch_seq),
    .m_sch_epoch(m_sch_epoch),
    .m_sch_p(m_sch_p),
    .m_sch_bunch(m_sch_bunch),
    .m_sch_lane_valid(m_sch_lane_valid),
    .m_sch_lane_bc0(m_sch_lane_bc0),
    .frm_start(frm_start),
    .frame_push(u_frame.push),
    .frame_entry_valid(u_frame.entry_valid_reg),
    .frame_tail(u_frame.tail_reg),
    .frame_head(u_frame.head_reg),
    .frame_head_due(u_frame.entry_due_reg[u_frame.head_reg]),
    .frame_time(u_frame.time_reg),
    .orbit_boundary(orbit_boundary),
    .last_bunch(last_bunch_reg),
    .l1a_accept(l1a_accept),
    .resync(resync),
    .commit_now(commit_now),
    .commit_flip(commit_flip),
    .gap(gap),
    .bc0_error(bc0_error),
    .spacing_error(spacing_error)
);
