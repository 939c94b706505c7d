// Two nearest qualifying seeds of each of 32 cells among a window of 32 seeds, with their weights.
`include "abd_ctp_defs.vh"

module abd_clu_assign #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter SEED_WINDOW = `ABD_SEED_WINDOW,
    parameter POSITION_WIDTH = 20,
    parameter INDEX_WIDTH = 5
) (
    input wire clk,
    input wire [RECORDS_PER_CYCLE*POSITION_WIDTH-1:0] cell_position,
    input wire [RECORDS_PER_CYCLE*`ABD_R2_WIDTH-1:0] cell_r2,
    input wire [SEED_WINDOW-1:0] seed_valid,
    input wire [SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] seed_pos,
    input wire [SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] seed_weight,  // two cycles after seed_pos
    input wire [`ABD_SPLIT_ATTEN_ENTRIES*`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_table,  // the same cycle
    output reg [RECORDS_PER_CYCLE-1:0] first_found_reg,
    output reg [RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] first_index_reg,
    output reg [RECORDS_PER_CYCLE*`ABD_SEED_WEIGHT_WIDTH-1:0] first_weight_reg,
    output reg [RECORDS_PER_CYCLE*`ABD_SPLIT_ATTEN_WIDTH-1:0] first_atten_reg,
    output reg [RECORDS_PER_CYCLE-1:0] second_found_reg,
    output reg [RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] second_index_reg,
    output reg [RECORDS_PER_CYCLE*`ABD_SEED_WEIGHT_WIDTH-1:0] second_weight_reg,
    output reg [RECORDS_PER_CYCLE*`ABD_SPLIT_ATTEN_WIDTH-1:0] second_atten_reg
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam SEEDS = SEED_WINDOW;
  localparam KEY_WIDTH = 6;  // miss bit above the squared distance
  localparam [KEY_WIDTH-1:0] KEY_MISS = {KEY_WIDTH{1'b1}};
  localparam DIFFERENCE_WIDTH = `ABD_PHI_WIDTH + 1;  // row and phi differences alike

  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam ATTEN_WIDTH = `ABD_SPLIT_ATTEN_WIDTH;
  localparam ATTEN_ENTRIES = `ABD_SPLIT_ATTEN_ENTRIES;
  localparam [KEY_WIDTH-2:0] DISTANCE_LAST = ATTEN_ENTRIES - 1;

  // A survivor is the nearest and the second nearest seed of its group, nearest in the upper half.
  // Each half holds the key, the weight and attenuation of the seed, and its index within the
  // group. Weight and attenuation are filled in for the last level only.
  localparam PAYLOAD_WIDTH = WEIGHT_WIDTH + ATTEN_WIDTH;
  localparam HALF_WIDTH = KEY_WIDTH + PAYLOAD_WIDTH + INDEX_WIDTH;
  localparam PAIR_WIDTH = 2 * HALF_WIDTH;
  localparam [PAYLOAD_WIDTH-1:0] NO_PAYLOAD = {PAYLOAD_WIDTH{1'b0}};

  // Stage outputs: pairs of seeds after the first level, 2 survivors after the middle levels
  localparam WIDE = SEEDS / 2;
  localparam NARROW = 2;
  localparam GROUP = WIDE / NARROW;  // first-level survivors per middle-level survivor
  localparam GROUP_WIDTH = $clog2(GROUP);
  localparam NARROW_INDEX_WIDTH = GROUP_WIDTH + 1;

  function [KEY_WIDTH-2:0] square;
    input [1:0] magnitude;
    begin
      case (magnitude)
        2'd0: square = 5'd0;
        2'd1: square = 5'd1;
        2'd2: square = 5'd4;
        default: square = 5'd9;
      endcase
    end
  endfunction

  // A difference lies in [-3, 3] when its upper bits are a sign extension, bar -4
  function near;
    input [DIFFERENCE_WIDTH-1:0] difference;
    begin
      near = difference[DIFFERENCE_WIDTH-1:2] == {(DIFFERENCE_WIDTH - 2) {1'b0}} ||
          (difference[DIFFERENCE_WIDTH-1:2] == {(DIFFERENCE_WIDTH - 2) {1'b1}} && difference[1:0] != 2'b00);
    end
  endfunction

  function [1:0] magnitude;
    input [DIFFERENCE_WIDTH-1:0] difference;
    begin
      magnitude = difference[DIFFERENCE_WIDTH-1] ? 2'd0 - difference[1:0] : difference[1:0];
    end
  endfunction

  // Merge of two survivors, every index of lower below every index of upper. The upper side wins
  // a comparison only when strictly nearer, so a tie keeps the lower ID in both places.
  function automatic [PAIR_WIDTH-1:0] merge;
    input [PAIR_WIDTH-1:0] lower;
    input [PAIR_WIDTH-1:0] upper;
    begin
      if (upper[PAIR_WIDTH-1-:KEY_WIDTH] < lower[PAIR_WIDTH-1-:KEY_WIDTH]) begin
        merge = {
          upper[PAIR_WIDTH-1-:HALF_WIDTH],
          upper[HALF_WIDTH-1-:KEY_WIDTH] < lower[PAIR_WIDTH-1-:KEY_WIDTH] ?
              upper[HALF_WIDTH-1:0] : lower[PAIR_WIDTH-1-:HALF_WIDTH]
        };
      end else begin
        merge = {
          lower[PAIR_WIDTH-1-:HALF_WIDTH],
          upper[PAIR_WIDTH-1-:KEY_WIDTH] < lower[HALF_WIDTH-1-:KEY_WIDTH] ?
              upper[PAIR_WIDTH-1-:HALF_WIDTH] : lower[HALF_WIDTH-1:0]
        };
      end
    end
  endfunction

  // DISTANCE AND FIRST LEVEL
  reg [POSITION_WIDTH-1:0] cell_word;
  reg [`ABD_SEED_POS_WIDTH-1:0] seed_word;
  reg [DIFFERENCE_WIDTH-1:0] drow;
  reg [DIFFERENCE_WIDTH-1:0] dphi;
  reg [KEY_WIDTH-2:0] distance;
  reg [`ABD_R2_WIDTH-1:0] radius;
  reg [KEY_WIDTH-1:0] key[0:SEEDS-1];
  reg [KEY_WIDTH-1:0] wide_first_key[0:CELLS*WIDE-1];
  reg [KEY_WIDTH-1:0] wide_second_key[0:CELLS*WIDE-1];
  reg wide_odd[0:CELLS*WIDE-1];  // the nearer of the two is the odd seed

  always @* begin : distance_level
    integer c;
    integer s;
    integer n;

    for (c = 0; c < CELLS; c = c + 1) begin
      cell_word = cell_position[c*POSITION_WIDTH+:POSITION_WIDTH];
      radius = cell_r2[c*`ABD_R2_WIDTH+:`ABD_R2_WIDTH];
      for (s = 0; s < SEEDS; s = s + 1) begin
        seed_word = seed_pos[s*`ABD_SEED_POS_WIDTH+:`ABD_SEED_POS_WIDTH];
        drow = {{(DIFFERENCE_WIDTH - `ABD_ROW_WIDTH) {1'b0}}, cell_word[`ABD_CELL_ROW]} -
            {{(DIFFERENCE_WIDTH - `ABD_ROW_WIDTH) {1'b0}}, seed_word[`ABD_SEED_ROW]};
        dphi = {1'b0, cell_word[`ABD_CELL_PHI]} - {1'b0, seed_word[`ABD_SEED_PHI]};
        distance = square(magnitude(drow)) + square(magnitude(dphi));
        if (seed_valid[s] && near(drow) && near(dphi) && distance <= radius) begin
          key[s] = {1'b0, distance};
        end else begin
          key[s] = KEY_MISS;
        end
      end
      for (n = 0; n < WIDE; n = n + 1) begin
        wide_odd[c*WIDE+n] = key[2*n+1] < key[2*n];
        wide_first_key[c*WIDE+n] = wide_odd[c*WIDE+n] ? key[2*n+1] : key[2*n];
        wide_second_key[c*WIDE+n] = wide_odd[c*WIDE+n] ? key[2*n] : key[2*n+1];
      end
    end
  end

  reg [KEY_WIDTH-1:0] wide_first_key_reg[0:CELLS*WIDE-1];
  reg [KEY_WIDTH-1:0] wide_second_key_reg[0:CELLS*WIDE-1];
  reg wide_odd_reg[0:CELLS*WIDE-1];

  always @(posedge clk) begin : wide_register
    integer n;

    for (n = 0; n < CELLS * WIDE; n = n + 1) begin
      wide_first_key_reg[n] <= wide_first_key[n];
      wide_second_key_reg[n] <= wide_second_key[n];
      wide_odd_reg[n] <= wide_odd[n];
    end
  end

  // MIDDLE LEVELS
  // Each group is reduced in place, pair by pair, with indices counted from the group's first seed.
  reg [PAIR_WIDTH-1:0] group_survivor[0:GROUP-1];
  reg [INDEX_WIDTH-1:0] group_base;
  reg [PAIR_WIDTH-1:0] narrow[0:CELLS*NARROW-1];

  always @* begin : middle_levels
    integer c;
    integer n;
    integer g;
    integer span;

    for (c = 0; c < CELLS; c = c + 1) begin
      for (n = 0; n < NARROW; n = n + 1) begin
        for (g = 0; g < GROUP; g = g + 1) begin
          group_base = 2 * g[INDEX_WIDTH-1:0];
          group_survivor[g] = {
            wide_first_key_reg[c*WIDE+n*GROUP+g],
            NO_PAYLOAD,
            group_base | {{(INDEX_WIDTH - 1) {1'b0}}, wide_odd_reg[c*WIDE+n*GROUP+g]},
            wide_second_key_reg[c*WIDE+n*GROUP+g],
            NO_PAYLOAD,
            group_base | {{(INDEX_WIDTH - 1) {1'b0}}, !wide_odd_reg[c*WIDE+n*GROUP+g]}
          };
        end
        for (span = GROUP / 2; span >= 1; span = span / 2) begin
          for (g = 0; g < span; g = g + 1) begin
            group_survivor[g] = merge(group_survivor[2*g], group_survivor[2*g+1]);
          end
        end
        narrow[c*NARROW+n] = group_survivor[0];
      end
    end
  end

  reg [KEY_WIDTH-1:0] narrow_first_key_reg[0:CELLS*NARROW-1];
  reg [KEY_WIDTH-1:0] narrow_second_key_reg[0:CELLS*NARROW-1];
  reg [NARROW_INDEX_WIDTH-1:0] narrow_first_index_reg[0:CELLS*NARROW-1];
  reg [NARROW_INDEX_WIDTH-1:0] narrow_second_index_reg[0:CELLS*NARROW-1];

  always @(posedge clk) begin : narrow_register
    integer n;

    for (n = 0; n < CELLS * NARROW; n = n + 1) begin
      narrow_first_key_reg[n] <= narrow[n][PAIR_WIDTH-1-:KEY_WIDTH];
      narrow_first_index_reg[n] <= narrow[n][HALF_WIDTH+:NARROW_INDEX_WIDTH];
      narrow_second_key_reg[n] <= narrow[n][HALF_WIDTH-1-:KEY_WIDTH];
      narrow_second_index_reg[n] <= narrow[n][NARROW_INDEX_WIDTH-1:0];
    end
  end

  // LAST LEVEL
  // The weights and attenuations of the four finalists are looked up beside the comparison, so
  // the merge hands them on with the two winners and no lookup follows the search.
  reg [KEY_WIDTH-1:0] finalist_key;
  reg [INDEX_WIDTH-1:0] finalist_index;
  reg [WEIGHT_WIDTH-1:0] finalist_weight;
  reg [ATTEN_WIDTH-1:0] finalist_atten;
  reg [HALF_WIDTH-1:0] finalist[0:2*NARROW-1];
  reg [PAIR_WIDTH-1:0] best[0:CELLS-1];

  always @* begin : last_level
    integer c;
    integer n;
    integer h;

    for (c = 0; c < CELLS; c = c + 1) begin
      for (n = 0; n < NARROW; n = n + 1) begin
        for (h = 0; h < 2; h = h + 1) begin
          finalist_key = h == 0 ? narrow_first_key_reg[c*NARROW+n] :
              narrow_second_key_reg[c*NARROW+n];
          finalist_index = n[INDEX_WIDTH-1:0] << NARROW_INDEX_WIDTH |
              {{(INDEX_WIDTH - NARROW_INDEX_WIDTH) {1'b0}}, h == 0 ?
              narrow_first_index_reg[c*NARROW+n] : narrow_second_index_reg[c*NARROW+n]};
          finalist_weight = seed_weight[finalist_index*WEIGHT_WIDTH+:WEIGHT_WIDTH];
          finalist_atten = {ATTEN_WIDTH{1'b0}};
          if (finalist_key[KEY_WIDTH-2:0] <= DISTANCE_LAST) begin
            finalist_atten = atten_table[finalist_key[KEY_WIDTH-2:0]*ATTEN_WIDTH+:ATTEN_WIDTH];
          end
          finalist[2*n+h] = {finalist_key, finalist_weight, finalist_atten, finalist_index};
        end
      end
      best[c] = merge({finalist[0], finalist[1]}, {finalist[2], finalist[3]});
    end
  end

  always @(posedge clk) begin : best_register
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      {first_found_reg[c], first_weight_reg[c*WEIGHT_WIDTH+:WEIGHT_WIDTH],
       first_atten_reg[c*ATTEN_WIDTH+:ATTEN_WIDTH], first_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH]} <=
          {
        !best[c][PAIR_WIDTH-1], best[c][HALF_WIDTH+:HALF_WIDTH-KEY_WIDTH]
      };
      {second_found_reg[c], second_weight_reg[c*WEIGHT_WIDTH+:WEIGHT_WIDTH],
       second_atten_reg[c*ATTEN_WIDTH+:ATTEN_WIDTH], second_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH]} <=
          {
        !best[c][HALF_WIDTH-1], best[c][0+:HALF_WIDTH-KEY_WIDTH]
      };
    end
  end

endmodule
