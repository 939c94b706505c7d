// Segment sums of one cycle's sorted histogram entries.
`include "abd_ctp_defs.vh"

module abd_hst_merge #(
    parameter KEY_WIDTH   = 9,
    parameter TOTAL_WIDTH = 21
) (
    input                                                     clk,
    input                                                     rst,
    input      [                  `ABD_RECORDS_PER_CYCLE-1:0] s_valid,
    input      [        `ABD_RECORDS_PER_CYCLE*KEY_WIDTH-1:0] s_key,
    input      [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] s_energy,
    output reg [                  `ABD_RECORDS_PER_CYCLE-1:0] m_end,
    output reg [        `ABD_RECORDS_PER_CYCLE*KEY_WIDTH-1:0] m_key,
    output reg [      `ABD_RECORDS_PER_CYCLE*TOTAL_WIDTH-1:0] m_total
);

  localparam ENTRIES = `ABD_RECORDS_PER_CYCLE;

  reg [ENTRIES-1:0] end_next;
  reg [ENTRIES*TOTAL_WIDTH-1:0] total_next;
  reg [TOTAL_WIDTH-1:0] sum;

  integer entry;
  integer total_entry;
  integer earlier;

  // SEGMENT ENDS
  // The input is sorted, so an entry closes its segment when the next one differs or is invalid.
  always @(*) begin
    for (entry = 0; entry < ENTRIES - 1; entry = entry + 1) begin
      end_next[entry] = s_valid[entry] && !(s_valid[entry+1] &&
          s_key[(entry+1)*KEY_WIDTH+:KEY_WIDTH] == s_key[entry*KEY_WIDTH+:KEY_WIDTH]);
    end
    end_next[ENTRIES-1] = s_valid[ENTRIES-1];
  end

  // SEGMENT TOTALS
  // Each entry sums every earlier entry of its key as one multi-operand add, which maps to a
  // carry-save tree and a single carry-propagate adder instead of a five-level scan.
  always @(*) begin
    for (total_entry = 0; total_entry < ENTRIES; total_entry = total_entry + 1) begin
      sum = {TOTAL_WIDTH{1'b0}};
      for (earlier = 0; earlier <= total_entry; earlier = earlier + 1) begin
        if (s_valid[earlier] &&
            s_key[earlier*KEY_WIDTH+:KEY_WIDTH] == s_key[total_entry*KEY_WIDTH+:KEY_WIDTH])
          sum = sum + {{(TOTAL_WIDTH - `ABD_ENERGY_WIDTH) {1'b0}},
                       s_energy[earlier*`ABD_ENERGY_WIDTH+:`ABD_ENERGY_WIDTH]};
      end
      total_next[total_entry*TOTAL_WIDTH+:TOTAL_WIDTH] = sum;
    end
  end

  // STAGE REGISTER
  always @(posedge clk) begin
    if (rst) m_end <= {ENTRIES{1'b0}};
    else m_end <= end_next;
  end

  always @(posedge clk) begin
    m_key   <= s_key;
    m_total <= total_next;
  end

endmodule
