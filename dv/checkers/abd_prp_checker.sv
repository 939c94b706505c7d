module abd_prp_checker #(
    parameter int LATENCY = 13,
    parameter int LANES = 4
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          s_acc_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_acc_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0] s_acc_base_id,
    input logic [LANES-1:0]              s_acc_lane_valid,
    input logic [LANES*`ABD_CSUM_WIDTH-1:0] s_acc_csum,
    input logic                          s_acc_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_acc_event_seq,
    input logic [7:0]                    s_acc_cluster_count,
    input logic [`ABD_EVENT_E_WIDTH-1:0] s_acc_unclustered,
    input logic [`ABD_FLAG_WIDTH-1:0]    s_acc_event_flags,
    input logic                          m_prp_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]     m_prp_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0] m_prp_base_id,
    input logic [LANES-1:0]              m_prp_lane_valid,
    input logic [LANES*`ABD_OUT_WIDTH-1:0] m_prp_record,
    input logic                          m_prp_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]     m_prp_event_seq,
    input logic [7:0]                    m_prp_cluster_count,
    input logic [`ABD_EVENT_E_WIDTH-1:0] m_prp_unclustered,
    input logic [`ABD_FLAG_WIDTH-1:0]    m_prp_event_flags
);

  // EVENT ORDER AT THE INPUT
  // An event end may share a cycle with a group of the next event, and then the end comes first.
  // Ends may come on consecutive cycles.
  logic                          open_reg;      // clusters of the current event were seen
  logic [`ABD_SEQ_WIDTH-1:0]     open_seq_reg;
  logic [7:0]                    next_id_reg;   // lowest ID the next group may carry
  logic                          ended_reg;     // an event end was seen since reset
  logic [`ABD_SEQ_WIDTH-1:0]     ended_seq_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg    <= 1'b0;
      ended_reg   <= 1'b0;
      next_id_reg <= '0;
    end else begin
      if (s_acc_event_end) begin
        open_reg      <= 1'b0;
        ended_reg     <= 1'b1;
        ended_seq_reg <= s_acc_event_seq;
        next_id_reg   <= '0;
      end
      if (s_acc_valid) begin
        open_reg     <= 1'b1;
        open_seq_reg <= s_acc_seq;
        next_id_reg  <= 8'(s_acc_base_id) + 8'(LANES);
      end
    end
  end

  logic [7:0] lowest_id;
  assign lowest_id = s_acc_event_end ? 8'd0 : next_id_reg;

  group_has_a_cluster :
  assert property (@(posedge clk) disable iff (rst) s_acc_valid |-> s_acc_lane_valid != '0);

  group_in_one_event :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid && open_reg && !s_acc_event_end |-> s_acc_seq == open_seq_reg);

  groups_in_id_order :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid |-> 8'(s_acc_base_id) >= lowest_id && 8'(s_acc_base_id) + 8'd3 <= 8'd130);

  group_beside_an_end_is_of_the_next_event :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid && s_acc_event_end |-> s_acc_seq == s_acc_event_seq + 1'b1);

  event_end_closes_open_event :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_event_end && open_reg |-> s_acc_event_seq == open_seq_reg);

  events_in_sequence :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_event_end && ended_reg |-> s_acc_event_seq == ended_seq_reg + 1'b1);

  clusters_after_previous_end :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid && !s_acc_event_end && ended_reg && !open_reg |-> s_acc_seq == ended_seq_reg + 1'b1);

  // FIXED LATENCY AND ORDER AT THE OUTPUT
  // Every group and every event end is compared with the input exactly LATENCY cycles earlier,
  // which also proves that the output order is the input order.
  typedef struct packed {
    logic                          valid;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [LANES-1:0]              lane_valid;
    logic                          event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     event_seq;
    logic [7:0]                    cluster_count;
    logic [`ABD_EVENT_E_WIDTH-1:0] unclustered;
    logic [`ABD_FLAG_WIDTH-1:0]    event_flags;
  } transfer_t;

  transfer_t          delay_reg[LATENCY];
  logic [LATENCY-1:0] clean_reg;   // bit k: no reset in the last k+1 cycles

  always_ff @(posedge clk) begin
    clean_reg <= rst ? '0 : {clean_reg[LATENCY-2:0], 1'b1};
    delay_reg[0] <= '{s_acc_valid, s_acc_seq, s_acc_base_id, s_acc_lane_valid, s_acc_event_end,
                      s_acc_event_seq, s_acc_cluster_count, s_acc_unclustered, s_acc_event_flags};
    for (int stage = 1; stage < LATENCY; stage++) delay_reg[stage] <= delay_reg[stage-1];
  end

  transfer_t delayed;
  assign delayed = delay_reg[LATENCY-1];

  group_latency_fixed :
  assert property (@(posedge clk) disable iff (rst)
    clean_reg[LATENCY-1] |-> m_prp_valid == delayed.valid);

  event_end_latency_fixed :
  assert property (@(posedge clk) disable iff (rst)
    clean_reg[LATENCY-1] |-> m_prp_event_end == delayed.event_end);

  group_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_valid |-> m_prp_seq == delayed.seq && m_prp_base_id == delayed.base_id &&
      m_prp_lane_valid == delayed.lane_valid);

  event_end_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_event_end |-> m_prp_event_seq == delayed.event_seq &&
      m_prp_cluster_count == delayed.cluster_count && m_prp_unclustered == delayed.unclustered &&
      m_prp_event_flags == delayed.event_flags);

  nothing_out_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !clean_reg[LATENCY-1] |-> !m_prp_valid && !m_prp_event_end);

  // Ends that came one after another leave one after another
  logic                      out_ended_reg;
  logic [`ABD_SEQ_WIDTH-1:0] out_ended_seq_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      out_ended_reg <= 1'b0;
    end else if (m_prp_event_end) begin
      out_ended_reg     <= 1'b1;
      out_ended_seq_reg <= m_prp_event_seq;
    end
  end

  event_ends_leave_in_sequence :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_event_end && out_ended_reg |-> m_prp_event_seq == out_ended_seq_reg + 1'b1);

  no_group_after_its_event_end :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_valid && out_ended_reg |-> m_prp_seq != out_ended_seq_reg);

  // CLUSTER TIME
  // Time valid of each record is Et > 0 of its sums LATENCY cycles earlier, and T is 0 without it
  logic [LANES-1:0] timed_in;
  logic [LANES-1:0] timed_reg[LATENCY];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_time
    logic [`ABD_CSUM_WIDTH-1:0] csum;
    logic [`ABD_OUT_WIDTH-1:0]  record;

    assign csum = s_acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH];
    assign record = m_prp_record[lane*`ABD_OUT_WIDTH+:`ABD_OUT_WIDTH];
    assign timed_in[lane] = csum[`ABD_CSUM_ET] != '0;

    // Only the timed energy and the time fields are read here
    wire unused_fields = &{1'b0, csum, record};

    time_valid_is_timed_energy :
    assert property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && clean_reg[LATENCY-1] |->
        record[`ABD_REC_TIME_VALID] == timed_reg[LATENCY-1][lane]);

    time_zero_without_timed_energy :
    assert property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && clean_reg[LATENCY-1] && !timed_reg[LATENCY-1][lane] |->
        record[`ABD_REC_TIME] == '0);

    cover_time_valid :
    cover property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && record[`ABD_REC_TIME_VALID]);
  end

  always_ff @(posedge clk) begin
    timed_reg[0] <= timed_in;
    for (int stage = 1; stage < LATENCY; stage++) timed_reg[stage] <= timed_reg[stage-1];
  end

  // SHARED CELLS
  // The shared count of each record is the one of its sums LATENCY cycles earlier
  logic [LANES*`ABD_SHARED_WIDTH-1:0] shared_in;
  logic [LANES*`ABD_SHARED_WIDTH-1:0] shared_reg[LATENCY];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shared
    logic [`ABD_CSUM_WIDTH-1:0] csum;
    logic [`ABD_OUT_WIDTH-1:0]  record;

    assign csum = s_acc_csum[lane*`ABD_CSUM_WIDTH+:`ABD_CSUM_WIDTH];
    assign record = m_prp_record[lane*`ABD_OUT_WIDTH+:`ABD_OUT_WIDTH];
    assign shared_in[lane*`ABD_SHARED_WIDTH+:`ABD_SHARED_WIDTH] = csum[`ABD_CSUM_SHARED];

    // Only the shared fields are read here
    wire unused_fields = &{1'b0, csum, record};

    shared_is_sums_shared :
    assert property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && clean_reg[LATENCY-1] |->
        record[`ABD_REC_SHARED] ==
          shared_reg[LATENCY-1][lane*`ABD_SHARED_WIDTH+:`ABD_SHARED_WIDTH]);

    cover_shared :
    cover property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && record[`ABD_REC_SHARED] != '0);

    cover_shared_saturated :
    cover property (@(posedge clk) disable iff (rst)
      m_prp_valid && m_prp_lane_valid[lane] && record[`ABD_REC_SHARED] == `ABD_SHARED_MAX);
  end

  always_ff @(posedge clk) begin
    shared_reg[0] <= shared_in;
    for (int stage = 1; stage < LATENCY; stage++) shared_reg[stage] <= shared_reg[stage-1];
  end

  // COVER POINTS
  cover_end_beside_group :
  cover property (@(posedge clk) disable iff (rst) s_acc_valid && s_acc_event_end);

endmodule

bind abd_prp abd_prp_checker #(
    .LATENCY(LATENCY),
    .LANES  (LANES)
) u_checker (
    .clk(clk),
    .rst(rst),
    .s_acc_valid(s_acc_valid),
    .s_acc_seq(s_acc_seq),
    .s_acc_base_id(s_acc_base_id),
    .s_acc_lane_valid(s_acc_lane_valid),
    .s_acc_csum(s_acc_csum),
    .s_acc_event_end(s_acc_event_end),
    .s_acc_event_seq(s_acc_event_seq),
    .s_acc_cluster_count(s_acc_cluster_count),
    .s_acc_unclustered(s_acc_unclustered),
    .s_acc_event_flags(s_acc_event_flags),
    .m_prp_valid(m_prp_valid),
    .m_prp_seq(m_prp_seq),
    .m_prp_base_id(m_prp_base_id),
    .m_prp_lane_valid(m_prp_lane_valid),
    .m_prp_record(m_prp_record),
    .m_prp_event_end(m_prp_event_end),
    .m_prp_event_seq(m_prp_event_seq),
    .m_prp_cluster_count(m_prp_cluster_count),
    .m_prp_unclustered(m_prp_unclustered),
    .m_prp_event_flags(m_prp_event_flags)
);
