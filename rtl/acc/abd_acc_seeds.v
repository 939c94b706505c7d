// Seed rows and counts of the events in the accumulator, one slot per tag, taken from the seed bus.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_seeds #(
    parameter LANES = `ABD_SEED_WINDOW
) (
    input wire clk,
    input wire rst,
    input wire s_sed_valid,
    input wire [`ABD_SEQ_WIDTH-1:0] s_sed_seq,
    input wire [LANES-1:0] s_sed_seed_valid,
    input wire [LANES*`ABD_SEED_POS_WIDTH-1:0] s_sed_seed_pos,
    input wire [7:0] s_sed_first_id,
    input wire s_sed_event_end,
    input wire [7:0] s_sed_seed_count,
    input wire s_sed_seed_cap,
    input wire s_sed_window_cap,
    input wire [`ABD_ACC_TAGS-1:0] release_tag,  // the close side is done with the event
    output wire [`ABD_ACC_TAGS-1:0] live,
    output wire [`ABD_ACC_TAGS*`ABD_SEQ_WIDTH-1:0] seq,
    output wire [`ABD_ACC_TAGS*8-1:0] known_count,  // IDs seen so far
    output wire [`ABD_ACC_TAGS-1:0] count_final,
    output wire [`ABD_ACC_TAGS*8-1:0] count,
    output wire [`ABD_ACC_TAGS-1:0] seed_cap,
    output wire [`ABD_ACC_TAGS-1:0] window_cap,
    input wire [2*`ABD_ACC_TAG_WIDTH-3:0] read_tag_high,  // tag bits above the half, per half
    input wire read_half,
    input wire [`ABD_SEED_ID_WIDTH-1:0] read_id,
    output wire [`ABD_ROW_WIDTH-1:0] read_row
);

  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam TAG_WIDTH = `ABD_ACC_TAG_WIDTH;
  localparam TAGS = `ABD_ACC_TAGS;
  localparam LANE_BITS = $clog2(LANES);
  localparam BLOCKS = `ABD_SEEDS_MAX / LANES;  // IDs of one column per event
  localparam BLOCK_BITS = $clog2(BLOCKS);
  localparam ROWS_PER_COLUMN = TAGS * BLOCKS;
  localparam POS_WIDTH = `ABD_SEED_POS_WIDTH;
  localparam ROW_WIDTH = `ABD_ROW_WIDTH;

  // INPUT REGISTERS
  reg valid_reg;
  reg end_reg;
  reg [SEQ_WIDTH-1:0] seq_in_reg;
  reg [LANES-1:0] seed_valid_reg;
  reg [LANES*ROW_WIDTH-1:0] seed_row_reg;
  reg [7:0] first_id_reg;
  reg [7:0] seed_count_reg;
  reg seed_cap_reg;
  reg window_cap_reg;

  genvar lane_index;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      end_reg   <= 1'b0;
    end else begin
      valid_reg <= s_sed_valid;
      end_reg   <= s_sed_event_end;
    end
  end

  always @(posedge clk) begin
    seq_in_reg <= s_sed_seq;
    seed_valid_reg <= s_sed_valid ? s_sed_seed_valid : {LANES{1'b0}};
    first_id_reg <= s_sed_first_id;
    seed_count_reg <= s_sed_seed_count;
    seed_cap_reg <= s_sed_seed_cap;
    window_cap_reg <= s_sed_window_cap;
  end

  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_seed_row
      wire [POS_WIDTH-1:0] position = s_sed_seed_pos[lane_index*POS_WIDTH+:POS_WIDTH];

      always @(posedge clk) begin
        seed_row_reg[lane_index*ROW_WIDTH+:ROW_WIDTH] <= position[`ABD_SEED_ROW];
      end
    end
  endgenerate

  // EVENT STATE PER TAG
  wire [TAG_WIDTH-1:0] tag = seq_in_reg[TAG_WIDTH-1:0];
  wire active = valid_reg || end_reg;

  reg [TAGS-1:0] live_reg;
  reg [TAGS-1:0] live_next;
  reg [SEQ_WIDTH-1:0] seq_reg[0:TAGS-1];
  reg [7:0] known_count_reg[0:TAGS-1];
  reg [7:0] known_count_next[0:TAGS-1];
  reg [TAGS-1:0] count_final_reg;
  reg [TAGS-1:0] count_final_next;
  reg [7:0] count_reg[0:TAGS-1];
  reg [TAGS-1:0] seed_cap_state_reg;
  reg [TAGS-1:0] window_cap_state_reg;

  wire new_event = active && (!live_reg[tag] || seq_reg[tag] != seq_in_reg);

  // Seed lanes are a valid prefix, so the cycle's last ID is the first ID plus the valid count.
  // Bit k of a thermometer count is the parity of lanes 2^k-1, 2^(k+1)-1 and so on.
  reg [6:0] valid_lanes;

  integer bit_index;
  integer lane;

  always @(*) begin
    valid_lanes = 7'd0;
    for (bit_index = 0; bit_index <= LANE_BITS; bit_index = bit_index + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if ((lane + 1) % (1 << bit_index) == 0)
          valid_lanes[bit_index] = valid_lanes[bit_index] ^ seed_valid_reg[lane];
      end
    end
  end

  wire [7:0] cycle_end_id = first_id_reg + {1'b0, valid_lanes};

  always @(*) begin : state_next
    integer tag_index;

    live_next = live_reg & ~release_tag;
    count_final_next = count_final_reg;
    for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
      known_count_next[tag_index] = known_count_reg[tag_index];
    end

    if (new_event) begin
      count_final_next[tag] = 1'b0;
      known_count_next[tag] = 8'd0;
    end
    if (active) live_next[tag] = 1'b1;
    if (valid_reg && valid_lanes != 7'd0) known_count_next[tag] = cycle_end_id;
    if (end_reg) count_final_next[tag] = 1'b1;
  end

  always @(posedge clk) begin : state_register
    integer tag_index;

    if (rst) begin
      live_reg <= {TAGS{1'b0}};
      count_final_reg <= {TAGS{1'b0}};
      for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
        known_count_reg[tag_index] <= 8'd0;
      end
    end else begin
      live_reg <= live_next;
      count_final_reg <= count_final_next;
      for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
        known_count_reg[tag_index] <= known_count_next[tag_index];
      end
    end
  end

  always @(posedge clk) begin
    if (active) seq_reg[tag] <= seq_in_reg;
    if (end_reg) begin
      count_reg[tag] <= seed_count_reg;
      seed_cap_state_reg[tag] <= seed_cap_reg;
      window_cap_state_reg[tag] <= window_cap_reg;
    end
  end

  // SEED ROW TABLE
  // Column c holds IDs c, c+LANES, c+2*LANES and so on of every tag. Lane k carries ID
  // first_id + k, so rotating the lanes by first_id lines every seed up with its column.
  wire [LANES*ROW_WIDTH-1:0] column_row;

  genvar column;
  genvar read_side;
  genvar block;

  generate
    for (column = 0; column < LANES; column = column + 1) begin : g_column
      localparam [LANE_BITS-1:0] COLUMN = column;

      reg [ROW_WIDTH-1:0] row_reg[0:ROWS_PER_COLUMN-1];

      wire [LANE_BITS-1:0] source_lane = COLUMN - first_id_reg[LANE_BITS-1:0];
      wire [7:0] id = first_id_reg + {{(8 - LANE_BITS) {1'b0}}, source_lane};
      wire write = valid_reg && seed_valid_reg[source_lane] && !id[7];

      always @(posedge clk) begin
        if (write)
          row_reg[{tag, id[6:LANE_BITS]}] <= seed_row_reg[source_lane*ROW_WIDTH+:ROW_WIDTH];
      end

      // Each half takes the rows of the tag it reads, whose upper bits come from a register,
      // ahead of the late read_half select
      wire [2*BLOCKS*ROW_WIDTH-1:0] half_row;

      for (read_side = 0; read_side < 2; read_side = read_side + 1) begin : g_half
        wire [TAG_WIDTH-2:0] high = read_tag_high[read_side*(TAG_WIDTH-1)+:TAG_WIDTH-1];

        for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
          localparam integer ENTRY = read_side * BLOCKS + block;
          localparam [BLOCK_BITS:0] LOW = ENTRY[BLOCK_BITS:0];  // half and block

          assign half_row[LOW*ROW_WIDTH+:ROW_WIDTH] = row_reg[{high, LOW}];
        end
      end

      assign column_row[column*ROW_WIDTH+:ROW_WIDTH] =
          half_row[{read_half, read_id[6:LANE_BITS]}*ROW_WIDTH+:ROW_WIDTH];
    end
  endgenerate

  // OUTPUTS
  genvar out_tag;

  generate
    for (out_tag = 0; out_tag < TAGS; out_tag = out_tag + 1) begin : g_output
      assign seq[out_tag*SEQ_WIDTH+:SEQ_WIDTH] = seq_reg[out_tag];
      assign known_count[out_tag*8+:8] = known_count_reg[out_tag];
      assign count[out_tag*8+:8] = count_reg[out_tag];
    end
  endgenerate

  assign live = live_reg;
  assign count_final = count_final_reg;
  assign seed_cap = seed_cap_state_reg;
  assign window_cap = window_cap_state_reg;
  assign read_row = column_row[read_id[LANE_BITS-1:0]*ROW_WIDTH+:ROW_WIDTH];

endmodule
