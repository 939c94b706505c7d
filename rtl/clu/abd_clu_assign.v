// Nearest qualifying seed of each of 32 cells among a window of 32 seeds.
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
    output reg  [               RECORDS_PER_CYCLE-1:0] match_found,
    output reg  [   RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] match_index
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam SEEDS = SEED_WINDOW;
  localparam KEY_WIDTH = 6;  // miss bit above the squared distance
  localparam [KEY_WIDTH-1:0] KEY_MISS = {KEY_WIDTH{1'b1}};
  localparam DIFFERENCE_WIDTH = `ABD_PHI_WIDTH + 1;  // row and phi differences alike

  // Stage outputs: half the seeds per cell after the first level, 4 after the middle levels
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

  // DISTANCE AND FIRST LEVEL
  reg [POSITION_WIDTH-1:0] cell_word;
  reg [`ABD_SEED_POS_WIDTH-1:0] seed_word;
  reg [DIFFERENCE_WIDTH-1:0] drow;
  reg [DIFFERENCE_WIDTH-1:0] dphi;
  reg [KEY_WIDTH-2:0] distance;
  reg [`ABD_R2_WIDTH-1:0] radius;
  reg [KEY_WIDTH-1:0] key[0:SEEDS-1];
  reg [KEY_WIDTH-1:0] wide_key[0:CELLS*WIDE-1];
  reg wide_index[0:CELLS*WIDE-1];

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
      // The higher index wins only when strictly nearer, so a tie keeps the lower ID at every level
      for (n = 0; n < WIDE; n = n + 1) begin
        wide_key[c*WIDE+n]   = key[2*n+1] < key[2*n] ? key[2*n+1] : key[2*n];
        wide_index[c*WIDE+n] = key[2*n+1] < key[2*n];
      end
    end
  end

  reg [KEY_WIDTH-1:0] wide_key_reg[0:CELLS*WIDE-1];
  reg wide_index_reg[0:CELLS*WIDE-1];

  always @(posedge clk) begin : wide_register
    integer n;

    for (n = 0; n < CELLS * WIDE; n = n + 1) begin
      wide_key_reg[n]   <= wide_key[n];
      wide_index_reg[n] <= wide_index[n];
    end
  end

  // MIDDLE LEVELS
  // Each group is reduced in place, pair by pair, so the lower position wins a tie as before.
  reg [KEY_WIDTH-1:0] group_key[0:GROUP-1];
  reg [NARROW_INDEX_WIDTH-1:0] group_index[0:GROUP-1];
  reg [KEY_WIDTH-1:0] narrow_key[0:CELLS*NARROW-1];
  reg [NARROW_INDEX_WIDTH-1:0] narrow_index[0:CELLS*NARROW-1];

  always @* begin : middle_levels
    integer c;
    integer n;
    integer g;
    integer span;

    for (c = 0; c < CELLS; c = c + 1) begin
      for (n = 0; n < NARROW; n = n + 1) begin
        for (g = 0; g < GROUP; g = g + 1) begin
          group_key[g]   = wide_key_reg[c*WIDE+n*GROUP+g];
          group_index[g] = {g[GROUP_WIDTH-1:0], wide_index_reg[c*WIDE+n*GROUP+g]};
        end
        for (span = GROUP / 2; span >= 1; span = span / 2) begin
          for (g = 0; g < span; g = g + 1) begin
            if (group_key[2*g+1] < group_key[2*g]) begin
              group_key[g]   = group_key[2*g+1];
              group_index[g] = group_index[2*g+1];
            end else begin
              group_key[g]   = group_key[2*g];
              group_index[g] = group_index[2*g];
            end
          end
        end
        narrow_key[c*NARROW+n]   = group_key[0];
        narrow_index[c*NARROW+n] = group_index[0];
      end
    end
  end

  reg [KEY_WIDTH-1:0] narrow_key_reg[0:CELLS*NARROW-1];
  reg [NARROW_INDEX_WIDTH-1:0] narrow_index_reg[0:CELLS*NARROW-1];

  always @(posedge clk) begin : narrow_register
    integer n;

    for (n = 0; n < CELLS * NARROW; n = n + 1) begin
      narrow_key_reg[n]   <= narrow_key[n];
      narrow_index_reg[n] <= narrow_index[n];
    end
  end

  // LAST TWO LEVELS
  reg [KEY_WIDTH-1:0] half_key[0:1];
  reg [NARROW_INDEX_WIDTH:0] half_index[0:1];
  reg [KEY_WIDTH-1:0] best_key;

  always @* begin : last_levels
    integer c;
    integer s;

    for (c = 0; c < CELLS; c = c + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        if (narrow_key_reg[c*NARROW+2*s+1] < narrow_key_reg[c*NARROW+2*s]) begin
          half_key[s]   = narrow_key_reg[c*NARROW+2*s+1];
          half_index[s] = {1'b1, narrow_index_reg[c*NARROW+2*s+1]};
        end else begin
          half_key[s]   = narrow_key_reg[c*NARROW+2*s];
          half_index[s] = {1'b0, narrow_index_reg[c*NARROW+2*s]};
        end
      end
      if (half_key[1] < half_key[0]) begin
        best_key = half_key[1];
        match_index[c*INDEX_WIDTH+:INDEX_WIDTH] = {1'b1, half_index[1]};
      end else begin
        best_key = half_key[0];
        match_index[c*INDEX_WIDTH+:INDEX_WIDTH] = {1'b0, half_index[0]};
      end
      match_found[c] = !best_key[KEY_WIDTH-1];
    end
  end

endmodule
