// Incremental ranks of the clusters of each event, with eligibility count, sent-energy sum and rank lookup.
`include "abd_ctp_defs.vh"

module abd_out_rank #(
    parameter CLUSTERS             = `ABD_SEEDS_MAX,
    parameter SUM_LEVELS_PER_STAGE = 4
) (
    input  wire                          clk,
    input  wire                          rst,
    // entries taken by a new event
    input  wire [                   3:0] claim_sets,
    // group of up to four clusters in ID order
    input  wire                          group_valid,
    input  wire [                   1:0] group_set,
    input  wire                          group_bank,
    input  wire [`ABD_SEED_ID_WIDTH-1:0] group_base,
    input  wire [                   3:0] group_lanes,        // lane carries a cluster
    input  wire [4*`ABD_SUM_E_WIDTH-1:0] group_energy,
    // eligibility of a complete event
    input  wire                          qualify_valid,
    input  wire [                   1:0] qualify_set,
    input  wire [  `ABD_SUM_E_WIDTH-1:0] qualify_threshold,
    input  wire [                   7:0] qualify_slots,
    output wire [                   7:0] eligible_count,     // two cycles after qualify_valid
    output wire [`ABD_EVENT_E_WIDTH-1:0] sum_energy,         // five cycles after qualify_valid
    // cluster of a rank, one cycle after the request
    input  wire [                   1:0] lookup_set,
    input  wire [                   6:0] lookup_rank,
    output reg                           lookup_found_reg,
    output reg  [`ABD_SEED_ID_WIDTH-1:0] lookup_id_reg
);

  localparam LANES = 4;
  localparam SEGMENTS = 4;
  localparam SEGMENT_SIZE = CLUSTERS / SEGMENTS;
  localparam E_WIDTH = `ABD_SUM_E_WIDTH;

  // SIZE CHECK
  // A size the logic cannot take names a module that does not exist, which stops elaboration
  generate
    if (CLUSTERS < SEGMENTS || CLUSTERS > `ABD_SEEDS_MAX || CLUSTERS % SEGMENTS != 0)
    begin : g_bad_clusters
      abd_out_clusters_must_be_a_multiple_of_four u_stop ();
    end
  endgenerate

  // STAGE A INPUTS
  reg                          a_valid_reg;
  reg [                   1:0] a_set_reg;
  reg                          a_bank_reg;
  reg [`ABD_SEED_ID_WIDTH-1:0] a_base_reg;
  reg [             LANES-1:0] a_lanes_reg;
  reg [     LANES*E_WIDTH-1:0] a_energy_reg;

  always @(posedge clk) begin
    if (rst) a_valid_reg <= 1'b0;
    else a_valid_reg <= group_valid;
    a_set_reg    <= group_set;
    a_bank_reg   <= group_bank;
    a_base_reg   <= group_base;
    a_lanes_reg  <= group_valid ? group_lanes : {LANES{1'b0}};
    a_energy_reg <= group_energy;
  end

  // STAGE B1 AND B2 CONTROL
  reg                          b1_valid_reg;
  reg [                   1:0] b1_set_reg;
  reg [`ABD_SEED_ID_WIDTH-1:0] b1_base_reg;
  reg [             LANES-1:0] b1_lanes_reg;
  reg                          b2_valid_reg;
  reg [                   1:0] b2_set_reg;
  reg [                   1:0] b2_base_reg;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid_reg <= 1'b0;
      b2_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= a_valid_reg;
      b2_valid_reg <= b1_valid_reg;
    end
    b1_set_reg   <= a_set_reg;
    b1_base_reg  <= a_base_reg;
    b1_lanes_reg <= a_lanes_reg;
    b2_set_reg   <= b1_set_reg;
    b2_base_reg  <= b1_base_reg[1:0];
  end

  // QUALIFY PIPELINE CONTROL
  reg                q1_valid_reg;
  reg [         1:0] q1_set_reg;
  reg [         7:0] q1_slots_reg;
  reg                q2_valid_reg;
  reg [         1:0] q2_set_reg;
  reg [         7:0] q2_slots_reg;
  reg [CLUSTERS-1:0] qualified2_reg;

  always @(posedge clk) begin
    if (rst) begin
      q1_valid_reg <= 1'b0;
      q2_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= qualify_valid;
      q2_valid_reg <= q1_valid_reg;
    end
    q1_set_reg   <= qualify_set;
    q1_slots_reg <= qualify_slots;
    q2_set_reg   <= q1_set_reg;
    q2_slots_reg <= q1_slots_reg;
  end

  // KEY STORE ENTRIES
  // Energies are kept for two events (bank = seq[0]), ranks and the present bit for all four sets.
  // Every present cluster is ranked, because the threshold of an event is not known until its tags
  // arrive. The eligible clusters are then exactly the leading ranks.
  wire [  LANES*CLUSTERS-1:0] beats;  // bit 4j+c: entry j ranks above group lane c
  wire [        CLUSTERS-1:0] mask;
  wire [        CLUSTERS-1:0] member;
  wire [      3*CLUSTERS-1:0] increment;
  wire [        CLUSTERS-1:0] qualified;
  reg  [        CLUSTERS-1:0] qualified_reg;
  wire [        CLUSTERS-1:0] sent;
  wire [CLUSTERS*E_WIDTH-1:0] sent_energy;
  wire [        CLUSTERS-1:0] match;
  wire [                 6:0] new_rank                                             [0:LANES-1];

  reg  [  LANES*CLUSTERS-1:0] beats_reg;
  reg  [        CLUSTERS-1:0] mask_reg;
  reg  [        CLUSTERS-1:0] member_reg;
  reg  [      3*CLUSTERS-1:0] increment_reg;

  genvar entry;
  genvar column;
  generate
    for (entry = 0; entry < CLUSTERS; entry = entry + 1) begin : g_entry
      localparam [`ABD_SEED_ID_WIDTH-1:0] ID = entry;

      reg [E_WIDTH-1:0] energy_reg[0:1];
      reg [3:0] present_reg;
      reg [6:0] rank_reg[0:3];

      // Arrival
      wire [`ABD_SEED_ID_WIDTH-1:0] arrival_offset = ID - group_base;
      wire arrival = group_valid && arrival_offset < 7'd4 && group_lanes[arrival_offset[1:0]];

      always @(posedge clk) begin
        if (arrival) energy_reg[group_bank] <= group_energy[arrival_offset[1:0]*E_WIDTH+:E_WIDTH];
      end

      // A claim clears the entry of its previous event, and a cluster arriving with it is kept
      always @(posedge clk) begin
        if (rst) begin
          present_reg <= 4'd0;
        end else begin
          present_reg <= present_reg & ~claim_sets;
          if (arrival) present_reg[group_set] <= 1'b1;
        end
      end

      // Stage A: a stored key ranks above a group key on higher energy, or equal energy and lower
      // ID. The group sees its own entries, written on the cycle before.
      wire [E_WIDTH-1:0] stored = energy_reg[a_bank_reg];

      for (column = 0; column < LANES; column = column + 1) begin : g_compare
        wire [E_WIDTH-1:0] incoming = a_energy_reg[column*E_WIDTH+:E_WIDTH];
        wire [`ABD_SEED_ID_WIDTH-1:0] incoming_id = a_base_reg + column;

        wire [`ABD_SEED_ID_WIDTH:0] id_difference = {1'b0, ID} - {1'b0, incoming_id};
        wire lower_id = id_difference[`ABD_SEED_ID_WIDTH];
        wire unused_difference = ^id_difference[`ABD_SEED_ID_WIDTH-1:0];

        assign beats[entry*LANES+column] = stored > incoming || (stored == incoming && lower_id);
      end

      assign mask[entry] = present_reg[a_set_reg];

      // Stage B1: the number of group clusters that overtake this entry
      wire [`ABD_SEED_ID_WIDTH-1:0] b1_offset = ID - b1_base_reg;
      wire [LANES-1:0] overtaken;

      for (column = 0; column < LANES; column = column + 1) begin : g_overtake
        assign overtaken[column] = b1_lanes_reg[column] && !beats_reg[entry*LANES+column];
      end

      assign member[entry] = b1_offset < 7'd4 && b1_lanes_reg[b1_offset[1:0]];
      assign increment[3*entry+:3] = member[entry] ? 3'd0 :
          {2'd0, overtaken[0]} + {2'd0, overtaken[1]} + {2'd0, overtaken[2]} + {2'd0, overtaken[3]};

      // Stage B2: a new entry takes its count, every other entry moves down. Entries that are not
      // present carry meaningless ranks and are masked on use.
      wire [1:0] b2_offset = ID[1:0] - b2_base_reg;

      always @(posedge clk) begin
        if (b2_valid_reg) begin
          if (member_reg[entry]) rank_reg[b2_set_reg] <= new_rank[b2_offset];
          else rank_reg[b2_set_reg] <= rank_reg[b2_set_reg] + {4'd0, increment_reg[3*entry+:3]};
        end
      end

      // Eligibility, sent energy and rank lookup
      assign qualified[entry] = present_reg[qualify_set] &&
          energy_reg[qualify_set[0]] >= qualify_threshold;
      assign sent[entry] = q2_valid_reg && qualified2_reg[entry] &&
          {1'b0, rank_reg[q2_set_reg]} < q2_slots_reg;
      assign sent_energy[entry*E_WIDTH+:E_WIDTH] = sent[entry] ? energy_reg[q2_set_reg[0]] :
          {E_WIDTH{1'b0}};
      assign match[entry] = present_reg[lookup_set] && rank_reg[lookup_set] == lookup_rank;
    end
  endgenerate

  always @(posedge clk) begin
    beats_reg     <= beats;
    mask_reg      <= mask;
    member_reg    <= member;
    increment_reg <= increment;
  end

  // STAGE B1: PARTIAL COUNTS OF HIGHER KEYS
  reg     [5:0] partial     [0:LANES*SEGMENTS-1];
  reg     [5:0] partial_reg [0:LANES*SEGMENTS-1];
  integer       count_index;

  always @(*) begin : partial_counts
    integer lane;
    integer segment;
    integer position;

    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
        partial[lane*SEGMENTS+segment] = 6'd0;
        for (position = 0; position < SEGMENT_SIZE; position = position + 1) begin
          partial[lane*SEGMENTS+segment] = partial[lane*SEGMENTS+segment] +
              {5'd0, beats_reg[(segment*SEGMENT_SIZE+position)*LANES+lane] &
                     mask_reg[segment*SEGMENT_SIZE+position]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (count_index = 0; count_index < LANES * SEGMENTS; count_index = count_index + 1) begin
      partial_reg[count_index] <= partial[count_index];
    end
  end

  // STAGE B2: NEW RANKS
  generate
    for (column = 0; column < LANES; column = column + 1) begin : g_new_rank
      // At most 127 other clusters rank above, so seven bits hold the total
      assign new_rank[column] = {1'b0, partial_reg[column*SEGMENTS]} +
          {1'b0, partial_reg[column*SEGMENTS+1]} + {1'b0, partial_reg[column*SEGMENTS+2]} +
          {1'b0, partial_reg[column*SEGMENTS+3]};
    end
  endgenerate

  // ELIGIBLE COUNT
  reg [5:0] eligible_partial[0:SEGMENTS-1];
  reg [5:0] eligible_partial_reg[0:SEGMENTS-1];

  always @(*) begin : eligible_counts
    integer segment;
    integer position;

    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      eligible_partial[segment] = 6'd0;
      for (position = 0; position < SEGMENT_SIZE; position = position + 1) begin
        eligible_partial[segment] = eligible_partial[segment] +
            {5'd0, qualified_reg[segment*SEGMENT_SIZE+position]};
      end
    end
  end

  always @(posedge clk) begin : eligible_registers
    integer segment;

    qualified_reg  <= qualified;
    qualified2_reg <= qualified_reg;
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin
      eligible_partial_reg[segment] <= eligible_partial[segment];
    end
  end

  assign eligible_count = {2'd0, eligible_partial_reg[0]} + {2'd0, eligible_partial_reg[1]} +
      {2'd0, eligible_partial_reg[2]} + {2'd0, eligible_partial_reg[3]};

  // SENT ENERGY
  abd_out_energy_sum #(
      .OPERANDS(CLUSTERS),
      .OPERAND_WIDTH(E_WIDTH),
      .SUM_WIDTH(`ABD_EVENT_E_WIDTH),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE),
      .STAGES(2)
  ) u_sum (
      .clk(clk),
      .operands(sent_energy),
      .sum_reg(sum_energy)
  );

  // RANK LOOKUP
  // Ranks of present entries are distinct, so at most one entry matches
  reg     [`ABD_SEED_ID_WIDTH-1:0] found_id;
  integer                          candidate;

  always @(*) begin
    found_id = {`ABD_SEED_ID_WIDTH{1'b0}};
    for (candidate = 0; candidate < CLUSTERS; candidate = candidate + 1) begin
      if (match[candidate]) found_id = found_id | candidate[6:0];
    end
  end

  always @(posedge clk) begin
    lookup_found_reg <= |match;
    lookup_id_reg    <= found_id;
  end

endmodule
