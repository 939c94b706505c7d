// Pairing check of the time lanes and the timed state of each lane group.
`include "abd_ctp_defs.vh"

module abd_unp_time #(
    parameter LANES = `ABD_LANES
) (
    input                                  clk,
    input                                  rst,
    input                                  s_valid,
    input                                  s_first,
    input      [                      1:0] s_index,        // packet word index mod 4
    input                                  s_time_mode,
    input      [LANES*`ABD_LANE_WIDTH-1:0] s_data,
    input      [                LANES-1:0] s_lane_usable,
    input      [                LANES-1:0] s_lane_tc,
    input      [                LANES-1:0] s_usable,       // stage 1, after the vote mask
    output reg [                LANES-1:0] m_time_lanes,
    output     [              LANES/4-1:0] m_fail,         // stage 1, first failure of the event
    output reg [              LANES/4-1:0] m_timed         // stage 2
);

  localparam GROUPS = LANES / 4;
  localparam TIME_BASE = 3 * GROUPS;
  localparam LANE_WIDTH = `ABD_LANE_WIDTH;
  localparam CHECK_LOW = `ABD_TOA_FIELDS * `ABD_TOA_WIDTH;  // index and fold above the ToA fields

  // PARITY FOLD AND INDEX, STAGE 0
  reg     [    GROUPS-1:0] index_ok;
  reg     [    GROUPS-1:0] fold_ok;
  reg     [    GROUPS-1:0] time_lane;
  reg     [           1:0] fold;
  reg     [           3:0] check_bits;
  reg     [LANE_WIDTH-1:0] record_word;
  integer                  group;
  integer                  member;
  integer                  bit_index;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      check_bits = s_data[LANE_WIDTH*(TIME_BASE+group)+CHECK_LOW+:4];
      fold = 2'b00;
      for (member = 0; member < 3; member = member + 1) begin
        record_word = s_data[LANE_WIDTH*(3*group+member)+:LANE_WIDTH];
        for (bit_index = 0; bit_index < LANE_WIDTH; bit_index = bit_index + 2)
        fold = fold ^ record_word[bit_index+:2];
      end
      index_ok[group] = check_bits[1:0] == s_index;
      fold_ok[group] = check_bits[3:2] == fold;
      time_lane[group] = s_valid && s_time_mode && s_lane_usable[TIME_BASE+group] &&
                         s_lane_tc[TIME_BASE+group];
    end
    m_time_lanes = s_time_mode ? {{GROUPS{1'b1}}, {TIME_BASE{1'b0}}} : {LANES{1'b0}};
  end

  // CHECK, STAGE 1
  reg     [GROUPS-1:0] index_ok1_reg;
  reg     [GROUPS-1:0] fold_ok1_reg;
  reg     [GROUPS-1:0] time_lane1_reg;
  reg                  first1_reg;
  reg     [GROUPS-1:0] failed_reg;
  reg     [GROUPS-1:0] fold_on;
  reg     [GROUPS-1:0] check_fail;
  reg     [GROUPS-1:0] failed_before;
  reg     [GROUPS-1:0] failed_next;
  integer              fold_group;

  always @(posedge clk) begin
    index_ok1_reg <= index_ok;
    fold_ok1_reg  <= fold_ok;
  end

  always @(posedge clk) begin
    if (rst) begin
      time_lane1_reg <= {GROUPS{1'b0}};
      first1_reg     <= 1'b0;
    end else begin
      time_lane1_reg <= time_lane;
      first1_reg     <= s_valid && s_first;
    end
  end

  // A record lane that is not usable stops the fold check without failing it
  always @* begin
    for (fold_group = 0; fold_group < GROUPS; fold_group = fold_group + 1)
    fold_on[fold_group] = &s_usable[3*fold_group+:3];
    check_fail = time_lane1_reg & (~index_ok1_reg | fold_on & ~fold_ok1_reg);
    failed_before = first1_reg ? {GROUPS{1'b0}} : failed_reg;
    failed_next = failed_before | check_fail;
  end

  always @(posedge clk) begin
    if (rst) begin
      failed_reg <= {GROUPS{1'b0}};
      m_timed    <= {GROUPS{1'b0}};
    end else begin
      failed_reg <= failed_next;
      m_timed    <= time_lane1_reg & ~failed_next;
    end
  end

  assign m_fail = check_fail & ~failed_before;

endmodule
