// Running zlib CRC-32 of a readout packet, one 64-bit word per cycle.
module abd_rdo_crc (
    input         clk,
    input         rst,
    input         enable,
    input         first,   // word opens a packet
    input  [63:0] data,
    output [31:0] crc      // CRC of the words taken so far
);

  localparam [31:0] CRC_INIT = 32'hFFFFFFFF;

  reg  [31:0] state_reg;
  wire [31:0] state_next;

  abd_lnk_crc u_step (
      .state     (first ? CRC_INIT : state_reg),
      .data      (data),
      .state_next(state_next)
  );

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= CRC_INIT;
    end else if (enable) begin
      state_reg <= state_next;
    end
  end

  assign crc = ~state_reg;

endmodule
