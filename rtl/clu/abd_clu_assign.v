// Two nearest qualifying seeds of each of 32 cells among a window of 32 seeds.
`include "abd_ctp_defs.vh"

module abd_clu_assign #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter SEED_WINDOW = `ABD_SEED_WINDOW,
    parameter POSITION_WIDTH = 20,
    parameter INDEX_WIDTH = 5
) (
    input  wire                                        clk,
    input  wire [RECORDS_PER_CYCLE*POSITION_WIDTH-1:0] cell_position,
    input  wire [ RECORDS_PER_CYCLE*`ABD_R2_WIDTH-1:0] cell_r2,
    input  wire [                     SEED_WINDOW-1:0] seed_valid,
    input  wire [ SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] seed_pos,
    output reg  [               RECORDS_PER_CYCLE-1:0] first_found_reg,
    output reg  [   RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] first_index_reg,
    output reg  [ RECORDS_PER_CYCLE*`ABD_R2_WIDTH-1:0] first_distance_reg,
    output reg  [               RECORDS_PER_CYCLE-1:0] second_found_reg,
    output reg  [   RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] second_index_reg,
    output reg  [ RECORDS_PER_CYCLE*`ABD_R2_WIDTH-1:0] second_distance_reg
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam SEEDS = SEED_WINDOW;
  localparam KEY_WIDTH = 6;  // miss bit above the squared distance
  localparam [KEY_WIDTH-1:0] KEY_MISS = {KEY_WIDTH{1'b1}};
  localparam DIFFERENCE_WIDTH = `ABD_PHI_WIDTH + 1;  // row and phi differences alike

  // A survivor is the nearest and the second nearest seed of its group, each as a key and an
  // index within the group, nearest in the upper half
  localparam HALF_WIDTH = KEY_WIDTH + INDEX_WIDTH;
  localparam PAIR_WIDTH = 2 * HALF_WIDTH;

  // Stage outputs: pairs of seeds after the first level, 4 survivors after the middle levels
  localparam WIDE = SEEDS / 2;
  localparam NARROW = 4;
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
  function [PAIR_WIDTH-1:0] merge;
    input [PAIR_WIDTH-1:0] lower;
    input [PAIR_WIDTH-1:0] upper;
    reg [HALF_WIDTH-1:0] lower_first;
    reg [HALF_WIDTH-1:0] lower_second;
    reg [HALF_WIDTH-1:0] upper_first;
    reg [HALF_WIDTH-1:0] upper_second;
    begin
      {lower_first, lower_second} = lower;
      {upper_first, upper_second} = upper;
      if (upper_first[HALF_WIDTH-1-:KEY_WIDTH] < lower_first[HALF_WIDTH-1-:KEY_WIDTH]) begin
        merge = {
          upper_first,
          upper_second[HALF_WIDTH-1-:KEY_WIDTH] < lower_first[HALF_WIDTH-1-:KEY_WIDTH] ?
              upper_second : lower_first
        };
      end else begin
        merge = {
          lower_first,
          upper_first[HALF_WIDTH-1-:KEY_WIDTH] < lower_second[HALF_WIDTH-1-:KEY_WIDTH] ?
              upper_first : lower_second
        };
      end
    end
  endfunction

  // Survivor of a group whose first part holds position part of the indices
  function [PAIR_WIDTH-1:0] place;
    input [PAIR_WIDTH-1:0] survivor;
    input [INDEX_WIDTH-1:0] offset;
    reg [HALF_WIDTH-1:0] first;
    reg [HALF_WIDTH-1:0] second;
    begin
      {first, second} = survivor;
      first[INDEX_WIDTH-1:0] = first[INDEX_WIDTH-1:0] | offset;
      second[INDEX_WIDTH-1:0] = second[INDEX_WIDTH-1:0] | offset;
      place = {first, second};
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
            group_base | {{(INDEX_WIDTH - 1) {1'b0}}, wide_odd_reg[c*WIDE+n*GROUP+g]},
            wide_second_key_reg[c*WIDE+n*GROUP+g],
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

  // LAST TWO LEVELS
  reg [PAIR_WIDTH-1:0] last_survivor[0:NARROW-1];
  reg [INDEX_WIDTH-1:0] narrow_base;
  reg [PAIR_WIDTH-1:0] best[0:CELLS-1];

  always @* begin : last_levels
    integer c;
    integer n;

    for (c = 0; c < CELLS; c = c + 1) begin
      for (n = 0; n < NARROW; n = n + 1) begin
        narrow_base = n[INDEX_WIDTH-1:0] << NARROW_INDEX_WIDTH;
        last_survivor[n] = place(
          {
            narrow_first_key_reg[c*NARROW+n],
            {(INDEX_WIDTH - NARROW_INDEX_WIDTH) {1'b0}},
            narrow_first_index_reg[c*NARROW+n],
            narrow_second_key_reg[c*NARROW+n],
            {(INDEX_WIDTH - NARROW_INDEX_WIDTH) {1'b0}},
            narrow_second_index_reg[c*NARROW+n]
          },
          narrow_base
        );
      end
      best[c] = merge(merge(last_survivor[0], last_survivor[1]),
                      merge(last_survivor[2], last_survivor[3]));
    end
  end

  always @(posedge clk) begin : best_register
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      first_found_reg[c] <= !best[c][PAIR_WIDTH-1];
      first_distance_reg[c*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] <= best[c][PAIR_WIDTH-2-:`ABD_R2_WIDTH];
      first_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH] <= best[c][HALF_WIDTH+:INDEX_WIDTH];
      second_found_reg[c] <= !best[c][HALF_WIDTH-1];
      second_distance_reg[c*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] <= best[c][HALF_WIDTH-2-:`ABD_R2_WIDTH];
      second_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH] <= best[c][INDEX_WIDTH-1:0];
    end
  end

endmodule
