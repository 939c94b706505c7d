module abd_rdo_readout_checker #(
    parameter int ADDR_WIDTH = 13,
    parameter int RECORDS = 4096
) (
    input logic                clk,
    input logic                rst,
    input logic                s_rec_valid,
    input logic [        63:0] s_rec_header,
    input logic                s_rec_take,
    input logic                copy_start,
    input logic                write_valid,
    input logic [         2:0] write_count,
    input logic [       255:0] write_data,
    input logic                read_enable,
    input logic [ADDR_WIDTH:0] stored,
    input logic [        63:0] m_rdo_data,
    input logic                m_rdo_valid,
    input logic                m_rdo_last,
    input logic                m_rdo_ready,
    input logic                sent_word,
    input logic                sent_packet
);

  localparam int DEPTH = 2 ** ADDR_WIDTH;

  logic transfer;
  assign transfer = m_rdo_valid && m_rdo_ready;

  // PORT HANDSHAKE
  word_held_under_backpressure :
  assert property (@(posedge clk) disable iff (rst)
    m_rdo_valid && !m_rdo_ready |=> m_rdo_valid && $stable(
      m_rdo_data
  ) && $stable(
      m_rdo_last
  ));

  sent_pulses_follow_the_port :
  assert property (@(posedge clk) disable iff (rst)
    sent_word == (transfer && !m_rdo_last) && sent_packet == (transfer && m_rdo_last));

  crc_word_upper_half_zero :
  assert property (@(posedge clk) disable iff (rst) transfer && m_rdo_last |-> m_rdo_data[63:32] == 32'd0);

  valid_low_after_reset :
  assert property (@(posedge clk) rst |=> !m_rdo_valid);

  // DERANDOMIZER BOUNDS
  no_overflow :
  assert property (@(posedge clk) disable iff (rst)
    write_valid |-> 32'(stored) + 32'(write_count) <= DEPTH);

  no_underflow :
  assert property (@(posedge clk) disable iff (rst) read_enable |-> stored != '0);

  write_count_legal :
  assert property (@(posedge clk) disable iff (rst)
    write_valid |-> write_count >= 3'd1 && write_count <= 3'd4);

  // PACKETS IN ORDER
  // Every record taken is owed one packet: its header first, 2 + payload words and a CRC word.
  logic [63:0] header_reg[RECORDS];
  int unsigned owed_write_reg;
  int unsigned owed_read_reg;
  int unsigned packet_words_reg;
  logic [63:0] owed_header;

  assign owed_header = header_reg[owed_read_reg%RECORDS];

  always_ff @(posedge clk) begin
    if (rst) begin
      owed_write_reg   <= 0;
      owed_read_reg    <= 0;
      packet_words_reg <= 0;
    end else begin
      if (s_rec_take) begin
        header_reg[owed_write_reg%RECORDS] <= s_rec_header;
        owed_write_reg <= owed_write_reg + 1;
      end
      if (transfer) begin
        if (m_rdo_last) begin
          owed_read_reg    <= owed_read_reg + 1;
          packet_words_reg <= 0;
        end else begin
          packet_words_reg <= packet_words_reg + 1;
        end
      end
    end
  end

  take_only_when_valid :
  assert property (@(posedge clk) disable iff (rst) s_rec_take |-> s_rec_valid);

  owed_records_fit :
  assert property (@(posedge clk) disable iff (rst) owed_write_reg - owed_read_reg <= RECORDS);

  packet_only_when_owed :
  assert property (@(posedge clk) disable iff (rst) transfer |-> owed_write_reg != owed_read_reg);

  packet_starts_with_its_header :
  assert property (@(posedge clk) disable iff (rst)
    transfer && packet_words_reg == 0 |-> !m_rdo_last && m_rdo_data == owed_header);

  packet_length :
  assert property (@(posedge clk) disable iff (rst)
    transfer |-> m_rdo_last == (packet_words_reg == 2 + 32'(owed_header[`ABD_RH_PAYLOAD])));

  // RECORDS AT THE WRITES
  // The header and tag write of each record starts a packet of the write stream, and no payload
  // write runs into the next one. The records proof in dv/formal shows the same at a small size.
  int unsigned writer_left_reg;  // payload words of the packet still to be written
  logic        header_pending_reg;
  logic        header_write;

  assign header_write = write_valid && header_pending_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      writer_left_reg    <= 0;
      header_pending_reg <= 1'b0;
    end else begin
      header_pending_reg <= copy_start;
      if (header_write) writer_left_reg <= 32'(write_data[`ABD_RH_PAYLOAD]);
      else if (write_valid) writer_left_reg <= writer_left_reg - 32'(write_count);
    end
  end

  header_starts_packet :
  assert property (@(posedge clk) disable iff (rst)
    header_write |-> writer_left_reg == 0 && write_count == 3'd2);

  payload_within_packet :
  assert property (@(posedge clk) disable iff (rst)
    write_valid && !header_write |-> 32'(write_count) <= writer_left_reg);

  // NOTHING LOST, DUPLICATED OR INVENTED
  // Words leave the port in the order they were written, each once, and never before they were
  // written. The formal harness proves the same on a small derandomizer.
  logic [63:0] written[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      written.delete();
    end else begin
      if (transfer && !m_rdo_last) void'(written.pop_front());
      if (write_valid) begin
        for (int word = 0; word < 4; word++) begin
          if (word < int'(write_count)) written.push_back(write_data[64*word+:64]);
        end
      end
    end
  end

  word_was_written :
  assert property (@(posedge clk) disable iff (rst) transfer && !m_rdo_last |-> written.size() != 0);

  word_in_write_order :
  assert property (@(posedge clk) disable iff (rst)
    transfer && !m_rdo_last && written.size() != 0 |-> m_rdo_data == written[0]);

  // PROGRESS
  // A word waiting three cycles ago reaches the port through the read, the fetch buffer and the
  // port register, so after four ready cycles the port cannot be idle.
  int unsigned ready_run_reg;

  always_ff @(posedge clk) begin
    if (rst || !m_rdo_ready) ready_run_reg <= 0;
    else if (ready_run_reg < 4) ready_run_reg <= ready_run_reg + 1;
  end

  port_keeps_moving :
  assert property (@(posedge clk) disable iff (rst) ready_run_reg == 4 && $past(
      stored, 3
  ) != '0 |-> m_rdo_valid);

  // COVER POINTS
  cover_port_backpressure :
  cover property (@(posedge clk) disable iff (rst) m_rdo_valid && !m_rdo_ready);

  cover_packets_back_to_back :
  cover property (@(posedge clk) disable iff (rst) transfer && m_rdo_last ##1 transfer);

endmodule

module abd_rdo_copy_checker (
    input logic                                clk,
    input logic                                rst,
    input logic                                s_rec_valid,
    input logic                                record_full,
    input logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] record_copy_time,
    input logic                                s_rec_take,
    input logic                                start_reg,
    input logic                                start_full,
    input logic [                         1:0] phase_reg,
    input logic                                row_done,
    input logic [                         4:0] row_reg,
    input logic                                m_write_valid,
    input logic [                         2:0] m_write_count,
    input logic                                m_frame_read_valid,
    input logic                                frame_read_bank,
    input logic                                m_tower_read_valid,
    input logic                                tower_read_bank,
    input logic [                       127:0] record_words,
    input logic [                       127:0] m_write_words,
    input logic                                tower_request_first,
    input logic                                tower_request_next
);

  // COPY TIME
  // The checker keeps its own count of the record's copy time. The data steps run one cycle
  // behind it and must end on the cycle after the record's last copy cycle.
  int unsigned left_reg;
  logic        copy_last;
  logic        copy_last_reg;
  logic        idle_reg;
  logic        data_last;
  assign copy_last = s_rec_take ? record_copy_time == 1 : left_reg == 1;
  assign data_last = start_reg ? !start_full : phase_reg == 2'd2 && row_done && row_reg == 5'd31;

  always_ff @(posedge clk) begin
    if (rst) left_reg <= 0;
    else if (s_rec_take) left_reg <= 32'(record_copy_time) - 1;
    else if (left_reg != 0) left_reg <= left_reg - 1;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      copy_last_reg <= 1'b0;
      idle_reg      <= 1'b0;
    end else begin
      copy_last_reg <= copy_last;
      idle_reg      <= left_reg == 0 && !s_rec_take;
    end
  end

  take_when_idle_and_valid :
  assert property (@(posedge clk) disable iff (rst) s_rec_take == (s_rec_valid && left_reg == 0));

  copy_time_positive :
  assert property (@(posedge clk) disable iff (rst)
    s_rec_take |-> record_copy_time >= (record_full ? 130 : 1));

  data_ends_with_copy_time :
  assert property (@(posedge clk) disable iff (rst) copy_last_reg == data_last);

  short_copy_is_one_cycle :
  assert property (@(posedge clk) disable iff (rst)
    s_rec_take && !record_full |-> record_copy_time == 1);

  idle_between_records :
  assert property (@(posedge clk) disable iff (rst)
    idle_reg && !s_rec_take |-> phase_reg == 2'd0 && !start_reg && !m_frame_read_valid &&
        !m_tower_read_valid);

  header_and_tag_written :
  assert property (@(posedge clk) disable iff (rst)
    s_rec_take |-> ##2 m_write_valid && m_write_count == 3'd2 &&
        m_write_words == $past(record_words, 2));

  // Consecutive ring reads go to different banks, so a ring write waits at most one cycle
  frame_reads_alternate :
  assert property (@(posedge clk) disable iff (rst)
    m_frame_read_valid ##1 m_frame_read_valid |-> frame_read_bank != $past(frame_read_bank));

  tower_reads_alternate :
  assert property (@(posedge clk) disable iff (rst)
    m_tower_read_valid ##1 m_tower_read_valid |-> tower_read_bank != $past(tower_read_bank));

  // One tower read per cycle, so row 0 of a record never meets a next-row read of the one before
  tower_requests_apart :
  assert property (@(posedge clk) disable iff (rst) !(tower_request_first && tower_request_next));

  // COVER POINTS
  cover_record_waits :
  cover property (@(posedge clk) disable iff (rst) s_rec_valid && left_reg != 0);

endmodule

module abd_rdo_packet_checker (
    input logic       clk,
    input logic       rst,
    input logic [1:0] fetch_write_reg,
    input logic [1:0] fetch_read_reg,
    input logic [2:0] fetch_count_reg,
    input logic       in_flight_reg,
    input logic       crc_pending_reg,
    input logic       at_header
);

  // FETCH BUFFER AND FRAMING
  fetch_pointers_agree :
  assert property (@(posedge clk) disable iff (rst)
    fetch_write_reg == fetch_read_reg + fetch_count_reg[1:0]);

  fetch_bounded :
  assert property (@(posedge clk) disable iff (rst) 32'(fetch_count_reg) + 32'(in_flight_reg) <= 4);

  crc_after_last_word :
  assert property (@(posedge clk) disable iff (rst) crc_pending_reg |-> at_header);

endmodule

bind abd_rdo_readout abd_rdo_readout_checker #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_checker (
    .clk         (clk),
    .rst         (rst),
    .s_rec_valid (s_rec_valid),
    .s_rec_header(s_rec_record[`ABD_RD_HEADER]),
    .s_rec_take  (s_rec_take),
    .copy_start  (u_copy.start_reg),
    .write_valid (write_valid),
    .write_count (write_count),
    .write_data  (write_data),
    .read_enable (read_enable),
    .stored      (stored),
    .m_rdo_data  (m_rdo_data),
    .m_rdo_valid (m_rdo_valid),
    .m_rdo_last  (m_rdo_last),
    .m_rdo_ready (m_rdo_ready),
    .sent_word   (sent_word),
    .sent_packet (sent_packet)
);

bind abd_rdo_copy abd_rdo_copy_checker u_checker (
    .clk               (clk),
    .rst               (rst),
    .s_rec_valid       (s_rec_valid),
    .record_full       (record_full),
    .record_copy_time  (record_copy_time),
    .s_rec_take        (s_rec_take),
    .start_reg         (start_reg),
    .start_full        (start_full),
    .phase_reg         (phase_reg),
    .row_done          (row_done),
    .row_reg           (row_reg),
    .m_write_valid     (m_write_valid),
    .m_write_count     (m_write_count),
    .m_frame_read_valid(m_frame_read_valid),
    .frame_read_bank   (m_frame_read_addr[0]),
    .m_tower_read_valid(m_tower_read_valid),
    .tower_read_bank   (m_tower_read_addr[0]),
    .record_words      (s_rec_record[127:0]),
    .m_write_words     (m_write_data[127:0]),
    .tower_request_first(tower_request_first),
    .tower_request_next(tower_request_next)
);

bind abd_rdo_packet abd_rdo_packet_checker u_checker (
    .clk            (clk),
    .rst            (rst),
    .fetch_write_reg(fetch_write_reg),
    .fetch_read_reg (fetch_read_reg),
    .fetch_count_reg(fetch_count_reg),
    .in_flight_reg  (in_flight_reg),
    .crc_pending_reg(crc_pending_reg),
    .at_header      (at_header)
);

// Reset for the RAM wrapper checkers
bind abd_rdo_derand abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
