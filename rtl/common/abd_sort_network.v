// Pipelined odd-even merge sort, ascending by key with invalid entries last, LATENCY = ceil(LEVELS / LEVELS_PER_STAGE) cycles.
module abd_sort_network #(
    parameter ENTRIES = 32,
    parameter KEY_WIDTH = 16,
    parameter DATA_WIDTH = 16,
    parameter LEVELS_PER_STAGE = 3
) (
    input clk,
    input rst,
    input [ENTRIES-1:0] s_valid,
    input [ENTRIES*KEY_WIDTH-1:0] s_key,
    input [ENTRIES*DATA_WIDTH-1:0] s_data,
    output [ENTRIES-1:0] m_valid,
    output [ENTRIES*KEY_WIDTH-1:0] m_key,
    output [ENTRIES*DATA_WIDTH-1:0] m_data
);

  localparam ORDER = $clog2(ENTRIES);
  localparam LEVELS = ORDER * (ORDER + 1) / 2;
  localparam LATENCY = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam PAYLOAD_WIDTH = KEY_WIDTH + DATA_WIDTH;
  localparam VALID_BUS = ENTRIES;
  localparam PAYLOAD_BUS = ENTRIES * PAYLOAD_WIDTH;

  // SIZE CHECK
  // An unsupported size instantiates a module that does not exist, to stop elaboration
  generate
    if (ENTRIES < 2 || ENTRIES != 1 << ORDER) begin : g_size_check
      abd_sort_network_entries_not_a_power_of_two u_stop ();
    end
  endgenerate

  // LEVEL SCHEDULE
  // Levels run through merge spans 1 to ENTRIES/2, each with distances from the span down to 1
  function integer merge_span;
    input integer level_index;
    integer span;
    integer distance;
    integer index;
    begin
      merge_span = 1;
      index = 0;
      for (span = 1; span < ENTRIES; span = span * 2) begin
        for (distance = span; distance > 0; distance = distance / 2) begin
          if (index == level_index) merge_span = span;
          index = index + 1;
        end
      end
    end
  endfunction

  function integer compare_distance;
    input integer level_index;
    integer span;
    integer distance;
    integer index;
    begin
      compare_distance = 1;
      index = 0;
      for (span = 1; span < ENTRIES; span = span * 2) begin
        for (distance = span; distance > 0; distance = distance / 2) begin
          if (index == level_index) compare_distance = distance;
          index = index + 1;
        end
      end
    end
  endfunction

  function integer lower_of_pair;
    input integer position_index;
    input integer level_index;
    integer span;
    integer distance;
    integer offset;
    begin
      span = merge_span(level_index);
      distance = compare_distance(level_index);
      offset = distance % span;
      lower_of_pair = 0;
      if (position_index >= offset && position_index + distance < ENTRIES) begin
        if ((position_index - offset) % (2 * distance) < distance &&
            position_index / (2 * span) == (position_index + distance) / (2 * span))
          lower_of_pair = 1;
      end
    end
  endfunction

  // Partner of a position on a level, or the position itself when it is not compared
  function integer partner;
    input integer position_index;
    input integer level_index;
    integer distance;
    begin
      distance = compare_distance(level_index);
      partner  = position_index;
      if (lower_of_pair(position_index, level_index) != 0) partner = position_index + distance;
      else if (position_index >= distance) begin
        if (lower_of_pair(position_index - distance, level_index) != 0)
          partner = position_index - distance;
      end
    end
  endfunction

  // LEVEL CHAIN
  wire [  (LEVELS+1)*VALID_BUS-1:0] valid_chain;
  wire [(LEVELS+1)*PAYLOAD_BUS-1:0] payload_chain;

  genvar level;
  genvar position;

  generate
    for (position = 0; position < ENTRIES; position = position + 1) begin : g_input
      assign valid_chain[position] = s_valid[position];
      assign payload_chain[position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = {
        s_key[position*KEY_WIDTH+:KEY_WIDTH], s_data[position*DATA_WIDTH+:DATA_WIDTH]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      wire [  VALID_BUS-1:0] valid_in = valid_chain[level*VALID_BUS+:VALID_BUS];
      wire [PAYLOAD_BUS-1:0] payload_in = payload_chain[level*PAYLOAD_BUS+:PAYLOAD_BUS];
      wire [  VALID_BUS-1:0] valid_next;
      wire [PAYLOAD_BUS-1:0] payload_next;

      // COMPARE-EXCHANGE
      for (position = 0; position < ENTRIES; position = position + 1) begin : g_position
        localparam OTHER = partner(position, level);

        if (OTHER > position) begin : g_exchange
          wire low_valid = valid_in[position];
          wire high_valid = valid_in[OTHER];
          wire [PAYLOAD_WIDTH-1:0] low_payload = payload_in[position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
          wire [PAYLOAD_WIDTH-1:0] high_payload = payload_in[OTHER*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
          wire [KEY_WIDTH:0] low_rank = {~low_valid, low_payload[PAYLOAD_WIDTH-1:DATA_WIDTH]};
          wire [KEY_WIDTH:0] high_rank = {~high_valid, high_payload[PAYLOAD_WIDTH-1:DATA_WIDTH]};
          wire exchange = low_rank > high_rank;

          assign valid_next[position] = exchange ? high_valid : low_valid;
          assign valid_next[OTHER] = exchange ? low_valid : high_valid;
          assign payload_next[position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = exchange ? high_payload : low_payload;
          assign payload_next[OTHER*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] = exchange ? low_payload : high_payload;
        end else if (OTHER == position) begin : g_pass
          assign valid_next[position] = valid_in[position];
          assign payload_next[position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] =
              payload_in[position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
        end
      end

      // STAGE REGISTER
      if ((level + 1) % LEVELS_PER_STAGE == 0 || level == LEVELS - 1) begin : g_register
        reg [  VALID_BUS-1:0] valid_reg;
        reg [PAYLOAD_BUS-1:0] payload_reg;

        always @(posedge clk) begin
          if (rst) valid_reg <= {VALID_BUS{1'b0}};
          else valid_reg <= valid_next;
        end

        always @(posedge clk) begin
          payload_reg <= payload_next;
        end

        assign valid_chain[(level+1)*VALID_BUS+:VALID_BUS] = valid_reg;
        assign payload_chain[(level+1)*PAYLOAD_BUS+:PAYLOAD_BUS] = payload_reg;
      end else begin : g_wire
        assign valid_chain[(level+1)*VALID_BUS+:VALID_BUS] = valid_next;
        assign payload_chain[(level+1)*PAYLOAD_BUS+:PAYLOAD_BUS] = payload_next;
      end
    end

    // OUTPUT
    for (position = 0; position < ENTRIES; position = position + 1) begin : g_output
      wire [PAYLOAD_WIDTH-1:0] payload =
          payload_chain[LEVELS*PAYLOAD_BUS+position*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];

      assign m_valid[position] = valid_chain[LEVELS*VALID_BUS+position];
      assign m_key[position*KEY_WIDTH+:KEY_WIDTH] = payload[PAYLOAD_WIDTH-1:DATA_WIDTH];
      assign m_data[position*DATA_WIDTH+:DATA_WIDTH] = payload[DATA_WIDTH-1:0];
    end
  endgenerate

endmodule
