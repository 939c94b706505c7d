`include "abd_ctp_defs.vh"

module records_harness (
    input logic         clk,
    input logic         rst,
    input logic         l1a_pick,
    input logic         hit,
    input logic         slot_pick,
    input logic         cluster_pick,
    input logic         saturated,
    input logic [  7:0] count_pick,       // non-zero towers of each group of 16, coded
    input logic [255:0] frame_read_data,
    input logic         read_pick,
    input logic         port_pick,
    input logic         track_start
);

  // Reduced sizes: a queue of two records, a derandomizer of 32 words, events of one tower row
  // (64 towers) and at most one cluster record, so the largest packet is 26 words and the longest
  // copy 12 cycles. The retention is long enough that no event expires.
  localparam int QUEUE_DEPTH = 2;
  localparam int ADDR_WIDTH = 5;
  localparam int DERAND_WORDS = 2 ** ADDR_WIDTH;
  localparam int TOWER_ROWS = 1;
  localparam int DENSE_WORDS = 16 * TOWER_ROWS;
  localparam int PACKET_MAX = 2 + 4 + 4 + DENSE_WORDS;
  localparam int COPY_MAX = 12;
  localparam int RETENTION = 4000;
  localparam int COUNT_WIDTH = 6;
  localparam int TIME_WIDTH = `ABD_RDO_TIME_WIDTH;

  // START IN RESET
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (rst);
  end

  // CROSSINGS
  // Only the four steps an L1A passes through (2 to 5) are stepped, so an L1A can come every four
  // cycles. That is denser than the chip allows and fills the queue within a short bound.
  logic [           3:0] step_reg;
  logic [TIME_WIDTH-1:0] time_reg;
  logic [          23:0] event_reg;  // every L1A gets its own event number, so headers differ
  logic                  l1a;

  assign l1a = l1a_pick && step_reg == 4'd2;

  always_ff @(posedge clk) begin
    if (rst) begin
      step_reg  <= 4'd2;
      time_reg  <= '0;
      event_reg <= '0;
    end else begin
      step_reg <= step_reg == 4'd5 ? 4'd2 : step_reg + 4'd1;
      time_reg <= time_reg + 1'b1;
      if (l1a) event_reg <= event_reg + 1'b1;
    end
  end

  // EVENTS
  // Two tower slots, each with a non-zero pattern fixed at reset. The engine's steps depend only
  // on how many towers of each group of 16 are non-zero, so each group holds its count of
  // non-zero towers from its lowest index up. The counts 0, 1, 9 and 16 give every group length
  // (one, two and three cycles) with and without a carried entry, and keep the solver fast.
  // Slot 1 takes the complement of slot 0.
  logic [63:0] mask_reg[2];
  logic [4:0] group_count[4];

  always_comb begin
    for (int group = 0; group < 4; group++) begin
      case (count_pick[2*group+:2])
        2'd0: group_count[group] = 5'd0;
        2'd1: group_count[group] = 5'd1;
        2'd2: group_count[group] = 5'd9;
        default: group_count[group] = 5'd16;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int group = 0; group < 4; group++) begin
        for (int tower = 0; tower < 16; tower++) begin
          mask_reg[0][16*group+tower] <= tower < int'(group_count[group]);
          mask_reg[1][16*group+tower] <= tower >= int'(group_count[group]);
        end
      end
    end
  end

  // Counts are kept narrow and halved by shifts, so no divider reaches the solver
  function automatic logic [24:0] tower_section(input logic [63:0] mask);
    logic [6:0] nonzero;
    logic [6:0] half;
    logic       carry;
    logic [5:0] entries;
    logic [4:0] words;
    logic [4:0] cycles;
    nonzero = 7'($countones(mask));
    half = (nonzero + 7'd1) >> 1;
    carry = 1'b0;
    cycles = '0;
    for (int group = 0; group < 4; group++) begin
      entries = 6'($countones(mask[16*group+:16])) + 6'(carry);
      if (group == 3) begin
        words = 5'((entries + 6'd1) >> 1);
        carry = 1'b0;
      end else begin
        words = 5'(entries >> 1);
        carry = entries[0];
      end
      cycles += words > 5'd8 ? 5'd3 : words > 5'd4 ? 5'd2 : 5'd1;
    end
    // sparse flag, non-zero count, tower words, scan cycles
    tower_section = half < 7'(DENSE_WORDS) ? {1'b1, 12'(nonzero), half, cycles} :
        {1'b0, 12'(nonzero), 7'(DENSE_WORDS), 5'(4 * TOWER_ROWS)};
  endfunction

  logic [24:0] section;
  logic [`ABD_RDO_PAYLOAD_WIDTH-1:0] payload;
  logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] copy_time;

  assign section   = tower_section(mask_reg[slot_pick]);
  assign payload   = 12'd4 + {9'd0, cluster_pick, 2'd0} + {5'd0, section[11:5]};
  assign copy_time = 9'd2 + {8'd0, cluster_pick} + {4'd0, section[4:0]};

  // RINGS
  // Frame rows are free. A tower row read returns, two cycles after its request, towers of sum 1
  // where the slot's pattern is set.
  logic                                 tower_read_valid;
  logic [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] tower_read_addr;
  logic                                 request_slot_reg;
  logic                                 data_slot_reg;
  logic [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] tower_read_data;

  always_ff @(posedge clk) begin
    if (tower_read_valid) request_slot_reg <= tower_read_addr[5];
    data_slot_reg <= request_slot_reg;
  end

  always_comb begin
    for (int tower = 0; tower < 64; tower++) begin
      tower_read_data[16*tower+:16] = {15'd0, mask_reg[data_slot_reg][tower]};
    end
  end

  // ACCEPTANCE
  logic                     push;
  logic                     rec_valid;
  logic [`ABD_RD_WIDTH-1:0] rec_record;
  logic                     rec_take;
  logic                     sent_word;
  logic                     throttle;
  logic                     stat_accepted;
  logic                     stat_throttled;
  logic                     stat_refused;
  logic                     stat_not_held;
  logic                     stat_overflow;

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
      .locked            (1'b1),
      .l1a_latency       (10'd20),
      .throttle_depth    (4'd0),
      .time_now          (time_reg),
      .s_l1a_valid       (l1a),
      .s_l1a_bunch       ('0),
      .s_l1a_orbit       ('0),
      .s_l1a_event       (event_reg),
      .s_target_hit      (hit),
      .s_target_time     (u_accept.accept_time_reg - 16'd100),
      .s_target_nine_p   (8'd54),
      .s_target_seq      ({15'd0, slot_pick}),
      .s_target_epoch    (1'b0),
      .s_target_start    ('0),
      .s_target_sent     ({7'd0, cluster_pick}),
      .s_target_nonzero  (section[23:12]),
      .s_target_saturated(saturated),
      .s_target_sparse   (section[24]),
      .s_target_payload  (payload),
      .s_target_copy_time(copy_time),
      .m_rec_valid       (rec_valid),
      .m_rec_record      (rec_record),
      .s_rec_take        (rec_take),
      .sent_word         (sent_word),
      .m_throttle        (throttle),
      .m_stat_accepted   (stat_accepted),
      .m_stat_throttled  (stat_throttled),
      .m_stat_refused    (stat_refused),
      .m_stat_not_held   (stat_not_held),
      .m_stat_overflow   (stat_overflow)
  );

  assign push = u_accept.push;

  // COPY ENGINE
  logic                                 frame_read_valid;
  logic [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] frame_read_addr;
  logic                                 write_valid;
  logic [                          2:0] write_count;
  logic [                        255:0] write_data;

  abd_rdo_copy #(
      .TOWER_ROWS(TOWER_ROWS)
  ) u_copy (
      .clk               (clk),
      .rst               (rst),
      .s_rec_valid       (rec_valid),
      .s_rec_record      (rec_record),
      .s_rec_take        (rec_take),
      .m_frame_read_valid(frame_read_valid),
      .m_frame_read_addr (frame_read_addr),
      .s_frame_read_data (frame_read_data),
      .m_tower_read_valid(tower_read_valid),
      .m_tower_read_addr (tower_read_addr),
      .s_tower_read_data (tower_read_data),
      .m_write_valid     (write_valid),
      .m_write_count     (write_count),
      .m_write_data      (write_data)
  );

  // DERANDOMIZER AND PORT
  // The derandomizer is counted here: the packetizer reads a word whenever one is stored, and
  // the port sends the words read, each after any delay. The word proof covers what lies between.
  logic [ADDR_WIDTH:0] stored_reg;
  logic [ADDR_WIDTH:0] in_transit_reg;  // read and not yet sent
  logic                read_enable;

  assign read_enable = read_pick && stored_reg != '0;
  assign sent_word   = port_pick && in_transit_reg != '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      stored_reg     <= '0;
      in_transit_reg <= '0;
    end else begin
      stored_reg <= stored_reg + (write_valid ? (ADDR_WIDTH + 1)'(write_count) : '0) -
          (ADDR_WIDTH + 1)'(read_enable);
      in_transit_reg <= in_transit_reg + (ADDR_WIDTH + 1)'(read_enable) -
          (ADDR_WIDTH + 1)'(sent_word);
    end
  end

  // WRITE STREAM
  // The written words are parsed on their own: a header, a tag and the payload it counts. The
  // header and tag write of each record must start a packet, and no payload write may run into
  // the next one.
  logic [COUNT_WIDTH-1:0] writer_left_reg;  // words of the packet after the next header
  logic                   header_write_reg;  // this cycle's write is a record's header and tag
  logic                   header_write;

  assign header_write = write_valid && header_write_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      writer_left_reg  <= '0;
      header_write_reg <= 1'b0;
    end else begin
      header_write_reg <= u_copy.start_reg;
      if (header_write) begin
        writer_left_reg <= COUNT_WIDTH'(write_data[11:0]) + COUNT_WIDTH'(1) - COUNT_WIDTH'(write_count - 3'd1);
      end else if (write_valid) begin
        writer_left_reg <= writer_left_reg - COUNT_WIDTH'(write_count);
      end
    end
  end

  // TRACKED RECORD
  // One record, chosen freely when it enters the queue, is followed to the derandomizer writes.
  // The records accepted before it must be written first, each once, and then it must be written
  // next, unchanged, and only once.
  logic [COUNT_WIDTH-1:0] pushed_reg;
  logic [COUNT_WIDTH-1:0] written_reg;
  logic                   tracking_reg;
  logic                   tracked_written_reg;
  logic [COUNT_WIDTH-1:0] ahead_reg;
  logic [          127:0] tracked_reg;
  logic                   track;
  logic                   tracked_write;

  assign track = !tracking_reg && push && track_start;
  assign tracked_write = tracking_reg && !tracked_written_reg && header_write && ahead_reg == '0;

  always_ff @(posedge clk) begin
    if (rst) begin
      pushed_reg  <= '0;
      written_reg <= '0;
    end else begin
      if (push) pushed_reg <= pushed_reg + 1'b1;
      if (header_write) written_reg <= written_reg + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg        <= 1'b0;
      tracked_written_reg <= 1'b0;
    end else if (track) begin
      tracking_reg        <= 1'b1;
      tracked_written_reg <= 1'b0;
      tracked_reg         <= u_accept.record[127:0];
      ahead_reg           <= pushed_reg - written_reg - COUNT_WIDTH'(header_write);
    end else if (tracking_reg && header_write) begin
      if (tracked_written_reg) tracking_reg <= 1'b0;
      else if (ahead_reg == '0) tracked_written_reg <= 1'b1;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // RING READS
  logic frame_read_last_reg;
  logic frame_bank_last_reg;
  logic tower_read_last_reg;
  logic tower_bank_last_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      frame_read_last_reg <= 1'b0;
      tower_read_last_reg <= 1'b0;
    end else begin
      frame_read_last_reg <= frame_read_valid;
      tower_read_last_reg <= tower_read_valid;
    end
    frame_bank_last_reg <= frame_read_addr[0];
    tower_bank_last_reg <= tower_read_addr[0];
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      // consecutive reads of one ring go to different banks, as the ring proof assumes
      frame_reads_alternate :
      assert (!(frame_read_last_reg && frame_read_valid) || frame_read_addr[0] != frame_bank_last_reg);
      tower_reads_alternate :
      assert (!(tower_read_last_reg && tower_read_valid) || tower_read_addr[0] != tower_bank_last_reg);

      // one header and tag write per record, in acceptance order
      written_only_when_owed : assert (!header_write || written_reg != pushed_reg);
      tracked_written_in_order : assert (!tracked_write || write_data[127:0] == tracked_reg);
      tracked_written_once :
      assert (!(tracking_reg && tracked_written_reg && header_write) ||
              write_data[127:0] != tracked_reg);

      // each record's words make one packet of the written stream
      header_starts_packet : assert (!header_write || writer_left_reg == '0);
      payload_within_packet :
      assert (!(write_valid && !header_write) || COUNT_WIDTH'(write_count) <= writer_left_reg);
      write_count_legal : assert (!write_valid || (write_count >= 3'd1 && write_count <= 3'd4));

      // the reservation covers every write
      derand_no_overflow :
      assert (!write_valid || 32'(stored_reg) + 32'(write_count) <= DERAND_WORDS);

      // reachability
      cover_tracked_behind_two : cover (tracked_write && written_reg == COUNT_WIDTH'(2));
      cover_refused_behind_full_queue : cover (u_accept.refused);
      cover_sparse_written :
      cover (header_write && write_data[`ABD_RH_FULL] && write_data[`ABD_RH_SPARSE] &&
             write_data[11:0] > 12'd8);
      cover_dense_written :
      cover (header_write && write_data[`ABD_RH_FULL] && !write_data[`ABD_RH_SPARSE]);
      cover_buffer_nearly_full : cover (write_valid && 32'(stored_reg) + 32'(write_count) > 28);
    end
  end

endmodule
