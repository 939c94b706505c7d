module abd_clu_checker (
    input logic                                               clk,
    input logic                                               rst,
    input logic                                               s_unp_valid,
    input logic [15:0]                                        s_unp_seq,
    input logic                                               s_unp_epoch,
    input logic                                               s_unp_tc,
    input logic                                               s_unp_tc_end,
    input logic [6:0]                                         s_unp_open_row,
    input logic [6:0]                                         s_unp_open_next,
    input logic [5:0]                                         s_unp_pair,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  s_unp_cell_valid,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0]  s_unp_cell,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0]   s_unp_cell_toa,
    input logic                                               s_sed_valid,
    input logic [15:0]                                        s_sed_seq,
    input logic [`ABD_SEED_WINDOW-1:0]                        s_sed_seed_valid,
    input logic [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0]    s_sed_seed_pos,
    input logic [7:0]                                         s_sed_first_id,
    input logic [6:0]                                         s_sed_rows_done,
    input logic                                               s_sed_event_end,
    input logic [7:0]                                         s_sed_seed_count,
    input logic                                               cfg_valid,
    input logic                                               cfg_hit,
    input logic [1:0]                                         bank_time_mode,
    input logic [1:0]                                         bank_split_mode,
    input logic [2*`ABD_P_WIDTH-1:0]                          bank_period,
    input logic                                               store_valid,
    input logic [6:0]                                         store_address,
    input logic                                               write_valid_reg,
    input logic [6:0]                                         write_address_reg,
    input logic                                               send_valid,
    input logic [6:0]                                         send_address,
    input logic [15:0]                                        send_seq,
    input logic                                               discard_valid,
    input logic                                               end_valid,
    input logic [15:0]                                        end_seq,
    input logic                                               s3_valid_reg,
    input logic [15:0]                                        s3_seq_reg,
    input logic                                               s5_valid_reg,
    input logic [6:0]                                         s5_address_reg,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  first_found,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  second_found,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_WEIGHT_WIDTH-1:0] first_weight,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_WEIGHT_WIDTH-1:0] second_weight,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SPLIT_ATTEN_WIDTH-1:0] first_atten,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SPLIT_ATTEN_WIDTH-1:0] second_atten,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  s6_share,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] s6_energy,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] part_first,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] part_second,
    input logic [`ABD_SEED_ID_WIDTH-1:0]                      window_base,
    input logic [`ABD_SEED_WINDOW-1:0]                        window_seed_valid,
    input logic                                               m_clu_valid,
    input logic [15:0]                                        m_clu_seq,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  m_clu_cell_valid,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0]  m_clu_cell,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  m_clu_cell_clustered,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_id,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                  m_clu_cell_shared,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_second_id,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] m_clu_cell_second_energy,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0]   m_clu_cell_toa,
    input logic                                               m_clu_event_end,
    input logic [15:0]                                        m_clu_event_seq,
    input logic                                               m_clu_q_cap
);

  localparam int DEPTH = `ABD_CLU_FIFO_DEPTH;
  localparam int S = `ABD_SEED_DELAY;
  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int LEVEL_DONE = 127;
  localparam int TOA_W = `ABD_TOA_WIDTH;
  localparam int TIMED_CELLS = CELLS - CELLS / 4;

  // HANDSHAKES
  no_x_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !$isunknown({m_clu_valid, m_clu_event_end, store_valid, write_valid_reg, send_valid,
                 end_valid}));

  cfg_answer_next_cycle :
  assert property (@(posedge clk) disable iff (rst) cfg_hit |-> $past(cfg_valid));

  no_read_of_word_being_written :
  assert property (@(posedge clk) disable iff (rst)
    send_valid && store_valid |-> send_address != store_address);

  // The RAMs write a stored word one cycle late, so neither read port may meet it in the register
  no_read_of_word_in_write_register :
  assert property (@(posedge clk) disable iff (rst)
    send_valid && write_valid_reg |-> send_address != write_address_reg);

  no_payload_read_of_word_in_write_register :
  assert property (@(posedge clk) disable iff (rst)
    s5_valid_reg && write_valid_reg |-> s5_address_reg != write_address_reg);

  write_register_follows_store :
  assert property (@(posedge clk) disable iff (rst)
    store_valid |=> write_valid_reg && write_address_reg == $past(store_address));

  window_follows_send :
  assert property (@(posedge clk) disable iff (rst) send_valid |-> ##3 s3_valid_reg);

  output_follows_send :
  assert property (@(posedge clk) disable iff (rst) send_valid |-> ##10 m_clu_valid);

  event_end_follows_end :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> ##10 m_clu_event_end);

  tc_end_needs_valid :
  assert property (@(posedge clk) disable iff (rst) s_unp_tc_end |-> s_unp_valid);

  pair_at_or_above_open_row :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid && s_unp_tc && s_unp_cell_valid != 0 |-> 7'(s_unp_pair) >= s_unp_open_row);

  open_row_never_falls :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid && s_unp_tc |-> s_unp_open_next >= s_unp_open_row);

  // TIME MODE
  // An event's time mode is that of its epoch's bank while its words arrive, which the bank keeps
  // until the event has left clu.
  logic event_time[65536];
  logic arrival_time;

  assign arrival_time = bank_time_mode[s_unp_epoch];

  always_ff @(posedge clk) begin
    if (s_unp_valid) event_time[s_unp_seq] <= arrival_time;
  end

  function automatic logic [CELLS*TOA_W-1:0] toa_mask(logic [CELLS-1:0] cell_valid);
    logic [CELLS*TOA_W-1:0] mask;
    for (int c = 0; c < CELLS; c++) mask[c*TOA_W+:TOA_W] = {TOA_W{cell_valid[c]}};
    return mask;
  endfunction

  unp_toa_zero_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid && !arrival_time |-> s_unp_cell_toa == '0);

  unp_toa_only_with_cell :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid |-> (s_unp_cell_toa & ~toa_mask(s_unp_cell_valid)) == '0);

  unp_time_lanes_hold_no_cell :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid && s_unp_tc && arrival_time |-> s_unp_cell_valid[CELLS-1:TIMED_CELLS] == '0);

  released_toa_zero_without_time_mode :
  assert property (@(posedge clk) disable iff (rst)
    m_clu_valid && !event_time[m_clu_seq] |-> m_clu_cell_toa == '0);

  invalid_cell_carries_no_toa :
  assert property (@(posedge clk) disable iff (rst)
    (m_clu_cell_toa & ~toa_mask(m_clu_cell_valid)) == '0);

  // SPLIT MODE
  // An event's split mode is that of its epoch's bank while its words arrive, like the time mode.
  // The split module takes three cycles, and the output register follows one cycle later.
  localparam int E_W = `ABD_ENERGY_WIDTH;
  localparam int ID_W = `ABD_SEED_ID_WIDTH;
  localparam int G_W = `ABD_SEED_WEIGHT_WIDTH;
  localparam int A_W = `ABD_SPLIT_ATTEN_WIDTH;
  localparam int E_LSB = 20;  // energy field of a cell record

  logic event_split[65536];

  always_ff @(posedge clk) begin
    if (s_unp_valid) event_split[s_unp_seq] <= bank_split_mode[s_unp_epoch];
  end

  // Stage 6 values at the split outputs (three cycles) and at m_clu (four cycles)
  logic [CELLS*E_W-1:0] energy_delay[4];
  logic [CELLS-1:0] share_delay[4];
  logic [CELLS-1:0] two_delay[4];

  always_ff @(posedge clk) begin
    energy_delay[0] <= s6_energy;
    share_delay[0] <= s6_share;
    two_delay[0] <= s6_share & second_found;
    for (int stage = 1; stage < 4; stage++) begin
      energy_delay[stage] <= energy_delay[stage-1];
      share_delay[stage] <= share_delay[stage-1];
      two_delay[stage] <= two_delay[stage-1];
    end
  end

  logic [CELLS-1:0] split_sum_wrong;
  logic [CELLS-1:0] output_sum_wrong;
  logic [CELLS-1:0] primary_nonzero;
  logic [CELLS-1:0] second_nonzero;
  logic [CELLS-1:0] second_id_nonzero;
  logic [CELLS-1:0] ids_same;
  logic [CELLS-1:0] share_whole_second;
  logic [CELLS-1:0] share_difference_zero;
  logic [CELLS-1:0] share_zero_energy;
  logic [CELLS-1:0] split_whole_first;
  int difference;

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      split_sum_wrong[c] = 17'(part_first[c*E_W+:E_W]) + 17'(part_second[c*E_W+:E_W]) !=
          17'(energy_delay[2][c*E_W+:E_W]);
      output_sum_wrong[c] = m_clu_cell_valid[c] &&
          17'(m_clu_cell[c*`ABD_CELL_WIDTH+E_LSB+:E_W]) + 17'(m_clu_cell_second_energy[c*E_W+:E_W])
          != 17'(energy_delay[3][c*E_W+:E_W]);
      primary_nonzero[c] = m_clu_cell[c*`ABD_CELL_WIDTH+E_LSB+:E_W] != '0;
      second_nonzero[c] = m_clu_cell_second_energy[c*E_W+:E_W] != '0;
      second_id_nonzero[c] = m_clu_cell_second_id[c*ID_W+:ID_W] != '0;
      ids_same[c] = m_clu_cell_id[c*ID_W+:ID_W] == m_clu_cell_second_id[c*ID_W+:ID_W];
      difference = int'(first_weight[c*G_W+:G_W]) - int'(first_atten[c*A_W+:A_W]) -
          int'(second_weight[c*G_W+:G_W]) + int'(second_atten[c*A_W+:A_W]);
      share_whole_second[c] = s6_share[c] && difference <= -`ABD_SPLIT_D_LIMIT &&
          s6_energy[c*E_W+:E_W] != '0;
      share_difference_zero[c] = s6_share[c] && difference == 0 && s6_energy[c*E_W+:E_W] != '0;
      share_zero_energy[c] = s6_share[c] && s6_energy[c*E_W+:E_W] == '0;
      split_whole_first[c] = share_delay[2][c] && part_first[c*E_W+:E_W] != '0 &&
          part_second[c*E_W+:E_W] == '0;
    end
  end

  // The split module's parts add up to the energy it was given
  split_parts_add_to_energy :
  assert property (@(posedge clk) disable iff (rst) ##3 split_sum_wrong == '0);

  split_share_only_with_two_candidates :
  assert property (@(posedge clk) disable iff (rst) (s6_share & ~second_found) == '0);

  second_candidate_only_with_first :
  assert property (@(posedge clk) disable iff (rst) (second_found & ~first_found) == '0);

  // Every released cell's parts add up to its energy as read from the word FIFO
  output_parts_add_to_energy :
  assert property (@(posedge clk) disable iff (rst) ##4 m_clu_valid |-> output_sum_wrong == '0);

  no_shared_cell_with_split_mode_clear :
  assert property (@(posedge clk) disable iff (rst)
    m_clu_valid && !event_split[m_clu_seq] |-> m_clu_cell_shared == '0);

  shared_cell_has_two_candidates :
  assert property (@(posedge clk) disable iff (rst) ##4 (m_clu_cell_shared & ~two_delay[3]) == '0);

  shared_cell_is_clustered :
  assert property (@(posedge clk) disable iff (rst)
    (m_clu_cell_shared & ~(m_clu_cell_valid & m_clu_cell_clustered)) == '0);

  shared_cell_ids_differ :
  assert property (@(posedge clk) disable iff (rst) (m_clu_cell_shared & ids_same) == '0);

  shared_cell_parts_nonzero :
  assert property (@(posedge clk) disable iff (rst)
    (m_clu_cell_shared & ~(primary_nonzero & second_nonzero)) == '0);

  second_part_zero_unless_shared :
  assert property (@(posedge clk) disable iff (rst)
    (~m_clu_cell_shared & (second_nonzero | second_id_nonzero)) == '0);

  // FIFO WORDS BY TIME MODE
  // Kept by the scoreboard, which also removes the words that the deadline discards
  int fifo_time_words;
  int fifo_clear_words;
  logic send_time;

  assign send_time = event_time[send_seq];

  send_has_word_of_its_mode :
  assert property (@(posedge clk) disable iff (rst)
    send_valid |-> (send_time ? fifo_time_words : fifo_clear_words) != 0);

  // SCOREBOARD STATE
  int fifo_seq[$];
  int fifo_row[$];
  int fifo_floor[$];
  bit fifo_time[$];
  int events_open[$];  // arrived and not yet ended, which holds a slot
  int events_to_end[$];  // arrived and not yet seen ending at the output
  int write_address;
  int read_address;
  int max_occupancy;
  int arrival_seq;
  bit arrival_active;
  int release_row;
  int delayed_level[int];
  int level_history_seq[$];
  int level_history_value[$];
  int seed_count[int];
  int sed_rows_done[int];
  bit sed_done[int];
  bit ended[int];

  // Release deadline reference: H of every event with stored words from its first release (or its
  // discard) to E + K + 1, from the floors of its words released before this cycle and the rows of
  // its seeds. Its clusters all close once its release has ended.
  localparam int K = `ABD_CLU_DEADLINE;
  int sb_cycle;
  int done_at[int];  // T_max + S
  int start_at[int];  // E
  int seed_row[int];  // keyed by seq * 128 + ID
  bit discarded[int];
  int handed[int];  // H of this cycle
  int released_floor[int];
  bit released_any[int];
  bit tc_ended[int];
  bit waited[int];  // a word releasable while the event before still had words stored
  int fifo_count[int];
  int handoff_seqs[$];
  int deadline_first_late;  // first release or discard after T_max + S
  int deadline_discards;
  int deadline_unreleasable;  // discards with no word releasable
  int deadline_after_wait;  // discards of an event that waited behind the event before
  int worst_handoff;  // latest last hand-off relative to E

  function automatic int cell_row(int c);
    return int'(s_unp_cell[c*`ABD_CELL_WIDTH+:`ABD_ROW_WIDTH]);
  endfunction

  function automatic int word_high_row();
    int high;
    high = -1;
    for (int c = 0; c < CELLS; c++) begin
      if (s_unp_cell_valid[c] && cell_row(c) > high) high = cell_row(c);
    end
    return high;
  endfunction

  function automatic int ones(logic [`ABD_SEED_WINDOW-1:0] mask);
    int count = 0;
    for (int i = 0; i < `ABD_SEED_WINDOW; i++) count += int'(mask[i]);
    return count;
  endfunction

  // Leading groups of four IDs whose seeds all lie below floor - 3; the last group, when partial,
  // only once the seed count is final
  function automatic int groups_closed(int seq, int floor, bit final_count);
    int known;
    int closed;
    known = seed_count.exists(seq) ? seed_count[seq] : 0;
    closed = 0;
    while (4 * closed + 3 < known && seed_row[seq*128+4*closed+3] + 3 < floor) closed++;
    if (final_count && 4 * closed < known && 4 * closed + 3 >= known &&
        seed_row[seq*128+known-1] + 3 < floor) begin
      closed++;
    end
    return closed;
  endfunction

  function automatic int groups_of(int seq);
    return seed_count.exists(seq) ? (seed_count[seq] + 3) / 4 : 0;
  endfunction

  // Budget (t - E) + B(t) on this cycle
  function automatic int deadline_budget(int seq);
    return sb_cycle - start_at[seq] + groups_of(seq) - (handed.exists(seq) ? handed[seq] : 0);
  endfunction

  function automatic bit holds_words(int seq);
    return fifo_count.exists(seq) && fifo_count[seq] > 0;
  endfunction

  // C of this cycle. The last group, when partial, counts only from T_max + S.
  function automatic int groups_ready(int seq);
    int closed;
    bit final_count;
    final_count = done_at.exists(seq) && sb_cycle >= done_at[seq];
    if (!holds_words(seq) && tc_ended.exists(seq)) begin
      closed = groups_of(seq);
      if (!final_count && seed_count.exists(seq) && seed_count[seq] % 4 != 0) closed--;
      return closed;
    end
    return groups_closed(seq, released_floor[seq], final_count);
  endfunction

  // Head word of the FIFO model leaves
  task automatic pop_word();
    if (fifo_time[0]) fifo_time_words--;
    else fifo_clear_words--;
    fifo_count[fifo_seq[0]]--;
    void'(fifo_seq.pop_front());
    void'(fifo_row.pop_front());
    void'(fifo_floor.pop_front());
    void'(fifo_time.pop_front());
    read_address = (read_address + 1) % DEPTH;
  endtask

  // The scoreboard runs as a loop so that its bookkeeping can use blocking assignments
  initial begin
    forever begin
      @(posedge clk);
      scoreboard_cycle();
    end
  end

  task automatic scoreboard_cycle();
    int row;
    int seq;
    int level;
    int period;
    bit late;

    sb_cycle++;

    if (rst) begin
      fifo_seq.delete();
      fifo_row.delete();
      fifo_floor.delete();
      fifo_time.delete();
      fifo_time_words = 0;
      fifo_clear_words = 0;
      done_at.delete();
      seed_row.delete();
      discarded.delete();
      start_at.delete();
      handed.delete();
      released_floor.delete();
      released_any.delete();
      tc_ended.delete();
      waited.delete();
      fifo_count.delete();
      handoff_seqs.delete();
      events_open.delete();
      events_to_end.delete();
      write_address = 0;
      read_address = 0;
      arrival_active = 1'b0;
      release_row = 0;
      delayed_level.delete();
      level_history_seq.delete();
      level_history_value.delete();
      seed_count.delete();
      sed_rows_done.delete();
      sed_done.delete();
      ended.delete();
    end else begin

      // Release deadline. The oldest open event with words stored is discarded exactly on the
      // first cycle from its E with (t - E) + B(t) > K. A later event never reaches its E while
      // an earlier one is open.
      if (events_open.size() > 0) begin
        seq = events_open[0];
        late = holds_words(seq) && sb_cycle >= start_at[seq] && deadline_budget(seq) > K;
        assert (discard_valid == late)
        else $error("clu %0s event %0d at t - E = %0d with budget %0d", discard_valid ?
                    "discarded" : "kept", seq, sb_cycle - start_at[seq], deadline_budget(seq));
      end
      if (events_open.size() > 1) begin
        seq = events_open[1];
        assert (!holds_words(seq) || sb_cycle < start_at[seq])
        else $error("clu event %0d passed its E while event %0d was open", seq, events_open[0]);
      end
      if (discard_valid) begin
        seq = int'(send_seq);
        assert (fifo_seq.size() > 0 && fifo_seq[0] == seq && int'(send_address) == read_address)
        else $error("clu discarded event %0d, which is not at the FIFO head", seq);
        discarded[seq] = 1'b1;
        deadline_discards++;
        if (!u_control.releasing) deadline_unreleasable++;
        if (waited.exists(seq)) deadline_after_wait++;
      end
      if (send_valid || discard_valid) begin
        seq = int'(send_seq);
        if (!released_any.exists(seq) && done_at.exists(seq) && sb_cycle > done_at[seq]) begin
          deadline_first_late++;
        end
        if (send_valid) begin
          assert (!discarded.exists(seq))
          else $error("clu released a word of event %0d after its discard", seq);
          released_any[seq] = 1'b1;
        end
      end

      // Words of the other slot's event releasable while the send slot's event still holds words
      if (u_control.unsent && u_control.busy_reg[!u_control.send_slot_reg] &&
          u_control.sent_reg[!u_control.send_slot_reg] <
          u_control.releasable_reg[!u_control.send_slot_reg]) begin
        waited[int'(u_control.seq_reg[!u_control.send_slot_reg])] = 1'b1;
      end

      // The design's H of the send slot's event equals the reference while it holds words
      seq = int'(u_control.seq_reg[u_control.send_slot_reg]);
      if (u_control.unsent) begin
        assert (int'(u_control.u_deadline.handed) == (handed.exists(seq) ? handed[seq] : 0))
        else $error("clu hand-off H %0d of event %0d, expected %0d", u_control.u_deadline.handed,
                    seq, handed.exists(seq) ? handed[seq] : 0);
      end

      // H of the next cycle, and the last hand-off by E + K + 1
      foreach (handoff_seqs[i]) begin
        seq = handoff_seqs[i];
        if (sb_cycle == start_at[seq] + K + 2) begin
          assert (handed[seq] == groups_of(seq))
          else $error("clu event %0d has %0d of %0d groups handed off at E + K + 2", seq,
                      handed[seq], groups_of(seq));
        end
        if (released_any.exists(seq) || discard_valid && seq == int'(send_seq) ||
            discarded.exists(seq)) begin
          if (handed[seq] < groups_ready(seq)) begin
            handed[seq]++;
            if (sb_cycle - start_at[seq] > worst_handoff) worst_handoff = sb_cycle - start_at[seq];
          end
        end
      end
      while (handoff_seqs.size() > 0 && sb_cycle >= start_at[handoff_seqs[0]] + K + 2) begin
        void'(handoff_seqs.pop_front());
      end

      // Release of the head word, against levels and seeds known up to the previous cycle
      if (send_valid) begin
        assert (fifo_seq.size() > 0)
        else $error("clu FIFO underflow");
        if (fifo_seq.size() > 0) begin
          assert (send_seq == 16'(fifo_seq[0]) && int'(send_address) == read_address)
          else $error("clu FIFO order: sent %0d at %0d, head is %0d at %0d", send_seq,
                      send_address, fifo_seq[0], read_address);
          level = delayed_level.exists(fifo_seq[0]) ? delayed_level[fifo_seq[0]] : 0;
          assert (level > fifo_row[0] + 5)
          else $error("clu released a word of event %0d with g %0d at level %0d", fifo_seq[0],
                      fifo_row[0], level);
          assert (sed_done.exists(fifo_seq[0]) ||
                  (sed_rows_done.exists(fifo_seq[0]) && sed_rows_done[fifo_seq[0]] > fifo_row[0] + 3))
          else $error("sed late for event %0d: g %0d released before its seeds", fifo_seq[0],
                      fifo_row[0]);
          if (fifo_floor[0] > released_floor[fifo_seq[0]]) begin
            released_floor[fifo_seq[0]] = fifo_floor[0];
          end
          pop_word();
        end
      end

      // A discard removes every stored word of the event at once
      if (discard_valid) begin
        while (fifo_seq.size() > 0 && fifo_seq[0] == int'(send_seq)) pop_word();
      end

      // Arrival of words and events
      if (s_unp_valid) begin
        seq = int'(s_unp_seq);
        if (!arrival_active || seq != arrival_seq) begin
          assert (events_open.size() < 2 || (events_open.size() == 2 && end_valid &&
                                               int'(end_seq) == events_open[0]))
          else $error("clu event %0d arrives while two events are still open", seq);
          events_open.push_back(seq);
          events_to_end.push_back(seq);
          arrival_seq = seq;
          arrival_active = 1'b1;
          release_row = 0;
          delayed_level[seq] = 0;
          done_at.delete(seq);
          discarded.delete(seq);
          period = int'(bank_period[int'(s_unp_epoch)*`ABD_P_WIDTH+:`ABD_P_WIDTH]);
          start_at[seq] = sb_cycle + 9 * period - 2 + S;
        end
        if (s_unp_tc_end) begin
          done_at[seq] = sb_cycle + S;
          tc_ended[seq] = 1'b1;
        end
        if (s_unp_tc && s_unp_cell_valid != 0) begin
          for (int c = 0; c < CELLS; c++) begin
            if (!s_unp_cell_valid[c]) continue;
            row = cell_row(c);
            assert (row == int'(s_unp_pair) || row == int'(s_unp_pair) + 1)
            else $error("unp record of row %0d outside pair %0d", row, s_unp_pair);
          end
          if (word_high_row() > release_row) release_row = word_high_row();
        end
      end
      if (store_valid) begin
        assert (fifo_seq.size() < DEPTH)
        else $error("clu FIFO overflow");
        assert (int'(store_address) == write_address)
        else $error("clu FIFO write address %0d, expected %0d", store_address, write_address);
        fifo_seq.push_back(int'(s_unp_seq));
        if (!fifo_count.exists(int'(s_unp_seq))) begin
          fifo_count[int'(s_unp_seq)] = 0;
          handed[int'(s_unp_seq)] = 0;
          released_floor[int'(s_unp_seq)] = -1;
          handoff_seqs.push_back(int'(s_unp_seq));
        end
        fifo_count[int'(s_unp_seq)]++;
        fifo_row.push_back(release_row);
        fifo_floor.push_back(int'(s_unp_open_row));
        fifo_time.push_back(arrival_time);
        if (arrival_time) fifo_time_words++;
        else fifo_clear_words++;
        write_address = (write_address + 1) % DEPTH;
        if (fifo_seq.size() > max_occupancy) max_occupancy = fifo_seq.size();
      end

      // Row levels become visible S cycles later
      level_history_seq.push_back(s_unp_valid && (s_unp_tc || s_unp_tc_end) ? int'(s_unp_seq) : -1);
      level_history_value.push_back(s_unp_tc_end ? LEVEL_DONE : int'(s_unp_open_next));
      if (level_history_seq.size() == S) begin
        if (level_history_seq[0] >= 0) delayed_level[level_history_seq[0]] = level_history_value[0];
        void'(level_history_seq.pop_front());
        void'(level_history_value.pop_front());
      end

      // Seeds, rows finished and the final count
      if (s_sed_valid) begin
        seq = int'(s_sed_seq);
        if (!seed_count.exists(seq)) begin
          seed_count[seq] = 0;
          foreach (events_open[i]) begin
            assert (events_open[i] % 2 != seq % 2 || events_open[i] == seq)
            else $error("sed stream of event %0d while event %0d holds its seed table", seq,
                        events_open[i]);
          end
        end
        if (s_sed_seed_valid != 0) begin
          assert (int'(s_sed_first_id) == seed_count[seq])
          else $error("sed first ID %0d, expected %0d", s_sed_first_id, seed_count[seq]);
          assert ((s_sed_seed_valid & (s_sed_seed_valid + 1'b1)) == 0)
          else $error("sed seed mask %08x is not a prefix", s_sed_seed_valid);
          for (int lane = 0; lane < `ABD_SEED_WINDOW; lane++) begin
            if (s_sed_seed_valid[lane]) begin
              seed_row[seq*128+int'(s_sed_first_id)+lane] =
                  int'(s_sed_seed_pos[lane*`ABD_SEED_POS_WIDTH+8+:`ABD_ROW_WIDTH]);
            end
          end
          seed_count[seq] = int'(s_sed_first_id) + ones(s_sed_seed_valid);
        end
        sed_rows_done[seq] = int'(s_sed_rows_done);
        if (s_sed_event_end) begin
          sed_done[seq] = 1'b1;
          assert (int'(s_sed_seed_count) == seed_count[seq])
          else $error("sed count %0d, %0d seeds received", s_sed_seed_count, seed_count[seq]);
        end
      end

      // Window IDs stay below the seed count of the word's own event
      if (s3_valid_reg) begin
        for (int j = 0; j < `ABD_SEED_WINDOW; j++) begin
          if (!window_seed_valid[j]) continue;
          assert (seed_count.exists(int'(s3_seq_reg)) &&
                  int'(window_base) + j < seed_count[int'(s3_seq_reg)])
          else $error("clu window seed %0d of event %0d beyond the count", int'(window_base) + j,
                      s3_seq_reg);
        end
      end

      // Output order and one end per event
      if (m_clu_valid) begin
        assert (!ended.exists(int'(m_clu_seq)))
        else $error("clu word of event %0d after its end", m_clu_seq);
      end
      if (end_valid) begin
        assert (events_open.size() > 0 && int'(end_seq) == events_open[0])
        else $error("clu ends event %0d out of order", end_seq);
        if (events_open.size() > 0) void'(events_open.pop_front());
      end
      if (m_clu_event_end) begin
        assert (events_to_end.size() > 0 && int'(m_clu_event_seq) == events_to_end[0])
        else $error("clu event end %0d out of order", m_clu_event_seq);
        assert (!ended.exists(int'(m_clu_event_seq)))
        else $error("clu event %0d ended twice", m_clu_event_seq);
        ended[int'(m_clu_event_seq)] = 1'b1;
        if (events_to_end.size() > 0) void'(events_to_end.pop_front());
      end

    end
  endtask

  // RELEASE DEADLINE
  // H of the send slot's event never passes C of the cycle before or G, and nothing is released or
  // discarded in the same cycle
  logic [7:0] deadline_count;
  logic [5:0] deadline_groups;

  assign deadline_count = u_control.seed_count[u_control.send_slot_reg*8+:8];
  assign deadline_groups = 6'((int'(deadline_count) + 3) / 4);

  hand_off_within_closed_groups :
  assert property (@(posedge clk) disable iff (rst)
    u_control.u_deadline.handed <= u_control.u_deadline.full_groups +
        6'(u_control.u_deadline.tail_closed));

  hand_off_within_groups :
  assert property (@(posedge clk) disable iff (rst)
    u_control.u_deadline.handed <= deadline_groups);

  // The energy RAM's read register holds a word of the send slot, and a discard never takes
  // away more energy than arrived
  release_of_send_slot :
  assert property (@(posedge clk) disable iff (rst)
    u_control.release_valid_reg |-> u_control.release_slot_reg == u_control.send_slot_reg);

  discard_energy_within_arrived :
  assert property (@(posedge clk) disable iff (rst)
    discard_valid |-> {1'b0, u_control.arrived_reg[u_control.send_slot_reg]} >=
      {1'b0, u_control.released_reg[u_control.send_slot_reg]} + 33'(u_control.end_release_energy)
      && u_control.unreleased_energy - 32'(u_control.end_release_energy) >=
      u_control.dropped_reg[u_control.send_slot_reg]);

  // A word's sum is in the energy RAM before the word is released
  energy_written_before_release :
  assert property (@(posedge clk) disable iff (rst)
    send_valid |-> !(u_control.store_pipe_reg[0] && u_control.store_address_pipe_reg[0] == send_address)
      && !(u_control.store_pipe_reg[1] && u_control.store_address_pipe_reg[1] == send_address)
      && !(u_control.store_pipe_reg[2] && u_control.store_address_pipe_reg[2] == send_address));

  // A new event takes a slot that is free or whose event ends on the same cycle. At P = 6 the
  // event two before ends at most two cycles ahead, because the Q cap leaves at most 40 words
  // unreleased at its E.
  new_event_in_free_slot :
  assert property (@(posedge clk) disable iff (rst)
    u_control.new_event |-> !u_control.busy_reg[u_control.arrival_slot] ||
      (u_control.end_now && u_control.send_slot_reg == u_control.arrival_slot));

  release_or_discard :
  assert property (@(posedge clk) disable iff (rst) !(send_valid && discard_valid));

  // A discard ends its event on that cycle, which is never the end of the event before
  discard_ends_event :
  assert property (@(posedge clk) disable iff (rst)
    discard_valid |-> end_valid && end_seq == send_seq && !u_control.ending);

  final begin
    $display("clu FIFO: worst occupancy %0d of %0d words", max_occupancy, DEPTH);
    $display("clu deadline: %0d events discarded, %0d with no word releasable, %0d after a wait",
             deadline_discards, deadline_unreleasable, deadline_after_wait);
    $display("clu deadline: %0d first released after T_max + S, last hand-off at E + %0d",
             deadline_first_late, worst_handoff);
  end

  // COVER POINTS
  cover_q_cap :
  cover property (@(posedge clk) disable iff (rst) m_clu_event_end && m_clu_q_cap);

  cover_fifo_deep :
  cover property (@(posedge clk) disable iff (rst)
      (write_address - read_address + DEPTH) % DEPTH >= `ABD_Q_CAP);

  cover_full_time_word :
  cover property (@(posedge clk) disable iff (rst)
      m_clu_valid && event_time[m_clu_seq] && m_clu_cell_valid[TIMED_CELLS-1:0] == '1);

  cover_time_q_cap :
  cover property (@(posedge clk) disable iff (rst)
      m_clu_event_end && m_clu_q_cap && event_time[m_clu_event_seq]);

  // A word of each layout in the pipeline at once
  cover_layouts_mixed :
  cover property (@(posedge clk) disable iff (rst)
      send_valid && m_clu_valid && event_time[send_seq] != event_time[m_clu_seq]);

  // The first words of an event of the new time mode stored while words of the old mode wait
  cover_time_words_behind_clear_words :
  cover property (@(posedge clk) disable iff (rst)
      store_valid && arrival_time && fifo_clear_words != 0);

  cover_clear_words_behind_time_words :
  cover property (@(posedge clk) disable iff (rst)
      store_valid && !arrival_time && fifo_time_words != 0);

  cover_shared_cell :
  cover property (@(posedge clk) disable iff (rst) m_clu_valid && m_clu_cell_shared != '0);

  // f = 0 with energy to give, so the whole cell goes to s2
  cover_whole_to_second :
  cover property (@(posedge clk) disable iff (rst) share_whole_second != '0);

  cover_whole_to_first_with_two_candidates :
  cover property (@(posedge clk) disable iff (rst) split_whole_first != '0);

  cover_difference_zero :
  cover property (@(posedge clk) disable iff (rst) share_difference_zero != '0);

  cover_zero_energy_with_two_candidates :
  cover property (@(posedge clk) disable iff (rst) share_zero_energy != '0);

  cover_deadline_discard :
  cover property (@(posedge clk) disable iff (rst) discard_valid);

  cover_deadline_discard_then_next_event :
  cover property (@(posedge clk) disable iff (rst)
      discard_valid ##1 send_valid && send_seq != $past(send_seq));

  // Only out of the legal range of P, where E comes before T_max + S
  cover_deadline_discard_without_release :
  cover property (@(posedge clk) disable iff (rst) discard_valid && !u_control.releasing);

  // An event whose words waited behind the residual of the event before
  cover_deadline_discard_after_wait :
  cover property (@(posedge clk) disable iff (rst) deadline_after_wait != 0);

  cover_first_release_after_done :
  cover property (@(posedge clk) disable iff (rst) deadline_first_late != 0);

  cover_two_events_stored :
  cover property (@(posedge clk) disable iff (rst)
      send_valid && store_valid && send_seq != s_unp_seq);

endmodule

bind abd_clu abd_clu_checker u_checker (
    .clk(clk),
    .rst(rst),
    .s_unp_valid(s_unp_valid),
    .s_unp_seq(s_unp_seq),
    .s_unp_epoch(s_unp_epoch),
    .s_unp_tc(s_unp_tc),
    .s_unp_tc_end(s_unp_tc_end),
    .s_unp_open_row(s_unp_open_row),
    .s_unp_open_next(s_unp_open_next),
    .s_unp_pair(s_unp_pair),
    .s_unp_cell_valid(s_unp_cell_valid),
    .s_unp_cell(s_unp_cell),
    .s_unp_cell_toa(s_unp_cell_toa),
    .s_sed_valid(s_sed_valid),
    .s_sed_seq(s_sed_seq),
    .s_sed_seed_valid(s_sed_seed_valid),
    .s_sed_seed_pos(s_sed_seed_pos),
    .s_sed_first_id(s_sed_first_id),
    .s_sed_rows_done(s_sed_rows_done),
    .s_sed_event_end(s_sed_event_end),
    .s_sed_seed_count(s_sed_seed_count),
    .cfg_valid(cfg_valid),
    .cfg_hit(cfg_hit),
    .bank_time_mode({cfg_scalars1[`ABD_CS_TIME_MODE], cfg_scalars0[`ABD_CS_TIME_MODE]}),
    .bank_split_mode({cfg_scalars1[`ABD_CS_SPLIT_MODE], cfg_scalars0[`ABD_CS_SPLIT_MODE]}),
    .bank_period({cfg_scalars1[`ABD_CS_P], cfg_scalars0[`ABD_CS_P]}),
    .store_valid(store_valid),
    .store_address(store_address),
    .write_valid_reg(write_valid_reg),
    .write_address_reg(write_address_reg),
    .send_valid(send_valid),
    .send_address(send_address),
    .send_seq(send_seq),
    .discard_valid(u_control.discard),
    .end_valid(end_valid),
    .end_seq(end_seq),
    .s3_valid_reg(s3_valid_reg),
    .s3_seq_reg(s3_seq_reg),
    .s5_valid_reg(s5_valid_reg),
    .s5_address_reg(s5_address_reg),
    .first_found(first_found),
    .second_found(second_found),
    .first_weight(first_weight),
    .second_weight(second_weight),
    .first_atten(first_atten),
    .second_atten(second_atten),
    .s6_share(s6_share),
    .s6_energy(s6_energy),
    .part_first(part_first),
    .part_second(part_second),
    .window_base(window_base),
    .window_seed_valid(window_seed_valid),
    .m_clu_valid(m_clu_valid),
    .m_clu_seq(m_clu_seq),
    .m_clu_cell_valid(m_clu_cell_valid),
    .m_clu_cell(m_clu_cell),
    .m_clu_cell_clustered(m_clu_cell_clustered),
    .m_clu_cell_id(m_clu_cell_id),
    .m_clu_cell_shared(m_clu_cell_shared),
    .m_clu_cell_second_id(m_clu_cell_second_id),
    .m_clu_cell_second_energy(m_clu_cell_second_energy),
    .m_clu_cell_toa(m_clu_cell_toa),
    .m_clu_event_end(m_clu_event_end),
    .m_clu_event_seq(m_clu_event_seq),
    .m_clu_q_cap(m_clu_q_cap)
);

// Reset for the RAM wrapper checkers
bind abd_clu abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
