module abd_twr_checker (
    input logic                                                    clk,
    input logic                                                    rst,
    input logic                                                    s_unp_valid,
    input logic [`ABD_RECORDS_PER_CYCLE-1:0]                       s_unp_tower_valid,
    input logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOWER_INDEX_WIDTH-1:0] s_unp_tower_index,
    input logic                                                    open_reg,
    input logic                                                    open_half,
    input logic                                                    event_close,
    input logic                                                    drain_reg,
    input logic                                                    drain_half_reg,
    input logic                                                    read_valid_reg,
    input logic                                                    read_half_reg,
    input logic                                                    m_twr_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                               m_twr_seq,
    input logic [`ABD_TOWER_ROW_WIDTH-1:0]                         m_twr_row,
    input logic [`ABD_TOWER_NONZERO_WIDTH-1:0]                     m_twr_nonzero,
    input logic                                                    m_twr_saturated,
    input logic                                                    m_twr_event_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]                               m_twr_event_seq,
    input logic [`ABD_FLAG_WIDTH-1:0]                              m_twr_event_flags
);

  localparam int SLOTS = `ABD_RECORDS_PER_CYCLE;
  localparam int INDEX_WIDTH = `ABD_TOWER_INDEX_WIDTH;

  // INPUT CONTRACT
  // Lane t mod 16 and slot (t div 16) mod 2 put tower t in slot 2 * (t mod 16) + (t div 16) mod 2
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    wire [4:0] index = s_unp_tower_index[INDEX_WIDTH*slot+:5];

    partial_in_its_slot :
    assert property (@(posedge clk) disable iff (rst)
        s_unp_valid && s_unp_tower_valid[slot] |-> {index[3:0], index[4]} == 5'(slot));
  end

  // BANKS
  // The partials of one cycle land in as many banks (tower mod 64) as there are partials
  logic [63:0] banks_hit;
  int          partials;

  always_comb begin
    banks_hit = '0;
    partials  = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (s_unp_valid && s_unp_tower_valid[slot]) begin
        banks_hit[s_unp_tower_index[INDEX_WIDTH*slot+:6]] = 1'b1;
        partials++;
      end
    end
  end

  partials_in_distinct_banks :
  assert property (@(posedge clk) disable iff (rst) $countones(banks_hit) == partials);

  // HALVES
  // The drain of one event and the fill of the next never share a half
  drain_and_fill_in_other_halves :
  assert property (@(posedge clk) disable iff (rst)
      drain_reg && open_reg |-> drain_half_reg != open_half);

  clear_and_fill_in_other_halves :
  assert property (@(posedge clk) disable iff (rst)
      read_valid_reg && open_reg |-> read_half_reg != open_half);

  drain_done_before_next_close :
  assert property (@(posedge clk) disable iff (rst) event_close |-> !drain_reg && !read_valid_reg);

  // TOWER ROWS
  rows_in_order :
  assert property (@(posedge clk) disable iff (rst)
      m_twr_valid && m_twr_row != '0 |->
      $past(m_twr_valid) && $past(m_twr_row) + 1'b1 == m_twr_row && $past(m_twr_seq) == m_twr_seq);

  rows_without_gaps :
  assert property (@(posedge clk) disable iff (rst)
      m_twr_valid && m_twr_row != '1 |=> m_twr_valid);

  nonzero_within_towers :
  assert property (@(posedge clk) disable iff (rst) m_twr_nonzero <= `ABD_TOWERS);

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
      m_twr_valid && m_twr_row == '1 && m_twr_nonzero == `ABD_TOWERS);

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

bind abd_twr abd_twr_checker u_checker (
    .open_half(open_seq_reg[0]),
    .*
);

bind abd_twr_slot abd_twr_slot_checker u_checker (.*);
