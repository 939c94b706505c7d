// Single-port RAM with one-cycle synchronous read, mapped to ASAP7 fakeram macros for synthesis.
module abd_ram_1rw #(
    parameter WIDTH = 32,
    parameter DEPTH = 256,
    parameter ADDR_WIDTH = 8
) (
    input clk,
    input enable,
    input write,
    input [ADDR_WIDTH-1:0] address,
    input [WIDTH-1:0] write_data,
    output [WIDTH-1:0] read_data
);

  // Every enabled access, write or read, returns the word as it was before the access.
  // read_data holds while enable is low.

`ifdef ABD_RAM_MACROS
  localparam USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  // MACRO SELECTION
  // Candidates are fakeram7_256x32, fakeram7_2048x39, fakeram7_64x256, fakeram7_256x256
  // and fakeram7_128x64. The tiling with the least area, halo included, wins.
  localparam MACROS = 5;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 256;
        1: macro_depth = 2048;
        2: macro_depth = 64;
        3: macro_depth = 256;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 32;
        1: macro_width = 39;
        2: macro_width = 256;
        3: macro_width = 256;
        default: macro_width = 64;
      endcase
    end
  endfunction

  function integer macro_address_width;
    input integer index;
    begin
      case (index)
        0: macro_address_width = 8;
        1: macro_address_width = 11;
        2: macro_address_width = 6;
        3: macro_address_width = 8;
        default: macro_address_width = 7;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um2 with a 2 um halo on every side
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 1236 * 4600;
        1: macro_area = 2433 * 17060;
        2: macro_area = 3725 * 5080;
        3: macro_area = 3725 * 8800;
        default: macro_area = 2072 * 2560;
      endcase
    end
  endfunction

  function integer tiling_area;
    input integer index;
    begin
      tiling_area = ((DEPTH + macro_depth(index) - 1) / macro_depth(index)) *
          ((WIDTH + macro_width(index) - 1) / macro_width(index)) * (macro_area(index) / 100);
    end
  endfunction

  function integer best_macro;
    input integer unused;
    integer index;
    begin
      best_macro = 0;
      for (index = 1; index < MACROS; index = index + 1) begin
        if (tiling_area(index) < tiling_area(best_macro)) best_macro = index;
      end
    end
  endfunction

  generate
    if (USE_MACROS) begin : g_macro
      localparam MACRO = best_macro(0);
      localparam MACRO_DEPTH = macro_depth(MACRO);
      localparam MACRO_WIDTH = macro_width(MACRO);
      localparam MACRO_ADDR_WIDTH = macro_address_width(MACRO);
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam TILES = ROWS * COLUMNS;

      // TILE ADDRESS AND ROW SELECT
      wire [MACRO_ADDR_WIDTH-1:0] tile_address;
      wire [ROWS-1:0] row_enable;
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] tile_read;
      wire [COLUMNS*MACRO_WIDTH-1:0] row_read;

      if (ROWS > 1) begin : g_rows
        localparam ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

        reg  [ROW_WIDTH-1:0] row_reg;
        wire [ROW_WIDTH-1:0] row = address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        genvar row_index;

        assign tile_address = address[MACRO_ADDR_WIDTH-1:0];

        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row_enable
          assign row_enable[row_index] = enable && row == row_index;
        end

        always @(posedge clk) begin
          if (enable) row_reg <= row;
        end

        assign row_read = tile_read[row_reg*COLUMNS*MACRO_WIDTH+:COLUMNS*MACRO_WIDTH];
      end else begin : g_single_row
        if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_pad
          assign tile_address = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, address};
        end else begin : g_full
          assign tile_address = address;
        end

        assign row_enable = enable;
        assign row_read   = tile_read;
      end

      // TILES
      genvar row_index;
      genvar column_index;

      for (
          column_index = 0; column_index < COLUMNS; column_index = column_index + 1
      ) begin : g_column
        localparam LOW = column_index * MACRO_WIDTH;
        localparam BITS = WIDTH - LOW < MACRO_WIDTH ? WIDTH - LOW : MACRO_WIDTH;

        wire [MACRO_WIDTH-1:0] tile_write;

        if (BITS < MACRO_WIDTH) begin : g_pad
          assign tile_write = {{(MACRO_WIDTH - BITS) {1'b0}}, write_data[LOW+:BITS]};
        end else begin : g_full
          assign tile_write = write_data[LOW+:MACRO_WIDTH];
        end

        assign read_data[LOW+:BITS] = row_read[LOW+:BITS];

        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
          localparam READ_LOW = (row_index * COLUMNS + column_index) * MACRO_WIDTH;

          if (MACRO == 0) begin : g_256x32
            fakeram7_256x32 u_tile (
                .clk(clk),
                .ce_in(row_enable[row_index]),
                .we_in(write),
                .addr_in(tile_address),
                .wd_in(tile_write),
                .rd_out(tile_read[READ_LOW+:MACRO_WIDTH])
            );
          end else if (MACRO == 1) begin : g_2048x39
            fakeram7_2048x39 u_tile (
                .clk(clk),
                .ce_in(row_enable[row_index]),
                .we_in(write),
                .addr_in(tile_address),
                .wd_in(tile_write),
                .rd_out(tile_read[READ_LOW+:MACRO_WIDTH])
            );
          end else if (MACRO == 2) begin : g_64x256
            fakeram7_64x256 u_tile (
                .clk(clk),
                .ce_in(row_enable[row_index]),
                .we_in(write),
                .addr_in(tile_address),
                .wd_in(tile_write),
                .rd_out(tile_read[READ_LOW+:MACRO_WIDTH])
            );
          end else if (MACRO == 3) begin : g_256x256
            fakeram7_256x256 u_tile (
                .clk(clk),
                .ce_in(row_enable[row_index]),
                .we_in(write),
                .addr_in(tile_address),
                .wd_in(tile_write),
                .rd_out(tile_read[READ_LOW+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeram7_128x64 u_tile (
                .clk(clk),
                .ce_in(row_enable[row_index]),
                .we_in(write),
                .addr_in(tile_address),
                .wd_in(tile_write),
                .rd_out(tile_read[READ_LOW+:MACRO_WIDTH])
            );
          end
        end
      end
    end else begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      always @(posedge clk) begin
        if (enable) begin
          if (write) memory[address] <= write_data;
          read_data_reg <= memory[address];
        end
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule
