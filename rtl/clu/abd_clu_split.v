// Split-mode energy parts of a cycle's cells, three cycles after their seeds and energies.
`include "abd_ctp_defs.vh"

module abd_clu_split #(
    parameter CELLS = `ABD_RECORDS_PER_CYCLE
) (
    input wire clk,
    input wire [CELLS*`ABD_SEED_WEIGHT_WIDTH-1:0] weight_first,  // G(s1)
    input wire [CELLS*`ABD_SEED_WEIGHT_WIDTH-1:0] weight_second,  // G(s2)
    input wire [CELLS*`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_first,  // SPLIT_ATTEN[d1]
    input wire [CELLS*`ABD_SPLIT_ATTEN_WIDTH-1:0] atten_second,  // SPLIT_ATTEN[d2]
    input wire [CELLS*`ABD_ENERGY_WIDTH-1:0] energy,
    input wire [CELLS-1:0] share,  // split mode and a second candidate
    output reg [CELLS*`ABD_ENERGY_WIDTH-1:0] part_first,  // E where share is clear
    output reg [CELLS*`ABD_ENERGY_WIDTH-1:0] part_second  // 0 where share is clear
);

  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam ATTEN_WIDTH = `ABD_SPLIT_ATTEN_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;

  // CELLS
  wire [CELLS*ENERGY_WIDTH-1:0] part_first_next;
  wire [CELLS*ENERGY_WIDTH-1:0] part_second_next;

  genvar k;
  generate
    for (k = 0; k < CELLS; k = k + 1) begin : g_cell
      abd_clu_split_cell u_cell (
          .clk             (clk),
          .weight_first    (weight_first[WEIGHT_WIDTH*k+:WEIGHT_WIDTH]),
          .weight_second   (weight_second[WEIGHT_WIDTH*k+:WEIGHT_WIDTH]),
          .atten_first     (atten_first[ATTEN_WIDTH*k+:ATTEN_WIDTH]),
          .atten_second    (atten_second[ATTEN_WIDTH*k+:ATTEN_WIDTH]),
          .energy          (energy[ENERGY_WIDTH*k+:ENERGY_WIDTH]),
          .share           (share[k]),
          .part_first_next (part_first_next[ENERGY_WIDTH*k+:ENERGY_WIDTH]),
          .part_second_next(part_second_next[ENERGY_WIDTH*k+:ENERGY_WIDTH])
      );
    end
  endgenerate

  // STAGE 3 REGISTERS
  always @(posedge clk) begin
    part_first  <= part_first_next;
    part_second <= part_second_next;
  end

endmodule
