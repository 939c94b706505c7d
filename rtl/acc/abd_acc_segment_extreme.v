// Segmented prefix minimum or maximum over the sorted entries.
module abd_acc_segment_extreme #(
    parameter ENTRIES = 32,
    parameter WIDTH   = 6,
    parameter MAXIMUM = 0
) (
    input wire [ENTRIES*WIDTH-1:0] value,
    input wire [$clog2(
ENTRIES
)*ENTRIES-1:0] join_left,  // bit ENTRIES*level+i: entry i takes entry i-2^level
    output wire [ENTRIES*WIDTH-1:0] extreme
);

  localparam LEVELS = $clog2(ENTRIES);

  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] chain;

  genvar level;
  genvar entry;

  generate
    assign chain[ENTRIES*WIDTH-1:0] = value;

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;
      localparam IN = level * ENTRIES * WIDTH;
      localparam OUT = (level + 1) * ENTRIES * WIDTH;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        wire [WIDTH-1:0] own = chain[IN+entry*WIDTH+:WIDTH];

        if (entry >= DISTANCE) begin : g_join
          wire [WIDTH-1:0] left = chain[IN+(entry-DISTANCE)*WIDTH+:WIDTH];
          wire left_wins = MAXIMUM ? left > own : left < own;

          assign chain[OUT+entry*WIDTH+:WIDTH] = join_left[level*ENTRIES+entry] && left_wins ? left : own;
        end else begin : g_pass
          assign chain[OUT+entry*WIDTH+:WIDTH] = own;
        end
      end
    end

    assign extreme = chain[LEVELS*ENTRIES*WIDTH+:ENTRIES*WIDTH];
  endgenerate

endmodule
