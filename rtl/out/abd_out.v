// Output selection of the top N clusters and frame packer.
`include "abd_ctp_defs.vh"

module abd_out #(
    parameter CLUSTERS             = `ABD_SEEDS_MAX,
    parameter SUM_LEVELS_PER_STAGE = 4
) (
    input  wire                           clk,
    input  wire                           rst,
    // clusters with properties
    input  wire                           s_prp_valid,
    input  wire [     `ABD_SEQ_WIDTH-1:0] s_prp_seq,
    input  wire [ `ABD_SEED_ID_WIDTH-1:0] s_prp_base_id,
    input  wire [                    3:0] s_prp_lane_valid,
    input  wire [   4*`ABD_OUT_WIDTH-1:0] s_prp_record,
    input  wire                           s_prp_event_end,
    input  wire [     `ABD_SEQ_WIDTH-1:0] s_prp_event_seq,
    input  wire [                    7:0] s_prp_cluster_count,
    input  wire [ `ABD_EVENT_E_WIDTH-1:0] s_prp_unclustered,
    input  wire [    `ABD_FLAG_WIDTH-1:0] s_prp_event_flags,
    // event tags and totals
    input  wire                           s_unp_event_valid,
    input  wire [     `ABD_SEQ_WIDTH-1:0] s_unp_event_seq,
    input  wire                           s_unp_event_epoch,
    input  wire [       `ABD_P_WIDTH-1:0] s_unp_event_p,
    input  wire [   `ABD_BUNCH_WIDTH-1:0] s_unp_event_bunch,
    input  wire [   `ABD_ORBIT_WIDTH-1:0] s_unp_event_orbit,
    input  wire [ `ABD_EVENT_E_WIDTH-1:0] s_unp_event_total,
    input  wire [    `ABD_FLAG_WIDTH-1:0] s_unp_event_flags,
    input  wire [         `ABD_LANES-1:0] s_unp_event_usable,
    input  wire [         `ABD_LANES-1:0] s_unp_event_error_lanes,
    // tower flag
    input  wire                           s_twr_event_valid,
    input  wire [     `ABD_SEQ_WIDTH-1:0] s_twr_event_seq,
    input  wire [    `ABD_FLAG_WIDTH-1:0] s_twr_event_flags,
    // frame schedule
    input  wire                           frm_start,
    input  wire [     `ABD_SEQ_WIDTH-1:0] frm_seq,
    // configuration
    input  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input  wire                           cfg_valid,
    input  wire                           cfg_write,
    input  wire [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire                           stat_clear,
    output reg  [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                            cfg_hit,
    // output lanes
    output reg  [     `ABD_OUT_WIDTH-1:0] m_out_data,
    output reg                            m_out_valid,
    output reg                            m_out_sof
);

  localparam SETS = 4;
  localparam LANES = 4;
  localparam E_WIDTH = `ABD_SUM_E_WIDTH;
  localparam STORE_DEPTH = SETS * `ABD_SEEDS_MAX / LANES;  // per bank, ID mod 4
  localparam QUALIFY_TO_COUNT = 2;  // eligible count of a qualified event is ready
  localparam QUALIFY_TO_SUM = 5;  // sent energy of a qualified event is ready

  // EVENT STORE, ONE ENTRY PER SET (SEQ MOD 4)
  reg [SETS-1:0] owned_reg;
  reg [SETS-1:0] tags_reg;  // tags and totals held
  reg [SETS-1:0] ended_reg;  // every cluster and the event end held
  reg [SETS-1:0] started_reg;  // eligibility taken
  reg [SETS-1:0] ready_reg;  // sent energy known
  reg [`ABD_SEQ_WIDTH-1:0] set_seq_reg[0:SETS-1];
  reg set_epoch_reg[0:SETS-1];
  reg set_time_mode_reg[0:SETS-1];
  reg set_split_mode_reg[0:SETS-1];
  reg [`ABD_P_WIDTH-1:0] set_p_reg[0:SETS-1];
  reg [`ABD_BUNCH_WIDTH-1:0] set_bunch_reg[0:SETS-1];
  reg [`ABD_ORBIT_WIDTH-1:0] set_orbit_reg[0:SETS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] set_total_reg[0:SETS-1];
  reg [`ABD_FLAG_WIDTH-1:0] set_flags_reg[0:SETS-1];
  reg [`ABD_LANES-1:0] set_usable_reg[0:SETS-1];
  reg [`ABD_LANES-1:0] set_errors_reg[0:SETS-1];
  reg [7:0] set_slots_reg[0:SETS-1];  // effective N
  reg [E_WIDTH-1:0] set_threshold_reg[0:SETS-1];
  reg [7:0] set_clusters_reg[0:SETS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] set_unclustered_reg[0:SETS-1];
  reg [7:0] set_eligible_reg[0:SETS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] set_energy_reg[0:SETS-1];  // all clusters of the event
  reg [`ABD_EVENT_E_WIDTH-1:0] set_not_sent_reg[0:SETS-1];

  // N = min(OUT_COUNT, 128, 9P - 1) with the bank of the event epoch
  wire [`ABD_CS_WIDTH-1:0] event_scalars = s_unp_event_epoch ? cfg_scalars1 : cfg_scalars0;
  wire [7:0] out_count = event_scalars[`ABD_CS_OUT_COUNT];
  wire [8:0] period_slots = {1'b0, s_unp_event_p, 3'd0} + {4'd0, s_unp_event_p} - 9'd1;
  wire [7:0] count_capped = out_count > 8'd128 ? 8'd128 : out_count;
  wire [7:0] event_slots = {1'b0, count_capped} < period_slots ? count_capped : period_slots[7:0];

  // ENTRY CLAIMS
  // Clusters, tags and the event end come in any order. The first of them to arrive takes the
  // entry of its set from whatever event held it before.
  wire [1:0] prp_set = s_prp_seq[1:0];
  wire [1:0] unp_set = s_unp_event_seq[1:0];
  wire [1:0] end_set = s_prp_event_seq[1:0];
  wire [1:0] twr_set = s_twr_event_seq[1:0];
  wire prp_held = owned_reg[prp_set] && set_seq_reg[prp_set] == s_prp_seq;
  wire unp_held = owned_reg[unp_set] && set_seq_reg[unp_set] == s_unp_event_seq;
  wire end_held = owned_reg[end_set] && set_seq_reg[end_set] == s_prp_event_seq;
  wire twr_held = owned_reg[twr_set] && set_seq_reg[twr_set] == s_twr_event_seq;
  wire [SETS-1:0] prp_claim = {{(SETS - 1) {1'b0}}, s_prp_valid && !prp_held} << prp_set;
  wire [SETS-1:0] unp_claim = {{(SETS - 1) {1'b0}}, s_unp_event_valid && !unp_held} << unp_set;
  wire [SETS-1:0] end_claim = {{(SETS - 1) {1'b0}}, s_prp_event_end && !end_held} << end_set;
  wire [SETS-1:0] claim = prp_claim | unp_claim | end_claim;

  // CLUSTER ENERGY
  // Energy of every cluster, summed over three cycles
  wire [LANES*E_WIDTH-1:0] lane_energy;
  reg [E_WIDTH:0] pair_low_reg;
  reg [E_WIDTH:0] pair_high_reg;
  reg pair_valid_reg;
  reg [1:0] pair_set_reg;
  reg [E_WIDTH+1:0] group_energy_reg;
  reg group_valid_reg;
  reg [1:0] group_set_reg;

  wire [E_WIDTH-1:0] masked_energy[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      assign lane_energy[lane*E_WIDTH+:E_WIDTH] = s_prp_record[lane*`ABD_OUT_WIDTH+:E_WIDTH];
      assign masked_energy[lane] = s_prp_lane_valid[lane] ? lane_energy[lane*E_WIDTH+:E_WIDTH] :
          {E_WIDTH{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      pair_valid_reg  <= 1'b0;
      group_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg  <= s_prp_valid;
      group_valid_reg <= pair_valid_reg;
    end
    pair_low_reg     <= {1'b0, masked_energy[0]} + {1'b0, masked_energy[1]};
    pair_high_reg    <= {1'b0, masked_energy[2]} + {1'b0, masked_energy[3]};
    pair_set_reg     <= prp_set;
    group_energy_reg <= {1'b0, pair_low_reg} + {1'b0, pair_high_reg};
    group_set_reg    <= pair_set_reg;
  end

  // FRAME REQUESTS
  reg                      frame1_valid_reg;
  reg [`ABD_SEQ_WIDTH-1:0] frame1_seq_reg;
  reg                      frame2_valid_reg;
  reg [`ABD_SEQ_WIDTH-1:0] frame2_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame1_valid_reg <= 1'b0;
      frame2_valid_reg <= 1'b0;
    end else begin
      frame1_valid_reg <= frm_start;
      frame2_valid_reg <= frame1_valid_reg;
    end
    frame1_seq_reg <= frm_seq;
    frame2_seq_reg <= frame1_seq_reg;
  end

  // QUALIFY
  // An event is qualified once its tags and its end are both held. The ranks of its last group
  // settle two cycles later, which is when the sent energy reads them. An event still open when
  // its frame starts is qualified at once, so a late frame carries the clusters that had arrived.
  wire [SETS-1:0] unqualified = owned_reg & tags_reg & ~started_reg;
  wire [SETS-1:0] complete = unqualified & ended_reg;
  wire forced = frm_start && unqualified[frm_seq[1:0]];
  wire qualify_valid = forced || complete != {SETS{1'b0}};
  wire [1:0] qualify_set = forced ? frm_seq[1:0] : complete[0] ? 2'd0 : complete[1] ? 2'd1 :
      complete[2] ? 2'd2 : 2'd3;

  reg [QUALIFY_TO_SUM:1] qualify_pipe_reg;
  reg [1:0] qualify_set_pipe_reg[1:QUALIFY_TO_SUM];
  integer step;

  always @(posedge clk) begin
    if (rst) qualify_pipe_reg <= {QUALIFY_TO_SUM{1'b0}};
    else qualify_pipe_reg <= {qualify_pipe_reg[QUALIFY_TO_SUM-1:1], qualify_valid};
    qualify_set_pipe_reg[1] <= qualify_set;
    for (step = 2; step <= QUALIFY_TO_SUM; step = step + 1) begin
      qualify_set_pipe_reg[step] <= qualify_set_pipe_reg[step-1];
    end
  end

  wire                          count_valid = qualify_pipe_reg[QUALIFY_TO_COUNT];
  wire [                   1:0] count_set = qualify_set_pipe_reg[QUALIFY_TO_COUNT];
  wire                          sum_done = qualify_pipe_reg[QUALIFY_TO_SUM];
  wire [                   1:0] done_set = qualify_set_pipe_reg[QUALIFY_TO_SUM];
  wire [                   7:0] eligible_count;
  wire [`ABD_EVENT_E_WIDTH-1:0] sent_energy;

  // SLOT ISSUE
  reg                           issue_active_reg;
  reg  [                   1:0] issue_set_reg;
  reg  [    `ABD_SEQ_WIDTH-1:0] issue_seq_reg;
  reg  [                   6:0] issue_rank_reg;
  reg  [                   7:0] issue_left_reg;
  wire [                   1:0] frame1_set = frame1_seq_reg[1:0];
  wire [                   1:0] frame2_set = frame2_seq_reg[1:0];

  always @(posedge clk) begin
    if (rst) begin
      issue_active_reg <= 1'b0;
      issue_left_reg   <= 8'd0;
    end else if (frame1_valid_reg) begin
      issue_active_reg <= set_slots_reg[frame1_set] != 8'd0;
      issue_left_reg   <= set_slots_reg[frame1_set];
    end else if (issue_active_reg) begin
      issue_active_reg <= issue_left_reg != 8'd1;
      issue_left_reg   <= issue_left_reg - 8'd1;
    end
    if (frame1_valid_reg) begin
      issue_set_reg  <= frame1_set;
      issue_seq_reg  <= frame1_seq_reg;
      issue_rank_reg <= 7'd0;
    end else if (issue_active_reg) begin
      issue_rank_reg <= issue_rank_reg + 7'd1;
    end
  end

  // The entry is released once its last slot has been looked up
  wire free_header = frame2_valid_reg && set_slots_reg[frame2_set] == 8'd0;
  wire free_valid = free_header || (issue_active_reg && issue_left_reg == 8'd1);
  wire [1:0] free_set = free_header ? frame2_set : issue_set_reg;
  wire [`ABD_SEQ_WIDTH-1:0] free_seq = free_header ? frame2_seq_reg : issue_seq_reg;

  // RANKS
  wire lookup_found;
  wire [`ABD_SEED_ID_WIDTH-1:0] lookup_id;

  abd_out_rank #(
      .CLUSTERS            (CLUSTERS),
      .SUM_LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE)
  ) u_rank (
      .clk(clk),
      .rst(rst),
      .claim_sets(claim),
      .group_valid(s_prp_valid),
      .group_set(prp_set),
      .group_bank(s_prp_seq[0]),
      .group_base(s_prp_base_id),
      .group_lanes(s_prp_lane_valid),
      .group_energy(lane_energy),
      .qualify_valid(qualify_valid),
      .qualify_set(qualify_set),
      .qualify_threshold(set_threshold_reg[qualify_set]),
      .qualify_slots(set_slots_reg[qualify_set]),
      .eligible_count(eligible_count),
      .sum_energy(sent_energy),
      .lookup_set(issue_set_reg),
      .lookup_rank(issue_rank_reg),
      .lookup_found_reg(lookup_found),
      .lookup_id_reg(lookup_id)
  );

  // EVENT STATE
  // A claim comes after the other updates, so a stale event finishing on the same cycle cannot
  // mark the new one. Arrivals on the claim cycle are kept.
  always @(posedge clk) begin : event_state
    integer set_index;

    if (rst) begin
      owned_reg   <= {SETS{1'b0}};
      tags_reg    <= {SETS{1'b0}};
      ended_reg   <= {SETS{1'b0}};
      started_reg <= {SETS{1'b0}};
      ready_reg   <= {SETS{1'b0}};
    end else begin
      if (free_valid && set_seq_reg[free_set] == free_seq) owned_reg[free_set] <= 1'b0;
      if (qualify_valid) started_reg[qualify_set] <= 1'b1;
      if (sum_done) ready_reg[done_set] <= 1'b1;
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        if (claim[set_index]) begin
          owned_reg[set_index]   <= 1'b1;
          tags_reg[set_index]    <= 1'b0;
          ended_reg[set_index]   <= 1'b0;
          started_reg[set_index] <= 1'b0;
          ready_reg[set_index]   <= 1'b0;
        end
      end
      if (s_unp_event_valid) tags_reg[unp_set] <= 1'b1;
      if (s_prp_event_end) ended_reg[end_set] <= 1'b1;
    end
  end

  // EVENT STORE UPDATES
  always @(posedge clk) begin : event_store
    integer set_index;

    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      if (prp_claim[set_index]) set_seq_reg[set_index] <= s_prp_seq;
      else if (unp_claim[set_index]) set_seq_reg[set_index] <= s_unp_event_seq;
      else if (end_claim[set_index]) set_seq_reg[set_index] <= s_prp_event_seq;
    end

    if (s_unp_event_valid) begin
      set_epoch_reg[unp_set]      <= s_unp_event_epoch;
      set_time_mode_reg[unp_set]  <= event_scalars[`ABD_CS_TIME_MODE];
      set_split_mode_reg[unp_set] <= event_scalars[`ABD_CS_SPLIT_MODE];
      set_p_reg[unp_set]          <= s_unp_event_p;
      set_bunch_reg[unp_set]      <= s_unp_event_bunch;
      set_orbit_reg[unp_set]      <= s_unp_event_orbit;
      set_total_reg[unp_set]      <= s_unp_event_total;
      set_usable_reg[unp_set]     <= s_unp_event_usable;
      set_errors_reg[unp_set]     <= s_unp_event_error_lanes;
      set_slots_reg[unp_set]      <= event_slots;
      set_threshold_reg[unp_set]  <= event_scalars[`ABD_CS_OUT_THRESHOLD];
    end

    if (s_prp_event_end) begin
      set_clusters_reg[end_set]    <= s_prp_cluster_count;
      set_unclustered_reg[end_set] <= s_prp_unclustered;
    end

    // Flags of the tags and of the event end are merged, whichever comes first. The tower flag
    // comes after the tags of its event, which have claimed the entry by then, so it only joins
    // an entry that holds its event.
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      set_flags_reg[set_index] <= (claim[set_index] ? {`ABD_FLAG_WIDTH{1'b0}} :
                                   set_flags_reg[set_index]) |
          (s_unp_event_valid && unp_set == set_index[1:0] ? s_unp_event_flags : {`ABD_FLAG_WIDTH{1'b0}}) |
          (s_twr_event_valid && twr_held && twr_set == set_index[1:0] ? s_twr_event_flags : {`ABD_FLAG_WIDTH{1'b0}}) |
          (s_prp_event_end && end_set == set_index[1:0] ? s_prp_event_flags : {`ABD_FLAG_WIDTH{1'b0}});
    end

    // A group in the energy pipeline belongs to the event that claimed its set two cycles before
    for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
      if (claim[set_index]) begin
        set_energy_reg[set_index]   <= {`ABD_EVENT_E_WIDTH{1'b0}};
        set_eligible_reg[set_index] <= 8'd0;
        set_not_sent_reg[set_index] <= {`ABD_EVENT_E_WIDTH{1'b0}};
      end else begin
        if (group_valid_reg && group_set_reg == set_index[1:0]) begin
          set_energy_reg[set_index] <= set_energy_reg[set_index] +
              {{(`ABD_EVENT_E_WIDTH - E_WIDTH - 2) {1'b0}}, group_energy_reg};
        end
        if (count_valid && count_set == set_index[1:0])
          set_eligible_reg[set_index] <= eligible_count;
        if (sum_done && done_set == set_index[1:0]) begin
          set_not_sent_reg[set_index] <= set_energy_reg[set_index] - sent_energy;
        end
      end
    end
  end

  // HEADER
  // The eligible count of an event forced at its frame start is taken straight from the counter
  wire [7:0] frame_slots = set_slots_reg[frame2_set];
  wire [7:0] frame_eligible = count_valid && count_set == frame2_set ? eligible_count :
      set_eligible_reg[frame2_set];
  wire [7:0] frame_sent = frame_eligible < frame_slots ? frame_eligible : frame_slots;
  wire frame_truncated = frame_eligible > frame_slots;
  wire frame_late = !(owned_reg[frame2_set] && ready_reg[frame2_set] &&
                      set_seq_reg[frame2_set] == frame2_seq_reg);
  wire [`ABD_FLAG_WIDTH-1:0] frame_flags = set_flags_reg[frame2_set] |
      ({{(`ABD_FLAG_WIDTH - 1) {1'b0}}, frame_truncated} << `ABD_FLAG_OUT_TRUNC) |
      ({{(`ABD_FLAG_WIDTH - 1) {1'b0}}, frame_late} << `ABD_FLAG_LATE);

  wire [63:0] header_lane0 = {
    `ABD_OUT_MARKER,
    set_epoch_reg[frame2_set],
    set_p_reg[frame2_set],
    set_split_mode_reg[frame2_set],
    set_time_mode_reg[frame2_set],
    set_bunch_reg[frame2_set],
    frame2_seq_reg,
    frame_slots,
    2'd0,
    frame_flags
  };
  wire [63:0] header_lane1 = {
    set_orbit_reg[frame2_set], set_clusters_reg[frame2_set], frame_eligible, frame_sent, 8'd0
  };
  wire [63:0] header_lane2 = {set_total_reg[frame2_set], set_unclustered_reg[frame2_set]};
  wire [63:0] header_lane3 = {
    set_not_sent_reg[frame2_set], set_usable_reg[frame2_set], set_errors_reg[frame2_set]
  };

  reg header_valid_reg;
  reg [`ABD_OUT_WIDTH-1:0] header_reg;

  always @(posedge clk) begin
    if (rst) header_valid_reg <= 1'b0;
    else header_valid_reg <= frame2_valid_reg;
    header_reg <= {header_lane3, header_lane2, header_lane1, header_lane0};
  end

  // RESULT STORE
  // Four banks by ID mod 4, so a group of four consecutive IDs writes each bank once. The address
  // is the set and ID / 4.
  reg                       slot_valid_reg;
  reg                       slot_found_reg;
  reg  [               1:0] slot_bank_reg;
  wire [`ABD_OUT_WIDTH-1:0] bank_read        [0:LANES-1];
  reg                       lookup_valid_reg;
  reg  [               1:0] lookup_set_reg;
  reg  [               6:0] lookup_rank_reg;

  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg <= 1'b0;
      slot_valid_reg   <= 1'b0;
    end else begin
      lookup_valid_reg <= issue_active_reg;
      slot_valid_reg   <= lookup_valid_reg;
    end
    lookup_set_reg  <= issue_set_reg;
    lookup_rank_reg <= issue_rank_reg;

    // Eligible clusters hold the leading ranks
    slot_found_reg  <= lookup_found && {1'b0, lookup_rank_reg} < set_eligible_reg[lookup_set_reg];
    slot_bank_reg   <= lookup_id[1:0];
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
      wire [1:0] source = lane[1:0] - s_prp_base_id[1:0];
      wire [`ABD_SEED_ID_WIDTH-1:0] write_id = s_prp_base_id + {5'd0, source};
      wire unused_write_bits = ^write_id[1:0];

      abd_ram_1r1w #(
          .WIDTH(`ABD_OUT_WIDTH),
          .DEPTH(STORE_DEPTH),
          .ADDR_WIDTH(7)
      ) u_store (
          .clk(clk),
          .write_enable(s_prp_valid && s_prp_lane_valid[source]),
          .write_address({prp_set, write_id[6:2]}),
          .write_data(s_prp_record[source*`ABD_OUT_WIDTH+:`ABD_OUT_WIDTH]),
          .read_enable(lookup_valid_reg && lookup_found && lookup_id[1:0] == lane[1:0]),
          .read_address({lookup_set_reg, lookup_id[6:2]}),
          .read_data(bank_read[lane])
      );
    end
  endgenerate

  // OUTPUT LANES
  always @(posedge clk) begin
    if (rst) begin
      m_out_valid <= 1'b0;
      m_out_sof   <= 1'b0;
      m_out_data  <= {`ABD_OUT_WIDTH{1'b0}};
    end else begin
      m_out_valid <= header_valid_reg || slot_valid_reg;
      m_out_sof   <= header_valid_reg;
      if (header_valid_reg) m_out_data <= header_reg;
      else if (slot_valid_reg && slot_found_reg) m_out_data <= bank_read[slot_bank_reg];
      else m_out_data <= {`ABD_OUT_WIDTH{1'b0}};
    end
  end

  // STATISTICS
  reg [31:0] truncated_count_reg;
  reg [31:0] late_count_reg;

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      truncated_count_reg <= 32'd0;
      late_count_reg      <= 32'd0;
    end else if (frame2_valid_reg) begin
      if (frame_truncated && truncated_count_reg != 32'hFFFFFFFF) begin
        truncated_count_reg <= truncated_count_reg + 32'd1;
      end
      if (frame_late && late_count_reg != 32'hFFFFFFFF) late_count_reg <= late_count_reg + 32'd1;
    end
  end

  // CONFIGURATION PORT
  wire hit_truncated = cfg_addr == `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_TRUNCATED;
  wire hit_late = cfg_addr == `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_LATE;

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit   <= 1'b0;
      cfg_rdata <= 32'd0;
    end else begin
      cfg_hit <= cfg_valid && (hit_truncated || hit_late);
      if (cfg_valid && !cfg_write && hit_truncated) cfg_rdata <= truncated_count_reg;
      else if (cfg_valid && !cfg_write && hit_late) cfg_rdata <= late_count_reg;
      else cfg_rdata <= 32'd0;
    end
  end

  // Only the output fields of the scalar set are read, and a period's slot count fits eight bits
  wire unused_inputs = ^{event_scalars, period_slots[8]};

endmodule
