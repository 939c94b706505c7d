module abd_acc_checker (
    input logic                                         clk,
    input logic                                         rst,
    input logic                                         s_clu_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                    s_clu_seq,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]            s_clu_cell_valid,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]            s_clu_cell_clustered,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] s_clu_cell_id,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]            s_clu_cell_shared,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] s_clu_cell_second_id,
    input logic                                         s_clu_event_end,
    input logic                                         s_sed_valid,
    input logic [`ABD_SEED_WINDOW-1:0]                  s_sed_seed_valid,
    input logic [31:0]                                  sorted_valid,
    input logic [32*`ABD_ACC_BANK_WIDTH-1:0]            sorted_key,
    input logic [32*`ABD_ACC_CELL_WIDTH-1:0]            sorted_cell,
    input logic [31:0]                                  merged_valid,
    input logic [31:0]                                  update_valid,
    input logic [32*(2+`ABD_ACC_INC_WIDTH)-1:0]         update_data,
    input logic [31:0]                                  second_merged_valid,
    input logic [31:0]                                  second_update_valid,
    input logic [32*(2+`ABD_ACC_INC_WIDTH)-1:0]         second_update_data,
    input logic [31:0]                                  bank_valid,
    input logic [32*2-1:0]                              bank_slot,
    input logic [32*`ABD_ACC_INC_WIDTH-1:0]             bank_increment,
    input logic [`ABD_SEQ_WIDTH-1:0]                    word_seq,
    input logic [4*`ABD_ACC_TAG_WIDTH-1:0]              bank_tag,
    input logic                                         m_acc_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                    m_acc_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0]                m_acc_base_id,
    input logic [3:0]                                   m_acc_lane_valid,
    input logic [4*`ABD_CSUM_WIDTH-1:0]                 m_acc_csum,
    input logic                                         m_acc_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]                    m_acc_event_seq,
    input logic [7:0]                                   m_acc_cluster_count,
    input logic [`ABD_FLAG_WIDTH-1:0]                   m_acc_event_flags
);

  localparam int ROUTE_WIDTH = 2 + `ABD_ACC_INC_WIDTH;
  localparam logic [`ABD_FLAG_WIDTH-1:0] END_FLAGS =
      (1 << `ABD_FLAG_SEED_CAP) | (1 << `ABD_FLAG_WINDOW_CAP) | (1 << `ABD_FLAG_Q_CAP);

  // BANK TAG COPIES
  for (genvar copy = 0; copy < 4; copy++) begin : g_tag_copy
    tag_copy_matches_word_seq :
    assert property (@(posedge clk) disable iff (rst)
        bank_tag[copy*`ABD_ACC_TAG_WIDTH+:`ABD_ACC_TAG_WIDTH] ==
        word_seq[`ABD_ACC_TAG_WIDTH-1:0]);
  end

  // INPUT CONTRACT
  seed_lanes_are_a_prefix :
  assert property (@(posedge clk) disable iff (rst)
      s_sed_valid |-> (s_sed_seed_valid & (s_sed_seed_valid + 32'd1)) == 32'd0);

  // The clustered IDs of a word, second IDs included, lie in a window of 32 consecutive IDs
  logic [7:0] lowest_id;
  logic [7:0] highest_id;
  logic second_is_primary;

  always_comb begin
    lowest_id  = 8'd255;
    highest_id = 8'd0;
    second_is_primary = 1'b0;
    for (int position = 0; position < `ABD_RECORDS_PER_CYCLE; position++) begin
      if (s_clu_cell_valid[position] && s_clu_cell_clustered[position]) begin
        if (8'(s_clu_cell_id[position*7+:7]) < lowest_id) lowest_id = 8'(s_clu_cell_id[position*7+:7]);
        if (8'(s_clu_cell_id[position*7+:7]) > highest_id) highest_id = 8'(s_clu_cell_id[position*7+:7]);
        if (s_clu_cell_shared[position]) begin
          if (8'(s_clu_cell_second_id[position*7+:7]) < lowest_id)
            lowest_id = 8'(s_clu_cell_second_id[position*7+:7]);
          if (8'(s_clu_cell_second_id[position*7+:7]) > highest_id)
            highest_id = 8'(s_clu_cell_second_id[position*7+:7]);
          if (s_clu_cell_second_id[position*7+:7] == s_clu_cell_id[position*7+:7])
            second_is_primary = 1'b1;
        end
      end
    end
  end

  // The two parts of a shared cell go to two clusters
  shared_parts_in_two_clusters :
  assert property (@(posedge clk) disable iff (rst) s_clu_valid |-> !second_is_primary);

  word_ids_within_window :
  assert property (@(posedge clk) disable iff (rst)
      s_clu_valid && highest_id >= lowest_id |-> highest_id - lowest_id < 8'd32);

  // DISTINCT BANKS
  // Equal bank keys after the sort belong to one cluster
  for (genvar entry = 0; entry < 31; entry++) begin : g_sorted
    sorted_equal_key_is_one_cluster :
    assert property (@(posedge clk) disable iff (rst)
        sorted_valid[entry+1] &&
        sorted_key[entry*5+:5] == sorted_key[(entry+1)*5+:5] |->
        sorted_cell[entry*`ABD_ACC_CELL_WIDTH+`ABD_ACC_CELL_SLOT_LOW+:2] ==
        sorted_cell[(entry+1)*`ABD_ACC_CELL_WIDTH+`ABD_ACC_CELL_SLOT_LOW+:2]);
  end

  // Every merged cluster reaches its own bank
  route_keeps_every_cluster :
  assert property (@(posedge clk) disable iff (rst) $countones(update_valid) == $past(
      $countones(merged_valid)
  ));

  second_route_keeps_every_cluster :
  assert property (@(posedge clk) disable iff (rst) $countones(second_update_valid) == $past(
      $countones(second_merged_valid)
  ));

  // PRIMARY AND SECONDARY ENTRIES
  // The two merged sets of a word lie in one window of 32 IDs, so two entries of a bank are one
  // cluster
  for (genvar bank = 0; bank < 32; bank++) begin : g_pair
    localparam int SLOT_LOW = bank * ROUTE_WIDTH + `ABD_ACC_INC_WIDTH;

    pair_entries_of_one_cluster :
    assert property (@(posedge clk) disable iff (rst)
        update_valid[bank] && second_update_valid[bank] |->
        update_data[SLOT_LOW+:2] == second_update_data[SLOT_LOW+:2]);
  end

  cover_both_sets_on_one_bank :
  cover property (@(posedge clk) disable iff (rst) (update_valid & second_update_valid) != 32'd0);

  cover_both_sets_on_every_bank :
  cover property (@(posedge clk) disable iff (rst) (update_valid & second_update_valid) == '1);

  cover_secondary_only_bank_entry :
  cover property (@(posedge clk) disable iff (rst) (second_update_valid & ~update_valid) != 32'd0);

  // SHARED COUNTS
  // An event without a shared cell at the clu port hands off no shared count
  bit shared_event[int];

  initial begin
    forever begin
      @(posedge clk);
      if (rst) begin
        shared_event.delete();
      end else begin
        if (m_acc_event_end) shared_event.delete(int'(m_acc_event_seq));
        if (s_clu_valid && (s_clu_cell_valid & s_clu_cell_clustered & s_clu_cell_shared) != '0)
          shared_event[int'(s_clu_seq)] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_shared
    localparam int BASE = lane * `ABD_CSUM_WIDTH;
    typedef logic [`ABD_CSUM_SHARED] shared_field_t;
    typedef logic [`ABD_CSUM_COUNT] count_field_t;

    wire [`ABD_SHARED_WIDTH-1:0] shared = m_acc_csum[BASE+$right(shared_field_t)+:`ABD_SHARED_WIDTH];
    wire [`ABD_CELL_COUNT_WIDTH-1:0] count = m_acc_csum[BASE+$right(count_field_t)+:`ABD_CELL_COUNT_WIDTH];

    shared_within_count :
    assert property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] |-> `ABD_CELL_COUNT_WIDTH'(shared) <= count);

    no_shared_count_without_shared_cells :
    assert property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] && !shared_event.exists(int'(m_acc_seq)) |->
        shared == '0);

    cover_saturated_shared_count :
    cover property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] && shared == `ABD_SHARED_WIDTH'(`ABD_SHARED_MAX));
  end

  // TIME SUMS
  // A timed cell adds its E to Et and at most 1023 times that to E*t
  for (genvar lane = 0; lane < 4; lane++) begin : g_time_sums
    typedef logic [`ABD_CSUM_E] energy_field_t;
    typedef logic [`ABD_CSUM_ET] timed_energy_field_t;
    typedef logic [`ABD_CSUM_ETT] energy_time_field_t;
    localparam int BASE = lane * `ABD_CSUM_WIDTH;

    wire [`ABD_SUM_E_WIDTH-1:0] energy = m_acc_csum[BASE+$right(energy_field_t)+:`ABD_SUM_E_WIDTH];
    wire [`ABD_SUM_ET_WIDTH-1:0] timed_energy =
        m_acc_csum[BASE+$right(timed_energy_field_t)+:`ABD_SUM_ET_WIDTH];
    wire [`ABD_SUM_ETT_WIDTH-1:0] energy_time =
        m_acc_csum[BASE+$right(energy_time_field_t)+:`ABD_SUM_ETT_WIDTH];

    timed_energy_within_energy :
    assert property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] |-> timed_energy <= energy);

    energy_time_within_largest_toa :
    assert property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] |->
        energy_time <= `ABD_SUM_ETT_WIDTH'(timed_energy) * `ABD_SUM_ETT_WIDTH'(1023));

    cover_partly_timed_cluster :
    cover property (@(posedge clk) disable iff (rst)
        m_acc_valid && m_acc_lane_valid[lane] && timed_energy != '0 && timed_energy < energy);
  end

  // FORWARDING AND STORE SCOREBOARD
  // Energy and cell count of every cluster, accumulated from the bank updates and compared with
  // what leaves the unit.
  longint unsigned reference_energy[int];
  int unsigned reference_count[int];
  int unsigned reference_shared[int];
  bit sent_cluster[int];

  function automatic int cluster_key(logic [`ABD_SEQ_WIDTH-1:0] seq, int id);
    return int'(seq) * 128 + id;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      scoreboard();
    end
  end

  task automatic scoreboard();
    if (rst) begin
      reference_energy.delete();
      reference_count.delete();
      reference_shared.delete();
      sent_cluster.delete();
    end else begin
      for (int bank = 0; bank < 32; bank++) begin
        if (bank_valid[bank]) begin
          automatic logic [`ABD_ACC_INC_WIDTH-1:0] increment =
              bank_increment[bank*`ABD_ACC_INC_WIDTH+:`ABD_ACC_INC_WIDTH];
          automatic int id = int'(bank_slot[bank*2+:2]) * 32 + bank;
          automatic int key = cluster_key(word_seq, id);

          no_update_after_send :
          assert (!sent_cluster.exists(key))
          else $error("cluster %0d of event %0d updated after it was sent", id, word_seq);
          if (!reference_energy.exists(key)) begin
            reference_energy[key] = 0;
            reference_count[key]  = 0;
            reference_shared[key] = 0;
          end
          reference_energy[key] += longint'(increment[`ABD_ACC_INC_E]);
          reference_count[key] += int'(increment[`ABD_ACC_INC_COUNT]);
          reference_shared[key] += int'(increment[`ABD_ACC_INC_SHARED]);
        end
      end

      if (m_acc_valid) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (m_acc_lane_valid[lane]) begin
            automatic int id = int'(m_acc_base_id) + lane;
            automatic int key = cluster_key(m_acc_seq, id);
            automatic logic [`ABD_CSUM_WIDTH-1:0] csum = m_acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH];
            automatic longint unsigned energy = reference_energy.exists(key) ? reference_energy[key] : 0;
            automatic int unsigned count = reference_count.exists(key) ? reference_count[key] : 0;
            automatic int unsigned shared = reference_shared.exists(key) ? reference_shared[key] : 0;

            stored_sums_match_updates :
            assert (longint'(csum[`ABD_CSUM_E]) == energy && int'(csum[`ABD_CSUM_COUNT]) == count &&
                    int'(csum[`ABD_CSUM_SHARED]) == (shared > `ABD_SHARED_MAX ? `ABD_SHARED_MAX : shared))
            else
              $error("cluster %0d of event %0d sent with E %0d count %0d shared %0d, updates gave %0d %0d %0d",
                     id, m_acc_seq, csum[`ABD_CSUM_E], csum[`ABD_CSUM_COUNT], csum[`ABD_CSUM_SHARED],
                     energy, count, shared);
            sent_cluster[key] = 1'b1;
            reference_energy.delete(key);
            reference_count.delete(key);
            reference_shared.delete(key);
          end
        end
      end
    end
  endtask

  // HAND-OFF ORDER
  logic [7:0] next_id_reg;
  logic [7:0] sent_limit_reg;
  logic started_reg;
  logic [`ABD_SEQ_WIDTH-1:0] last_end_seq_reg;
  logic group_seen_reg;
  logic [`ABD_SEQ_WIDTH-1:0] group_seq_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      next_id_reg <= 8'd0;
      sent_limit_reg <= 8'd0;
      started_reg <= 1'b0;
      group_seen_reg <= 1'b0;
    end else begin
      if (m_acc_valid) begin
        next_id_reg <= 8'(m_acc_base_id) + 8'd4;
        sent_limit_reg <= 8'(m_acc_base_id) + 8'($countones(m_acc_lane_valid));
        group_seen_reg <= 1'b1;
        group_seq_reg <= m_acc_seq;
      end
      if (m_acc_event_end) begin
        next_id_reg <= 8'd0;
        sent_limit_reg <= 8'd0;
        started_reg <= 1'b1;
        last_end_seq_reg <= m_acc_event_seq;
        group_seen_reg <= 1'b0;
      end
    end
  end

  groups_in_id_order :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_valid |-> 8'(m_acc_base_id) == next_id_reg && m_acc_lane_valid[0]);

  lanes_are_a_prefix :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_valid |-> (m_acc_lane_valid & (m_acc_lane_valid + 4'd1)) == 4'd0);

  groups_of_one_event :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_valid && group_seen_reg |-> m_acc_seq == group_seq_reg);

  groups_follow_event_order :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_valid && started_reg |-> m_acc_seq == last_end_seq_reg + 16'd1);

  end_after_every_cluster :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_event_end |-> !m_acc_valid && sent_limit_reg == m_acc_cluster_count &&
      m_acc_cluster_count <= 8'd128);

  end_of_the_event_sent :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_event_end && group_seen_reg |-> m_acc_event_seq == group_seq_reg);

  ends_in_event_order :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_event_end && started_reg |-> m_acc_event_seq == last_end_seq_reg + 16'd1);

  only_end_flags :
  assert property (@(posedge clk) disable iff (rst)
      m_acc_event_end |-> (m_acc_event_flags & ~END_FLAGS) == '0);

  // Every clu event end produces exactly one hand-off event end, and the unit holds at most one
  // ended event per tag
  int events_in_reg;

  always_ff @(posedge clk) begin
    if (rst) events_in_reg <= 0;
    else events_in_reg <= events_in_reg + int'(s_clu_event_end) - int'(m_acc_event_end);
  end

  no_end_without_its_event :
  assert property (@(posedge clk) disable iff (rst)
      events_in_reg >= 0 && events_in_reg <= `ABD_ACC_TAGS);

  cover_three_events_in_unit :
  cover property (@(posedge clk) disable iff (rst) events_in_reg == 3);

  // COVER POINTS
  logic cells_share_bank;

  always_comb begin
    cells_share_bank = 1'b0;
    for (int entry = 0; entry < 31; entry++) begin
      if (sorted_valid[entry] && sorted_valid[entry+1] &&
          sorted_key[entry*5+:5] == sorted_key[(entry+1)*5+:5])
        cells_share_bank = 1'b1;
    end
  end

  cover_cells_merged :
  cover property (@(posedge clk) disable iff (rst) cells_share_bank);

  cover_max_clusters :
  cover property (@(posedge clk) disable iff (rst)
      m_acc_event_end && m_acc_cluster_count == 8'(`ABD_SEEDS_MAX));

endmodule

module abd_acc_bank_checker (
    input logic       clk,
    input logic       rst,
    input logic       hit,
    input logic       install,
    input logic       take,
    input logic       write_back,
    input logic       send_valid,
    input logic [3:0] write_address,
    input logic [3:0] read_address,
    input logic [1:0] s_tag,
    input logic [1:0] s_slot,
    input logic [15:0] stored_reg
);

  // A cluster is never updated on the cycle it is sent
  no_update_of_a_sent_cluster :
  assert property (@(posedge clk) disable iff (rst) !(hit && take));

  // A write-back never lands on the word of a cluster that has not been sent
  no_overwrite_of_an_unsent_cluster :
  assert property (@(posedge clk) disable iff (rst)
      write_back |-> !stored_reg[write_address] || (send_valid && read_address == write_address));

  // A cluster that was written back never starts again from zero
  no_restart_of_a_written_cluster :
  assert property (@(posedge clk) disable iff (rst)
      install |-> !stored_reg[{s_tag, s_slot}] || (send_valid && read_address == {s_tag, s_slot}));

  // COVER POINTS
  cover_forwarded_update :
  cover property (@(posedge clk) disable iff (rst) hit);

endmodule

module abd_acc_seeds_checker (
    input logic                           clk,
    input logic                           rst,
    input logic                           active,
    input logic                           new_event,
    input logic [`ABD_ACC_TAG_WIDTH-1:0]  tag,
    input logic [`ABD_ACC_TAGS-1:0]       live_reg,
    input logic [`ABD_SEQ_WIDTH-1:0]      seq_in_reg,
    input logic [`ABD_SEQ_WIDTH-1:0]      seq_reg [0:`ABD_ACC_TAGS-1],
    input logic                           valid_reg,
    input logic [6:0]                     valid_lanes,
    input logic [7:0]                     cycle_end_id,
    input logic [7:0]                     known_count_reg [0:`ABD_ACC_TAGS-1]
);

  localparam logic [`ABD_ACC_TAG_WIDTH-1:0] TWO = 2;

  // The seeds of an event are kept in the slot of its tag until its event end has been taken
  no_seed_table_overrun :
  assert property (@(posedge clk) disable iff (rst)
      active && live_reg[tag] |-> seq_reg[tag] == seq_in_reg);

  seed_ids_continue :
  assert property (@(posedge clk) disable iff (rst)
      valid_reg && valid_lanes != 7'd0 && live_reg[tag] && seq_reg[tag] == seq_in_reg |->
      cycle_end_id - 8'(valid_lanes) == known_count_reg[tag] && cycle_end_id <= 8'd128);

  // COVER POINTS
  // The seeds of an event arrive while the event two before it has not ended
  cover_seeds_two_events_ahead :
  cover property (@(posedge clk) disable iff (rst)
      new_event && live_reg[tag - TWO] && seq_reg[tag - TWO] == seq_in_reg - 16'd2);

  cover_three_events_of_seeds :
  cover property (@(posedge clk) disable iff (rst) $countones(live_reg) == 3);

endmodule

module abd_acc_send_checker #(
    parameter int BANKS = `ABD_ACC_BANKS,
    parameter int LANES = `ABD_ACC_SEND_LANES,
    parameter int SLOT_WIDTH = `ABD_ACC_SLOT_WIDTH
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic                                      end_valid,
    input logic [`ABD_ACC_TAG_WIDTH-1:0]             end_tag,
    input logic [`ABD_SEQ_WIDTH-1:0]                 end_seq,
    input logic                                      word_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                 word_seq,
    input logic [1:0]                                word_live_reg,
    input logic [`ABD_SEQ_WIDTH-1:0]                 word_seq_reg [0:1],
    input logic [`ABD_ACC_TAGS-1:0]                  ended_reg,
    input logic [`ABD_ACC_TAGS-1:0]                  seed_live,
    input logic [`ABD_ACC_TAGS*`ABD_SEQ_WIDTH-1:0]   seed_seq,
    input logic [`ABD_ACC_TAGS-1:0]                  seed_count_final,
    input logic [`ABD_ACC_TAGS*8-1:0]                seed_known_count,
    input logic [`ABD_ACC_TAGS*8-1:0]                seed_count,
    input logic                                      armed_reg,
    input logic                                      closed_reg,
    input logic                                      send_end,
    input logic [`ABD_ACC_TAG_WIDTH-1:0]             tag_reg,
    input logic [`ABD_SEQ_WIDTH-1:0]                 send_seq,
    input logic [`ABD_SEED_ID_WIDTH-$clog2(LANES):0] group_reg,
    input logic [BANKS*`ABD_ACC_TAG_WIDTH-1:0]       tag_copy_reg,
    input logic [BANKS*SLOT_WIDTH-1:0]               slot_copy_reg
);

  localparam int TAG_WIDTH = `ABD_ACC_TAG_WIDTH;
  localparam int COLUMN_BITS = $clog2(BANKS / LANES);

  // An event ends on the clu side only after its seed stream has ended
  seeds_final_at_event_end :
  assert property (@(posedge clk) disable iff (rst)
      end_valid |-> seed_live[end_tag] && seed_seq[end_tag*16+:16] == end_seq &&
      seed_count_final[end_tag] && seed_count[end_tag*8+:8] == seed_known_count[end_tag*8+:8]);

  // An event's end side is handed off before the event with its tag ends again
  no_tag_overrun :
  assert property (@(posedge clk) disable iff (rst)
      end_valid |-> !ended_reg[end_tag] || (send_end && tag_reg == end_tag));

  // Words carry only clusters whose seeds are known
  words_after_their_seeds :
  assert property (@(posedge clk) disable iff (rst)
      word_valid |-> seed_live[word_seq[`ABD_ACC_TAG_WIDTH-1:0]] &&
      seed_seq[word_seq[`ABD_ACC_TAG_WIDTH-1:0]*16+:16] == word_seq);

  // Groups closed by the floor belong to the event of the hand-off tag, which is the word-side
  // event of the tag's half
  open_hand_off_of_word_event :
  assert property (@(posedge clk) disable iff (rst)
      armed_reg && closed_reg && !ended_reg[tag_reg] |->
      word_live_reg[tag_reg[0]] && word_seq_reg[tag_reg[0]][`ABD_ACC_TAG_WIDTH-1:0] == tag_reg);

  // COVER POINTS
  // An event ends while the event two before it is still being handed off
  cover_end_during_hand_off_two_before :
  cover property (@(posedge clk) disable iff (rst)
      end_valid && ended_reg[end_tag ^ 2'd2] && !(send_end && tag_reg == (end_tag ^ 2'd2)));

  // BANK COPIES
  // Every bank's copy of the tag and slot equals the send state, from the first cycle after reset
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_copy
    tag_copy_matches_send_seq :
    assert property (@(posedge clk) disable iff (rst)
        tag_copy_reg[bank*TAG_WIDTH+:TAG_WIDTH] == send_seq[TAG_WIDTH-1:0]);

    slot_copy_matches_group :
    assert property (@(posedge clk) disable iff (rst)
        slot_copy_reg[bank*SLOT_WIDTH+:SLOT_WIDTH] == group_reg[COLUMN_BITS+:SLOT_WIDTH]);
  end

endmodule

bind abd_acc abd_acc_checker u_checker (.*);

bind abd_acc_bank abd_acc_bank_checker u_bank_checker (.*);

bind abd_acc_seeds abd_acc_seeds_checker u_seeds_checker (.*);

bind abd_acc_send abd_acc_send_checker #(
    .BANKS(BANKS),
    .LANES(LANES),
    .SLOT_WIDTH(SLOT_WIDTH)
) u_send_checker (
    .*
);

// Reset for the RAM wrapper checkers
bind abd_acc_bank abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
