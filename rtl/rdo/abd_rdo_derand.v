// Readout derandomizer in four banks by word address mod 4, four consecutive words in and one out per cycle.
`include "abd_ctp_defs.vh"

module abd_rdo_derand #(
    parameter ADDR_WIDTH = `ABD_RDO_DERAND_ADDR_WIDTH
) (
    input                 clk,
    input                 rst,
    input                 s_write_valid,
    input  [         2:0] s_write_count,
    input  [       255:0] s_write_data,
    input                 read_enable,
    output [        63:0] read_data,
    output [ADDR_WIDTH:0] stored          // written and not yet read
);

  localparam BANKS = 4;
  localparam BANK_ADDR_WIDTH = ADDR_WIDTH - 2;
  localparam BANK_DEPTH = 1 << BANK_ADDR_WIDTH;

  // POINTERS
  // One spare bit tells a full buffer from an empty one.
  reg  [ADDR_WIDTH:0] write_pointer_reg;
  reg  [ADDR_WIDTH:0] read_pointer_reg;
  wire [ADDR_WIDTH:0] read_pointer_next = read_pointer_reg + 1'b1;
  reg  [         1:0] read_bank_reg;
  wire [64*BANKS-1:0] bank_read_data;

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {(ADDR_WIDTH + 1) {1'b0}};
      read_pointer_reg  <= {(ADDR_WIDTH + 1) {1'b0}};
      read_bank_reg     <= 2'd0;
    end else begin
      if (s_write_valid) begin
        write_pointer_reg <= write_pointer_reg + {{(ADDR_WIDTH - 2) {1'b0}}, s_write_count};
      end
      if (read_enable) begin
        read_pointer_reg <= read_pointer_next;
        read_bank_reg    <= read_pointer_reg[1:0];
      end
    end
  end

  assign stored = write_pointer_reg - read_pointer_reg;
  assign read_data = bank_read_data[64*read_bank_reg+:64];

  // BANKS
  // Every bank keeps its own copy of the read address, so no address flop drives the macros of
  // more than one bank.
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [1:0] BANK_INDEX = bank;

      wire [1:0] offset = BANK_INDEX - write_pointer_reg[1:0];
      // The write wraps past this bank's row when offset + pointer reaches 4
      wire wrap = offset > ~write_pointer_reg[1:0];
      wire [BANK_ADDR_WIDTH-1:0] address = write_pointer_reg[ADDR_WIDTH-1:2] +
          {{(BANK_ADDR_WIDTH - 1) {1'b0}}, wrap};
      reg [BANK_ADDR_WIDTH-1:0] read_address_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          read_address_reg <= {BANK_ADDR_WIDTH{1'b0}};
        end else if (read_enable) begin
          read_address_reg <= read_pointer_next[ADDR_WIDTH-1:2];
        end
      end

      abd_ram_1r1w #(
          .WIDTH     (64),
          .DEPTH     (BANK_DEPTH),
          .ADDR_WIDTH(BANK_ADDR_WIDTH)
      ) u_ram (
          .clk          (clk),
          .write_enable (s_write_valid && {1'b0, offset} < s_write_count),
          .write_address(address),
          .write_data   (s_write_data[64*offset+:64]),
          .read_enable  (read_enable && read_pointer_reg[1:0] == BANK_INDEX),
          .read_address (read_address_reg),
          .read_data    (bank_read_data[64*bank+:64])
      );
    end
  endgenerate

endmodule
