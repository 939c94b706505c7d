// Split-mode invariants of abd_ctp across clu, acc and the output frames.
`include "abd_ctp_defs.vh"
// The checker takes whole buses by name for the bind and reads a few fields of each.
/* verilator lint_off UNUSEDSIGNAL */
module abd_ctp_split_checker (
    input logic                                                 clk,
    input logic                                                 rst,
    input logic                                                 presetn,
    input logic [                            `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input logic [                            `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input logic                                                 unp_valid,
    input logic                                                 unp_first,
    input logic [                           `ABD_SEQ_WIDTH-1:0] unp_seq,
    input logic                                                 unp_epoch,
    input logic [                   `ABD_RECORDS_PER_CYCLE-1:0] unp_cell_valid,
    input logic [   `ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] unp_cell,
    input logic                                                 unp_event_valid,
    input logic [                           `ABD_SEQ_WIDTH-1:0] unp_event_seq,
    input logic [                       `ABD_EVENT_E_WIDTH-1:0] unp_event_total,
    input logic                                                 clu_valid,
    input logic [                           `ABD_SEQ_WIDTH-1:0] clu_seq,
    input logic [                   `ABD_RECORDS_PER_CYCLE-1:0] clu_cell_valid,
    input logic [   `ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] clu_cell,
    input logic [                   `ABD_RECORDS_PER_CYCLE-1:0] clu_cell_clustered,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] clu_cell_id,
    input logic [                   `ABD_RECORDS_PER_CYCLE-1:0] clu_cell_shared,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] clu_cell_second_id,
    input logic [ `ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] clu_cell_second_energy,
    input logic                                                 clu_event_end,
    input logic [                           `ABD_SEQ_WIDTH-1:0] clu_event_seq,
    input logic [                       `ABD_EVENT_E_WIDTH-1:0] clu_dropped_energy,
    input logic                                                 clu_q_cap,
    input logic                                                 acc_valid,
    input logic [                           `ABD_SEQ_WIDTH-1:0] acc_seq,
    input logic [                                          3:0] acc_lane_valid,
    input logic [                        4*`ABD_CSUM_WIDTH-1:0] acc_csum,
    input logic                                                 acc_event_end,
    input logic [                           `ABD_SEQ_WIDTH-1:0] acc_event_seq,
    input logic [                       `ABD_EVENT_E_WIDTH-1:0] acc_unclustered,
    input logic [                           `ABD_OUT_WIDTH-1:0] m_out_data,
    input logic                                                 m_out_valid,
    input logic                                                 m_out_sof
);

  localparam int SEQS = 1 << `ABD_SEQ_WIDTH;
  localparam int SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam int E_WIDTH = `ABD_ENERGY_WIDTH;
  localparam int TOTAL_WIDTH = `ABD_EVENT_E_WIDTH;
  localparam int HEADER_UNCLUSTERED = 128;  // lane 2 bits 31:0
  localparam int HEADER_TOTAL = 160;  // lane 2 bits 63:32
  localparam int HEADER_NOT_SENT = 224;  // lane 3 bits 63:32

  // EVENT SPLIT MODE
  // An event's epoch bank is the active one from its first word until its frame ends, and it is
  // written again only after the last frame of that epoch, so SPLIT_MODE read from it at the
  // first word is the event's own
  logic word_split_mode;
  logic event_split_mode_reg[SEQS];
  logic unp_split_mode;

  assign word_split_mode = unp_epoch ? cfg_scalars1[`ABD_CS_SPLIT_MODE] :
      cfg_scalars0[`ABD_CS_SPLIT_MODE];
  assign unp_split_mode = unp_first ? word_split_mode : event_split_mode_reg[unp_seq];

  always_ff @(posedge clk) begin
    if (!rst && unp_valid && unp_first) begin
      event_split_mode_reg[unp_seq] <= word_split_mode;
    end
  end

  // Only events that entered unp since the last core reset reach clu, acc and out, so every
  // entry read below was written first
  function automatic logic seq_split_mode(input logic [SEQ_WIDTH-1:0] seq);
    return event_split_mode_reg[seq];
  endfunction

  // CELL PARTS ON THE CLU BUS
  // The primary part is in the cell's own energy field
  function automatic logic [E_WIDTH-1:0] primary_energy(input int slot);
    logic [`ABD_CELL_WIDTH-1:0] record;
    record = clu_cell[slot*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
    return record[`ABD_CELL_ENERGY];
  endfunction

  logic [CELLS-1:0] cell_shared;
  logic [CELLS-1:0] shared_unclustered;
  logic [CELLS-1:0] shared_part_zero;
  logic [CELLS-1:0] shared_same_id;
  logic [CELLS-1:0] parts_overflow;
  logic [CELLS-1:0] cell_clustered;
  logic [      7:0] lowest_id;
  logic [      7:0] highest_id;
  logic             clu_split_mode;

  always_comb begin
    lowest_id  = 8'd255;
    highest_id = 8'd0;
    for (int slot = 0; slot < CELLS; slot++) begin
      automatic logic [ E_WIDTH-1:0] primary = primary_energy(slot);
      automatic logic [ E_WIDTH-1:0] second = clu_cell_second_energy[slot*E_WIDTH+:E_WIDTH];
      automatic logic [ID_WIDTH-1:0] id = clu_cell_id[slot*ID_WIDTH+:ID_WIDTH];
      automatic logic [ID_WIDTH-1:0] second_id = clu_cell_second_id[slot*ID_WIDTH+:ID_WIDTH];
      cell_clustered[slot] = clu_cell_valid[slot] && clu_cell_clustered[slot];
      cell_shared[slot] = clu_cell_shared[slot];
      shared_unclustered[slot] = cell_shared[slot] && !cell_clustered[slot];
      shared_part_zero[slot] = cell_shared[slot] && (primary == '0 || second == '0);
      shared_same_id[slot] = cell_shared[slot] && second_id == id;
      parts_overflow[slot] = cell_shared[slot] &&
          ({1'b0, primary} + {1'b0, second}) > (E_WIDTH + 1)'({E_WIDTH{1'b1}});
      if (cell_clustered[slot]) begin
        if (8'(id) < lowest_id) lowest_id = 8'(id);
        if (8'(id) > highest_id) highest_id = 8'(id);
      end
      if (cell_shared[slot]) begin
        if (8'(second_id) < lowest_id) lowest_id = 8'(second_id);
        if (8'(second_id) > highest_id) highest_id = 8'(second_id);
      end
    end
  end

  assign clu_split_mode = seq_split_mode(clu_seq);

  a_shared_is_clustered :
  assert property (@(posedge clk) disable iff (rst) clu_valid |-> shared_unclustered == '0);

  a_shared_parts_nonzero :
  assert property (@(posedge clk) disable iff (rst) clu_valid |-> shared_part_zero == '0);

  a_shared_second_id_differs :
  assert property (@(posedge clk) disable iff (rst) clu_valid |-> shared_same_id == '0);

  a_shared_parts_fit_cell_energy :
  assert property (@(posedge clk) disable iff (rst) clu_valid |-> parts_overflow == '0);

  // One cluster per cell with split mode clear
  a_no_shared_without_split_mode :
  assert property (@(posedge clk) disable iff (rst)
      clu_valid && !clu_split_mode |-> cell_shared == '0);

  // The primary and secondary IDs of a word lie in one window of 32 consecutive IDs
  a_part_ids_within_window :
  assert property (@(posedge clk) disable iff (rst)
      clu_valid && highest_id >= lowest_id |-> highest_id - lowest_id < 8'(`ABD_SEED_WINDOW));

  // EVENT ENERGY ON THE CLU AND ACC BUSES
  // Both parts of every cell on the clu bus, plus the energy of cells not stored, give the event's
  // weighted input total; the cluster energies from acc plus its unclustered energy give it too.
  // The total arrives with the event's last word, which can come before or after either end, so
  // each sum is compared when the second of the two is known.
  logic [TOTAL_WIDTH-1:0] word_energy;
  logic [TOTAL_WIDTH-1:0] group_energy;

  always_comb begin
    word_energy = '0;
    for (int slot = 0; slot < CELLS; slot++) begin
      if (clu_cell_valid[slot]) word_energy += TOTAL_WIDTH'(primary_energy(slot));
      if (clu_cell_valid[slot] && clu_cell_shared[slot])
        word_energy += TOTAL_WIDTH'(clu_cell_second_energy[slot*E_WIDTH+:E_WIDTH]);
    end
    group_energy = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (acc_lane_valid[lane])
        group_energy += TOTAL_WIDTH'(acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_SUM_E_WIDTH]);
    end
  end

  logic [TOTAL_WIDTH-1:0] clu_energy_reg        [SEQS];
  logic                   clu_done_reg          [SEQS];
  logic [TOTAL_WIDTH-1:0] acc_energy_reg        [SEQS];
  logic                   acc_done_reg          [SEQS];
  logic [TOTAL_WIDTH-1:0] total_reg             [SEQS];
  logic                   total_done_reg        [SEQS];
  logic [TOTAL_WIDTH-1:0] clu_final;
  logic [TOTAL_WIDTH-1:0] acc_final;
  logic [TOTAL_WIDTH-1:0] clu_energy_at_total;
  logic [TOTAL_WIDTH-1:0] acc_energy_at_total;
  logic                   clu_total_known;
  logic                   acc_total_known;
  logic [TOTAL_WIDTH-1:0] clu_total_known_value;
  logic [TOTAL_WIDTH-1:0] acc_total_known_value;

  assign clu_final = clu_energy_reg[clu_event_seq] + clu_dropped_energy +
      (clu_valid && clu_seq == clu_event_seq ? word_energy : '0);
  assign acc_final = acc_energy_reg[acc_event_seq] + acc_unclustered +
      (acc_valid && acc_seq == acc_event_seq ? group_energy : '0);
  assign clu_total_known = total_done_reg[clu_event_seq] ||
      (unp_event_valid && unp_event_seq == clu_event_seq);
  assign clu_total_known_value = unp_event_valid && unp_event_seq == clu_event_seq ?
      unp_event_total : total_reg[clu_event_seq];
  assign acc_total_known = total_done_reg[acc_event_seq] ||
      (unp_event_valid && unp_event_seq == acc_event_seq);
  assign acc_total_known_value = unp_event_valid && unp_event_seq == acc_event_seq ?
      unp_event_total : total_reg[acc_event_seq];
  assign clu_energy_at_total = clu_energy_reg[unp_event_seq];
  assign acc_energy_at_total = acc_energy_reg[unp_event_seq];

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (clu_valid) clu_energy_reg[clu_seq] <= clu_energy_reg[clu_seq] + word_energy;
      if (acc_valid) acc_energy_reg[acc_seq] <= acc_energy_reg[acc_seq] + group_energy;
      if (clu_event_end) begin
        clu_energy_reg[clu_event_seq] <= clu_final;
        clu_done_reg[clu_event_seq]   <= 1'b1;
      end
      if (acc_event_end) begin
        acc_energy_reg[acc_event_seq] <= acc_final;
        acc_done_reg[acc_event_seq]   <= 1'b1;
      end
      if (unp_event_valid) begin
        total_reg[unp_event_seq] <= unp_event_total;
        total_done_reg[unp_event_seq] <= 1'b1;
      end
      // The first word clears the entries of its sequence number, left by an event before a reset
      if (unp_valid && unp_first) begin
        clu_energy_reg[unp_seq] <= '0;
        clu_done_reg[unp_seq]   <= 1'b0;
        acc_energy_reg[unp_seq] <= '0;
        acc_done_reg[unp_seq]   <= 1'b0;
        total_done_reg[unp_seq] <= 1'b0;
      end
    end
  end

  a_clu_parts_give_input_total :
  assert property (@(posedge clk) disable iff (rst)
      clu_event_end && clu_total_known |-> clu_final == clu_total_known_value);

  a_clu_parts_give_input_total_at_total :
  assert property (@(posedge clk) disable iff (rst)
      unp_event_valid && clu_done_reg[unp_event_seq] && !(clu_event_end &&
      clu_event_seq == unp_event_seq) |-> clu_energy_at_total == unp_event_total);

  a_cluster_energy_gives_input_total :
  assert property (@(posedge clk) disable iff (rst)
      acc_event_end && acc_total_known |-> acc_final == acc_total_known_value);

  a_cluster_energy_gives_input_total_at_total :
  assert property (@(posedge clk) disable iff (rst)
      unp_event_valid && acc_done_reg[unp_event_seq] && !(acc_event_end &&
      acc_event_seq == unp_event_seq) |-> acc_energy_at_total == unp_event_total);

  // CELLS AND PARTS
  // Every cell of an event that has no Q cap reaches the clu bus, and its two parts add up to its
  // energy. Each event keeps an order-free signature of its cells, the sum of a hash of (row,
  // phi, layer, energy), once from the unp bus with the cell's energy and once from the clu bus
  // with the sum of its parts, so a part that is wrong in one cell cannot be made up by another.
  // Cells of energy 0 are left out on both sides.
  function automatic logic [31:0] cell_hash(input logic [`ABD_CELL_WIDTH-1:0] record,
                                            input logic [E_WIDTH-1:0] energy);
    logic [63:0] key;
    key = 64'({record[`ABD_CELL_LAYER], record[`ABD_CELL_PHI], record[`ABD_CELL_ROW], energy});
    key = key * 64'h9E37_79B9_7F4A_7C15;
    return key[63:32] ^ key[31:0];
  endfunction

  logic [31:0] unp_word_signature;
  logic [31:0] clu_word_signature;

  always_comb begin
    unp_word_signature = '0;
    clu_word_signature = '0;
    for (int slot = 0; slot < CELLS; slot++) begin
      automatic
      logic [`ABD_CELL_WIDTH-1:0]
      unp_record = unp_cell[slot*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      automatic
      logic [`ABD_CELL_WIDTH-1:0]
      clu_record = clu_cell[slot*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      automatic
      logic [E_WIDTH-1:0]
      parts = primary_energy(
          slot
      ) + (clu_cell_shared[slot] ? clu_cell_second_energy[slot*E_WIDTH+:E_WIDTH] : '0);
      if (unp_cell_valid[slot] && unp_record[`ABD_CELL_ENERGY] != '0)
        unp_word_signature += cell_hash(unp_record, unp_record[`ABD_CELL_ENERGY]);
      if (clu_cell_valid[slot] && parts != '0) clu_word_signature += cell_hash(clu_record, parts);
    end
  end

  logic [31:0] unp_signature_reg[SEQS];
  logic [31:0] clu_signature_reg[SEQS];
  logic [31:0] unp_signature_next;
  logic [31:0] clu_signature_final;

  assign unp_signature_next = (unp_first ? '0 : unp_signature_reg[unp_seq]) + unp_word_signature;
  assign clu_signature_final = clu_signature_reg[clu_event_seq] +
      (clu_valid && clu_seq == clu_event_seq ? clu_word_signature : '0);

  always_ff @(posedge clk) begin
    if (!rst) begin
      if (clu_valid) clu_signature_reg[clu_seq] <= clu_signature_reg[clu_seq] + clu_word_signature;
      if (unp_valid) unp_signature_reg[unp_seq] <= unp_signature_next;
      if (unp_valid && unp_first) clu_signature_reg[unp_seq] <= '0;
    end
  end

  // The TC section of an event ends on the unp bus before its release ends
  a_cell_parts_give_cell_energy :
  assert property (@(posedge clk) disable iff (rst)
      clu_event_end && !clu_q_cap |-> clu_signature_final == unp_signature_reg[clu_event_seq]);

  // SHARED COUNTS FROM ACC
  logic [3:0] lane_shared_above_count;
  logic [3:0] lane_shared;
  logic       acc_split_mode;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      automatic logic [`ABD_CSUM_WIDTH-1:0] sums = acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH];
      lane_shared[lane] = acc_lane_valid[lane] && sums[`ABD_CSUM_SHARED] != '0;
      lane_shared_above_count[lane] = acc_lane_valid[lane] &&
          `ABD_CELL_COUNT_WIDTH'(sums[`ABD_CSUM_SHARED]) > sums[`ABD_CSUM_COUNT];
    end
  end

  assign acc_split_mode = seq_split_mode(acc_seq);

  a_cluster_shared_within_count :
  assert property (@(posedge clk) disable iff (rst) acc_valid |-> lane_shared_above_count == '0);

  a_no_cluster_shared_without_split_mode :
  assert property (@(posedge clk) disable iff (rst)
      acc_valid && !acc_split_mode |-> lane_shared == '0);

  // OUTPUT FRAMES
  // Records follow their header in slots 1 to N; the header carries the event's split mode, and
  // the sent energies plus the energy not sent plus the unclustered energy give the input total
  logic                   frame_reg;
  logic                   frame_split_mode_reg;
  logic                   frame_time_mode_reg;
  logic                   frame_epoch_reg;
  logic [            7:0] frame_slots_reg;
  logic [            7:0] frame_offset_reg;
  logic [TOTAL_WIDTH-1:0] frame_balance_reg;
  logic [TOTAL_WIDTH-1:0] frame_total_reg;
  logic [TOTAL_WIDTH-1:0] header_balance;
  logic                   record_word;
  logic                   header_split_mode;
  logic                   header_event_split_mode;
  logic [TOTAL_WIDTH-1:0] record_energy;
  logic [TOTAL_WIDTH-1:0] frame_balance_next;
  logic                   frame_last_slot;
  logic [            6:0] record_shared;

  assign header_split_mode = m_out_data[`ABD_FH_SPLIT_MODE];
  assign header_event_split_mode = seq_split_mode(m_out_data[`ABD_FH_SEQ]);
  assign header_balance = m_out_data[HEADER_UNCLUSTERED+:TOTAL_WIDTH] +
      m_out_data[HEADER_NOT_SENT+:TOTAL_WIDTH];
  assign record_word = m_out_valid && !m_out_sof && frame_reg;
  assign record_shared = m_out_data[`ABD_REC_SHARED];
  assign record_energy = record_word && m_out_data[`ABD_REC_VALID] ?
      TOTAL_WIDTH'(m_out_data[`ABD_REC_ENERGY]) : '0;
  assign frame_balance_next = frame_balance_reg + record_energy;
  assign frame_last_slot = record_word && frame_offset_reg == frame_slots_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_reg <= 1'b0;
      frame_split_mode_reg <= 1'b0;
      frame_time_mode_reg <= 1'b0;
      frame_offset_reg <= '0;
    end else if (m_out_sof) begin
      frame_reg <= 1'b1;
      frame_split_mode_reg <= header_split_mode;
      frame_time_mode_reg <= m_out_data[`ABD_FH_TIME_MODE];
      frame_epoch_reg <= m_out_data[`ABD_FH_EPOCH];
      frame_slots_reg <= m_out_data[`ABD_FH_SLOTS];
      frame_offset_reg <= 8'd1;
      frame_balance_reg <= header_balance;
      frame_total_reg <= m_out_data[HEADER_TOTAL+:TOTAL_WIDTH];
    end else if (record_word) begin
      frame_offset_reg  <= frame_offset_reg + 8'd1;
      frame_balance_reg <= frame_balance_next;
    end
  end

  a_header_split_mode_of_event :
  assert property (@(posedge clk) disable iff (rst)
      m_out_sof |-> header_split_mode == header_event_split_mode);

  a_record_shared_within_count :
  assert property (@(posedge clk) disable iff (rst)
      record_word && m_out_data[`ABD_REC_VALID]
      |-> 16'(record_shared) <= m_out_data[`ABD_REC_COUNT]);

  a_no_record_shared_without_split_mode :
  assert property (@(posedge clk) disable iff (rst)
      record_word && !frame_split_mode_reg |-> record_shared == '0);

  a_frame_energy_balance :
  assert property (@(posedge clk) disable iff (rst)
      frame_last_slot |-> frame_balance_next == frame_total_reg);

  a_frame_energy_balance_no_slots :
  assert property (@(posedge clk) disable iff (rst)
      m_out_sof && m_out_data[`ABD_FH_SLOTS] == '0 |-> header_balance == m_out_data[HEADER_TOTAL+:TOTAL_WIDTH]);

  // EVENTS IN FLIGHT AT A CHANGE OF SPLIT MODE
  // An event is in flight from its first word on the unp bus to the last cycle of its frame
  logic                 in_flight_reg          [SEQS];
  logic                 out_frame_reg;
  logic [SEQ_WIDTH-1:0] out_seq_reg;
  logic [          8:0] out_offset_reg;
  logic [          8:0] out_last_reg;
  logic                 out_frame_end;
  logic [          1:0] events_since_reset_reg;
  logic [SEQ_WIDTH-1:0] seq_back1;
  logic [SEQ_WIDTH-1:0] seq_back2;
  logic [SEQ_WIDTH-1:0] seq_back3;
  logic                 three_before_in_flight;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_frame_reg  <= 1'b0;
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
      event_split_mode_reg[seq_back1] == event_split_mode_reg[seq_back2] &&
      event_split_mode_reg[seq_back2] == event_split_mode_reg[seq_back3];

  // COVER POINTS
  cover_shared_cell :
  cover property (@(posedge clk) disable iff (rst) clu_valid && cell_shared != '0);

  cover_split_cell_one_candidate :
  cover property (@(posedge clk) disable iff (rst)
      clu_valid && clu_split_mode && (cell_clustered & ~cell_shared) != '0);

  cover_cluster_shared :
  cover property (@(posedge clk) disable iff (rst) acc_valid && lane_shared != '0);

  cover_split_frame_shared_record :
  cover property (@(posedge clk) disable iff (rst)
      record_word && frame_split_mode_reg && m_out_data[`ABD_REC_VALID] && record_shared != '0);

  // Reached by the shower pair of 30 layers in the P = 24 split occupancy cases
  cover_record_shared_saturated :
  cover property (@(posedge clk) disable iff (rst)
      record_word && m_out_data[`ABD_REC_VALID] && record_shared == 7'(`ABD_SHARED_MAX));

  cover_split_time_shared_timed_record :
  cover property (@(posedge clk) disable iff (rst)
      record_word && frame_split_mode_reg && frame_time_mode_reg &&
      m_out_data[`ABD_REC_TIME_VALID] && record_shared != '0);

  // Words of a new-mode event on the unp bus while records of an old-mode frame leave the chip
  cover_split_mode_set_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_split_mode && record_word && !frame_split_mode_reg);

  cover_split_mode_clear_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && !unp_split_mode && record_word && frame_split_mode_reg);

  // A commit with split mode set on both sides, which is how SPLIT_ATTEN changes
  cover_split_epoch_change_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_split_mode && record_word && frame_split_mode_reg &&
      unp_epoch != frame_epoch_reg);

  cover_split_mode_set_three_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_first && word_split_mode && !event_split_mode_reg[seq_back1] &&
      three_before_in_flight);

  cover_split_mode_clear_three_in_flight :
  cover property (@(posedge clk) disable iff (rst)
      unp_valid && unp_first && !word_split_mode && event_split_mode_reg[seq_back1] &&
      three_before_in_flight);

  cover_split_seed_cap :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && header_split_mode && m_out_data[`ABD_FLAG_SEED_CAP]);

  cover_split_window_cap :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && header_split_mode && m_out_data[`ABD_FLAG_WINDOW_CAP]);

  cover_split_q_cap :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && header_split_mode && m_out_data[`ABD_FLAG_Q_CAP]);

  cover_split_lane_error :
  cover property (@(posedge clk) disable iff (rst)
      m_out_sof && header_split_mode &&
      (m_out_data[`ABD_FLAG_CRC] || m_out_data[`ABD_FLAG_HEADER] || m_out_data[`ABD_FLAG_ALIGN]));

  cover_core_reset_in_split_mode :
  cover property (@(posedge clk) unp_valid && unp_split_mode ##1 rst);

  cover_apb_reset_in_split_mode :
  cover property (@(posedge clk) disable iff (rst) unp_valid && unp_split_mode && !presetn);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind abd_ctp abd_ctp_split_checker u_abd_ctp_split_checker (.*);
