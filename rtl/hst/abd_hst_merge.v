// Merge of one cycle's histogram entries that fall in the same bin, in three stages.
`include "abd_ctp_defs.vh"

module abd_hst_merge #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter KEY_WIDTH = 9,
    parameter TOTAL_WIDTH = 21,
    parameter COPIES = 1
) (
    input                                                 clk,
    input                                                 rst,
    input      [                   RECORDS_PER_CYCLE-1:0] s_valid,
    input      [         RECORDS_PER_CYCLE*KEY_WIDTH-1:0] s_key,
    input      [ RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] s_energy,
    output reg [                   RECORDS_PER_CYCLE-1:0] m_end,
    output reg [         RECORDS_PER_CYCLE*KEY_WIDTH-1:0] m_key,
    output     [COPIES*RECORDS_PER_CYCLE*TOTAL_WIDTH-1:0] m_total
);

  localparam ENTRIES = RECORDS_PER_CYCLE;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  // Entry i and an earlier entry j share bit i*(i-1)/2 + j of the match triangle
  function automatic integer pair_index;
    input integer later;
    input integer earlier;
    begin
      pair_index = later * (later - 1) / 2 + earlier;
    end
  endfunction

  // BIN MATCHES
  // The last entry of each bin carries the bin's total. No entry order is needed, so the input
  // is not sorted.
  reg [PAIRS-1:0] match_next;
  reg [ENTRIES-1:0] last_next;

  integer match_later;
  integer match_earlier;
  integer last_later;
  integer last_earlier;

  always @(*) begin
    match_next = {PAIRS{1'b0}};
    for (match_later = 1; match_later < ENTRIES; match_later = match_later + 1) begin
      for (match_earlier = 0; match_earlier < match_later; match_earlier = match_earlier + 1) begin
        match_next[pair_index(match_later, match_earlier)] = s_valid[match_later] &&
            s_valid[match_earlier] &&
            s_key[match_later*KEY_WIDTH+:KEY_WIDTH] == s_key[match_earlier*KEY_WIDTH+:KEY_WIDTH];
      end
    end
  end

  always @(*) begin
    last_next = s_valid;
    for (last_later = 1; last_later < ENTRIES; last_later = last_later + 1) begin
      for (last_earlier = 0; last_earlier < last_later; last_earlier = last_earlier + 1) begin
        if (match_next[pair_index(last_later, last_earlier)]) last_next[last_earlier] = 1'b0;
      end
    end
  end

  reg [PAIRS-1:0] match_reg;
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] last_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] key_reg;
  reg [ENTRIES*ENERGY_WIDTH-1:0] energy_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      last_reg  <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= s_valid;
      last_reg  <= last_next;
    end
  end

  always @(posedge clk) begin
    match_reg  <= match_next;
    key_reg    <= s_key;
    energy_reg <= s_energy;
  end

  // CARRY-SAVE TOTALS
  // Entry i reduces itself and every earlier entry of its bin.
  wire [ENTRIES*TOTAL_WIDTH-1:0] partial_sum;
  wire [ENTRIES*TOTAL_WIDTH-1:0] partial_carry;

  genvar entry;
  genvar source;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_total
      wire [(entry+1)*TOTAL_WIDTH-1:0] operands;

      for (source = 0; source <= entry; source = source + 1) begin : g_operand
        wire selected;
        wire [ENERGY_WIDTH-1:0] energy = energy_reg[source*ENERGY_WIDTH+:ENERGY_WIDTH];

        if (source == entry) begin : g_own
          assign selected = valid_reg[entry];
        end else begin : g_earlier
          assign selected = match_reg[pair_index(entry, source)];
        end

        assign operands[source*TOTAL_WIDTH+:TOTAL_WIDTH] = {
          {(TOTAL_WIDTH - ENERGY_WIDTH) {1'b0}}, selected ? energy : {ENERGY_WIDTH{1'b0}}
        };
      end

      abd_hst_csa_tree #(
          .OPERANDS(entry + 1),
          .WIDTH(TOTAL_WIDTH)
      ) u_tree (
          .s_operands(operands),
          .m_sum(partial_sum[entry*TOTAL_WIDTH+:TOTAL_WIDTH]),
          .m_carry(partial_carry[entry*TOTAL_WIDTH+:TOTAL_WIDTH])
      );
    end
  endgenerate

  reg [ENTRIES-1:0] reduced_last_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] reduced_key_reg;
  reg [ENTRIES*TOTAL_WIDTH-1:0] reduced_sum_reg;
  reg [ENTRIES*TOTAL_WIDTH-1:0] reduced_carry_reg;

  always @(posedge clk) begin
    if (rst) reduced_last_reg <= {ENTRIES{1'b0}};
    else reduced_last_reg <= last_reg;
  end

  always @(posedge clk) begin
    reduced_key_reg   <= key_reg;
    reduced_sum_reg   <= partial_sum;
    reduced_carry_reg <= partial_carry;
  end

  // FINAL ADD
  reg [ENTRIES*TOTAL_WIDTH-1:0] total_next;

  integer total_entry;

  always @(*) begin
    for (total_entry = 0; total_entry < ENTRIES; total_entry = total_entry + 1) begin
      total_next[total_entry*TOTAL_WIDTH+:TOTAL_WIDTH] =
          reduced_sum_reg[total_entry*TOTAL_WIDTH+:TOTAL_WIDTH] +
          reduced_carry_reg[total_entry*TOTAL_WIDTH+:TOTAL_WIDTH];
    end
  end

  always @(posedge clk) begin
    if (rst) m_end <= {ENTRIES{1'b0}};
    else m_end <= reduced_last_reg;
  end

  always @(posedge clk) begin
    m_key <= reduced_key_reg;
  end

  // TOTAL COPIES
  // Each group of scatter slices gets its own register copy of the totals, because one driver
  // cannot reach every slice across the kept slice boundaries in a cycle. The copies share their
  // input, so Yosys merges them unless their always block is marked keep (keep on the register
  // alone does not stop it).
  (* keep *) reg [COPIES*ENTRIES*TOTAL_WIDTH-1:0] total_copy_reg;

  (* keep *)
  always @(posedge clk) begin
    total_copy_reg <= {COPIES{total_next}};
  end

  assign m_total = total_copy_reg;

endmodule
