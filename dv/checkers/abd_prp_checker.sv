module abd_prp_checker #(
    parameter int LATENCY = 13
) (
    input logic                          clk,
    input logic                          rst,
    input logic                          s_acc_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_acc_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0] s_acc_base_id,
    input logic [3:0]                    s_acc_lane_valid,
    input logic                          s_acc_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]     s_acc_event_seq,
    input logic                          m_prp_valid,
    input logic [`ABD_SEQ_WIDTH-1:0]     m_prp_seq,
    input logic [`ABD_SEED_ID_WIDTH-1:0] m_prp_base_id,
    input logic [3:0]                    m_prp_lane_valid,
    input logic                          m_prp_event_end,
    input logic [`ABD_SEQ_WIDTH-1:0]     m_prp_event_seq
);

  // EVENT ORDER AT THE INPUT
  logic                          open_reg;      // clusters of the current event were seen
  logic [`ABD_SEQ_WIDTH-1:0]     open_seq_reg;
  logic [7:0]                    next_id_reg;   // lowest ID the next group may carry
  logic                          ended_reg;     // an event end was seen since reset
  logic [`ABD_SEQ_WIDTH-1:0]     ended_seq_reg;
  int                            since_end_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg      <= 1'b0;
      ended_reg     <= 1'b0;
      next_id_reg   <= '0;
      since_end_reg <= LATENCY;
    end else begin
      since_end_reg <= s_acc_event_end ? 0 : since_end_reg + 1;
      if (s_acc_valid) begin
        open_reg     <= 1'b1;
        open_seq_reg <= s_acc_seq;
        next_id_reg  <= 8'(s_acc_base_id) + 8'd4;
      end
      if (s_acc_event_end) begin
        open_reg      <= 1'b0;
        ended_reg     <= 1'b1;
        ended_seq_reg <= s_acc_event_seq;
        next_id_reg   <= '0;
      end
    end
  end

  group_has_a_cluster :
  assert property (@(posedge clk) disable iff (rst) s_acc_valid |-> s_acc_lane_valid != 4'd0);

  group_in_one_event :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid && open_reg |-> s_acc_seq == open_seq_reg);

  groups_in_id_order :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid |-> 8'(s_acc_base_id) >= next_id_reg && 8'(s_acc_base_id) + 8'd3 <= 8'd130);

  no_cluster_with_its_event_end :
  assert property (@(posedge clk) disable iff (rst) !(s_acc_valid && s_acc_event_end));

  event_end_closes_open_event :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_event_end && open_reg |-> s_acc_event_seq == open_seq_reg);

  events_in_sequence :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_event_end && ended_reg |-> s_acc_event_seq == ended_seq_reg + 1'b1);

  clusters_after_previous_end :
  assert property (@(posedge clk) disable iff (rst)
    s_acc_valid && ended_reg && !open_reg |-> s_acc_seq == ended_seq_reg + 1'b1);

  // The event fields are held in one register while the end travels the pipeline
  event_ends_spaced :
  assert property (@(posedge clk) disable iff (rst) s_acc_event_end |-> since_end_reg >= LATENCY);

  // FIXED LATENCY AT THE OUTPUT
  typedef struct packed {
    logic                          valid;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [3:0]                    lane_valid;
    logic                          event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     event_seq;
  } transfer_t;

  transfer_t          delay_reg[LATENCY];
  logic [LATENCY-1:0] clean_reg;   // bit k: no reset in the last k+1 cycles

  always_ff @(posedge clk) begin
    clean_reg <= rst ? '0 : {clean_reg[LATENCY-2:0], 1'b1};
    delay_reg[0] <= '{s_acc_valid, s_acc_seq, s_acc_base_id, s_acc_lane_valid, s_acc_event_end,
                      s_acc_event_seq};
    for (int stage = 1; stage < LATENCY; stage++) delay_reg[stage] <= delay_reg[stage-1];
  end

  transfer_t delayed;
  assign delayed = delay_reg[LATENCY-1];

  output_follows_input :
  assert property (@(posedge clk) disable iff (rst)
    clean_reg[LATENCY-1] |-> m_prp_valid == delayed.valid && m_prp_event_end == delayed.event_end);

  output_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_valid |-> m_prp_seq == delayed.seq && m_prp_base_id == delayed.base_id &&
      m_prp_lane_valid == delayed.lane_valid);

  event_end_fields_follow_input :
  assert property (@(posedge clk) disable iff (rst)
    m_prp_event_end |-> m_prp_event_seq == delayed.event_seq);

  nothing_out_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !clean_reg[LATENCY-1] |-> !m_prp_valid && !m_prp_event_end);

endmodule

bind abd_prp abd_prp_checker #(
    .LATENCY(LATENCY)
) u_checker (
    .clk(clk),
    .rst(rst),
    .s_acc_valid(s_acc_valid),
    .s_acc_seq(s_acc_seq),
    .s_acc_base_id(s_acc_base_id),
    .s_acc_lane_valid(s_acc_lane_valid),
    .s_acc_event_end(s_acc_event_end),
    .s_acc_event_seq(s_acc_event_seq),
    .m_prp_valid(m_prp_valid),
    .m_prp_seq(m_prp_seq),
    .m_prp_base_id(m_prp_base_id),
    .m_prp_lane_valid(m_prp_lane_valid),
    .m_prp_event_end(m_prp_event_end),
    .m_prp_event_seq(m_prp_event_seq)
);
