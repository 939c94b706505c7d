module abd_twr_checker #(
    parameter int SLOTS = `ABD_RECORDS_PER_CYCLE,
    parameter int ROWS  = `ABD_TOWER_ROWS
) (
    input logic                                                    clk,
    input logic                                                    rst,
    input logic                                                    s_unp_valid,
    input logic [SLOTS-1:0]                                        s_unp_tower_valid,
    input logic [SLOTS*$clog2(2*SLOTS*ROWS)-1:0]                   s_unp_tower_index,
    input logic                                                    open_reg,
    input logic                                                    open_half,
    input logic                                                    event_start,
    input logic                                                    event_close,
    input logic                                                    drain_reg,
    input logic                                                    drain_half_reg,
    input logic [$clog2(ROWS)-1:0]                                 drain_row_reg,
    input logic                                                    read_valid_reg,
    input logic [$clog2(ROWS)-1:0]                                 read_row_reg,
    input logic [SLOTS/8-1:0]                                      fill_half_copies,
    input logic [SLOTS/8-1:0]                                      drain_half_copies,
    input logic [SLOTS/8*$clog2(ROWS)-1:0]                         drain_row_copies,
    input logic [2*SLOTS/8-1:0]                                    clear_valid_copies,
    input logic [SLOTS/8*$clog2(ROWS)-1:0]                         clear_row_copies,
    input logic                                                    m_twr_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                               m_twr_seq,
    input logic [$clog2(ROWS)-1:0]                                 m_twr_row,
    input logic [`ABD_TOWER_NONZERO_WIDTH-1:0]                     m_twr_nonzero,
    input logic                                                    m_twr_saturated,
    input logic                                                    m_twr_event_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                               m_twr_event_seq,
    input logic [`ABD_FLAG_WIDTH-1:0]                              m_twr_event_flags
);

  localparam int BANKS = 2 * SLOTS;
  localparam logic [`ABD_TOWER_NONZERO_WIDTH-1:0] TOWERS = `ABD_TOWER_NONZERO_WIDTH'(BANKS * ROWS);
  localparam int SLOT_WIDTH = $clog2(SLOTS);
  localparam int INDEX_WIDTH = $clog2(TOWERS);
  localparam int COPIES = SLOTS / 8;
  localparam int ROW_WIDTH = $clog2(ROWS);

  // INPUT CONTRACT
  // Tower t sits in slot 2 * (t mod SLOTS/2) + (t div SLOTS/2) mod 2 (lane and record at full size)
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [SLOT_WIDTH-1:0] index = s_unp_tower_index[INDEX_WIDTH*slot+:SLOT_WIDTH];

    partial_in_its_slot :
    assert property (@(posedge clk) disable iff (rst)
        s_unp_valid && s_unp_tower_valid[slot] |->
        {index[SLOT_WIDTH-2:0], index[SLOT_WIDTH-1]} == SLOT_WIDTH'(slot));
  end

  // BANKS
  // The partials of one cycle land in as many banks (tower mod BANKS) as there are partials
  logic [BANKS-1:0] banks_hit;
  int          partials;

  always_comb begin
    banks_hit = '0;
    partials  = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (s_unp_valid && s_unp_tower_valid[slot]) begin
        banks_hit[s_unp_tower_index[INDEX_WIDTH*slot+:SLOT_WIDTH+1]] = 1'b1;
        partials++;
      end
    end
  end

  partials_in_distinct_banks :
  assert property (@(posedge clk) disable iff (rst) $countones(banks_hit) == partials);

  // HALVES
  logic read_half_reg;  // half of the row emptied in the read stage

  always_ff @(posedge clk) read_half_reg <= drain_half_reg;

  // The drain of one event and the fill of the next never share a half
  drain_and_fill_in_other_halves :
  assert property (@(posedge clk) disable iff (rst)
      drain_reg && open_reg |-> drain_half_reg != open_half);

  clear_and_fill_in_other_halves :
  assert property (@(posedge clk) disable iff (rst)
      read_valid_reg && open_reg |-> read_half_reg != open_half);

  drain_done_before_next_close :
  assert property (@(posedge clk) disable iff (rst) event_close |-> !drain_reg && !read_valid_reg);

  // SLOT COPIES
  // Every group copy of the slot controls equals the register it copies, and the clear strobes
  // follow the read stage. The half copies hold no reset, so they are compared from their first
  // load after a reset.
  logic fill_half_loaded_reg;
  logic drain_half_loaded_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      fill_half_loaded_reg  <= 1'b0;
      drain_half_loaded_reg <= 1'b0;
    end else begin
      if (event_start) fill_half_loaded_reg <= 1'b1;
      if (event_close) drain_half_loaded_reg <= 1'b1;
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    fill_half_copy_matches_open_seq :
    assert property (@(posedge clk) disable iff (rst)
        fill_half_loaded_reg |-> fill_half_copies[copy] == open_half);

    drain_half_copy_matches_drain_half :
    assert property (@(posedge clk) disable iff (rst)
        drain_half_loaded_reg |-> drain_half_copies[copy] == drain_half_reg);

    drain_row_copy_matches_drain_row :
    assert property (@(posedge clk) disable iff (rst)
        drain_row_copies[ROW_WIDTH*copy+:ROW_WIDTH] == drain_row_reg);

    clear_valid_copy_matches_read_stage :
    assert property (@(posedge clk) disable iff (rst)
        clear_valid_copies[2*copy+:2] ==
        {read_valid_reg && read_half_reg, read_valid_reg && !read_half_reg});

    clear_row_copy_matches_read_row :
    assert property (@(posedge clk) disable iff (rst)
        clear_row_copies[ROW_WIDTH*copy+:ROW_WIDTH] == read_row_reg);
  end

  // TOWER ROWS
  rows_in_order :
  assert property (@(posedge clk) disable iff (rst)
      m_twr_valid && m_twr_row != '0 |->
      $past(m_twr_valid) && $past(m_twr_row) + 1'b1 == m_twr_row && $past(m_twr_seq) == m_twr_seq);

  rows_without_gaps :
  assert property (@(posedge clk) disable iff (rst)
      m_twr_valid && m_twr_row != '1 |=> m_twr_valid);

  nonzero_within_towers :
  assert property (@(posedge clk) disable iff (rst) m_twr_nonzero <= TOWERS);

  only_the_tower_flag :
  assert property (@(posedge clk) disable iff (rst)
      m_twr_event_valid |-> (m_twr_event_flags & ~(`ABD_FLAG_WIDTH'(1) << `ABD_FLAG_TOWER)) == '0);

  quiet_between_rows :
  assert property (@(posedge clk) disable iff (rst)
      !m_twr_valid |-> m_twr_seq == '0 && m_twr_row == '0 && m_twr_nonzero == '0);

  quiet_between_events :
  assert property (@(posedge clk) disable iff (rst)
      !m_twr_event_valid |-> m_twr_event_seq == '0 && m_twr_event_flags == '0);

  reset_leaves_no_row :
  assert property (@(posedge clk) rst |=> !m_twr_valid && !m_twr_event_valid);

  // COVER POINTS
  cover_fifth_partial :
  cover property (@(posedge clk) disable iff (rst)
      m_twr_event_valid && m_twr_event_flags[`ABD_FLAG_TOWER]);

  cover_every_tower :
  cover property (@(posedge clk) disable iff (rst)
      m_twr_valid && m_twr_row == '1 && m_twr_nonzero == TOWERS);

  cover_saturated :
  cover property (@(posedge clk) disable iff (rst) m_twr_valid && m_twr_row == '1 && m_twr_saturated);

endmodule

module abd_twr_slot_checker (
    input logic       clk,
    input logic       rst,
    input logic [3:0] fill_read,
    input logic [3:0] drain_read,
    input logic [3:0] fill_write,
    input logic [3:0] clear_write,
    input logic       update_valid_reg,
    input logic [2:0] old_count,
    input logic       last_match
);

  // PORTS
  // Every bank has one read and one write port, each asked at most once per cycle
  one_read_per_bank :
  assert property (@(posedge clk) disable iff (rst) (fill_read & drain_read) == 4'd0);

  one_write_per_bank :
  assert property (@(posedge clk) disable iff (rst) (fill_write & clear_write) == 4'd0);

  one_fill_read_per_slot :
  assert property (@(posedge clk) disable iff (rst) $countones(fill_read) <= 1);

  count_within_limit :
  assert property (@(posedge clk) disable iff (rst)
      update_valid_reg |-> old_count <= `ABD_TOWER_PARTIALS_MAX);

  forwarded_update :
  cover property (@(posedge clk) disable iff (rst) update_valid_reg && last_match);

endmodule

bind abd_twr abd_twr_checker #(
    .SLOTS(SLOTS),
    .ROWS (ROWS)
) u_checker (
    .open_half(open_seq_reg[0]),
    .*
);

bind abd_twr_slot abd_twr_slot_checker u_checker (.*);

// Reset for the RAM wrapper checkers
bind abd_twr_slot abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
