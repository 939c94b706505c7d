// Crossing-indexed pointer table of the events held in the rings.
`include "abd_ctp_defs.vh"

module abd_rdo_pointer (
    input                                      clk,
    input                                      rst,
    input                                      phase0,
    input                                      sched_locked,
    input      [   `ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency,
    input                                      s_sch_valid,
    input                                      s_sch_first,
    input      [                          2:0] s_sch_stage,
    input                                      s_frame_valid,
    input      [           `ABD_SEQ_WIDTH-1:0] s_frame_seq,
    input      [             `ABD_P_WIDTH-1:0] s_frame_p,
    input                                      s_frame_epoch,
    input      [                          7:0] s_frame_sent,
    input      [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] s_frame_start,
    input      [      `ABD_RDO_TIME_WIDTH-1:0] s_frame_time,
    input                                      s_tower_valid,
    input      [                          2:0] s_tower_stage,
    input      [ `ABD_TOWER_NONZERO_WIDTH-1:0] s_tower_nonzero,
    input                                      s_tower_saturated,
    input      [ `ABD_RDO_COPY_TIME_WIDTH-1:0] s_tower_scan,
    output reg [                          3:0] m_step,
    output                                     m_locked,
    output                                     m_hit,
    output     [      `ABD_RDO_TIME_WIDTH-1:0] m_time,
    output     [                          7:0] m_nine_p,
    output     [           `ABD_SEQ_WIDTH-1:0] m_seq,
    output                                     m_epoch,
    output     [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_start,
    output     [                          7:0] m_sent,
    output     [ `ABD_TOWER_NONZERO_WIDTH-1:0] m_nonzero,
    output                                     m_saturated,
    output                                     m_sparse,
    output     [   `ABD_RDO_PAYLOAD_WIDTH-1:0] m_payload,
    output     [ `ABD_RDO_COPY_TIME_WIDTH-1:0] m_copy_time
);

  localparam CROSSING_WIDTH = 16;
  localparam INDEX_WIDTH = 10;  // 1024 entries, more than the largest L1A latency
  localparam TAG_WIDTH = CROSSING_WIDTH - INDEX_WIDTH;
  localparam TIME_WIDTH = `ABD_RDO_TIME_WIDTH;
  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam START_WIDTH = `ABD_RDO_FRAME_ADDR_WIDTH;
  localparam NONZERO_WIDTH = `ABD_TOWER_NONZERO_WIDTH;
  localparam PAYLOAD_WIDTH = `ABD_RDO_PAYLOAD_WIDTH;
  localparam COPY_WIDTH = `ABD_RDO_COPY_TIME_WIDTH;
  localparam STAGES = 8;  // events between slot start and frame header, seq modulo 8

  // ENTRY FIELDS
  localparam E_VALID = 0;
  localparam E_TAG = E_VALID + 1;
  localparam E_TIME = E_TAG + TAG_WIDTH;
  localparam E_NINE_P = E_TIME + TIME_WIDTH;
  localparam E_SEQ = E_NINE_P + 8;
  localparam E_EPOCH = E_SEQ + SEQ_WIDTH;
  localparam E_START = E_EPOCH + 1;
  localparam E_SENT = E_START + START_WIDTH;
  localparam E_NONZERO = E_SENT + 8;
  localparam E_SATURATED = E_NONZERO + NONZERO_WIDTH;
  localparam E_SPARSE = E_SATURATED + 1;
  localparam E_PAYLOAD = E_SPARSE + 1;
  localparam E_COPY = E_PAYLOAD + PAYLOAD_WIDTH;
  localparam ENTRY_WIDTH = E_COPY + COPY_WIDTH;

  // Steps are cycles from the phase 0 of the crossing at the port, so phase0 arrives on step 2
  localparam [3:0] STEP_PHASE0 = 4'd2;
  localparam [3:0] STEP_READ = 4'd3;
  localparam [3:0] STEP_RESULT = 4'd4;
  localparam [3:0] STEP_CLEAR = 4'd6;
  localparam [3:0] STEP_LAST = 4'd8;

  // CROSSING COUNT
  // X counts from the crossing that locked the schedule. It holds from step 2 of its crossing to
  // step 1 of the next, and the lock always arrives with a phase 0.
  reg  [CROSSING_WIDTH-1:0] crossing_reg;
  reg                       counting_reg;
  reg                       wrapped_reg;

  wire [CROSSING_WIDTH-1:0] crossing = counting_reg ? crossing_reg : {CROSSING_WIDTH{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      m_step       <= 4'd0;
      crossing_reg <= {CROSSING_WIDTH{1'b0}};
      counting_reg <= 1'b0;
      wrapped_reg  <= 1'b0;
    end else begin
      if (phase0) m_step <= STEP_PHASE0 + 4'd1;
      else m_step <= m_step == STEP_LAST ? 4'd0 : m_step + 4'd1;

      if (sched_locked && phase0 && !counting_reg) begin
        counting_reg <= 1'b1;
        crossing_reg <= {CROSSING_WIDTH{1'b0}};
      end else if (counting_reg && m_step == 4'd1) begin
        crossing_reg <= crossing_reg + 1'b1;
        if (&crossing_reg[INDEX_WIDTH-1:0]) wrapped_reg <= 1'b1;
      end
    end
  end

  assign m_locked = counting_reg;

  // SLOT CROSSINGS
  reg [CROSSING_WIDTH-1:0] slot_crossing_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (s_sch_valid && s_sch_first) slot_crossing_reg[s_sch_stage] <= crossing;
  end

  // TOWER RESULTS
  reg [NONZERO_WIDTH-1:0] tower_nonzero_reg  [0:STAGES-1];
  reg                     tower_saturated_reg[0:STAGES-1];
  reg [   COPY_WIDTH-1:0] tower_scan_reg     [0:STAGES-1];

  // An event without tower rows is taken as all zero
  reg [       STAGES-1:0] tower_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      tower_seen_reg <= {STAGES{1'b0}};
    end else begin
      if (s_sch_valid && s_sch_first) tower_seen_reg[s_sch_stage] <= 1'b0;
      if (s_tower_valid) tower_seen_reg[s_tower_stage] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (s_tower_valid) begin
      tower_nonzero_reg[s_tower_stage]   <= s_tower_nonzero;
      tower_saturated_reg[s_tower_stage] <= s_tower_saturated;
      tower_scan_reg[s_tower_stage]      <= s_tower_scan;
    end
  end

  // ENTRY ASSEMBLY
  // The entry is complete at the frame header, since the tower rows end before it.
  reg build_valid_reg;
  reg [CROSSING_WIDTH-1:0] build_crossing_reg;
  reg [TIME_WIDTH-1:0] build_time_reg;
  reg [7:0] build_nine_p_reg;
  reg [SEQ_WIDTH-1:0] build_seq_reg;
  reg build_epoch_reg;
  reg [START_WIDTH-1:0] build_start_reg;
  reg [7:0] build_sent_reg;
  reg [NONZERO_WIDTH-1:0] build_nonzero_reg;
  reg build_saturated_reg;
  reg build_sparse_reg;
  reg [PAYLOAD_WIDTH-1:0] build_tower_words_reg;
  reg [COPY_WIDTH-1:0] build_tower_cycles_reg;

  wire [2:0] frame_stage = s_frame_seq[2:0];
  wire frame_towers = tower_seen_reg[frame_stage];
  wire [NONZERO_WIDTH-1:0] frame_nonzero = frame_towers ? tower_nonzero_reg[frame_stage] :
                                                          {NONZERO_WIDTH{1'b0}};
  wire frame_sparse = frame_nonzero < 12'd1023;
  wire [NONZERO_WIDTH-1:0] half_nonzero = {1'b0, frame_nonzero[NONZERO_WIDTH-1:1]} +
      {{(NONZERO_WIDTH - 1) {1'b0}}, frame_nonzero[0]};

  always @(posedge clk) begin
    if (rst) build_valid_reg <= 1'b0;
    else build_valid_reg <= s_frame_valid;
  end

  always @(posedge clk) begin
    if (s_frame_valid) begin
      build_crossing_reg <= slot_crossing_reg[frame_stage];
      build_time_reg <= s_frame_time;
      build_nine_p_reg <= {s_frame_p, 3'b000} + {3'b000, s_frame_p};
      build_seq_reg <= s_frame_seq;
      build_epoch_reg <= s_frame_epoch;
      build_start_reg <= s_frame_start;
      build_sent_reg <= s_frame_sent;
      build_nonzero_reg <= frame_nonzero;
      build_saturated_reg <= frame_towers && tower_saturated_reg[frame_stage];
      build_sparse_reg <= frame_sparse;
      build_tower_words_reg <= frame_sparse ? half_nonzero : `ABD_RDO_DENSE_WORDS;
      build_tower_cycles_reg <= frame_sparse && frame_towers ? tower_scan_reg[frame_stage] : 9'd128;
    end
  end

  // Payload: frame header and records as four words each, then the towers. Copy time: one cycle
  // for header and tag, one per frame row, then the tower scan.
  wire [PAYLOAD_WIDTH-1:0] build_payload = 12'd4 + {2'b00, build_sent_reg, 2'b00} +
      build_tower_words_reg;
  wire [COPY_WIDTH-1:0] build_copy_time = 9'd2 + {1'b0, build_sent_reg} + build_tower_cycles_reg;

  reg write_pending_reg;
  reg [INDEX_WIDTH-1:0] write_index_reg;
  reg [ENTRY_WIDTH-1:0] write_entry_reg;

  wire                  port_free = m_step != STEP_READ && m_step != STEP_RESULT &&
                                    !(m_step == STEP_CLEAR && counting_reg);
  wire entry_write = write_pending_reg && port_free;

  always @(posedge clk) begin
    if (rst) begin
      write_pending_reg <= 1'b0;
    end else if (build_valid_reg) begin
      write_pending_reg <= 1'b1;
    end else if (entry_write) begin
      write_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (build_valid_reg) begin
      write_index_reg <= build_crossing_reg[INDEX_WIDTH-1:0];
      write_entry_reg <= {
        build_copy_time,
        build_payload,
        build_sparse_reg,
        build_saturated_reg,
        build_nonzero_reg,
        build_sent_reg,
        build_start_reg,
        build_epoch_reg,
        build_seq_reg,
        build_nine_p_reg,
        build_time_reg,
        build_crossing_reg[CROSSING_WIDTH-1:INDEX_WIDTH],
        1'b1
      };
    end
  end

  // LOOKUP
  // The target X - LAT of every crossing is looked up, so the result is ready for an L1A. Every
  // crossing clears its own entry, so no entry read is older than 1024 crossings and the tag
  // removes any doubt left after a commit or a reset.
  reg [CROSSING_WIDTH-1:0] target_reg;
  reg target_ok_reg;

  wire [CROSSING_WIDTH-1:0] target = crossing - {{(CROSSING_WIDTH - `ABD_L1A_LATENCY_WIDTH) {1'b0}},
                                                 l1a_latency};

  always @(posedge clk) begin
    if (rst) begin
      target_ok_reg <= 1'b0;
    end else if (m_step == STEP_PHASE0) begin
      target_ok_reg <= counting_reg || sched_locked && phase0 ?
          wrapped_reg || crossing >= {6'd0, l1a_latency} : 1'b0;
    end
  end

  always @(posedge clk) begin
    if (m_step == STEP_PHASE0) target_reg <= target;
  end

  wire                   clear = m_step == STEP_CLEAR && counting_reg;
  wire                   lookup = m_step == STEP_READ;
  wire [ENTRY_WIDTH-1:0] entry;

  abd_ram_1rw #(
      .WIDTH     (ENTRY_WIDTH),
      .DEPTH     (1 << INDEX_WIDTH),
      .ADDR_WIDTH(INDEX_WIDTH)
  ) u_table (
      .clk(clk),
      .enable(lookup || clear || entry_write),
      .write(clear || entry_write),
      .address   (lookup ? target_reg[INDEX_WIDTH-1:0] :
                   clear ? crossing[INDEX_WIDTH-1:0] : write_index_reg),
      .write_data(clear ? {ENTRY_WIDTH{1'b0}} : write_entry_reg),
      .read_data(entry)
  );

  assign m_hit = target_ok_reg && entry[E_VALID] &&
                 entry[E_TAG+:TAG_WIDTH] == target_reg[CROSSING_WIDTH-1:INDEX_WIDTH];
  assign m_time = entry[E_TIME+:TIME_WIDTH];
  assign m_nine_p = entry[E_NINE_P+:8];
  assign m_seq = entry[E_SEQ+:SEQ_WIDTH];
  assign m_epoch = entry[E_EPOCH];
  assign m_start = entry[E_START+:START_WIDTH];
  assign m_sent = entry[E_SENT+:8];
  assign m_nonzero = entry[E_NONZERO+:NONZERO_WIDTH];
  assign m_saturated = entry[E_SATURATED];
  assign m_sparse = entry[E_SPARSE];
  assign m_payload = entry[E_PAYLOAD+:PAYLOAD_WIDTH];
  assign m_copy_time = entry[E_COPY+:COPY_WIDTH];

endmodule
