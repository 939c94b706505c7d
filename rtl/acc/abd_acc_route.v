// Compaction and expansion network that moves each merged cluster to its bank position.
module abd_acc_route #(
    parameter ENTRIES = 32,
    parameter DATA_WIDTH = 8
) (
    input wire clk,
    input wire rst,
    input wire [ENTRIES-1:0] s_valid,
    input wire [ENTRIES*$clog2(
ENTRIES
)-1:0] s_compact_shift,  // entries left of it that are not run ends
    input wire [ENTRIES*$clog2(
ENTRIES
)-1:0] s_expand_shift,  // bank minus its rank among the run ends
    input wire [ENTRIES*DATA_WIDTH-1:0] s_data,
    output wire [ENTRIES-1:0] m_valid,
    output wire [ENTRIES*DATA_WIDTH-1:0] m_data
);

  localparam LEVELS = $clog2(ENTRIES);
  localparam WIDTH = DATA_WIDTH + LEVELS;  // data with the expansion shift

  // Compaction resolves shift bits from the bottom and expansion from the top, so that no two
  // entries ever meet on one position.
  wire [(LEVELS+1)*ENTRIES-1:0] compact_valid;
  wire [(LEVELS+1)*ENTRIES*LEVELS-1:0] compact_shift;
  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] compact_data;
  wire [(LEVELS+1)*ENTRIES-1:0] expand_valid;
  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] expand_data;
  wire [LEVELS*ENTRIES-1:0] compact_arrive;
  wire [LEVELS*ENTRIES*WIDTH-1:0] compact_source;
  wire [LEVELS*ENTRIES-1:0] expand_arrive;
  wire [LEVELS*ENTRIES*WIDTH-1:0] expand_source;

  genvar level;
  genvar entry;

  // COMPACTION
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_input
      assign compact_valid[entry] = s_valid[entry];
      assign compact_shift[entry*LEVELS+:LEVELS] = s_compact_shift[entry*LEVELS+:LEVELS];
      assign compact_data[entry*WIDTH+:WIDTH] = {
        s_expand_shift[entry*LEVELS+:LEVELS], s_data[entry*DATA_WIDTH+:DATA_WIDTH]
      };
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_compact
      localparam DISTANCE = 1 << level;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        wire stay = compact_valid[level*ENTRIES+entry] && !compact_shift[(level*ENTRIES+entry)*LEVELS+level];
        wire arrive;

        if (entry + DISTANCE < ENTRIES) begin : g_source
          assign arrive = compact_valid[level*ENTRIES+entry+DISTANCE] &&
              compact_shift[(level*ENTRIES+entry+DISTANCE)*LEVELS+level];
          assign compact_shift[((level+1)*ENTRIES+entry)*LEVELS+:LEVELS] = arrive ?
              compact_shift[(level*ENTRIES+entry+DISTANCE)*LEVELS+:LEVELS] : compact_shift[(level*ENTRIES+entry)*LEVELS+:LEVELS];
          assign compact_source[(level*ENTRIES+entry)*WIDTH+:WIDTH] =
              compact_data[(level*ENTRIES+entry+DISTANCE)*WIDTH+:WIDTH];
        end else begin : g_edge
          assign arrive = 1'b0;
          assign compact_shift[((level+1)*ENTRIES+entry)*LEVELS+:LEVELS] = compact_shift[(level*ENTRIES+entry)*LEVELS+:LEVELS];
          assign compact_source[(level*ENTRIES+entry)*WIDTH+:WIDTH] =
              compact_data[(level*ENTRIES+entry)*WIDTH+:WIDTH];
        end

        assign compact_valid[(level+1)*ENTRIES+entry] = arrive || stay;
        assign compact_arrive[level*ENTRIES+entry] = arrive;
      end

      abd_acc_route_mux #(
          .ENTRIES(ENTRIES),
          .WIDTH  (WIDTH)
      ) u_mux (
          .arrive(compact_arrive[level*ENTRIES+:ENTRIES]),
          .own(compact_data[level*ENTRIES*WIDTH+:ENTRIES*WIDTH]),
          .source(compact_source[level*ENTRIES*WIDTH+:ENTRIES*WIDTH]),
          .data(compact_data[(level+1)*ENTRIES*WIDTH+:ENTRIES*WIDTH])
      );
    end

    // EXPANSION
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_turn
      assign expand_valid[entry] = compact_valid[LEVELS*ENTRIES+entry];
      assign expand_data[entry*WIDTH+:WIDTH] = compact_data[(LEVELS*ENTRIES+entry)*WIDTH+:WIDTH];
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_expand
      localparam BIT = LEVELS - 1 - level;
      localparam DISTANCE = 1 << BIT;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        wire stay = expand_valid[level*ENTRIES+entry] &&
            !expand_data[(level*ENTRIES+entry)*WIDTH+DATA_WIDTH+BIT];
        wire arrive;

        if (entry >= DISTANCE) begin : g_source
          assign arrive = expand_valid[level*ENTRIES+entry-DISTANCE] &&
              expand_data[(level*ENTRIES+entry-DISTANCE)*WIDTH+DATA_WIDTH+BIT];
          assign expand_source[(level*ENTRIES+entry)*WIDTH+:WIDTH] =
              expand_data[(level*ENTRIES+entry-DISTANCE)*WIDTH+:WIDTH];
        end else begin : g_edge
          assign arrive = 1'b0;
          assign expand_source[(level*ENTRIES+entry)*WIDTH+:WIDTH] =
              expand_data[(level*ENTRIES+entry)*WIDTH+:WIDTH];
        end

        assign expand_valid[(level+1)*ENTRIES+entry] = arrive || stay;
        assign expand_arrive[level*ENTRIES+entry] = arrive;
      end

      abd_acc_route_mux #(
          .ENTRIES(ENTRIES),
          .WIDTH  (WIDTH)
      ) u_mux (
          .arrive(expand_arrive[level*ENTRIES+:ENTRIES]),
          .own(expand_data[level*ENTRIES*WIDTH+:ENTRIES*WIDTH]),
          .source(expand_source[level*ENTRIES*WIDTH+:ENTRIES*WIDTH]),
          .data(expand_data[(level+1)*ENTRIES*WIDTH+:ENTRIES*WIDTH])
      );
    end
  endgenerate

  // BANK REGISTERS
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES*DATA_WIDTH-1:0] data_reg;

  integer index;

  always @(posedge clk) begin
    if (rst) valid_reg <= {ENTRIES{1'b0}};
    else valid_reg <= expand_valid[LEVELS*ENTRIES+:ENTRIES];
  end

  always @(posedge clk) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      data_reg[index*DATA_WIDTH+:DATA_WIDTH] <= expand_data[(LEVELS*ENTRIES+index)*WIDTH+:DATA_WIDTH];
    end
  end

  assign m_valid = valid_reg;
  assign m_data  = data_reg;

endmodule
