// Scatter of the merged entries into one phi bin of the three row accumulators.
`include "abd_ctp_defs.vh"

module abd_hst_scatter_bin #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE
) (
    input                                                clk,
    input                                                rst,
    input  [                      RECORDS_PER_CYCLE-1:0] s_lower_match,
    input  [                      RECORDS_PER_CYCLE-1:0] s_upper_match,
    input  [RECORDS_PER_CYCLE*(`ABD_ENERGY_WIDTH+5)-1:0] s_total,
    input                                                s_accumulate,
    input  [                                        1:0] s_low_slot,
    input  [                                        1:0] s_high_slot,
    input  [                                        2:0] s_slot_taken,
    output [                      3*`ABD_HIST_WIDTH-1:0] m_accumulator
);

  localparam ENTRIES = RECORDS_PER_CYCLE;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam HIST_MAX = (1 << HIST_WIDTH) - 1;
  localparam TOTAL_WIDTH = `ABD_ENERGY_WIDTH + 5;  // 32 cells of one bin
  localparam SLOTS = 3;

  // ENTRY SELECT
  // Merged keys are distinct, so each row of the pair takes at most one entry and an AND-OR
  // select suffices.
  reg [TOTAL_WIDTH-1:0] lower_total;
  reg [TOTAL_WIDTH-1:0] upper_total;

  integer entry;

  always @(*) begin
    lower_total = {TOTAL_WIDTH{1'b0}};
    upper_total = {TOTAL_WIDTH{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (s_lower_match[entry]) lower_total = lower_total | s_total[entry*TOTAL_WIDTH+:TOTAL_WIDTH];
      if (s_upper_match[entry]) upper_total = upper_total | s_total[entry*TOTAL_WIDTH+:TOTAL_WIDTH];
    end
  end

  // SATURATING ACCUMULATE
  // A slot taken this cycle restarts from zero.
  reg [SLOTS*HIST_WIDTH-1:0] accumulator_reg;  // slot s at bits s*HIST_WIDTH
  reg [SLOTS*HIST_WIDTH-1:0] accumulator_next;
  reg [TOTAL_WIDTH-1:0] addend;
  reg [HIST_WIDTH+1:0] bin_sum;
  reg [HIST_WIDTH-1:0] base;

  integer slot;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      base = s_slot_taken[slot] ? {HIST_WIDTH{1'b0}} : accumulator_reg[slot*HIST_WIDTH+:HIST_WIDTH];
      if (s_accumulate && slot[1:0] == s_low_slot) addend = lower_total;
      else if (s_accumulate && slot[1:0] == s_high_slot) addend = upper_total;
      else addend = {TOTAL_WIDTH{1'b0}};
      bin_sum = {2'b00, base} + {1'b0, addend};
      accumulator_next[slot*HIST_WIDTH+:HIST_WIDTH] =
          bin_sum > HIST_MAX ? HIST_MAX[HIST_WIDTH-1:0] : bin_sum[HIST_WIDTH-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) accumulator_reg <= {SLOTS * HIST_WIDTH{1'b0}};
    else accumulator_reg <= accumulator_next;
  end

  assign m_accumulator = accumulator_reg;

endmodule
