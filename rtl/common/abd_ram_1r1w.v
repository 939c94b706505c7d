// Simple dual-port RAM on one clock with one-cycle synchronous read, mapped to ASAP7 fakeregfile macros for synthesis.
module abd_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input clk,
    input write_enable,
    input [ADDR_WIDTH-1:0] write_address,
    input [WIDTH-1:0] write_data,
    input read_enable,
    input [ADDR_WIDTH-1:0] read_address,
    output [WIDTH-1:0] read_data
);

  // A read of the address being written returns the old word. read_data holds while read_enable is low.

`ifdef ABD_RAM_MACROS
  localparam USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  // MACRO SELECTION
  // Candidates are fakeregfile_128x64, fakeregfile_64x64 and fakeregfile_32x46. The tiling with
  // the least area, halo included, wins.
  localparam MACROS = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_address_width;
    input integer index;
    begin
      case (index)
        0: macro_address_width = 7;
        1: macro_address_width = 6;
        default: macro_address_width = 5;
      endcase
    end
  endfunction

  // Footprint in units of 0.01 um2 with a 2 um halo on every side
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 1236 * 3760;
        1: macro_area = 1236 * 3200;
        default: macro_area = 1008 * 2080;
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

      // TILE ADDRESSES AND ROW SELECT
      wire [MACRO_ADDR_WIDTH-1:0] tile_write_address;
      wire [MACRO_ADDR_WIDTH-1:0] tile_read_address;
      wire [ROWS-1:0] row_write_enable;
      wire [ROWS-1:0] row_read_enable;
      wire [ROWS*COLUMNS*MACRO_WIDTH-1:0] tile_read;
      wire [COLUMNS*MACRO_WIDTH-1:0] row_read;

      if (ROWS > 1) begin : g_rows
        localparam ROW_WIDTH = ADDR_WIDTH - MACRO_ADDR_WIDTH;

        reg  [ROW_WIDTH-1:0] read_row_reg;
        wire [ROW_WIDTH-1:0] write_row = write_address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        wire [ROW_WIDTH-1:0] read_row = read_address[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
        genvar row_index;

        assign tile_write_address = write_address[MACRO_ADDR_WIDTH-1:0];
        assign tile_read_address  = read_address[MACRO_ADDR_WIDTH-1:0];

        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row_enable
          assign row_write_enable[row_index] = write_enable && write_row == row_index;
          assign row_read_enable[row_index]  = read_enable && read_row == row_index;
        end

        always @(posedge clk) begin
          if (read_enable) read_row_reg <= read_row;
        end

        assign row_read = tile_read[read_row_reg*COLUMNS*MACRO_WIDTH+:COLUMNS*MACRO_WIDTH];
      end else begin : g_single_row
        if (ADDR_WIDTH < MACRO_ADDR_WIDTH) begin : g_pad
          assign tile_write_address = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, write_address};
          assign tile_read_address  = {{(MACRO_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, read_address};
        end else begin : g_full
          assign tile_write_address = write_address;
          assign tile_read_address  = read_address;
        end

        assign row_write_enable = write_enable;
        assign row_read_enable = read_enable;
        assign row_read = tile_read;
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

          if (MACRO == 0) begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rclk(clk),
                .ren_in(row_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read[READ_LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO == 1) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rclk(clk),
                .ren_in(row_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read[READ_LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rclk(clk),
                .ren_in(row_read_enable[row_index]),
                .raddr_in(tile_read_address),
                .rdata_out(tile_read[READ_LOW+:MACRO_WIDTH]),
                .wclk(clk),
                .wen_in(row_write_enable[row_index]),
                .waddr_in(tile_write_address),
                .wdata_in(tile_write),
                .wmask_in({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end
    end else begin : g_array
      reg [WIDTH-1:0] memory[0:DEPTH-1];
      reg [WIDTH-1:0] read_data_reg;

      always @(posedge clk) begin
        if (write_enable) memory[write_address] <= write_data;
      end

      always @(posedge clk) begin
        if (read_enable) read_data_reg <= memory[read_address];
      end

      assign read_data = read_data_reg;
    end
  endgenerate

endmodule
