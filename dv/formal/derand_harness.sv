module derand_harness (
    input logic         clk,
    input logic         rst,
    input logic         write_valid,
    input logic [  2:0] write_count,
    input logic [255:0] write_data,
    input logic         m_rdo_ready,
    input logic         track_start,  // follow a word of this write
    input logic [  1:0] track_pick
);

  localparam int ADDR_WIDTH = 4;
  localparam int DEPTH = 2 ** ADDR_WIDTH;
  localparam int PAYLOAD_MAX = 5;
  localparam int FETCH_DEPTH = 4;
  localparam int COUNT_WIDTH = 6;

  logic                read_enable;
  logic [        63:0] read_data;
  logic [ADDR_WIDTH:0] stored;
  logic [        63:0] m_rdo_data;
  logic                m_rdo_valid;
  logic                m_rdo_last;
  logic                sent_word;
  logic                sent_packet;

  abd_rdo_derand #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_derand (
      .clk          (clk),
      .rst          (rst),
      .s_write_valid(write_valid),
      .s_write_count(write_count),
      .s_write_data (write_data),
      .read_enable  (read_enable),
      .read_data    (read_data),
      .stored       (stored)
  );

  abd_rdo_packet #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_packet (
      .clk        (clk),
      .rst        (rst),
      .stored     (stored),
      .read_enable(read_enable),
      .read_data  (read_data),
      .m_rdo_data (m_rdo_data),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last (m_rdo_last),
      .m_rdo_ready(m_rdo_ready),
      .sent_word  (sent_word),
      .sent_packet(sent_packet)
  );

  // START IN RESET
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (rst);
  end

  // WRITER
  // The copy engine writes one to four words and never past the free space, which the acceptance
  // side reserved. Headers carry small payload counts so that packets fit the small buffer.
  logic [COUNT_WIDTH-1:0] writer_left_reg;  // words of the packet after the next header
  logic [COUNT_WIDTH-1:0] writer_left                                                   [5];
  logic [            3:0] word_is_header;

  always_comb begin
    writer_left[0] = writer_left_reg;
    for (int word = 0; word < 4; word++) begin
      word_is_header[word] = writer_left[word] == '0;
      if (word >= int'(write_count)) writer_left[word+1] = writer_left[word];
      else if (word_is_header[word]) begin
        writer_left[word+1] = COUNT_WIDTH'(write_data[64*word+:12]) + 1'b1;
      end else writer_left[word+1] = writer_left[word] - 1'b1;
    end
  end

  always_comb begin
    if (write_valid) begin
      assume (write_count >= 3'd1 && write_count <= 3'd4);
      assume (32'(stored) + 32'(write_count) <= DEPTH);
      for (int word = 0; word < 4; word++) begin
        if (word < int'(write_count) && word_is_header[word]) begin
          assume (write_data[64*word+:12] <= PAYLOAD_MAX);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) writer_left_reg <= '0;
    else if (write_valid) writer_left_reg <= writer_left[4];
  end

  // WORD ACCOUNT
  // pending_reg counts the words written and not yet sent. It must match what the buffer, the
  // fetch stage and the port register hold, or a word was lost or made up.
  logic                   transfer;
  logic                   data_transfer;
  logic [COUNT_WIDTH-1:0] pending_reg;
  logic [COUNT_WIDTH-1:0] held;

  assign transfer = m_rdo_valid && m_rdo_ready;
  assign data_transfer = transfer && !m_rdo_last;
  assign held = COUNT_WIDTH'(stored) + COUNT_WIDTH'(u_packet.fetch_count_reg) +
      COUNT_WIDTH'(u_packet.in_flight_reg) + COUNT_WIDTH'(m_rdo_valid && !m_rdo_last);

  always_ff @(posedge clk) begin
    if (rst) pending_reg <= '0;
    else begin
      pending_reg <= pending_reg + (write_valid ? COUNT_WIDTH'(write_count) : '0) -
          COUNT_WIDTH'(data_transfer);
    end
  end

  // TRACKED WORD
  // One word of a write, chosen freely, is followed to the port: the words ahead of it must leave
  // first and it must leave next, unchanged.
  logic                   tracking_reg;
  logic [COUNT_WIDTH-1:0] ahead_reg;
  logic [           63:0] tracked_reg;
  logic                   track;

  assign track = !tracking_reg && write_valid && track_start && {1'b0, track_pick} < write_count;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracking_reg <= 1'b0;
    end else if (track) begin
      tracking_reg <= 1'b1;
      ahead_reg    <= pending_reg - COUNT_WIDTH'(data_transfer) + COUNT_WIDTH'(track_pick);
      tracked_reg  <= write_data[64*track_pick+:64];
    end else if (tracking_reg && data_transfer) begin
      if (ahead_reg == '0) tracking_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // The tracked word sits where its count of words ahead puts it: in the port register, the
  // fetch buffer, the RAM output or a bank of the derandomizer.
  localparam int BANK_ADDR_WIDTH = ADDR_WIDTH - 2;

  logic [COUNT_WIDTH-1:0] index;
  logic [ ADDR_WIDTH-1:0] address;
  logic [           63:0] located;
  logic [            1:0] fetch_slot;

  always_comb begin
    index = ahead_reg;
    address = '0;
    fetch_slot = '0;
    if (index < COUNT_WIDTH'(m_rdo_valid && !m_rdo_last)) begin
      located = m_rdo_data;
    end else begin
      index = index - COUNT_WIDTH'(m_rdo_valid && !m_rdo_last);
      if (index < COUNT_WIDTH'(u_packet.fetch_count_reg)) begin
        fetch_slot = u_packet.fetch_read_reg + index[1:0];
        located = u_packet.fetch_data_reg[64*fetch_slot+:64];
      end else begin
        index = index - COUNT_WIDTH'(u_packet.fetch_count_reg);
        if (index < COUNT_WIDTH'(u_packet.in_flight_reg)) begin
          located = read_data;
        end else begin
          index   = index - COUNT_WIDTH'(u_packet.in_flight_reg);
          address = u_derand.read_pointer_reg[ADDR_WIDTH-1:0] + index[ADDR_WIDTH-1:0];
          case (address[1:0])
            2'd0: located = u_derand.g_bank[0].u_ram.g_array.memory[address[ADDR_WIDTH-1:2]];
            2'd1: located = u_derand.g_bank[1].u_ram.g_array.memory[address[ADDR_WIDTH-1:2]];
            2'd2: located = u_derand.g_bank[2].u_ram.g_array.memory[address[ADDR_WIDTH-1:2]];
            default: located = u_derand.g_bank[3].u_ram.g_array.memory[address[ADDR_WIDTH-1:2]];
          endcase
        end
      end
    end
  end

  // PORT PACKETS
  // The port stream is parsed on its own: a header, the words it counts and one CRC word.
  localparam int PORT_WIDTH = 13;

  logic [PORT_WIDTH-1:0] port_left_reg;  // words after the header still to come
  logic                  port_crc_reg;  // the next word is the CRC word
  logic                  port_header;

  assign port_header = port_left_reg == '0 && !port_crc_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      port_left_reg <= '0;
      port_crc_reg  <= 1'b0;
    end else if (transfer) begin
      if (port_crc_reg) begin
        port_crc_reg <= 1'b0;
      end else if (port_header) begin
        port_left_reg <= PORT_WIDTH'(m_rdo_data[11:0]) + 1'b1;
      end else begin
        port_left_reg <= port_left_reg - 1'b1;
        if (port_left_reg == PORT_WIDTH'(1)) port_crc_reg <= 1'b1;
      end
    end
  end

  // The packetizer's framing state is the port's state advanced over the word in the port
  // register, if there is one.
  logic [PORT_WIDTH:0] framing_next;

  always_comb begin
    framing_next = {port_left_reg, port_crc_reg};
    if (m_rdo_valid) begin
      if (m_rdo_last) framing_next = '0;
      else if (port_header) framing_next = {PORT_WIDTH'(m_rdo_data[11:0]) + 1'b1, 1'b0};
      else if (port_left_reg == PORT_WIDTH'(1)) framing_next = {PORT_WIDTH'(0), 1'b1};
      else framing_next = {port_left_reg - 1'b1, 1'b0};
    end
  end

  // PROPERTIES
  logic [2:0] ready_run_reg;
  logic [ADDR_WIDTH:0] stored_1_reg;
  logic [ADDR_WIDTH:0] stored_2_reg;
  logic [ADDR_WIDTH:0] stored_3_reg;  // stored three cycles ago

  always_ff @(posedge clk) begin
    if (rst || !m_rdo_ready) ready_run_reg <= '0;
    else if (ready_run_reg < 3'd4) ready_run_reg <= ready_run_reg + 1'b1;
    stored_1_reg <= rst ? '0 : stored;
    stored_2_reg <= rst ? '0 : stored_1_reg;
    stored_3_reg <= rst ? '0 : stored_2_reg;
  end

  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      // nothing invented, nothing lost
      no_word_before_written : assert (!data_transfer || pending_reg != '0);
      account_matches : assert (held == pending_reg);
      no_underflow : assert (!read_enable || stored != '0);
      no_overflow : assert (32'(stored) <= DEPTH);
      fetch_pointers_agree :
      assert (u_packet.fetch_write_reg == u_packet.fetch_read_reg + u_packet.fetch_count_reg[1:0]);
      read_bank_agrees :
      assert (!u_packet.in_flight_reg ||
                                 u_derand.read_bank_reg == u_derand.read_pointer_reg[1:0] - 2'd1);
      fetch_bounded :
      assert (32'(u_packet.fetch_count_reg) + 32'(u_packet.in_flight_reg) <= FETCH_DEPTH);
      read_address_copies_agree :
      assert (u_derand.g_bank[0].read_address_reg == u_derand.read_pointer_reg[ADDR_WIDTH-1:2] &&
              u_derand.g_bank[1].read_address_reg == u_derand.read_pointer_reg[ADDR_WIDTH-1:2] &&
              u_derand.g_bank[2].read_address_reg == u_derand.read_pointer_reg[ADDR_WIDTH-1:2] &&
              u_derand.g_bank[3].read_address_reg == u_derand.read_pointer_reg[ADDR_WIDTH-1:2]);

      // order, once each
      tracked_still_queued : assert (!tracking_reg || ahead_reg < pending_reg);
      tracked_word_in_place : assert (!tracking_reg || located == tracked_reg);
      tracked_word_in_order :
      assert (!(tracking_reg && data_transfer && ahead_reg == '0) || m_rdo_data == tracked_reg);

      // CRC word exactly after each packet
      crc_word_placed : assert (!m_rdo_valid || m_rdo_last == port_crc_reg);
      crc_after_last_word : assert (!u_packet.crc_pending_reg || u_packet.remaining_reg == '0);
      port_state_legal : assert (!port_crc_reg || port_left_reg == '0);
      framing_agrees : assert (framing_next == {u_packet.remaining_reg, u_packet.crc_pending_reg});

      // progress
      port_keeps_moving : assert (!(ready_run_reg == 3'd4 && stored_3_reg != '0) || m_rdo_valid);

      // reachability
      packet_sent : cover (transfer && m_rdo_last);
      tracked_word_sent :
      cover (tracking_reg && data_transfer && ahead_reg == '0 && pending_reg > COUNT_WIDTH'(1));
      buffer_full : cover (32'(stored) == DEPTH);

      // handshake
      if ($past(m_rdo_valid && !m_rdo_ready && !rst)) begin
        word_held :
        assert (m_rdo_valid && m_rdo_data == $past(m_rdo_data) && m_rdo_last == $past(m_rdo_last));
      end
    end
  end

endmodule
