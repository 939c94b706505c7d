// Reflected CRC-32 (zlib) advanced over one 64-bit lane word, least significant byte first.
module abd_lnk_crc (
    input  wire [31:0] state,
    input  wire [63:0] data,
    output wire [31:0] state_next
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB88320;
  localparam TERMS = 96;

  // XOR MATRIX
  // Row out_bit lists the state bits (0 to 31) and data bits (32 to 95) that feed next-state bit
  // out_bit. The bit-serial update is run symbolically on dependency vectors at elaboration.
  function [TERMS-1:0] crc_mask;
    input integer out_bit;
    reg [32*TERMS-1:0] depend;
    reg [TERMS-1:0] feedback;
    integer step;
    integer k;
    begin
      depend = {32 * TERMS{1'b0}};
      for (k = 0; k < 32; k = k + 1) depend[k*TERMS+k] = 1'b1;

      for (step = 0; step < 64; step = step + 1) begin
        feedback = depend[0+:TERMS];
        feedback[32+step] = ~feedback[32+step];
        for (k = 0; k < 31; k = k + 1) begin
          depend[k*TERMS+:TERMS] = depend[(k+1)*TERMS+:TERMS]
              ^ (POLY_REFLECTED[k] ? feedback : {TERMS{1'b0}});
        end
        depend[31*TERMS+:TERMS] = POLY_REFLECTED[31] ? feedback : {TERMS{1'b0}};
      end

      crc_mask = depend[out_bit*TERMS+:TERMS];
    end
  endfunction

  // PARITY TREES
  wire [TERMS-1:0] terms = {data, state};

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : g_bit
      localparam [TERMS-1:0] MASK = crc_mask(out_bit);
      assign state_next[out_bit] = ^(terms & MASK);
    end
  endgenerate

endmodule
