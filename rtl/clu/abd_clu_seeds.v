// Seed tables and row prefix tables of two events, and the 32-seed window of a released word.
`include "abd_ctp_defs.vh"

module abd_clu_seeds #(
    parameter SEED_WINDOW = `ABD_SEED_WINDOW,
    parameter SEEDS_MAX = `ABD_SEEDS_MAX,
    parameter ROWS = `ABD_ROWS
) (
    input  wire                                          clk,
    input  wire                                          rst,
    input  wire                                          s_sed_valid,
    input  wire [                    `ABD_SEQ_WIDTH-1:0] s_sed_seq,
    input  wire [                       SEED_WINDOW-1:0] s_sed_seed_valid,
    input  wire [   SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] s_sed_seed_pos,
    input  wire [SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] s_sed_seed_weight,
    input  wire [                                   7:0] s_sed_first_id,
    input  wire                                          lookup_slot,
    input  wire [                    `ABD_SEQ_WIDTH-1:0] lookup_seq,
    input  wire [                    `ABD_ROW_WIDTH-1:0] lookup_pair,
    input  wire [                                   6:0] lookup_floor,
    output reg  [                                   7:0] closed_count_reg,
    output wire [                                  15:0] slot_count,
    output reg  [                `ABD_SEED_ID_WIDTH-1:0] window_base_reg,
    output reg  [                       SEED_WINDOW-1:0] window_seed_valid_reg,
    output reg  [   SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] window_seed_pos_reg,
    output reg  [SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] window_seed_weight_reg
);

  localparam WINDOW = SEED_WINDOW;
  localparam POS_WIDTH = `ABD_SEED_POS_WIDTH;
  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam ENTRY_WIDTH = WEIGHT_WIDTH + POS_WIDTH;  // weight above the position
  localparam ID_WIDTH = $clog2(SEEDS_MAX);
  localparam SEEDS = SEEDS_MAX;
  localparam ROW_INDEX_WIDTH = $clog2(ROWS);
  localparam SLOTS = 2;
  localparam COUNT_WIDTH = 8;
  localparam LANE_WIDTH = $clog2(WINDOW);
  localparam [ID_WIDTH-LANE_WIDTH-1:0] BLOCK_STEP = 1;
  localparam [`ABD_ROW_WIDTH-1:0] REACH = 3;  // seed rows c-3 to c+4 cover a word of rows c, c+1
  localparam [6:0] CLOSE_MARGIN = 7'd3;  // a floor above the seed row plus this closes a cluster

  // SED CAPTURE
  reg                           sed_valid_reg;
  reg [     `ABD_SEQ_WIDTH-1:0] sed_seq_reg;
  reg [             WINDOW-1:0] seed_valid_reg;
  reg [   WINDOW*POS_WIDTH-1:0] seed_pos_reg;
  reg [WINDOW*WEIGHT_WIDTH-1:0] seed_weight_reg;
  reg [                    7:0] first_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      sed_valid_reg <= 1'b0;
    end else begin
      sed_valid_reg <= s_sed_valid;
    end
  end

  always @(posedge clk) begin
    if (s_sed_valid) begin
      sed_seq_reg <= s_sed_seq;
      seed_valid_reg <= s_sed_seed_valid;
      seed_pos_reg <= s_sed_seed_pos;
      seed_weight_reg <= s_sed_seed_weight;
      first_id_reg <= s_sed_first_id;
    end
  end

  // TABLE STATE
  reg table_active_reg[0:SLOTS-1];
  reg table_active_next[0:SLOTS-1];
  reg [`ABD_SEQ_WIDTH-1:0] table_seq_reg[0:SLOTS-1];
  reg [`ABD_SEQ_WIDTH-1:0] table_seq_next[0:SLOTS-1];
  reg [COUNT_WIDTH-1:0] count_reg[0:SLOTS-1];
  reg [COUNT_WIDTH-1:0] count_next[0:SLOTS-1];
  // Positions and weights are kept apart so that neither table passes the flow's memory limit
  reg [POS_WIDTH-1:0] seed_table_reg[0:SLOTS*SEEDS-1];
  reg [WEIGHT_WIDTH-1:0] weight_table_reg[0:SLOTS*SEEDS-1];
  reg [ROWS-1:0] prefix_set_reg[0:SLOTS-1];
  reg [ROWS-1:0] prefix_set_next[0:SLOTS-1];
  reg [ID_WIDTH-1:0] prefix_id_reg[0:SLOTS*ROWS-1];  // first ID at or above the row

  wire sed_slot = sed_seq_reg[0];
  wire                        restart = sed_valid_reg &&
      (!table_active_reg[sed_slot] || table_seq_reg[sed_slot] != sed_seq_reg);

  // SEED COUNT
  // The valid mask is a prefix, so its population count is its thermometer code in binary: bit b is
  // the parity of every 2^b-th mask bit.
  reg [LANE_WIDTH:0] seed_count;

  always @* begin : seed_count_encode
    integer lane;
    integer level;

    for (level = 0; level <= LANE_WIDTH; level = level + 1) begin
      seed_count[level] = 1'b0;
      for (lane = (1 << level) - 1; lane < WINDOW; lane = lane + (1 << level)) begin
        seed_count[level] = seed_count[level] ^ seed_valid_reg[lane];
      end
    end
  end

  // SEED TABLE WRITE
  // Seed i has ID first + i, so it lands in lane (first + i) mod W of block (first + i) / W, for a
  // window of W seeds.
  reg [ WINDOW*ENTRY_WIDTH-1:0] seed_entry;
  reg [ WINDOW*ENTRY_WIDTH-1:0] rotated_entry;
  reg [             WINDOW-1:0] rotated_valid;
  reg [ID_WIDTH-LANE_WIDTH-1:0] lane_block    [0:WINDOW-1];
  reg [        SLOTS*SEEDS-1:0] table_write;

  always @* begin : seed_rotate
    integer lane;
    integer level;

    for (lane = 0; lane < WINDOW; lane = lane + 1) begin
      seed_entry[lane*ENTRY_WIDTH+:ENTRY_WIDTH] = {
        seed_weight_reg[lane*WEIGHT_WIDTH+:WEIGHT_WIDTH], seed_pos_reg[lane*POS_WIDTH+:POS_WIDTH]
      };
    end
    rotated_entry = seed_entry;
    rotated_valid = seed_valid_reg;
    for (level = 0; level < LANE_WIDTH; level = level + 1) begin
      if (first_id_reg[level]) begin
        rotated_entry = (rotated_entry << ((1 << level) * ENTRY_WIDTH)) |
            (rotated_entry >> ((WINDOW - (1 << level)) * ENTRY_WIDTH));
        rotated_valid = (rotated_valid << (1 << level)) | (rotated_valid >> (WINDOW - (1 << level)));
      end
    end
  end

  always @* begin : table_write_decode
    integer lane;
    integer entry;

    for (lane = 0; lane < WINDOW; lane = lane + 1) begin
      lane_block[lane] = first_id_reg[ID_WIDTH-1:LANE_WIDTH] +
          (lane[LANE_WIDTH-1:0] < first_id_reg[LANE_WIDTH-1:0] ? BLOCK_STEP :
           {(ID_WIDTH - LANE_WIDTH) {1'b0}});
    end
    for (entry = 0; entry < SLOTS * SEEDS; entry = entry + 1) begin
      table_write[entry] = sed_valid_reg && sed_slot == entry[ID_WIDTH] &&
          rotated_valid[entry%WINDOW] &&
          lane_block[entry%WINDOW] == entry[ID_WIDTH-1:LANE_WIDTH];
    end
  end

  always @(posedge clk) begin : table_write_register
    integer entry;

    for (entry = 0; entry < SLOTS * SEEDS; entry = entry + 1) begin
      if (table_write[entry]) begin
        {weight_table_reg[entry], seed_table_reg[entry]} <=
            rotated_entry[(entry%WINDOW)*ENTRY_WIDTH+:ENTRY_WIDTH];
      end
    end
  end

  // PREFIX TABLE WRITE
  // Rows are nondecreasing over the valid prefix, so the seeds at or above a row form one run and the
  // first of them carries the row's first ID.
  reg  [     POS_WIDTH-1:0] seed_word;
  reg  [`ABD_ROW_WIDTH-1:0] seed_row    [0:WINDOW-1];
  wire [          ROWS-1:0] row_found;
  wire [      ID_WIDTH-1:0] row_first_id[  0:ROWS-1];

  always @* begin : seed_row_extract
    integer seed;

    for (seed = 0; seed < WINDOW; seed = seed + 1) begin
      seed_word = seed_pos_reg[seed*POS_WIDTH+:POS_WIDTH];
      seed_row[seed] = seed_word[`ABD_SEED_ROW];
    end
  end

  genvar row_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_prefix_row
      localparam [`ABD_ROW_WIDTH-1:0] ROW = row_index;

      reg  [    WINDOW-1:0] at_or_above;
      wire [    WINDOW-1:0] first_above = at_or_above & ~{at_or_above[WINDOW-2:0], 1'b0};
      reg  [LANE_WIDTH-1:0] first_lane;

      always @* begin : run_mark
        integer lane_index;

        for (lane_index = 0; lane_index < WINDOW; lane_index = lane_index + 1) begin
          at_or_above[lane_index] = seed_valid_reg[lane_index] &&
              (row_index == 0 || seed_row[lane_index] >= ROW);
        end
      end

      always @* begin : run_start
        integer lane_index;

        first_lane = {LANE_WIDTH{1'b0}};
        for (lane_index = 0; lane_index < WINDOW; lane_index = lane_index + 1) begin
          if (first_above[lane_index]) first_lane = first_lane | lane_index[LANE_WIDTH-1:0];
        end
      end

      assign row_found[row_index] = |at_or_above;
      assign row_first_id[row_index] = first_id_reg[ID_WIDTH-1:0] +
          {{(ID_WIDTH - LANE_WIDTH) {1'b0}}, first_lane};
    end
  endgenerate

  always @* begin : slot_update
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      table_active_next[slot] = table_active_reg[slot];
      table_seq_next[slot] = table_seq_reg[slot];
      count_next[slot] = count_reg[slot];
      prefix_set_next[slot] = prefix_set_reg[slot];
      if (sed_valid_reg && sed_slot == slot[0]) begin
        if (restart) begin
          table_active_next[slot] = 1'b1;
          table_seq_next[slot] = sed_seq_reg;
          count_next[slot] = {COUNT_WIDTH{1'b0}};
          prefix_set_next[slot] = {ROWS{1'b0}};
        end
        if (seed_valid_reg[0]) begin
          count_next[slot] = first_id_reg + {{(COUNT_WIDTH - LANE_WIDTH - 1) {1'b0}}, seed_count};
        end
        prefix_set_next[slot] = prefix_set_next[slot] | row_found;
      end
    end
  end

  always @(posedge clk) begin : slot_register
    integer slot;

    if (rst) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        table_active_reg[slot] <= 1'b0;
        count_reg[slot] <= {COUNT_WIDTH{1'b0}};
        prefix_set_reg[slot] <= {ROWS{1'b0}};
      end
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        table_active_reg[slot] <= table_active_next[slot];
        count_reg[slot] <= count_next[slot];
        prefix_set_reg[slot] <= prefix_set_next[slot];
      end
    end
  end

  always @(posedge clk) begin : prefix_register
    integer slot;
    integer row;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      table_seq_reg[slot] <= table_seq_next[slot];
      for (row = 0; row < ROWS; row = row + 1) begin
        if (sed_valid_reg && sed_slot == slot[0] && row_found[row] &&
            (restart || !prefix_set_reg[slot][row])) begin
          prefix_id_reg[slot*ROWS+row] <= row_first_id[row];
        end
      end
    end
  end

  // WINDOW BASE
  // An unset prefix entry means no seed at or above the row has arrived, so the base is the count.
  wire [`ABD_ROW_WIDTH-1:0] lookup_row = lookup_pair >= REACH ? lookup_pair - REACH :
      {`ABD_ROW_WIDTH{1'b0}};
  wire lookup_match = table_active_reg[lookup_slot] && table_seq_reg[lookup_slot] == lookup_seq;
  wire [COUNT_WIDTH-1:0] lookup_count = count_reg[lookup_slot];
  // Rows past a reduced table never arrive, so the index drops the upper row bits
  wire [ROW_INDEX_WIDTH-1:0] lookup_index = lookup_row[ROW_INDEX_WIDTH-1:0];
  wire unused_row_bits = &{1'b0, lookup_row};
  wire [COUNT_WIDTH-1:0] lookup_base = prefix_set_reg[lookup_slot][lookup_index] ?
      {{(COUNT_WIDTH - ID_WIDTH) {1'b0}}, prefix_id_reg[{lookup_slot, lookup_index}]} :
      lookup_count;

  // CLOSED SEEDS
  // Seeds below row f - 3 are closed by a released word of floor f. They are final by the release,
  // so the first ID of that row counts them.
  wire [6:0] closed_row = lookup_floor >= CLOSE_MARGIN ? lookup_floor - CLOSE_MARGIN : 7'd0;
  wire [ROW_INDEX_WIDTH-1:0] closed_index = closed_row[ROW_INDEX_WIDTH-1:0];
  wire unused_closed_bits = &{1'b0, closed_row};
  wire [COUNT_WIDTH-1:0] closed_base = prefix_set_reg[lookup_slot][closed_index] ?
      {{(COUNT_WIDTH - ID_WIDTH) {1'b0}}, prefix_id_reg[{lookup_slot, closed_index}]} :
      lookup_count;

  always @(posedge clk) begin
    closed_count_reg <= lookup_match ? closed_base : {COUNT_WIDTH{1'b0}};
  end

  assign slot_count = {count_reg[1], count_reg[0]};

  // The count is subtracted a stage later, so the word RAM output only meets the table read here
  reg base_slot_reg;
  reg base_match_reg;
  reg [COUNT_WIDTH-1:0] base_reg;
  reg [COUNT_WIDTH-1:0] base_count_reg;

  always @(posedge clk) begin
    base_slot_reg <= lookup_slot;
    base_match_reg <= lookup_match;
    base_reg <= lookup_base;
    base_count_reg <= lookup_count;
  end

  wire [COUNT_WIDTH-1:0] available = base_match_reg ? base_count_reg - base_reg :
      {COUNT_WIDTH{1'b0}};

  // WINDOW READ
  reg [SEEDS*ENTRY_WIDTH-1:0] window_table;
  reg [WINDOW-1:0] window_seed_valid;
  reg [WINDOW*POS_WIDTH-1:0] window_seed_pos;
  reg [WINDOW*WEIGHT_WIDTH-1:0] window_seed_weight;
  reg [ENTRY_WIDTH-1:0] window_entry;

  always @* begin : window_rotate
    integer entry;
    integer level;

    for (entry = 0; entry < SEEDS; entry = entry + 1) begin
      window_table[entry*ENTRY_WIDTH+:ENTRY_WIDTH] = {
        weight_table_reg[{base_slot_reg, entry[ID_WIDTH-1:0]}],
        seed_table_reg[{base_slot_reg, entry[ID_WIDTH-1:0]}]
      };
    end
    for (level = 0; level < ID_WIDTH; level = level + 1) begin
      if (base_reg[level]) begin
        window_table = (window_table >> ((1 << level) * ENTRY_WIDTH)) |
            (window_table << ((SEEDS - (1 << level)) * ENTRY_WIDTH));
      end
    end
    for (entry = 0; entry < WINDOW; entry = entry + 1) begin
      window_entry = window_table[entry*ENTRY_WIDTH+:ENTRY_WIDTH];
      window_seed_pos[entry*POS_WIDTH+:POS_WIDTH] = window_entry[POS_WIDTH-1:0];
      window_seed_weight[entry*WEIGHT_WIDTH+:WEIGHT_WIDTH] = window_entry[ENTRY_WIDTH-1:POS_WIDTH];
    end
  end

  always @* begin : window_valid_decode
    integer lane;

    for (lane = 0; lane < WINDOW; lane = lane + 1) begin
      window_seed_valid[lane] = lane[COUNT_WIDTH-1:0] < available;
    end
  end

  always @(posedge clk) begin
    window_base_reg <= base_reg[`ABD_SEED_ID_WIDTH-1:0];
    window_seed_valid_reg <= window_seed_valid;
    window_seed_pos_reg <= window_seed_pos;
    window_seed_weight_reg <= window_seed_weight;
  end

endmodule
