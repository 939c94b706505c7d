`include "abd_ctp_defs.vh"

module throttle_harness #(
    parameter int THROTTLE_DEPTH = 2,
    parameter bit FREE_SENDER = 1'b0  // L1As on any crossing, to check every decision
) (
    input logic                                clk,
    input logic                                rst,
    input logic                                lock,
    input logic [  `ABD_L1A_LATENCY_WIDTH-1:0] latency_pick,
    input logic                                l1a_pick,
    input logic                                hit,
    input logic [                        15:0] age_pick,
    input logic [                         4:0] period_pick,
    input logic [  `ABD_RDO_PAYLOAD_WIDTH-1:0] payload,
    input logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] copy_time,
    input logic                                sparse,
    input logic                                sent_word
);

  // Reduced sizes: a queue of four records, a derandomizer of 48 words, packets of at most 12
  // words and copies of at most 30 cycles. With these, THROTTLE_DEPTH 3 is the largest that ever
  // lets throttle fall, as 6 is at full size. Copies longer than a crossing let the queue fill.
  localparam int QUEUE_DEPTH = 4;
  localparam int DERAND_WORDS = 48;
  localparam int PACKET_MAX = 12;
  localparam int COPY_MAX = 30;
  localparam int RETENTION = 300;
  localparam int PERIOD_MIN = 6;
  localparam int PERIOD_MAX = 24;
  localparam int TIME_WIDTH = `ABD_RDO_TIME_WIDTH;
  localparam int POINTER_WIDTH = $clog2(QUEUE_DEPTH);

  // START IN RESET
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (rst);
  end

  // CROSSINGS AND SETTINGS
  // The pointer table's step count, the readout cycle count, a schedule lock that stays once
  // taken, and an L1A latency fixed at reset.
  logic [                       3:0] step_reg;
  logic [            TIME_WIDTH-1:0] time_reg;
  logic                              locked_reg;
  logic [`ABD_L1A_LATENCY_WIDTH-1:0] latency_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      step_reg    <= 4'd0;
      time_reg    <= '0;
      locked_reg  <= 1'b0;
      latency_reg <= latency_pick;
    end else begin
      step_reg   <= step_reg == 4'd8 ? 4'd0 : step_reg + 4'd1;
      time_reg   <= time_reg + 1'b1;
      locked_reg <= locked_reg || lock;
    end
  end

  always_comb begin
    assume (latency_reg <= 10'd1000);
  end

  // SENDER
  // L1As come only in the slot of a crossing, and only when throttle was low THROTTLE_DEPTH
  // crossings earlier. Throttle is taken as high before the reset.
  localparam int HISTORY = THROTTLE_DEPTH > 0 ? THROTTLE_DEPTH : 1;

  logic               m_throttle;
  logic [HISTORY-1:0] seen_reg;  // throttle of the crossings before this one, latest in bit 0
  logic               allowed;
  logic               l1a;

  assign allowed = FREE_SENDER || (THROTTLE_DEPTH == 0 ? !m_throttle : !seen_reg[HISTORY-1]);
  assign l1a = l1a_pick && allowed && step_reg == 4'd2;

  always_ff @(posedge clk) begin
    if (rst) seen_reg <= '1;
    else if (step_reg == 4'd2) seen_reg <= HISTORY'({seen_reg, m_throttle});
  end

  // TARGET EVENTS
  // An event is looked up on step 4 and its L1A accepted on step 5, at cycle a. Its frame header
  // W lies at least one period after the start of its slot, L1A_LATENCY crossings before the
  // L1A, so a - W is at most 9 * LAT + 5 - 9P, and the event is available from W + 9P.
  logic        [           7:0] nine_p;
  logic        [TIME_WIDTH-1:0] accept_time;
  logic        [TIME_WIDTH-1:0] target_time;
  logic signed [          16:0] age_limit;

  assign nine_p = 8'(9 * period_pick);
  assign accept_time = u_accept.accept_time_reg;
  assign target_time = accept_time - age_pick;
  assign age_limit = $signed({3'd0, 14'(latency_reg) * 14'd9}) + 17'sd5 - $signed({9'd0, nine_p});

  always_comb begin
    assume (period_pick >= 5'(PERIOD_MIN) && period_pick <= 5'(PERIOD_MAX));
    assume (payload <= 12'(PACKET_MAX - 2));
    assume (copy_time >= 9'd1 && copy_time <= 9'(COPY_MAX));
    if (hit) assume ($signed({1'b0, age_pick}) <= age_limit);
  end

  // DERANDOMIZER PORT
  // Any backpressure: a word may leave on any cycle the derandomizer counts one.
  always_comb begin
    if (sent_word) assume (u_accept.occupancy_reg != '0);
  end

  // COPY ENGINE
  // The engine takes a record when it is idle and then spends the record's copy time on it.
  logic                                m_rec_valid;
  logic [           `ABD_RD_WIDTH-1:0] m_rec_record;
  logic                                take;
  logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] engine_left_reg;

  assign take = m_rec_valid && engine_left_reg == '0;

  always_ff @(posedge clk) begin
    if (rst) engine_left_reg <= '0;
    else if (take) engine_left_reg <= m_rec_record[`ABD_RD_COPY_TIME] - 1'b1;
    else if (engine_left_reg != '0) engine_left_reg <= engine_left_reg - 1'b1;
  end

  // DUT
  logic stat_accepted;
  logic stat_throttled;
  logic stat_refused;
  logic stat_not_held;
  logic stat_overflow;

  abd_rdo_accept #(
      .QUEUE_DEPTH     (QUEUE_DEPTH),
      .DERAND_DEPTH    (DERAND_WORDS),
      .RETENTION_CYCLES(RETENTION),
      .PACKET_WORDS_MAX(PACKET_MAX),
      .COPY_CYCLES_MAX (COPY_MAX)
  ) u_accept (
      .clk               (clk),
      .rst               (rst),
      .step              (step_reg),
      .locked            (locked_reg),
      .l1a_latency       (latency_reg),
      .throttle_depth    (4'(THROTTLE_DEPTH)),
      .time_now          (time_reg),
      .s_l1a_valid       (l1a),
      .s_l1a_bunch       ('0),
      .s_l1a_orbit       ('0),
      .s_l1a_event       ('0),
      .s_target_hit      (hit),
      .s_target_time     (target_time),
      .s_target_nine_p   (nine_p),
      .s_target_seq      ('0),
      .s_target_epoch    (1'b0),
      .s_target_start    ('0),
      .s_target_sent     ('0),
      .s_target_nonzero  ('0),
      .s_target_saturated(1'b0),
      .s_target_sparse   (sparse),
      .s_target_payload  (payload),
      .s_target_copy_time(copy_time),
      .m_rec_valid       (m_rec_valid),
      .m_rec_record      (m_rec_record),
      .s_rec_take        (take),
      .sent_word         (sent_word),
      .m_throttle        (m_throttle),
      .m_stat_accepted   (stat_accepted),
      .m_stat_throttled  (stat_throttled),
      .m_stat_refused    (stat_refused),
      .m_stat_not_held   (stat_not_held),
      .m_stat_overflow   (stat_overflow)
  );

  // RETENTION
  // Each queue entry keeps its event's frame header time and whether it is a full record, so the
  // last cycle of its copy can be checked against the retention.
  logic                     entry_full_reg  [QUEUE_DEPTH];
  logic [   TIME_WIDTH-1:0] entry_time_reg  [QUEUE_DEPTH];
  logic [   TIME_WIDTH-1:0] lookup_time_reg;
  logic [POINTER_WIDTH-1:0] copy_index;
  logic [   TIME_WIDTH-1:0] copy_age;

  always_ff @(posedge clk) begin
    if (step_reg == 4'd4) lookup_time_reg <= target_time;
    if (u_accept.push) begin
      entry_full_reg[u_accept.write_pointer_reg[POINTER_WIDTH-1:0]] <= u_accept.full;
      entry_time_reg[u_accept.write_pointer_reg[POINTER_WIDTH-1:0]] <= lookup_time_reg;
    end
  end

  assign copy_index = u_accept.copy_start ? u_accept.copy_pointer_reg[POINTER_WIDTH-1:0] :
      u_accept.copy_pointer_reg[POINTER_WIDTH-1:0] - 1'b1;
  assign copy_age = time_reg - entry_time_reg[copy_index];

  // QUEUE INVARIANTS
  logic [POINTER_WIDTH+1:0] queued;

  assign queued = (POINTER_WIDTH + 2)'(u_accept.waiting) + (POINTER_WIDTH + 2)'(u_accept.copy_busy_reg);

  // Position 0 is the record being copied, or the next to start. The last copy cycle of every
  // position follows from the cycles left of the one in progress and the queued copy times, and
  // the backlog reaches exactly to the cycle after the last one.
  logic [POINTER_WIDTH-1:0] position_index[QUEUE_DEPTH];
  logic [TIME_WIDTH-1:0] position_end[QUEUE_DEPTH];
  logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] position_copy[QUEUE_DEPTH];
  logic position_valid[QUEUE_DEPTH];
  logic position_legal[QUEUE_DEPTH];
  logic position_held[QUEUE_DEPTH];
  logic [TIME_WIDTH-1:0] queue_end;
  logic queue_legal;
  logic queue_held;

  always_comb begin
    queue_end   = time_reg;
    queue_legal = 1'b1;
    queue_held  = 1'b1;
    for (int position = 0; position < QUEUE_DEPTH; position++) begin
      position_index[position] = u_accept.copy_pointer_reg[POINTER_WIDTH-1:0] -
          POINTER_WIDTH'(u_accept.copy_busy_reg) + POINTER_WIDTH'(position);
      position_valid[position] = position < int'(queued);
      position_copy[position] = u_accept.queue_reg[position_index[position]][`ABD_RD_COPY_TIME];
      if (position == 0 && u_accept.copy_busy_reg) begin
        queue_end = time_reg + TIME_WIDTH'(u_accept.copy_remaining_reg);
      end else if (position_valid[position]) begin
        queue_end = queue_end + TIME_WIDTH'(position_copy[position]);
      end
      position_end[position] = queue_end - 1'b1;
      position_legal[position] = position_copy[position] >= 9'd1 &&
          position_copy[position] <= 9'(COPY_MAX) &&
          (entry_full_reg[position_index[position]] ||
           position_copy[position] == 9'd1);
      position_held[position] = !entry_full_reg[position_index[position]] ||
          32'(16'(position_end[position] - entry_time_reg[position_index[position]])) <= RETENTION;
      if (position_valid[position] && !(position == 0 && u_accept.copy_busy_reg)) begin
        queue_legal = queue_legal && position_legal[position];
      end
      if (position_valid[position]) queue_held = queue_held && position_held[position];
    end
  end

  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      pointers_agree : assert (u_accept.read_pointer_reg == u_accept.copy_pointer_reg);
      engine_agrees :
      assert (engine_left_reg == (u_accept.copy_busy_reg ? u_accept.copy_remaining_reg : '0));
      busy_remaining : assert (!u_accept.copy_busy_reg || u_accept.copy_remaining_reg != '0);
      backlog_agrees :
      assert (u_accept.backlog_reg == (queued == '0 ? '0 : 14'(16'(queue_end - time_reg))));
      queued_copies_legal : assert (queue_legal);
      queued_copies_held : assert (queue_held);
    end
  end

  // The throttle limits are registered without a reset, so they are checked from the second
  // cycle after it
  logic [1:0] settled_reg;

  always_ff @(posedge clk) begin
    if (rst) settled_reg <= 2'd0;
    else if (!settled_reg[1]) settled_reg <= settled_reg + 2'd1;
  end

  // RESERVE INVARIANTS
  // credit counts the L1As the sender may still send on what throttle has already shown, the one
  // waiting for its decision included. Throttle falls only when the buffers can take D + 1 more
  // maximum records, so the reserve never runs short.
  localparam int CREDIT_WIDTH = 5;
  localparam int RESERVE_WIDTH = 20;

  logic [CREDIT_WIDTH-1:0] credit;
  logic [RESERVE_WIDTH-1:0] occupancy_need;
  logic [RESERVE_WIDTH-1:0] backlog_need;
  logic signed [RESERVE_WIDTH:0] backlog_room;

  always_comb begin
    credit = CREDIT_WIDTH'(u_accept.l1a_reg);
    for (int crossing = 0; crossing < THROTTLE_DEPTH; crossing++) begin
      credit += CREDIT_WIDTH'(!seen_reg[crossing]);
    end
    if (step_reg == 4'd8) credit += CREDIT_WIDTH'(locked_reg && !u_accept.throttle_next_reg);
    else if (step_reg <= 4'd2) credit += CREDIT_WIDTH'(!m_throttle);
  end

  assign occupancy_need = RESERVE_WIDTH'(u_accept.occupancy_reg) +
      RESERVE_WIDTH'(PACKET_MAX) * RESERVE_WIDTH'(credit);
  assign backlog_need = RESERVE_WIDTH'(u_accept.backlog_reg) +
      RESERVE_WIDTH'(COPY_MAX) * RESERVE_WIDTH'(credit);
  assign backlog_room = (RESERVE_WIDTH + 1)'(RETENTION) -
      (RESERVE_WIDTH + 1)'(14'(latency_reg) * 14'd9);

  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      step_legal : assert (step_reg <= 4'd8);

      // pipeline state of the acceptance steps and the throttle limits
      l1a_in_steps : assert (!u_accept.l1a_reg || (step_reg >= 4'd3 && step_reg <= 4'd5));
      accept_time_ahead :
      assert (!(step_reg == 4'd4 || step_reg == 4'd5) ||
              u_accept.accept_time_reg == time_reg + 16'(4'd5 - step_reg));
      decision_state :
      assert (!(step_reg == 4'd4 || step_reg == 4'd5) ||
              (u_accept.snap_occupancy_reg >= u_accept.occupancy_reg &&
               (u_accept.refuse_reg || (int'(queued) < QUEUE_DEPTH &&
                int'(u_accept.snap_occupancy_reg) <= DERAND_WORDS - 2))));
      settled_early : assert (settled_reg[1] || step_reg <= 4'd1);
      latency_cycles_agree :
      assert (!settled_reg[1] || u_accept.latency_cycles_reg == 14'(latency_reg) * 14'd9);
      limits_agree :
      assert (!settled_reg[1] || u_accept.copy_reserve_reg == 13'(THROTTLE_DEPTH + 1) * 13'(COPY_MAX) &&
              u_accept.space_limit_reg == 16'(THROTTLE_DEPTH + 1) * 16'(PACKET_MAX) &&
              u_accept.backlog_limit_reg == 17'(RETENTION) - 17'(u_accept.latency_cycles_reg) -
              17'(u_accept.copy_reserve_reg));
      if (!FREE_SENDER) begin
        occupancy_reserve : assert (occupancy_need <= RESERVE_WIDTH'(DERAND_WORDS));
        queue_reserve : assert (int'(queued) + int'(credit) <= QUEUE_DEPTH);
        backlog_reserve : assert (credit == '0 || $signed({1'b0, backlog_need}) <= backlog_room);
      end
    end
  end

  // DECISION
  // Each L1A's outcome is recomputed from the rules of the specification: the state at step 3,
  // the target looked up at step 4 and the acceptance cycle a at step 5.
  logic        spec_refuse_reg;
  logic [13:0] spec_occupancy_reg;
  logic        spec_target_reg;
  logic [15:0] spec_age_reg;
  logic [ 8:0] spec_copy_reg;
  logic [11:0] spec_payload_reg;
  int          spec_start;  // first copy cycle less a
  logic        spec_expired;
  logic        spec_fits;
  logic        spec_full;
  logic        spec_overflow;

  always_ff @(posedge clk) begin
    if (step_reg == 4'd3) begin
      spec_refuse_reg <= int'(queued) == QUEUE_DEPTH ||
          DERAND_WORDS - int'(u_accept.occupancy_reg) < 2;
      spec_occupancy_reg <= u_accept.occupancy_reg;
    end
    if (step_reg == 4'd4) begin
      spec_target_reg  <= hit && age_pick >= 16'(nine_p);
      spec_age_reg     <= age_pick;
      spec_copy_reg    <= copy_time;
      spec_payload_reg <= payload;
    end
  end

  // At step 5 the queue end is the cycle after the last queued copy, or a itself when none is left
  assign spec_start = queued == '0 ? 1 : int'(16'(queue_end - time_reg)) > 1 ?
      int'(16'(queue_end - time_reg)) : 1;
  assign spec_expired = int'(spec_age_reg) + int'(spec_copy_reg) > RETENTION;
  assign spec_fits = DERAND_WORDS - int'(spec_occupancy_reg) >= 2 + int'(spec_payload_reg) &&
      int'(spec_age_reg) + spec_start + int'(spec_copy_reg) - 1 <= RETENTION;
  assign spec_full = spec_target_reg && !spec_expired && spec_fits;
  assign spec_overflow = spec_target_reg && !spec_expired && !spec_fits;

  // PROPERTIES
  logic throttle_last_reg;

  always_ff @(posedge clk) throttle_last_reg <= m_throttle;

  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      if (!FREE_SENDER) begin
        no_refusal : assert (!u_accept.refused);
        no_overflow_record : assert (!(u_accept.push && u_accept.overflow));
      end
      refusal_as_specified : assert (!u_accept.decide || u_accept.refused == spec_refuse_reg);
      decision_as_specified :
      assert (!u_accept.push ||
              (u_accept.full == spec_full && u_accept.overflow == spec_overflow &&
               u_accept.held == (spec_target_reg && !spec_expired)));
      occupancy_within : assert (32'(u_accept.occupancy_reg) <= DERAND_WORDS);
      queue_within : assert (int'(queued) <= QUEUE_DEPTH);
      copy_within_retention :
      assert (!(u_accept.copy_end && entry_full_reg[copy_index]) || 32'(copy_age) <= RETENTION);
      engine_on_schedule : assert (take == u_accept.copy_start);

      cover_throttle_falls : cover (throttle_last_reg && !m_throttle);
      cover_full_record : cover (u_accept.push && u_accept.full);
      cover_queue_full : cover (int'(queued) == QUEUE_DEPTH);
      cover_l1a_throttled : cover (l1a && m_throttle);
    end
  end

endmodule
