// Row vote of the unpacker, with record acceptance, tower lane checks and lane masking.
`include "abd_ctp_defs.vh"

module abd_unp_vote #(
    parameter LANES  = `ABD_LANES,
    parameter LAYERS = `ABD_LAYERS
) (
    input                                  clk,
    input                                  rst,
    input                                  s_valid,
    input                                  s_first,
    input      [`ABD_WORD_INDEX_WIDTH-1:0] s_word,
    input      [`ABD_WORD_INDEX_WIDTH-1:0] s_tc_max,
    input      [LANES*`ABD_LANE_WIDTH-1:0] s_data,
    input      [                LANES-1:0] s_lane_usable,
    input      [                LANES-1:0] s_lane_tc,
    input      [                LANES-1:0] s_lane_tower,
    input      [                LANES-1:0] s_time_lanes,
    input      [                      6:0] s_rows,
    input      [       `ABD_PHI_WIDTH-1:0] s_phi_bins,
    output reg [                LANES-1:0] m_misaligned,
    output reg                             m_tc,
    output reg                             m_tc_end,
    output reg [                      6:0] m_open_row,
    output reg [                      6:0] m_open_next,
    output reg [       `ABD_ROW_WIDTH-1:0] m_pair,
    output reg [              2*LANES-1:0] m_cell_valid,
    output reg [              2*LANES-1:0] m_tower_valid,
    output reg [              2*LANES-1:0] m_drop,
    output reg [                LANES-1:0] m_usable
);

  localparam SLOTS = 2 * LANES;
  localparam LANE_WIDTH = $clog2(LANES);
  localparam VOTE_WIDTH = $clog2(LANES + 1);
  localparam COUNT_WIDTH = 3;
  localparam [`ABD_LAYER_WIDTH-1:0] LAYER_END = LAYERS[`ABD_LAYER_WIDTH-1:0];
  localparam [6:0] ROW_CLOSED = 7'd64;
  localparam [COUNT_WIDTH-1:0] LAST_AGREED = `ABD_DISAGREE_LIMIT - 1;

  function [VOTE_WIDTH-1:0] count_ones;
    input [LANES-1:0] bits;
    integer i;
    begin
      count_ones = {VOTE_WIDTH{1'b0}};
      for (i = 0; i < LANES; i = i + 1)
      count_ones = count_ones + {{(VOTE_WIDTH - 1) {1'b0}}, bits[i]};
    end
  endfunction

  // STATE
  reg  [                       6:0] open_reg;
  reg  [                       6:0] open_next;
  reg  [ `ABD_WORD_INDEX_WIDTH-1:0] tc_max_reg;
  reg  [ `ABD_WORD_INDEX_WIDTH-1:0] tc_max_next;
  reg  [                 LANES-1:0] mask_reg;
  reg  [                 LANES-1:0] mask_next;
  reg  [     LANES*COUNT_WIDTH-1:0] disagree_reg;
  reg  [     LANES*COUNT_WIDTH-1:0] disagree_next;

  // VOTE
  reg  [                       6:0] open_row;
  reg  [                       6:0] open_plus1;
  reg  [                       6:0] open_plus2;
  reg  [                 LANES-1:0] mask_now;
  reg  [                 LANES-1:0] tc_lanes;
  reg  [                 LANES-1:0] vote_lanes;
  reg  [                 LANES-1:0] tower_lanes;
  reg  [                 LANES-1:0] has_low;
  reg  [                 LANES-1:0] has_high;
  reg  [                 LANES-1:0] reach_plus1;
  reg  [                 LANES-1:0] reach_plus2;
  reg  [                 SLOTS-1:0] in_low_pair;
  reg  [                 SLOTS-1:0] in_high_pair;
  reg  [                 SLOTS-1:0] checks_ok;
  reg  [                 SLOTS-1:0] nonzero;
  reg  [                 SLOTS-1:0] tower_present;
  reg  [                 SLOTS-1:0] tower_home;
  reg  [            VOTE_WIDTH-1:0] voters;
  reg                               high_pair;
  reg                               pass_plus1;
  reg                               pass_plus2;
  reg                               tc;
  reg                               tc_end;

  // ACCEPTANCE
  reg  [                 SLOTS-1:0] accepted;
  reg  [                 SLOTS-1:0] cell_valid;
  reg  [                 SLOTS-1:0] tower_valid;
  reg  [                 SLOTS-1:0] drop;
  reg  [                 LANES-1:0] disagree;
  reg  [                 LANES-1:0] misaligned;

  reg  [                      31:0] record;
  reg  [               7*SLOTS-1:0] slot_rows;
  reg  [`ABD_TOWER_INDEX_WIDTH-1:0] tower_index;
  wire                              first = s_valid && s_first;

  // RECORD COMPARES
  always @* begin : record_compares
    integer k;
    integer lane;

    open_row = first ? 7'd0 : open_reg;
    open_plus1 = open_row + 7'd1;
    open_plus2 = open_row + 7'd2;
    mask_now = first ? {LANES{1'b0}} : mask_reg;
    tc_lanes = {LANES{s_valid}} & s_lane_usable & s_lane_tc & ~mask_now;
    vote_lanes = tc_lanes & ~s_time_lanes;
    tower_lanes = {LANES{s_valid}} & s_lane_usable & s_lane_tower & ~mask_now;

    for (k = 0; k < SLOTS; k = k + 1) begin
      record = s_data[32*k+:32];
      slot_rows[7*k+:7] = {1'b0, record[`ABD_TC_ROW_RANGE]};
      in_low_pair[k] = (slot_rows[7*k+:7] == open_row) || (slot_rows[7*k+:7] == open_plus1);
      in_high_pair[k] = (slot_rows[7*k+:7] == open_plus1) || (slot_rows[7*k+:7] == open_plus2);
      nonzero[k] = record[`ABD_TC_ENERGY_RANGE] != {`ABD_RAW_ENERGY_WIDTH{1'b0}};
      checks_ok[k] = nonzero[k] && (record[`ABD_TC_LAYER_RANGE] < LAYER_END) &&
                     (slot_rows[7*k+:7] < s_rows) && (record[`ABD_TC_PHI_RANGE] < s_phi_bins);
      tower_present[k] = record[`ABD_TW_VALID_BIT];
      // Tower t belongs to lane t mod LANES and slot (t div LANES) mod 2, which is slot index
      // {t[3:0], t[4]} at 16 lanes
      tower_index = record[`ABD_TW_INDEX_RANGE];
      tower_home[k] = {tower_index[LANE_WIDTH-1:0], tower_index[LANE_WIDTH]} == k[LANE_WIDTH:0];
    end

    // Slot 1 alone carries the close votes, because it holds the higher row of a sorted lane
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      has_low[lane] = vote_lanes[lane] &&
                      (slot_rows[14*lane+:7] == open_row || slot_rows[14*lane+7+:7] == open_row);
      has_high[lane] = vote_lanes[lane] &&
                       (slot_rows[14*lane+:7] == open_plus2 || slot_rows[14*lane+7+:7] == open_plus2);
      reach_plus1[lane] = vote_lanes[lane] && (slot_rows[14*lane+7+:7] >= open_plus1);
      reach_plus2[lane] = vote_lanes[lane] && (slot_rows[14*lane+7+:7] >= open_plus2);
    end
  end

  // MAJORITY AND PAIR
  always @* begin
    voters = count_ones(vote_lanes);
    high_pair = count_ones(has_high) > count_ones(has_low);
    pass_plus1 = {count_ones(reach_plus1), 1'b0} > {1'b0, voters};
    pass_plus2 = {count_ones(reach_plus2), 1'b0} > {1'b0, voters};
    // A time lane inside its TC section makes a TC cycle without voting
    tc = |tc_lanes;
    tc_max_next = first ? s_tc_max : tc_max_reg;
    tc_end = s_valid && (s_word == tc_max_next);

    if (tc_end) open_next = ROW_CLOSED;
    else if (first) open_next = 7'd0;
    else if (pass_plus2) open_next = open_plus2;
    else if (pass_plus1) open_next = open_plus1;
    else open_next = open_row;
  end

  // ACCEPTANCE AND DISAGREEMENT
  always @* begin : acceptance
    integer k;
    integer lane;

    for (k = 0; k < SLOTS; k = k + 1) begin
      accepted[k] = vote_lanes[k/2] && (high_pair ? in_high_pair[k] : in_low_pair[k]);
      cell_valid[k] = accepted[k] && checks_ok[k];
      tower_valid[k] = tower_lanes[k/2] && tower_present[k] && tower_home[k];
      drop[k] = vote_lanes[k/2] && !(accepted[k] && (checks_ok[k] || !nonzero[k])) ||
                tower_lanes[k/2] && tower_present[k] && !tower_home[k];
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      disagree[lane] = vote_lanes[lane] && !(accepted[2*lane] && accepted[2*lane+1]);
      misaligned[lane] = disagree[lane] &&
                         (disagree_reg[COUNT_WIDTH*lane+:COUNT_WIDTH] == LAST_AGREED);
      disagree_next[COUNT_WIDTH*lane+:COUNT_WIDTH] =
          first ? {COUNT_WIDTH{1'b0}} :
          disagree_reg[COUNT_WIDTH*lane+:COUNT_WIDTH] + {{COUNT_WIDTH - 1{1'b0}}, disagree[lane]};
    end

    mask_next = first ? {LANES{1'b0}} : mask_reg | misaligned;
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      open_reg      <= ROW_CLOSED;
      tc_max_reg    <= {`ABD_WORD_INDEX_WIDTH{1'b0}};
      mask_reg      <= {LANES{1'b0}};
      disagree_reg  <= {LANES * COUNT_WIDTH{1'b0}};
      m_misaligned  <= {LANES{1'b0}};
      m_tc          <= 1'b0;
      m_tc_end      <= 1'b0;
      m_cell_valid  <= {SLOTS{1'b0}};
      m_tower_valid <= {SLOTS{1'b0}};
      m_drop        <= {SLOTS{1'b0}};
      m_usable      <= {LANES{1'b0}};
    end else begin
      open_reg      <= open_next;
      tc_max_reg    <= tc_max_next;
      mask_reg      <= mask_next;
      disagree_reg  <= disagree_next;
      m_misaligned  <= misaligned;
      m_tc          <= tc;
      m_tc_end      <= tc_end;
      m_cell_valid  <= cell_valid;
      m_tower_valid <= tower_valid;
      m_drop        <= drop;
      m_usable      <= {LANES{s_valid}} & s_lane_usable & ~mask_now;
    end
  end

  always @(posedge clk) begin
    m_open_row  <= open_row;
    m_open_next <= open_next;
    m_pair      <= high_pair ? open_plus1[5:0] : open_row[5:0];
  end

endmodule
