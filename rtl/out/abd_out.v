// Output selection of the top N clusters and frame packer.
`include "abd_ctp_defs.vh"

module abd_out (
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
    // frame schedule
    input  wire                           frm_start,
    input  wire [     `ABD_SEQ_WIDTH-1:0] frm_seq,
    // configuration
    input  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input  wire                           cfg_valid,
    input  wire                           cfg_write,
    input  wire [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire [`ABD_CFG_DATA_WIDTH-1:0] cfg_wdata,
    input  wire                           cfg_bank,
    input  wire                           cfg_copy,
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
  localparam END_TO_SUM = 3;  // cycles from the event end until the last ranks are written

  // EVENT STORE, ONE ENTRY PER SET (SEQ MOD 4)
  reg set_valid_reg[0:SETS-1];
  reg set_ready_reg[0:SETS-1];  // sent energy known
  reg [`ABD_SEQ_WIDTH-1:0] set_seq_reg[0:SETS-1];
  reg set_epoch_reg[0:SETS-1];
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
  wire [1:0] unp_set = s_unp_event_seq[1:0];

  // CLUSTER INTAKE
  wire [1:0] prp_set = s_prp_seq[1:0];
  wire [E_WIDTH-1:0] threshold = set_threshold_reg[prp_set];
  wire [LANES-1:0] lane_eligible;
  wire [LANES*E_WIDTH-1:0] lane_energy;
  wire [LANES-1:0] lane_counted = s_prp_valid ? s_prp_lane_valid & lane_eligible : 4'd0;
  wire [2:0]                eligible_added = {2'd0, lane_counted[0]} + {2'd0, lane_counted[1]} +
                                             {2'd0, lane_counted[2]} + {2'd0, lane_counted[3]};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_intake
      wire [E_WIDTH-1:0] energy = s_prp_record[lane*`ABD_OUT_WIDTH+:E_WIDTH];

      assign lane_energy[lane*E_WIDTH+:E_WIDTH] = energy;
      assign lane_eligible[lane] = energy >= threshold;
    end
  endgenerate

  // Energy of every cluster, summed over three cycles
  reg  [  E_WIDTH:0] pair_low_reg;
  reg  [  E_WIDTH:0] pair_high_reg;
  reg                pair_valid_reg;
  reg  [        1:0] pair_set_reg;
  reg  [E_WIDTH+1:0] group_energy_reg;
  reg                group_valid_reg;
  reg  [        1:0] group_set_reg;

  wire [E_WIDTH-1:0] masked_energy    [0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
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

  // EVENT END AND SENT ENERGY
  // The sum starts once the ranks of the last group are written and takes three cycles
  reg     [             END_TO_SUM:1] end_pipe_reg;
  reg     [                      1:0] end_set_pipe_reg [1:END_TO_SUM+3];
  reg                                 end_bank_pipe_reg[  1:END_TO_SUM];
  reg     [END_TO_SUM+3:END_TO_SUM+1] sum_pipe_reg;
  integer                             step;

  always @(posedge clk) begin
    if (rst) begin
      end_pipe_reg <= {END_TO_SUM{1'b0}};
      sum_pipe_reg <= 3'd0;
    end else begin
      end_pipe_reg <= {end_pipe_reg[END_TO_SUM-1:1], s_prp_event_end};
      sum_pipe_reg <= {sum_pipe_reg[END_TO_SUM+2:END_TO_SUM+1], end_pipe_reg[END_TO_SUM]};
    end
    end_set_pipe_reg[1]  <= s_prp_event_seq[1:0];
    end_bank_pipe_reg[1] <= s_prp_event_seq[0];
    for (step = 2; step <= END_TO_SUM + 3; step = step + 1) begin
      end_set_pipe_reg[step] <= end_set_pipe_reg[step-1];
    end
    for (step = 2; step <= END_TO_SUM; step = step + 1) begin
      end_bank_pipe_reg[step] <= end_bank_pipe_reg[step-1];
    end
  end

  wire [                   1:0] sum_set = end_set_pipe_reg[END_TO_SUM];
  wire [`ABD_EVENT_E_WIDTH-1:0] sent_energy;
  wire [                   1:0] done_set = end_set_pipe_reg[END_TO_SUM+3];

  // FRAME REQUESTS
  reg                           frame1_valid_reg;
  reg  [    `ABD_SEQ_WIDTH-1:0] frame1_seq_reg;
  reg                           frame2_valid_reg;
  reg  [    `ABD_SEQ_WIDTH-1:0] frame2_seq_reg;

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

  // SLOT ISSUE
  reg        issue_active_reg;
  reg  [1:0] issue_set_reg;
  reg  [6:0] issue_rank_reg;
  reg  [7:0] issue_left_reg;
  wire [1:0] frame1_set = frame1_seq_reg[1:0];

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
      issue_rank_reg <= 7'd0;
    end else if (issue_active_reg) begin
      issue_rank_reg <= issue_rank_reg + 7'd1;
    end
  end

  // RANKS
  wire                          lookup_found;
  wire [`ABD_SEED_ID_WIDTH-1:0] lookup_id;

  abd_out_rank u_rank (
      .clk(clk),
      .rst(rst),
      .init_valid(s_unp_event_valid),
      .init_set(unp_set),
      .group_valid(s_prp_valid),
      .group_set(prp_set),
      .group_bank(s_prp_seq[0]),
      .group_base(s_prp_base_id),
      .group_lanes(s_prp_lane_valid),
      .group_eligible(lane_eligible),
      .group_energy(lane_energy),
      .sum_valid(end_pipe_reg[END_TO_SUM]),
      .sum_set(sum_set),
      .sum_bank(end_bank_pipe_reg[END_TO_SUM]),
      .sum_count(set_slots_reg[sum_set]),
      .sum_energy(sent_energy),
      .lookup_set(issue_set_reg),
      .lookup_rank(issue_rank_reg),
      .lookup_found_reg(lookup_found),
      .lookup_id_reg(lookup_id)
  );

  // EVENT STORE UPDATES
  // Writes of one set never meet: an event's tags arrive before its clusters, its end after them,
  // and the set is not reused until its frame has been sent.
  integer set_index;

  always @(posedge clk) begin
    if (rst) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        set_valid_reg[set_index] <= 1'b0;
        set_ready_reg[set_index] <= 1'b0;
      end
    end else begin
      if (s_unp_event_valid) begin
        set_valid_reg[unp_set] <= 1'b1;
        set_ready_reg[unp_set] <= 1'b0;
      end
      if (sum_pipe_reg[END_TO_SUM+3]) set_ready_reg[done_set] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_unp_event_valid) begin
      set_seq_reg[unp_set]       <= s_unp_event_seq;
      set_epoch_reg[unp_set]     <= s_unp_event_epoch;
      set_p_reg[unp_set]         <= s_unp_event_p;
      set_bunch_reg[unp_set]     <= s_unp_event_bunch;
      set_orbit_reg[unp_set]     <= s_unp_event_orbit;
      set_total_reg[unp_set]     <= s_unp_event_total;
      set_usable_reg[unp_set]    <= s_unp_event_usable;
      set_errors_reg[unp_set]    <= s_unp_event_error_lanes;
      set_slots_reg[unp_set]     <= event_slots;
      set_threshold_reg[unp_set] <= event_scalars[`ABD_CS_OUT_THRESHOLD];
    end

    // Flags of the tags and of the event end are merged
    if (s_unp_event_valid) set_flags_reg[unp_set] <= s_unp_event_flags;
    if (s_prp_event_end) begin
      set_flags_reg[s_prp_event_seq[1:0]] <= set_flags_reg[s_prp_event_seq[1:0]] | s_prp_event_flags;
    end

    if (s_prp_event_end) begin
      set_clusters_reg[s_prp_event_seq[1:0]]    <= s_prp_cluster_count;
      set_unclustered_reg[s_prp_event_seq[1:0]] <= s_prp_unclustered;
    end

    // An event's tags and another event's clusters can arrive together, so both are written
    if (s_unp_event_valid) set_eligible_reg[unp_set] <= 8'd0;
    if (s_prp_valid)
      set_eligible_reg[prp_set] <= set_eligible_reg[prp_set] + {5'd0, eligible_added};

    if (s_unp_event_valid) set_energy_reg[unp_set] <= {`ABD_EVENT_E_WIDTH{1'b0}};
    if (group_valid_reg) begin
      set_energy_reg[group_set_reg] <= set_energy_reg[group_set_reg] +
          {{(`ABD_EVENT_E_WIDTH - E_WIDTH - 2) {1'b0}}, group_energy_reg};
    end

    if (sum_pipe_reg[END_TO_SUM+3])
      set_not_sent_reg[done_set] <= set_energy_reg[done_set] - sent_energy;
  end

  // HEADER
  wire [1:0] frame2_set = frame2_seq_reg[1:0];
  wire [7:0] frame_slots = set_slots_reg[frame2_set];
  wire [7:0] frame_eligible = set_eligible_reg[frame2_set];
  wire [7:0] frame_sent = frame_eligible < frame_slots ? frame_eligible : frame_slots;
  wire frame_truncated = frame_eligible > frame_slots;
  wire       frame_late = !(set_valid_reg[frame2_set] && set_ready_reg[frame2_set] &&
                            set_seq_reg[frame2_set] == frame2_seq_reg);
  wire [`ABD_FLAG_WIDTH-1:0] frame_flags = set_flags_reg[frame2_set] |
      ({{(`ABD_FLAG_WIDTH - 1) {1'b0}}, frame_truncated} << `ABD_FLAG_OUT_TRUNC) |
      ({{(`ABD_FLAG_WIDTH - 1) {1'b0}}, frame_late} << `ABD_FLAG_LATE);

  wire [63:0] header_lane0 = {
    `ABD_OUT_MARKER,
    set_epoch_reg[frame2_set],
    set_p_reg[frame2_set],
    2'd0,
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

  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg <= 1'b0;
      slot_valid_reg   <= 1'b0;
    end else begin
      lookup_valid_reg <= issue_active_reg;
      slot_valid_reg   <= lookup_valid_reg;
    end
    lookup_set_reg <= issue_set_reg;
    slot_found_reg <= lookup_found;
    slot_bank_reg  <= lookup_id[1:0];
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

  // Only the scalars of the output unit are used, and the unit has no tables to write or copy
  wire unused_inputs = ^{cfg_wdata, cfg_bank, cfg_copy, event_scalars, period_slots[8],
                         s_prp_seq[`ABD_SEQ_WIDTH-1:2], s_prp_event_seq[`ABD_SEQ_WIDTH-1:2]};

endmodule
