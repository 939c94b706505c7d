// Segmented prefix sums of the moments over the sorted entries, with the final adds a cycle later.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_segment_sum #(
    parameter ENTRIES = 32
) (
    input wire clk,
    input wire [ENTRIES*`ABD_ACC_CSA_WIDTH-1:0] value,
    input wire [$clog2(ENTRIES)*ENTRIES-1:0] join_left,  // bit ENTRIES*level+i: i takes i-2^level
    input wire [ENTRIES*`ABD_LAYER_WIDTH-1:0] first_layer,
    input wire [ENTRIES*`ABD_LAYER_WIDTH-1:0] last_layer,
    output wire [ENTRIES*`ABD_ACC_INC_WIDTH-1:0] increment  // one cycle after value
);

  localparam LEVELS = $clog2(ENTRIES);
  localparam WIDTH = `ABD_ACC_CSA_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam INC_WIDTH = `ABD_ACC_INC_WIDTH;

  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] sum_chain;
  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] carry_chain;

  genvar level;
  genvar entry;

  // PREFIX LEVELS
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_input
      assign sum_chain[entry*WIDTH+:WIDTH]   = value[entry*WIDTH+:WIDTH];
      assign carry_chain[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;
      localparam IN = level * ENTRIES * WIDTH;
      localparam OUT = (level + 1) * ENTRIES * WIDTH;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        if (entry >= DISTANCE) begin : g_join
          abd_acc_segment_node u_node (
              .take(join_left[level*ENTRIES+entry]),
              .own_sum(sum_chain[IN+entry*WIDTH+:WIDTH]),
              .own_carry(carry_chain[IN+entry*WIDTH+:WIDTH]),
              .left_sum(sum_chain[IN+(entry-DISTANCE)*WIDTH+:WIDTH]),
              .left_carry(carry_chain[IN+(entry-DISTANCE)*WIDTH+:WIDTH]),
              .sum(sum_chain[OUT+entry*WIDTH+:WIDTH]),
              .carry(carry_chain[OUT+entry*WIDTH+:WIDTH])
          );
        end else begin : g_pass
          assign sum_chain[OUT+entry*WIDTH+:WIDTH]   = sum_chain[IN+entry*WIDTH+:WIDTH];
          assign carry_chain[OUT+entry*WIDTH+:WIDTH] = carry_chain[IN+entry*WIDTH+:WIDTH];
        end
      end
    end

    // FINAL ADDS
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_total
      abd_acc_segment_total u_total (
          .clk(clk),
          .sum(sum_chain[LEVELS*ENTRIES*WIDTH+entry*WIDTH+:WIDTH]),
          .carry(carry_chain[LEVELS*ENTRIES*WIDTH+entry*WIDTH+:WIDTH]),
          .first_layer(first_layer[entry*LAYER_WIDTH+:LAYER_WIDTH]),
          .last_layer(last_layer[entry*LAYER_WIDTH+:LAYER_WIDTH]),
          .increment(increment[entry*INC_WIDTH+:INC_WIDTH])
      );
    end
  endgenerate

endmodule
