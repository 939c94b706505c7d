// One level of the route network: every position keeps its own entry or takes the one arriving.
`include "acc/abd_acc_defs.vh"

module abd_acc_route_mux #(
    parameter ENTRIES = 32,
    parameter WIDTH   = `ABD_ACC_INC_WIDTH + 7  // slot, increment and expansion shift
) (
    input  wire [      ENTRIES-1:0] arrive,
    input  wire [ENTRIES*WIDTH-1:0] own,
    input  wire [ENTRIES*WIDTH-1:0] source,  // the entry that arrives at each position
    output wire [ENTRIES*WIDTH-1:0] data
);

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      assign data[entry*WIDTH+:WIDTH] =
          arrive[entry] ? source[entry*WIDTH+:WIDTH] : own[entry*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
