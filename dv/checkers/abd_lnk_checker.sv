`include "abd_ctp_defs.vh"

module abd_lnk_checker #(
    parameter int COPIES = 1,
    parameter int LANES  = `ABD_LANES
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic [       LANES*`ABD_LANE_WIDTH-1:0] s_lane_data,
    input logic [                       LANES-1:0] s_lane_valid,
    input logic                                    s_sch_epoch,
    input logic                                    sch_bc0,
    input logic [                       LANES-1:0] lane_mask0,
    input logic [                       LANES-1:0] lane_mask1,
    input logic [                       LANES-1:0] s_unp_lane_misaligned,
    input logic                                    s_sch_valid,
    input logic [       `ABD_WORD_INDEX_WIDTH-1:0] s_sch_word,
    input logic [                `ABD_P_WIDTH-1:0] s_sch_p,
    input logic                                    m_lnk_valid,
    input logic [       `ABD_WORD_INDEX_WIDTH-1:0] m_lnk_word,
    input logic                                    m_lnk_first,
    input logic                                    m_lnk_last,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_usable,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_tc,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_tower,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_header_error,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_crc_error,
    input logic [                  `ABD_LANES-1:0] m_lnk_lane_align_error,
    input logic                                    cfg_valid,
    input logic                                    cfg_write,
    input logic [         `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input logic                                    cfg_hit,
    input logic                                    check_valid_reg,
    input logic                                    check_first_reg,
    input logic                                    check_last_reg,
    input logic [            `ABD_BUNCH_WIDTH-1:0] check_bunch,
    input logic                                    usable_valid_reg,
    input logic                                    usable_first_reg,
    input logic                                    out_valid_reg,
    input logic                                    out_first_reg,
    input logic                                    out_last_reg,
    input logic [       `ABD_WORD_INDEX_WIDTH-1:0] out_word_reg,
    input logic [                      COPIES-1:0] check_valid_copy,
    input logic [                      COPIES-1:0] check_first_copy,
    input logic [                      COPIES-1:0] check_last_copy,
    input logic [     COPIES*`ABD_BUNCH_WIDTH-1:0] check_bunch_copy,
    input logic [                    COPIES*8-1:0] check_limit_copy,
    input logic [                      COPIES-1:0] usable_valid_copy,
    input logic [                      COPIES-1:0] usable_first_copy,
    input logic [                      COPIES-1:0] out_valid_copy,
    input logic [                      COPIES-1:0] out_first_copy,
    input logic [                      COPIES-1:0] out_last_copy,
    input logic [COPIES*`ABD_WORD_INDEX_WIDTH-1:0] out_word_copy
);

  localparam int LATENCY = 4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // FIXED LATENCY
  lnk_latency :
  assert property (s_sch_valid |-> ##LATENCY m_lnk_valid && m_lnk_word == $past(
      s_sch_word, LATENCY
  ));

  lnk_no_extra_words :
  assert property (m_lnk_valid |-> $past(s_sch_valid, LATENCY));

  // LANE FLAGS
  lnk_idle_flags :
  assert property (!m_lnk_valid |-> m_lnk_lane_usable == 0 && m_lnk_lane_tc == 0
      && m_lnk_lane_tower == 0);

  lnk_sections_exclusive :
  assert property ((m_lnk_lane_tc & m_lnk_lane_tower) == 0);

  lnk_sections_usable :
  assert property (((m_lnk_lane_tc | m_lnk_lane_tower) & ~m_lnk_lane_usable) == 0);

  lnk_header_error_on_first :
  assert property (m_lnk_lane_header_error != 0 |-> m_lnk_valid && m_lnk_first);

  lnk_header_error_not_usable :
  assert property ((m_lnk_lane_header_error & m_lnk_lane_usable) == 0);

  lnk_crc_error_on_last :
  assert property (m_lnk_lane_crc_error != 0 |-> m_lnk_valid && m_lnk_last);

  lnk_crc_error_usable :
  assert property ((m_lnk_lane_crc_error & ~m_lnk_lane_usable) == 0);

  lnk_align_error_on_last :
  assert property (m_lnk_lane_align_error != 0 |-> m_lnk_valid && m_lnk_last);

  lnk_align_error_not_usable :
  assert property ((m_lnk_lane_align_error & m_lnk_lane_usable) == 0);

  // CONFIGURATION PORT
  // The top level ORs every unit's read data, so a unit drives zero unless it answers a read
  lnk_rdata_only_on_read :
  assert property (cfg_rdata != 0 |-> cfg_hit && $past(cfg_valid && !cfg_write));

  lnk_hit_after_request :
  assert property (cfg_hit |-> $past(cfg_valid));

  // A lane becomes usable only at word 0
  lnk_usable_from_first :
  assert property (m_lnk_valid && !m_lnk_first |-> (m_lnk_lane_usable & ~$past(
      m_lnk_lane_usable
  )) == 0);

  // LANE STAGE COPIES
  // Each group's copy equals its stage register from the first cycle after reset. The limit has no
  // register of its own, so copy 0 is held to 9P - 2 of the read before.
  localparam int BUNCH_WIDTH = `ABD_BUNCH_WIDTH;
  localparam int WORD_WIDTH = `ABD_WORD_INDEX_WIDTH;

  check_limit_is_nine_p :
  assert property (check_limit_copy[0+:8] == 8'(9 * $past(s_sch_p) - 2));

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    check_valid_copy_matches :
    assert property (check_valid_copy[copy] == check_valid_reg);

    check_first_copy_matches :
    assert property (check_first_copy[copy] == check_first_reg);

    check_last_copy_matches :
    assert property (check_last_copy[copy] == check_last_reg);

    check_bunch_copy_matches :
    assert property (check_bunch_copy[copy*BUNCH_WIDTH+:BUNCH_WIDTH] == check_bunch);

    check_limit_copy_matches_first :
    assert property (check_limit_copy[copy*8+:8] == check_limit_copy[0+:8]);

    usable_valid_copy_matches :
    assert property (usable_valid_copy[copy] == usable_valid_reg);

    usable_first_copy_matches :
    assert property (usable_first_copy[copy] == usable_first_reg);

    out_valid_copy_matches :
    assert property (out_valid_copy[copy] == out_valid_reg);

    out_first_copy_matches :
    assert property (out_first_copy[copy] == out_first_reg);

    out_last_copy_matches :
    assert property (out_last_copy[copy] == out_last_reg);

    out_word_copy_matches :
    assert property (out_word_copy[copy*WORD_WIDTH+:WORD_WIDTH] == out_word_reg);
  end

  // TWO HEADERS HELD AT A PULSE ON THE BC0 WORD 0 READ
  // A lane that lost alignment alone one to four cycles ago (its hold age) keeps the BC0 headers
  // among the four words that arrived before its own loss read, which lies two cycles before the
  // cycle of its loss in the lane
  localparam int LOOK_DEPTH = 10;

  logic [LANES-1:0] lane_active;
  assign lane_active = s_sch_epoch ? lane_mask1 : lane_mask0;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_held
    logic [LOOK_DEPTH-1:0] look_reg;  // bit i: a word with marker and BC0 flag arrived i + 1 ago
    // Only the marker and BC0 flag of each lane word are read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [`ABD_LANE_WIDTH-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [3:0] held;
    logic two_held;
    logic word0_pulse;

    assign word = s_lane_data[`ABD_LANE_WIDTH*lane+:`ABD_LANE_WIDTH];

    always_ff @(posedge clk) begin
      if (rst) look_reg <= '0;
      else
        look_reg <= {
          look_reg[LOOK_DEPTH-2:0],
          s_lane_valid[lane] && word[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER &&
              word[`ABD_HDR_BC0_BIT]
        };
    end

    always_comb begin
      held = '0;
      for (int age = 1; age <= 4; age++) begin
        if (g_lane[lane].u_lane.tentative_reg[age-1]) held = look_reg[age+2+:4];
      end
    end

    assign two_held = $countones(held) >= 2;
    assign word0_pulse = sch_bc0 && lane_active[lane] && s_unp_lane_misaligned[lane]
        && g_lane[lane].u_lane.tentative_reg != 0 && two_held;

    // The pulse steers the lane's own read to the header it picks, so no second stream starts
    second_word0_pulse_seen :
    cover property (@(posedge clk) disable iff (rst)
        word0_pulse && g_lane[lane].u_lane.redirect ##1 !g_lane[lane].u_lane.second_live);
  end

  // COVER POINTS
  cover_header_error :
  cover property (@(posedge clk) disable iff (rst) m_lnk_lane_header_error != 0);

  cover_crc_error :
  cover property (@(posedge clk) disable iff (rst) m_lnk_lane_crc_error != 0);

  cover_align_loss :
  cover property (@(posedge clk) disable iff (rst) m_lnk_lane_align_error != 0);

endmodule

module abd_lnk_lane_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] state_reg,
    input logic [5:0] occupancy,
    input logic       full,
    input logic       empty,
    input logic       write_enable,
    input logic       pop,
    input logic       flush,
    input logic       header_fail,
    input logic       read_ok,
    input logic       vote,
    input logic       realigned,
    input logic       rewind,
    input logic       empty_read,
    input logic       overflow,
    input logic       hold,
    input logic       pop_read,
    input logic       redirect,
    input logic       advance_two,
    input logic       relost,
    input logic       count_second,
    input logic       keep_on_hand,
    input logic       misaligned,
    input logic       aligned,
    input logic [3:0] tentative_reg,
    input logic       tentative_start,
    input logic       undo,
    input logic       count_loss,
    input logic       stat_aligned,
    input logic [1:0] realign_late,
    input logic       lost_since,
    input logic       tentative_count,
    input logic       second_live,
    input logic       take_second,
    input logic       take_aligned,
    input logic       usable_first,
    input logic       take_usable,
    input logic       take_out
);

  localparam logic [1:0] STATE_HUNT = 2'd0;
  localparam logic [1:0] STATE_WAIT = 2'd1;
  localparam logic [1:0] STATE_ALIGNED = 2'd2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  // DESKEW FIFO
  fifo_occupancy_bound :
  assert property (occupancy <= `ABD_DESKEW_DEPTH);

  // Every word is written, so a write on a full FIFO must empty it, move its read pointer back to
  // a held header or over to the second stream on the same edge
  fifo_write_when_full_flushes :
  assert property (write_enable && full |-> flush || rewind || take_aligned);

  fifo_no_read_when_empty :
  assert property (pop |-> !empty);

  fifo_flush_empties :
  assert property (flush && !rewind && !keep_on_hand |=> empty);

  // A hunting lane moves its read pointer past every word it writes
  fifo_hunt_holds_nothing :
  assert property (state_reg == STATE_HUNT |-> empty);

  // ALIGNMENT
  lane_state_legal :
  assert property (state_reg != 2'd3);

  lane_read_when_aligned :
  assert property (read_ok |-> state_reg == STATE_ALIGNED || state_reg == STATE_WAIT
      || take_aligned);

  lane_flush_leaves_alignment :
  assert property (flush |=> state_reg != STATE_ALIGNED);

  lane_wait_holds_words :
  assert property (state_reg == STATE_WAIT |-> !empty);

  // VOTE LOSS
  vote_rewind_holds_header :
  assert property (rewind |=> state_reg == STATE_WAIT && !empty);

  vote_rewind_reads_nothing :
  assert property (rewind |-> !read_ok);

  vote_realigned_stays_aligned :
  assert property (vote && realigned && !header_fail |=> state_reg == STATE_ALIGNED);

  vote_lost_lane_not_aligned :
  assert property (vote && !realigned |=> state_reg != STATE_ALIGNED);

  vote_realigned_seen :
  cover property (vote && realigned);

  // A lane held back a word realigns in place and skips exactly one FIFO read
  vote_hold_is_realign :
  assert property (hold |-> vote && realigned && !rewind);

  vote_hold_reads_nothing :
  assert property (hold |-> !pop_read);

  vote_hold_keeps_alignment :
  assert property (hold && !header_fail |=> state_reg == STATE_ALIGNED);

  vote_hold_seen :
  cover property (hold);

  // A read steered to the held header realigns the lane in place
  vote_redirect_is_realign :
  assert property (redirect |-> vote && realigned && !rewind && !hold && pop_read);

  vote_redirect_keeps_alignment :
  assert property (redirect && !header_fail && !overflow |=> state_reg == STATE_ALIGNED);

  // A lane that lost its new alignment before the pulse is never realigned by it
  vote_relost_not_aligned :
  assert property (relost |-> !vote && !rewind && !redirect);

  vote_redirect_seen :
  cover property (redirect && !advance_two);

  vote_two_ahead_seen :
  cover property (advance_two);

  vote_relost_seen :
  cover property (relost);

  vote_double_loss_seen :
  cover property (count_second);

  vote_rewind_seen :
  cover property (rewind);

  // LOSS BEFORE THE PULSE
  // A lane that lost alignment alone holds a header for at most four cycles, until a pulse keeps
  // or drops it or the window closes, and shows no alignment meanwhile
  tentative_one_window :
  assert property ($onehot0(tentative_reg));

  tentative_hold_waits :
  assert property (tentative_start |=> state_reg == STATE_WAIT && !empty);

  tentative_not_shown :
  assert property (tentative_reg != 0 |-> !stat_aligned);

  tentative_undo_reads_nothing :
  assert property (undo |-> !read_ok && (flush || rewind));

  // A lane that realigned in the window and is no longer aligned has lost alignment since, so the
  // pulse reaches it
  vote_relost_after_loss :
  assert property (misaligned && !aligned && realign_late != 0 |-> lost_since);

  // The loss of a lane that lost alignment alone stands for the vote's
  vote_late_counts_nothing :
  assert property (vote && !aligned |-> !count_loss);

  vote_late_seen :
  cover property (vote && !aligned);

  tentative_kept_seen :
  cover property (misaligned && tentative_reg != 0 && vote && realigned);

  tentative_undo_seen :
  cover property (undo);

  tentative_relost_seen :
  cover property (tentative_count);

  // The second stream is picked only while the hold lasts, and the lane then reads on from it
  second_in_window :
  assert property (take_second |-> tentative_reg != 0);

  second_takes_lane :
  assert property (take_aligned |=> state_reg == STATE_ALIGNED);

  second_takes_no_flush :
  assert property (take_aligned |-> !flush && !rewind && read_ok);

  second_live_in_window :
  assert property (second_live |-> tentative_reg != 0);

  // A pick of the second stream replaces the held one, so no held read is kept beside it
  second_replaces_held :
  assert property (take_second |-> !hold && !redirect && !advance_two);

  // A second stream starts only on a bunch-0 word 0 read, so a pick that finds its word 0 past
  // the usable stage finds it in the out stage. The lane's copy of the event fields has no arm
  // for any other case.
  second_word0_placed :
  assert property (take_usable && !usable_first |-> take_out);

  // COVER POINTS
  cover_empty_read :
  cover property (@(posedge clk) disable iff (rst) empty_read);

  cover_fifo_overflow :
  cover property (@(posedge clk) disable iff (rst) overflow);

endmodule

module abd_lnk_second_checker #(
    parameter int POINTER_WIDTH = 6
) (
    input logic                     clk,
    input logic                     rst,
    input logic [              2:0] age_reg,
    input logic                     start,
    input logic                     stay,
    input logic                     read,
    input logic [POINTER_WIDTH-1:0] read_pointer,
    input logic [POINTER_WIDTH-1:0] write_pointer,
    input logic                     misaligned,
    input logic                     take,
    input logic                     take_aligned,
    input logic                     fail,
    input logic                     window_end
);

  localparam logic [POINTER_WIDTH-1:0] RECENT_DEPTH = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (rst);

  logic [POINTER_WIDTH-1:0] lag;
  assign lag = write_pointer - read_pointer;

  // The copy of the last writes still holds every word the stream reads
  second_read_in_copy :
  assert property (read |-> lag != 0 && lag < RECENT_DEPTH);

  second_one_stream :
  assert property ($onehot0(age_reg));

  // The pulse or the window end always decides within three cycles
  second_decided :
  assert property (age_reg[2] |-> window_end || misaligned);

  second_pick_is_live :
  assert property (take |-> age_reg != 0);

  second_failed_header_not_aligned :
  assert property (fail && take |-> !take_aligned);

  // Each stream ends once, taken or dropped, within three cycles of its start, and a new one
  // starts only when none is live
  logic ends;
  assign ends = age_reg != 0 && !stay;

  second_starts_alone :
  assert property (start |-> age_reg == 0);

  second_ends_by_age_three :
  assert property (age_reg[2] |-> ends);

  second_take_ends :
  assert property (take |-> ends);

  second_ended_is_gone :
  assert property (ends |=> age_reg == 0);

  // COVER POINTS
  second_pick_check_seen :
  cover property (take && age_reg[0]);

  second_pick_usable_seen :
  cover property (take && age_reg[1]);

  second_pick_out_seen :
  cover property (take && age_reg[2]);

  second_pick_by_pulse_seen :
  cover property (take && misaligned);

  second_pick_by_end_seen :
  cover property (take && !misaligned);

  second_dropped_seen :
  cover property (age_reg != 0 && (misaligned || window_end) && !take);

endmodule

bind abd_lnk abd_lnk_checker #(
    .COPIES(COPIES),
    .LANES (LANES)
) u_checker (
    .clk(clk),
    .rst(rst),
    .s_lane_data(s_lane_data),
    .s_lane_valid(s_lane_valid),
    .s_sch_epoch(s_sch_epoch),
    .sch_bc0(s_sch_lane_bc0[0]),
    .lane_mask0(cfg_scalars0[`ABD_CS_LANE_MASK]),
    .lane_mask1(cfg_scalars1[`ABD_CS_LANE_MASK]),
    .s_unp_lane_misaligned(s_unp_lane_misaligned),
    .s_sch_valid(s_sch_valid),
    .s_sch_word(s_sch_word),
    .s_sch_p(s_sch_p),
    .m_lnk_valid(m_lnk_valid),
    .m_lnk_word(m_lnk_word),
    .m_lnk_first(m_lnk_first),
    .m_lnk_last(m_lnk_last),
    .m_lnk_lane_usable(m_lnk_lane_usable),
    .m_lnk_lane_tc(m_lnk_lane_tc),
    .m_lnk_lane_tower(m_lnk_lane_tower),
    .m_lnk_lane_header_error(m_lnk_lane_header_error),
    .m_lnk_lane_crc_error(m_lnk_lane_crc_error),
    .m_lnk_lane_align_error(m_lnk_lane_align_error),
    .cfg_valid(cfg_valid),
    .cfg_write(cfg_write),
    .cfg_rdata(cfg_rdata),
    .cfg_hit(cfg_hit),
    .check_valid_reg(check_valid_reg),
    .check_first_reg(check_first_reg),
    .check_last_reg(check_last_reg),
    .check_bunch(check_tag_reg[`ABD_ORBIT_WIDTH+:`ABD_BUNCH_WIDTH]),
    .usable_valid_reg(usable_valid_reg),
    .usable_first_reg(usable_first_reg),
    .out_valid_reg(out_valid_reg),
    .out_first_reg(out_first_reg),
    .out_last_reg(out_last_reg),
    .out_word_reg(out_word_reg),
    .check_valid_copy(check_valid_copy),
    .check_first_copy(check_first_copy),
    .check_last_copy(check_last_copy),
    .check_bunch_copy(check_bunch_copy),
    .check_limit_copy(check_limit_copy),
    .usable_valid_copy(usable_valid_copy),
    .usable_first_copy(usable_first_copy),
    .out_valid_copy(out_valid_copy),
    .out_first_copy(out_first_copy),
    .out_last_copy(out_last_copy),
    .out_word_copy(out_word_copy)
);

bind abd_lnk_lane abd_lnk_lane_checker u_checker (
    .clk(clk),
    .rst(rst),
    .state_reg(state_reg),
    .occupancy(occupancy),
    .full(full),
    .empty(empty),
    .write_enable(write_enable),
    .pop(pop),
    .flush(flush),
    .header_fail(header_fail),
    .read_ok(read_ok),
    .vote(vote),
    .realigned(realigned),
    .rewind(rewind),
    .empty_read(empty_read),
    .overflow(overflow),
    .hold(hold),
    .pop_read(pop_read),
    .redirect(redirect),
    .advance_two(advance_two),
    .relost(relost),
    .count_second(count_second),
    .keep_on_hand(keep_on_hand),
    .misaligned(misaligned),
    .aligned(aligned),
    .tentative_reg(tentative_reg),
    .tentative_start(tentative_start),
    .undo(undo),
    .count_loss(count_loss),
    .stat_aligned(stat_aligned),
    .realign_late(realign_at[3:2]),
    .lost_since(lost_since),
    .tentative_count(tentative_count),
    .second_live(second_live),
    .take_second(take_second),
    .take_aligned(take_aligned),
    .usable_first(usable_first),
    .take_usable(take_usable),
    .take_out(take_out)
);

bind abd_lnk_second abd_lnk_second_checker #(
    .POINTER_WIDTH(POINTER_WIDTH)
) u_checker (
    .clk(clk),
    .rst(rst),
    .age_reg(age_reg),
    .start(start),
    .stay(stay),
    .read(read),
    .read_pointer(read_pointer),
    .write_pointer(write_pointer),
    .misaligned(misaligned),
    .take(take),
    .take_aligned(take_aligned),
    .fail(fail),
    .window_end(window_end)
);

// Reset for the RAM wrapper checkers
bind abd_lnk_lane abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
bind abd_lnk_second abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
