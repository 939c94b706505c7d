module abd_hst_checker #(
    parameter int RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter int TOTAL_COPIES = 1,
    parameter int CONTROL_COPIES = 1,
    parameter int TOTALS_WIDTH = RECORDS_PER_CYCLE * (`ABD_ENERGY_WIDTH + 5)
) (
    input logic                                              clk,
    input logic                                              rst,
    input logic                                              s_unp_valid,
    input logic [15:0]                                       s_unp_seq,
    input logic                                              s_unp_tc,
    input logic                                              s_unp_tc_end,
    input logic [6:0]                                        s_unp_open_row,
    input logic [6:0]                                        s_unp_open_next,
    input logic [5:0]                                        s_unp_pair,
    input logic [RECORDS_PER_CYCLE-1:0]                      s_unp_cell_valid,
    input logic [RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0]      s_unp_cell,
    input logic                                              cfg_valid,
    input logic                                              cfg_hit,
    input logic                                              message_valid,
    input logic                                              message_start,
    input logic                                              message_tc_end,
    input logic [15:0]                                       message_seq,
    input logic                                              message_epoch,
    input logic                                              input_open_reg,
    input logic                                              start_held_reg,
    input logic                                              engine_draining,
    input logic                                              event_start,
    input logic [15:0]                                       event_seq_reg,
    input logic                                              event_epoch_reg,
    input logic [6:0]                                        touched_end_reg,
    input logic                                              accumulate,
    input logic [1:0]                                        rows_touched,
    input logic [6:0]                                        pair_row,
    input logic                                              engine_active_reg,
    input logic                                              engine_end,
    input logic [6:0]                                        closed_reg,
    input logic [6:0]                                        next_row_reg,
    input logic [6:0]                                        taken_end,
    input logic [1:0]                                        low_slot,
    input logic [1:0]                                        high_slot,
    input logic [2:0]                                        slot_taken,
    input logic [CONTROL_COPIES-1:0]                         accumulate_copy,
    input logic [CONTROL_COPIES*2-1:0]                       low_slot_copy,
    input logic [CONTROL_COPIES*2-1:0]                       high_slot_copy,
    input logic [CONTROL_COPIES*3-1:0]                       slot_taken_copy,
    input logic [TOTAL_COPIES*TOTALS_WIDTH-1:0]              merged_total,
    input logic [1:0]                                        write_lane_valid,
    input logic                                              store_half_reg,
    input logic [1:0]                                        store_half_copy,
    input logic [1:0]                                        read_lane_valid_reg,
    input logic [6:0]                                        read_row_reg,
    input logic [1:0]                                        write_enable,
    input logic [11:0]                                       write_address,
    input logic [1:0]                                        read_enable,
    input logic [11:0]                                       read_address,
    input logic                                              m_hst_valid,
    input logic [15:0]                                       m_hst_seq,
    input logic [1:0]                                        m_hst_row_valid,
    input logic [7:0]                                        m_hst_row,
    input logic                                              m_hst_event_end
);

  localparam int S = `ABD_SEED_DELAY;
  localparam int SED_LATENCY = 3;  // smoothed row to seeds at the sed output
  localparam int CELLS = RECORDS_PER_CYCLE;

  wire tc_cycle = s_unp_valid && s_unp_tc;

  // INPUT CONTRACT
  no_x_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !$isunknown({s_unp_valid, m_hst_valid, m_hst_event_end, engine_active_reg}));

  pair_in_window :
  assert property (@(posedge clk) disable iff (rst)
    tc_cycle |-> s_unp_pair == s_unp_open_row[5:0] || s_unp_pair == s_unp_open_row[5:0] + 6'd1);

  at_most_two_rows_close :
  assert property (@(posedge clk) disable iff (rst)
    tc_cycle && !s_unp_tc_end |-> s_unp_open_next >= s_unp_open_row &&
        s_unp_open_next <= s_unp_open_row + 7'd2);

  trailer_after_tc_end :
  assert property (@(posedge clk) disable iff (rst)
    s_unp_valid && s_unp_tc_end |=> !tc_cycle ##1 !tc_cycle);

  generate
    for (genvar slot = 0; slot < CELLS; slot++) begin : g_cell
      wire [5:0] row = s_unp_cell[slot*`ABD_CELL_WIDTH+:6];

      cell_in_pair :
      assert property (@(posedge clk) disable iff (rst)
        tc_cycle && s_unp_cell_valid[slot] |-> row == s_unp_pair || row == s_unp_pair + 6'd1);
    end
  endgenerate

  cfg_answer_next_cycle :
  assert property (@(posedge clk) disable iff (rst) cfg_hit |-> $past(cfg_valid));

  // ROW ENGINE PROGRESS
  engine_keeps_up :
  assert property (@(posedge clk) disable iff (rst)
    engine_active_reg && closed_reg != 7'd64 |-> closed_reg - next_row_reg <= 7'd2);

  engine_flush_in_three_cycles :
  assert property (@(posedge clk) disable iff (rst)
    engine_active_reg && closed_reg == 7'd64 |-> ##[0:2] (engine_end || !engine_active_reg));

  // ACCUMULATOR OWNERSHIP
  // Three consecutive rows starting at the engine's next row own the three accumulators, so a
  // row never lands in an accumulator still holding an untaken row, and the next event starts
  // only when the engine has let go of the previous one.
  wire [6:0] owner_base = event_start ? 7'd0 : taken_end;

  pair_rows_owned :
  assert property (@(posedge clk) disable iff (rst)
    accumulate && |rows_touched |-> pair_row >= owner_base &&
        pair_row + {6'd0, rows_touched[1]} <= owner_base + 7'd2);

  pair_rows_in_different_accumulators :
  assert property (@(posedge clk) disable iff (rst) message_valid |-> low_slot != high_slot);

  no_cells_without_owner :
  assert property (@(posedge clk) disable iff (rst) message_valid && |rows_touched |-> accumulate);

  // Every group of scatter slices acts on its own register copy of the slot controls, loaded from
  // the row engine's next state
  slot_control_copy_matches_engine :
  assert property (@(posedge clk) disable iff (rst)
    accumulate == accumulate_copy[0] && slot_taken == slot_taken_copy[0+:3] &&
        (!accumulate || (low_slot == low_slot_copy[0+:2] &&
                         high_slot == high_slot_copy[0+:2])));

  generate
    for (genvar copy = 1; copy < CONTROL_COPIES; copy++) begin : g_control_copy
      slot_control_copy_matches_first :
      assert property (@(posedge clk) disable iff (rst)
        accumulate_copy[copy] == accumulate_copy[0] &&
            low_slot_copy[copy*2+:2] == low_slot_copy[0+:2] &&
            high_slot_copy[copy*2+:2] == high_slot_copy[0+:2] &&
            slot_taken_copy[copy*3+:3] == slot_taken_copy[0+:3]);
    end
  endgenerate

  // EVENT HANDOVER
  // An event starts when the engine is idle or on the cycle of its last take, whose rows lie past
  // the touched rows, so the live rows of two events never share an accumulator. A first message
  // that finds the engine still taking rows can only be the TC end of an event with T_max = 0,
  // which carries no cell. Its start is held for one cycle, and no message arrives meanwhile.
  event_handover :
  assert property (@(posedge clk) disable iff (rst)
    event_start |-> !engine_active_reg || engine_end);

  handover_past_touched_rows :
  assert property (@(posedge clk) disable iff (rst)
    event_start && engine_active_reg |-> next_row_reg >= touched_end_reg);

  closed_input_closes_rows :
  assert property (@(posedge clk) disable iff (rst)
    engine_active_reg && !input_open_reg |-> closed_reg == 7'd64);

  draining_until_engine_end :
  assert property (@(posedge clk) disable iff (rst)
    !input_open_reg |-> engine_draining == (engine_active_reg && !engine_end));

  wire start_meets_engine = message_start && engine_active_reg && !engine_end;

  start_held_only_without_rows :
  assert property (@(posedge clk) disable iff (rst)
    start_meets_engine |-> message_tc_end && rows_touched == 2'b00 && !start_held_reg);

  held_start_taken_next_cycle :
  assert property (@(posedge clk) disable iff (rst)
    start_meets_engine |=> start_held_reg && event_start && !message_valid);

  no_message_while_held :
  assert property (@(posedge clk) disable iff (rst) start_held_reg |-> !message_valid);

  // The event taken is the one of the latest first message
  logic [15:0] requested_seq;
  logic requested_epoch;

  always @(posedge clk) begin
    if (message_start) begin
      requested_seq <= message_seq;
      requested_epoch <= message_epoch;
    end
  end

  event_of_first_message :
  assert property (@(posedge clk) disable iff (rst)
    event_start |=> event_seq_reg == $past(message_start ? message_seq : requested_seq) &&
        event_epoch_reg == $past(message_start ? message_epoch : requested_epoch));

  // Counted for the unit testbench, which needs the held start to have happened
  int held_starts;

  always @(posedge clk) begin
    if (rst) held_starts <= 0;
    else if (start_meets_engine) held_starts <= held_starts + 1;
  end

  // MERGED TOTAL COPIES
  // Each group of scatter slices reads its own register copy of the merged totals
  generate
    for (genvar copy = 1; copy < TOTAL_COPIES; copy++) begin : g_total_copy
      total_copy_matches_first :
      assert property (@(posedge clk) disable iff (rst)
        merged_total[copy*TOTALS_WIDTH+:TOTALS_WIDTH] == merged_total[0+:TOTALS_WIDTH]);
    end
  endgenerate

  // HISTOGRAM STORE PORTS
  // Each bank is one 1R1W macro array, so a bank takes at most one write and one read per cycle.
  // The requests are counted here from the row lanes, independently of the bank select.
  function automatic int bank_requests(input logic [1:0] lane_valid, input logic [6:0] lower_row,
                                       input int parity);
    int count;
    count = 0;
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_valid[lane] && (int'(lower_row) + lane) % 2 == parity) count++;
    end
    return count;
  endfunction

  generate
    for (genvar parity = 0; parity < 2; parity++) begin : g_bank
      wire [1:0] write_requests = 2'(bank_requests(write_lane_valid, next_row_reg, parity));
      wire [1:0] read_requests = 2'(bank_requests(read_lane_valid_reg, read_row_reg, parity));

      one_write_per_bank :
      assert property (@(posedge clk) disable iff (rst) write_requests <= 2'd1);

      one_read_per_bank :
      assert property (@(posedge clk) disable iff (rst) read_requests <= 2'd1);

      write_port_matches_requests :
      assert property (@(posedge clk) disable iff (rst)
        write_enable[parity] == (write_requests != 2'd0));

      read_port_matches_requests :
      assert property (@(posedge clk) disable iff (rst)
        read_enable[parity] == (read_requests != 2'd0));

      // The bank's registered read address stands for the half and the row of its read lane
      wire [4:0] bank_read_row = 5'((read_row_reg[5:0] + 6'(read_row_reg[0] != parity[0])) >> 1);

      read_address_matches_read_row :
      assert property (@(posedge clk) disable iff (rst)
        1'b1 |=> read_address[parity*6+:6] == {$past(store_half_reg), bank_read_row});
    end
  endgenerate

  // Each bank writes with its own register copy of the event half
  store_half_copies_match :
  assert property (@(posedge clk) disable iff (rst) store_half_copy == {2{store_half_reg}});

  rows_written_in_store_range :
  assert property (@(posedge clk) disable iff (rst)
    write_lane_valid[0] |-> next_row_reg < 7'd64);

  read_follows_write_by_one_cycle :
  assert property (@(posedge clk) disable iff (rst)
    |write_lane_valid |=> read_lane_valid_reg == $past(write_lane_valid) &&
        read_row_reg == $past(next_row_reg));

  // STORE CONTENTS
  // Every row written must be read before it is written again, and a read must never meet the
  // write of its own row, because the store returns the old word then.
  bit pending[2][2][32];  // [half][bank][address]
  int written_cycle[2][2][32];
  int store_cycle;

  initial forever begin
    @(posedge clk);
    if (rst) begin
      foreach (pending[half, bank, address]) pending[half][bank][address] = 1'b0;
      store_cycle = 0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        int half;
        int address;
        if (read_enable[bank]) begin
          half = int'(read_address[bank*6+5]);
          address = int'(read_address[bank*6+:5]);
          store_read_of_written_row :
          assert (pending[half][bank][address] && written_cycle[half][bank][address] < store_cycle)
          else $error("store half %0d bank %0d address %0d read before its write", half, bank,
                      address);
          pending[half][bank][address] = 1'b0;
        end
      end
      for (int bank = 0; bank < 2; bank++) begin
        int half;
        int address;
        if (write_enable[bank]) begin
          half = int'(write_address[bank*6+5]);
          address = int'(write_address[bank*6+:5]);
          store_write_of_read_row :
          assert (!pending[half][bank][address])
          else $error("store half %0d bank %0d address %0d written again before its read", half,
                      bank, address);
          pending[half][bank][address] = 1'b1;
          written_cycle[half][bank][address] = store_cycle;
        end
      end
      store_cycle++;
    end
  end

  // Only the row fields of the cells are checked here
  wire unused_cells = &{1'b0, s_unp_cell};

  // OUTPUT
  row_lanes_in_order :
  assert property (@(posedge clk) disable iff (rst) m_hst_valid |-> m_hst_row_valid != 2'b10);

  end_is_a_message :
  assert property (@(posedge clk) disable iff (rst) m_hst_event_end |-> m_hst_valid);

  // HISTOGRAM SHARE OF THE SEED DEADLINE
  // Raw row x closing on cycle k needs smoothed row x-1 at the hst output by cycle
  // k + S - 1 - SED_LATENCY; the TC end needs the event end by then.
  typedef struct {
    int cycle;
    int seq;
    int rows;
    bit at_end;
  } deadline_t;

  deadline_t deadlines[$];
  int presented[int];
  bit ended[int];
  int cycle;

  initial forever begin
    @(posedge clk);
    if (rst) begin
      deadlines.delete();
      cycle = 0;
    end else begin
      if (s_unp_valid && (s_unp_tc_end || (s_unp_tc && s_unp_open_next > s_unp_open_row)))
        deadlines.push_back('{cycle, int'(s_unp_seq), int'(s_unp_open_next) - 1, s_unp_tc_end});

      if (m_hst_valid) begin
        presented[int'(m_hst_seq)] = int'($signed(m_hst_row)) + int'(m_hst_row_valid[0]) +
            int'(m_hst_row_valid[1]);
        if (m_hst_event_end) ended[int'(m_hst_seq)] = 1'b1;
      end

      for (int index = deadlines.size() - 1; index >= 0; index--) begin
        deadline_t item;
        bit done;
        item = deadlines[index];
        done = ended.exists(item.seq) || (!item.at_end && item.rows <= 0) ||
            (!item.at_end && presented.exists(item.seq) && presented[item.seq] >= item.rows);
        if (done) begin
          deadlines.delete(index);
        end else if (cycle >= item.cycle + S - 1 - SED_LATENCY) begin
          smoothed_row_deadline :
          assert (0)
          else $error("event %h: smoothed rows below %0d not presented %0d cycles after closing",
                      item.seq, item.rows, S - 1 - SED_LATENCY);
          deadlines.delete(index);
        end
      end
      cycle = cycle + 1;
    end
  end

  // COVER POINTS
  cover_event_handover :
  cover property (@(posedge clk) disable iff (rst) event_start && engine_active_reg);

  cover_start_held :
  cover property (@(posedge clk) disable iff (rst) start_meets_engine);

endmodule

module abd_hst_smooth_checker #(
    parameter int ROW_COPIES = 1
) (
    input logic                                              clk,
    input logic                                              rst,
    input logic [2*`ABD_HALF_WIDTH_WIDTH-1:0]                s_next_half_width,
    input logic                                              next_lane0_inside,
    input logic                                              next_lane1_inside,
    input logic [2*ROW_COPIES*`ABD_HALF_WIDTH_WIDTH-1:0]     half_width_copy,
    input logic [2*ROW_COPIES-1:0]                           row_inside_copy
);

  localparam int WIDTH = `ABD_HALF_WIDTH_WIDTH;

  wire [1:0] next_inside = {next_lane1_inside, next_lane0_inside};

  // Every group of bin slices of a lane acts on its own register copy of the row controls, which
  // are looked up one cycle ahead
  generate
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      row_control_copy_matches_lookup :
      assert property (@(posedge clk) disable iff (rst)
        1'b1 |=> half_width_copy[lane*ROW_COPIES*WIDTH+:WIDTH] ==
            $past(s_next_half_width[lane*WIDTH+:WIDTH]) &&
            row_inside_copy[lane*ROW_COPIES] == $past(next_inside[lane]));

      for (genvar copy = 1; copy < ROW_COPIES; copy++) begin : g_copy
        localparam int INDEX = lane * ROW_COPIES + copy;

        row_control_copy_matches_first :
        assert property (@(posedge clk) disable iff (rst)
          half_width_copy[INDEX*WIDTH+:WIDTH] ==
              half_width_copy[lane*ROW_COPIES*WIDTH+:WIDTH] &&
              row_inside_copy[INDEX] == row_inside_copy[lane*ROW_COPIES]);
      end
    end
  endgenerate

endmodule

bind abd_hst abd_hst_checker #(
    .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
    .TOTAL_COPIES(TOTAL_COPIES),
    .CONTROL_COPIES(CONTROL_COPIES),
    .TOTALS_WIDTH(TOTALS_WIDTH)
) u_abd_hst_checker (
    .clk(clk),
    .rst(rst),
    .s_unp_valid(s_unp_valid),
    .s_unp_seq(s_unp_seq),
    .s_unp_tc(s_unp_tc),
    .s_unp_tc_end(s_unp_tc_end),
    .s_unp_open_row(s_unp_open_row),
    .s_unp_open_next(s_unp_open_next),
    .s_unp_pair(s_unp_pair),
    .s_unp_cell_valid(s_unp_cell_valid),
    .s_unp_cell(s_unp_cell),
    .cfg_valid(cfg_valid),
    .cfg_hit(cfg_hit),
    .message_valid(u_engine.message_valid),
    .message_start(u_engine.message_start),
    .message_tc_end(u_engine.message_tc_end),
    .message_seq(u_engine.message_seq),
    .message_epoch(u_engine.message_epoch),
    .input_open_reg(u_engine.input_open_reg),
    .start_held_reg(u_engine.start_held_reg),
    .engine_draining(u_engine.engine_draining),
    .event_start(u_engine.event_start),
    .event_seq_reg(u_engine.event_seq_reg),
    .event_epoch_reg(u_engine.event_epoch_reg),
    .touched_end_reg(u_engine.touched_end_reg),
    .accumulate(u_engine.accumulate),
    .rows_touched(u_engine.rows_touched),
    .pair_row(u_engine.pair_row),
    .engine_active_reg(u_engine.engine_active_reg),
    .engine_end(u_engine.engine_end),
    .closed_reg(u_engine.closed_reg),
    .next_row_reg(u_engine.next_row_reg),
    .taken_end(u_engine.taken_end),
    .low_slot(u_engine.low_slot),
    .high_slot(u_engine.high_slot),
    .slot_taken(u_engine.slot_taken),
    .accumulate_copy(accumulate_copy),
    .low_slot_copy(low_slot_copy),
    .high_slot_copy(high_slot_copy),
    .slot_taken_copy(slot_taken_copy),
    .merged_total(merged_total),
    .write_lane_valid(u_engine.write_lane_valid),
    .store_half_reg(u_engine.store_half_reg),
    .store_half_copy(u_engine.store_half_copy),
    .read_lane_valid_reg(u_engine.read_lane_valid_reg),
    .read_row_reg(u_engine.read_row_reg),
    .write_enable(u_engine.write_enable),
    .write_address(u_engine.write_address),
    .read_enable(u_engine.read_enable),
    .read_address(u_engine.read_address),
    .m_hst_valid(m_hst_valid),
    .m_hst_seq(m_hst_seq),
    .m_hst_row_valid(m_hst_row_valid),
    .m_hst_row(m_hst_row),
    .m_hst_event_end(m_hst_event_end)
);

bind abd_hst_smooth_window abd_hst_smooth_checker #(
    .ROW_COPIES(ROW_COPIES)
) u_abd_hst_smooth_checker (
    .clk(clk),
    .rst(rst),
    .s_next_half_width(s_next_half_width),
    .next_lane0_inside(next_lane0_inside),
    .next_lane1_inside(next_lane1_inside),
    .half_width_copy(m_half_width_copy),
    .row_inside_copy(m_row_inside_copy)
);

// Reset for the RAM wrapper checkers
bind abd_hst_engine abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
