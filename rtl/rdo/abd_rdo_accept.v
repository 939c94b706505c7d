// L1A acceptance: record decision, ordered record queue, buffer state and throttle.
`include "abd_ctp_defs.vh"

module abd_rdo_accept #(
    parameter QUEUE_DEPTH = `ABD_RDO_QUEUE_DEPTH,
    parameter DERAND_DEPTH = `ABD_RDO_DERAND_WORDS,
    parameter RETENTION_CYCLES = `ABD_RDO_RETENTION,
    parameter PACKET_WORDS_MAX = `ABD_RDO_PACKET_MAX,
    parameter COPY_CYCLES_MAX = `ABD_RDO_COPY_MAX
) (
    input                                      clk,
    input                                      rst,
    input      [                          3:0] step,
    input                                      locked,
    input      [   `ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency,
    input      [                          3:0] throttle_depth,
    input      [      `ABD_RDO_TIME_WIDTH-1:0] time_now,
    input                                      s_l1a_valid,
    input      [         `ABD_BUNCH_WIDTH-1:0] s_l1a_bunch,
    input      [         `ABD_ORBIT_WIDTH-1:0] s_l1a_orbit,
    input      [   `ABD_EVENT_COUNT_WIDTH-1:0] s_l1a_event,
    input                                      s_target_hit,
    input      [      `ABD_RDO_TIME_WIDTH-1:0] s_target_time,
    input      [                          7:0] s_target_nine_p,
    input      [           `ABD_SEQ_WIDTH-1:0] s_target_seq,
    input                                      s_target_epoch,
    input      [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] s_target_start,
    input      [                          7:0] s_target_sent,
    input      [ `ABD_TOWER_NONZERO_WIDTH-1:0] s_target_nonzero,
    input                                      s_target_saturated,
    input                                      s_target_sparse,
    input      [   `ABD_RDO_PAYLOAD_WIDTH-1:0] s_target_payload,
    input      [ `ABD_RDO_COPY_TIME_WIDTH-1:0] s_target_copy_time,
    output                                     m_rec_valid,
    output     [            `ABD_RD_WIDTH-1:0] m_rec_record,
    input                                      s_rec_take,
    input                                      sent_word,
    output reg                                 m_throttle,
    output reg                                 m_stat_accepted,
    output reg                                 m_stat_throttled,
    output reg                                 m_stat_refused,
    output reg                                 m_stat_not_held,
    output reg                                 m_stat_overflow
);

  localparam POINTER_WIDTH = $clog2(QUEUE_DEPTH);
  localparam COUNT_WIDTH = POINTER_WIDTH + 1;
  localparam TIME_WIDTH = `ABD_RDO_TIME_WIDTH;
  localparam OCCUPANCY_WIDTH = 14;  // 0 to 8192 words
  localparam BACKLOG_WIDTH = 14;  // at most K longest copies
  localparam COPY_WIDTH = `ABD_RDO_COPY_TIME_WIDTH;
  localparam PAYLOAD_WIDTH = `ABD_RDO_PAYLOAD_WIDTH;
  localparam [OCCUPANCY_WIDTH-1:0] DERAND_WORDS = DERAND_DEPTH[OCCUPANCY_WIDTH-1:0];
  localparam [TIME_WIDTH-1:0] RETENTION = RETENTION_CYCLES[TIME_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [15:0] PACKET_MAX = PACKET_WORDS_MAX;
  localparam [12:0] COPY_MAX = COPY_CYCLES_MAX;

  localparam [3:0] STEP_L1A = 4'd2;
  localparam [3:0] STEP_DECIDE = 4'd3;  // c = t0 + 3
  localparam [3:0] STEP_LOOKUP = 4'd4;
  localparam [3:0] STEP_ACCEPT = 4'd5;  // a = t0 + 5
  localparam [3:0] STEP_THROTTLE = 4'd7;  // state for the next crossing's throttle
  localparam [3:0] STEP_LAST = 4'd8;

  // BUFFER STATE
  reg  [       OCCUPANCY_WIDTH-1:0] occupancy_reg;  // O
  reg  [         BACKLOG_WIDTH-1:0] backlog_reg;  // B
  reg  [           COUNT_WIDTH-1:0] write_pointer_reg;
  reg  [           COUNT_WIDTH-1:0] read_pointer_reg;  // copy engine
  reg  [           COUNT_WIDTH-1:0] copy_pointer_reg;  // copy schedule of the specification
  reg                               copy_busy_reg;
  reg  [            COPY_WIDTH-1:0] copy_remaining_reg;

  wire [           COUNT_WIDTH-1:0] waiting = write_pointer_reg - copy_pointer_reg;
  wire [           COUNT_WIDTH-1:0] queued = waiting + {{POINTER_WIDTH{1'b0}}, copy_busy_reg};  // Q

  // L1A TAGS
  reg                               l1a_reg;
  reg                               throttled_reg;
  reg  [      `ABD_BUNCH_WIDTH-1:0] bunch_reg;
  reg  [      `ABD_ORBIT_WIDTH-1:0] orbit_reg;
  reg  [`ABD_EVENT_COUNT_WIDTH-1:0] event_reg;

  always @(posedge clk) begin
    if (rst) begin
      l1a_reg       <= 1'b0;
      throttled_reg <= 1'b0;
    end else if (step == STEP_L1A) begin
      l1a_reg       <= s_l1a_valid;
      throttled_reg <= s_l1a_valid && m_throttle;
    end else if (step == STEP_ACCEPT) begin
      l1a_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_l1a_valid) begin
      bunch_reg <= s_l1a_bunch;
      orbit_reg <= s_l1a_orbit;
      event_reg <= s_l1a_event;
    end
  end

  // STATE AT t0 + 3
  reg                        refuse_reg;
  reg  [OCCUPANCY_WIDTH-1:0] snap_occupancy_reg;
  reg  [     TIME_WIDTH-1:0] accept_time_reg;
  reg  [     TIME_WIDTH-1:0] start_time_reg;

  wire [  BACKLOG_WIDTH-1:0] wait_beyond = backlog_reg > 14'd3 ? backlog_reg - 14'd3 : 14'd0;

  always @(posedge clk) begin
    if (rst) begin
      refuse_reg <= 1'b0;
    end else if (step == STEP_DECIDE) begin
      refuse_reg <= queued == QUEUE_FULL || occupancy_reg > DERAND_WORDS - 14'd2;
    end
  end

  // start_time is the first copy cycle max(a + 1, F) less one, so start_time + c - W is the last
  // copy cycle counted from the frame header.
  always @(posedge clk) begin
    if (step == STEP_DECIDE) begin
      snap_occupancy_reg <= occupancy_reg;
      accept_time_reg    <= time_now + 16'd2;
      start_time_reg     <= time_now + 16'd2 + {{(TIME_WIDTH - BACKLOG_WIDTH) {1'b0}}, wait_beyond};
    end
  end

  // LOOKUP COMPARISONS
  wire [TIME_WIDTH-1:0] copy_extend = {{(TIME_WIDTH - COPY_WIDTH) {1'b0}}, s_target_copy_time};
  wire [TIME_WIDTH-1:0] age = accept_time_reg - s_target_time;
  wire [TIME_WIDTH-1:0] age_idle_end = accept_time_reg - s_target_time + copy_extend;
  wire [TIME_WIDTH-1:0] age_queued_end = start_time_reg - s_target_time + copy_extend;
  wire [OCCUPANCY_WIDTH:0] words_after = {1'b0, snap_occupancy_reg} +
      {{(OCCUPANCY_WIDTH + 1 - PAYLOAD_WIDTH) {1'b0}}, s_target_payload};

  reg target_reg;
  reg expired_reg;
  reg fits_reg;
  reg [`ABD_SEQ_WIDTH-1:0] seq_reg;
  reg epoch_reg;
  reg [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] start_reg;
  reg [7:0] sent_reg;
  reg [`ABD_TOWER_NONZERO_WIDTH-1:0] nonzero_reg;
  reg saturated_reg;
  reg sparse_reg;
  reg [PAYLOAD_WIDTH-1:0] payload_reg;
  reg [COPY_WIDTH-1:0] copy_time_reg;

  always @(posedge clk) begin
    if (step == STEP_LOOKUP) begin
      target_reg    <= s_target_hit && age >= {8'd0, s_target_nine_p};
      expired_reg   <= age_idle_end > RETENTION;
      fits_reg      <= age_queued_end <= RETENTION && words_after <= {1'b0, DERAND_WORDS - 14'd2};
      seq_reg       <= s_target_seq;
      epoch_reg     <= s_target_epoch;
      start_reg     <= s_target_start;
      sent_reg      <= s_target_sent;
      nonzero_reg   <= s_target_nonzero;
      saturated_reg <= s_target_saturated;
      sparse_reg    <= s_target_sparse;
      payload_reg   <= s_target_payload;
      copy_time_reg <= s_target_copy_time;
    end
  end

  // DECISION AT t0 + 5
  reg lost_reg;

  wire decide = step == STEP_ACCEPT && l1a_reg;
  wire refused = decide && refuse_reg;
  wire push = decide && !refuse_reg;
  wire held = target_reg && !expired_reg;
  wire full = held && fits_reg;
  wire overflow = held && !fits_reg;

  wire [OCCUPANCY_WIDTH-1:0] record_size = full ?
      {{(OCCUPANCY_WIDTH - PAYLOAD_WIDTH) {1'b0}}, payload_reg} + 14'd2 : 14'd2;
  wire [COPY_WIDTH-1:0] record_copy_time = full ? copy_time_reg : 9'd1;

  reg [63:0] header;
  reg [63:0] tag;
  reg [`ABD_RD_WIDTH-1:0] record;

  always @* begin
    header = 64'd0;
    header[`ABD_RH_MARKER] = `ABD_RDO_MARKER;
    header[`ABD_RH_FULL] = full;
    header[`ABD_RH_NOT_HELD] = !held;
    header[`ABD_RH_SATURATED] = full && saturated_reg;
    header[`ABD_RH_SPARSE] = full && sparse_reg;
    header[`ABD_RH_OVERFLOW] = overflow;
    header[`ABD_RH_LOST] = lost_reg;
    header[`ABD_RH_EVENT] = event_reg;
    header[`ABD_RH_BUNCH] = bunch_reg;
    header[`ABD_RH_PAYLOAD] = full ? payload_reg : 12'd0;

    tag = 64'd0;
    tag[`ABD_RT_ORBIT] = orbit_reg;
    tag[`ABD_RT_SEQ] = target_reg ? seq_reg : 16'd0;
    tag[`ABD_RT_EPOCH] = target_reg && epoch_reg;
    tag[`ABD_RT_NONZERO] = full ? nonzero_reg : 12'd0;

    record = {`ABD_RD_WIDTH{1'b0}};
    record[`ABD_RD_HEADER] = header;
    record[`ABD_RD_TAG] = tag;
    record[`ABD_RD_FRAME_START] = start_reg;
    record[`ABD_RD_SENT] = sent_reg;
    record[`ABD_RD_TOWER_SLOT] = seq_reg[7:0];
    record[`ABD_RD_COPY_TIME] = record_copy_time;
  end

  always @(posedge clk) begin
    if (rst) lost_reg <= 1'b0;
    else if (refused) lost_reg <= 1'b1;
    else if (push) lost_reg <= 1'b0;
  end

  // RECORD QUEUE
  reg [`ABD_RD_WIDTH-1:0] queue_reg[0:QUEUE_DEPTH-1];

  always @(posedge clk) begin
    if (push) queue_reg[write_pointer_reg[POINTER_WIDTH-1:0]] <= record;
  end

  assign m_rec_valid  = read_pointer_reg != write_pointer_reg;
  assign m_rec_record = queue_reg[read_pointer_reg[POINTER_WIDTH-1:0]];

  // COPY SCHEDULE
  // The specified copy timing, kept apart from the engine so that Q follows the definition exactly
  wire copy_start = !copy_busy_reg && waiting != {COUNT_WIDTH{1'b0}};
  wire [COPY_WIDTH-1:0] copy_remaining = copy_start ?
      queue_reg[copy_pointer_reg[POINTER_WIDTH-1:0]][`ABD_RD_COPY_TIME] : copy_remaining_reg;
  wire copy_end = (copy_start || copy_busy_reg) && copy_remaining == 9'd1;

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg  <= {COUNT_WIDTH{1'b0}};
      read_pointer_reg   <= {COUNT_WIDTH{1'b0}};
      copy_pointer_reg   <= {COUNT_WIDTH{1'b0}};
      copy_busy_reg      <= 1'b0;
      copy_remaining_reg <= {COPY_WIDTH{1'b0}};
      occupancy_reg      <= {OCCUPANCY_WIDTH{1'b0}};
      backlog_reg        <= {BACKLOG_WIDTH{1'b0}};
    end else begin
      if (push) write_pointer_reg <= write_pointer_reg + 1'b1;
      if (s_rec_take && m_rec_valid) read_pointer_reg <= read_pointer_reg + 1'b1;
      if (copy_start) copy_pointer_reg <= copy_pointer_reg + 1'b1;
      copy_busy_reg <= (copy_start || copy_busy_reg) && !copy_end;
      copy_remaining_reg <= copy_remaining - 9'd1;

      occupancy_reg <= occupancy_reg + (push ? record_size : 14'd0) -
          {{(OCCUPANCY_WIDTH - 1) {1'b0}}, sent_word};
      backlog_reg <= (backlog_reg != 14'd0 ? backlog_reg - 14'd1 : 14'd0) +
          (push ? {{(BACKLOG_WIDTH - COPY_WIDTH) {1'b0}}, record_copy_time} : 14'd0);
    end
  end

  // THROTTLE LIMITS
  // Recomputed every cycle from the active bank, which holds from step 1 to the next phase 0
  reg [15:0] space_limit_reg;  // (D + 1) * M_MAX
  reg [13:0] latency_cycles_reg;  // 9 * LAT
  reg [12:0] copy_reserve_reg;  // (D + 1) * C_MAX
  reg signed [16:0] backlog_limit_reg;

  wire [4:0] depth_plus = {1'b0, throttle_depth} + 5'd1;

  // Products by constants, so each is a few shifted adds
  wire [15:0] space_limit = {11'd0, depth_plus} * PACKET_MAX;
  wire [13:0] latency_cycles = {4'd0, l1a_latency} * 14'd9;
  wire [12:0] copy_reserve = {8'd0, depth_plus} * COPY_MAX;

  always @(posedge clk) begin
    space_limit_reg <= space_limit;
    latency_cycles_reg <= latency_cycles;
    copy_reserve_reg <= copy_reserve;
    backlog_limit_reg <= $signed(
        {1'b0, RETENTION}
    ) - $signed(
        {3'd0, latency_cycles_reg}
    ) - $signed(
        {4'd0, copy_reserve_reg}
    );
  end

  // THROTTLE
  reg  throttle_next_reg;

  wire space_short = {2'd0, occupancy_reg} + space_limit_reg > {3'd0, DERAND_WORDS};
  wire queue_short = {1'b0, queued} + {2'd0, throttle_depth} >= {1'b0, QUEUE_FULL};
  wire backlog_long = $signed({3'd0, backlog_reg}) > backlog_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      throttle_next_reg <= 1'b1;
      m_throttle        <= 1'b1;
    end else begin
      if (step == STEP_THROTTLE) throttle_next_reg <= space_short || queue_short || backlog_long;
      if (step == STEP_LAST) m_throttle <= !locked || throttle_next_reg;
    end
  end

  // STATISTICS STROBES
  always @(posedge clk) begin
    if (rst) begin
      m_stat_accepted  <= 1'b0;
      m_stat_throttled <= 1'b0;
      m_stat_refused   <= 1'b0;
      m_stat_not_held  <= 1'b0;
      m_stat_overflow  <= 1'b0;
    end else begin
      m_stat_accepted  <= push;
      m_stat_throttled <= decide && throttled_reg;
      m_stat_refused   <= refused;
      m_stat_not_held  <= push && !held;
      m_stat_overflow  <= push && overflow;
    end
  end

endmodule
