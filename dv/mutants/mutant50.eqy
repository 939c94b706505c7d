# The wrapper holds the unit's vote and time checks as abd_unp connects them, and gives both the
# input contract of lnk that no lane is inside its TC or tower section on the header word.
[gold]
read_slang -I gold/rtl --top abd_unp_vote gold/rtl/unp/abd_unp_vote.v
read_slang -I gold/rtl --top abd_unp_time gold/rtl/unp/abd_unp_time.v
read_verilog -sv -I gold/rtl <<EOT
`include "abd_ctp_defs.vh"
module abd_unp_vote_contract (
  input clk,
  input rst,
  input s_valid,
  input s_first,
  input [`ABD_WORD_INDEX_WIDTH-1:0] s_word,
  input [`ABD_WORD_INDEX_WIDTH-1:0] s_tc_max,
  input [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_data,
  input [`ABD_LANES-1:0] s_lane_usable,
  input [`ABD_LANES-1:0] s_lane_tc,
  input [`ABD_LANES-1:0] s_lane_tower,
  input s_time_mode,
  input [6:0] s_rows,
  input [`ABD_PHI_WIDTH-1:0] s_phi_bins,
  output [`ABD_LANES-1:0] m_misaligned,
  output m_tc,
  output m_tc_end,
  output [6:0] m_open_row,
  output [6:0] m_open_next,
  output [`ABD_ROW_WIDTH-1:0] m_pair,
  output [2*`ABD_LANES-1:0] m_cell_valid,
  output [2*`ABD_LANES-1:0] m_tower_valid,
  output [2*`ABD_LANES-1:0] m_drop,
  output [`ABD_LANES-1:0] m_time_lanes,
  output [`ABD_LANES/4-1:0] m_fail,
  output [`ABD_LANES/4-1:0] m_timed
);
  wire [`ABD_LANES-1:0] outside_header = ~{`ABD_LANES{s_valid && s_first}};
  wire [`ABD_LANES-1:0] usable;
  abd_unp_time u_time (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_index(s_word[1:0]),
    .s_time_mode(s_time_mode),
    .s_data(s_data),
    .s_lane_usable(s_lane_usable),
    .s_lane_tc(s_lane_tc & outside_header),
    .s_usable(usable),
    .m_time_lanes(m_time_lanes),
    .m_fail(m_fail),
    .m_timed(m_timed)
  );
  abd_unp_vote u_vote (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_word(s_word),
    .s_tc_max(s_tc_max),
    .s_data(s_data),
    .s_lane_usable(s_lane_usable),
    .s_lane_tc(s_lane_tc & outside_header),
    .s_lane_tower(s_lane_tower & outside_header),
    .s_time_lanes(m_time_lanes),
    .s_rows(s_rows),
    .s_phi_bins(s_phi_bins),
    .m_misaligned(m_misaligned),
    .m_tc(m_tc),
    .m_tc_end(m_tc_end),
    .m_open_row(m_open_row),
    .m_open_next(m_open_next),
    .m_pair(m_pair),
    .m_cell_valid(m_cell_valid),
    .m_tower_valid(m_tower_valid),
    .m_drop(m_drop),
    .m_usable(usable)
  );
endmodule
EOT
prep -flatten -top abd_unp_vote_contract
memory_map

[gate]
read_slang -I gate/rtl --top abd_unp_vote gate/rtl/unp/abd_unp_vote.v
read_slang -I gate/rtl --top abd_unp_time gate/rtl/unp/abd_unp_time.v
read_verilog -sv -I gate/rtl <<EOT
`include "abd_ctp_defs.vh"
module abd_unp_vote_contract (
  input clk,
  input rst,
  input s_valid,
  input s_first,
  input [`ABD_WORD_INDEX_WIDTH-1:0] s_word,
  input [`ABD_WORD_INDEX_WIDTH-1:0] s_tc_max,
  input [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_data,
  input [`ABD_LANES-1:0] s_lane_usable,
  input [`ABD_LANES-1:0] s_lane_tc,
  input [`ABD_LANES-1:0] s_lane_tower,
  input s_time_mode,
  input [6:0] s_rows,
  input [`ABD_PHI_WIDTH-1:0] s_phi_bins,
  output [`ABD_LANES-1:0] m_misaligned,
  output m_tc,
  output m_tc_end,
  output [6:0] m_open_row,
  output [6:0] m_open_next,
  output [`ABD_ROW_WIDTH-1:0] m_pair,
  output [2*`ABD_LANES-1:0] m_cell_valid,
  output [2*`ABD_LANES-1:0] m_tower_valid,
  output [2*`ABD_LANES-1:0] m_drop,
  output [`ABD_LANES-1:0] m_time_lanes,
  output [`ABD_LANES/4-1:0] m_fail,
  output [`ABD_LANES/4-1:0] m_timed
);
  wire [`ABD_LANES-1:0] outside_header = ~{`ABD_LANES{s_valid && s_first}};
  wire [`ABD_LANES-1:0] usable;
  abd_unp_time u_time (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_index(s_word[1:0]),
    .s_time_mode(s_time_mode),
    .s_data(s_data),
    .s_lane_usable(s_lane_usable),
    .s_lane_tc(s_lane_tc & outside_header),
    .s_usable(usable),
    .m_time_lanes(m_time_lanes),
    .m_fail(m_fail),
    .m_timed(m_timed)
  );
  abd_unp_vote u_vote (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_word(s_word),
    .s_tc_max(s_tc_max),
    .s_data(s_data),
    .s_lane_usable(s_lane_usable),
    .s_lane_tc(s_lane_tc & outside_header),
    .s_lane_tower(s_lane_tower & outside_header),
    .s_time_lanes(m_time_lanes),
    .s_rows(s_rows),
    .s_phi_bins(s_phi_bins),
    .m_misaligned(m_misaligned),
    .m_tc(m_tc),
    .m_tc_end(m_tc_end),
    .m_open_row(m_open_row),
    .m_open_next(m_open_next),
    .m_pair(m_pair),
    .m_cell_valid(m_cell_valid),
    .m_tower_valid(m_tower_valid),
    .m_drop(m_drop),
    .m_usable(usable)
  );
endmodule
EOT
prep -flatten -top abd_unp_vote_contract
memory_map

# The usable lanes leave the vote only towards the time check, and the fault changes them only on
# the header word, whose registered time lane is clear. Both registers stay unmatched, together
# with the mask and the inputs that carry the contract, so each partition sees the header word.
[match *]
gold-nomatch u_vote.first
gold-nomatch u_vote.mask_now
gold-nomatch u_vote.s_lane_tc
gold-nomatch u_vote.s_lane_tower
gold-nomatch u_time.s_lane_tc
gold-nomatch u_time.time_lane
gold-nomatch u_time.time_lane1_reg
gold-nomatch outside_header
gold-nomatch usable
gold-nomatch u_vote.m_usable
gold-nomatch u_time.s_usable
gold-nomatch u_time.fold_on

[strategy sat]
use sat
depth 5
