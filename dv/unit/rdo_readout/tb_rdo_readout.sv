module tb_rdo_readout;

  localparam int CASE_WATCHDOG = 200000;
  localparam int DERAND_WORDS = `ABD_RDO_DERAND_WORDS;
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_AFTER = 2;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                                 rst;
  logic                                 s_rec_valid;
  logic [            `ABD_RD_WIDTH-1:0] s_rec_record;
  logic                                 s_rec_take;
  logic                                 m_frame_read_valid;
  logic [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_frame_read_addr;
  logic [                        255:0] s_frame_read_data;
  logic                                 m_tower_read_valid;
  logic [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] m_tower_read_addr;
  logic [                       1023:0] s_tower_read_data;
  logic [                         63:0] m_rdo_data;
  logic                                 m_rdo_valid;
  logic                                 m_rdo_last;
  logic                                 m_rdo_ready;
  logic                                 sent_word;
  logic                                 sent_packet;

  abd_rdo_readout u_dut (.*);

  // RINGS
  // Read data are valid only in the second cycle after the request; any other cycle carries
  // noise, so a late or early use of the ring output shows as a data error. Requests are not
  // checked in reset, because before the first reset edge the engine's registers are random.
  logic [ 255:0] frame_ring       [int];
  logic [1023:0] tower_ring       [int];
  logic [ 255:0] frame_read_reg;
  logic [1023:0] tower_read_reg;
  int            errors;
  int            ring_errors;

  always @(posedge clk) begin
    frame_read_reg <= {8{$urandom()}};
    tower_read_reg <= {32{$urandom()}};
    if (m_frame_read_valid && !rst) begin
      if (frame_ring.exists(int'(m_frame_read_addr))) begin
        frame_read_reg <= frame_ring[int'(m_frame_read_addr)];
      end else begin
        $display("FAIL frame ring row %0d read but not part of any record at %0t", m_frame_read_addr,
                 $time);
        ring_errors <= ring_errors + 1;
      end
    end
    if (m_tower_read_valid && !rst) begin
      if (tower_ring.exists(int'(m_tower_read_addr))) begin
        tower_read_reg <= tower_ring[int'(m_tower_read_addr)];
      end else begin
        $display("FAIL tower ring row %0d read but not part of any record", m_tower_read_addr);
        ring_errors <= ring_errors + 1;
      end
    end
    s_frame_read_data <= frame_read_reg;
    s_tower_read_data <= tower_read_reg;
  end

  // CASE DATA
  string                     case_name;
  int                        ready_mode;
  int                        ready_percent;
  int                        ready_after;
  int                        reset_at;
  logic  [`ABD_RD_WIDTH-1:0] segment_record [2][$];
  int                        segment_arrival[2][$];
  int                        segment_size   [2][$];
  logic  [             64:0] segment_word   [2][$];  // last flag and word

  function automatic bit read_case(int file);
    string command;
    int address;
    bit segment;
    int arrival;
    int count;
    logic [255:0] frame_row;
    logic [1023:0] tower_row;
    logic [`ABD_RD_WIDTH-1:0] record;
    logic [63:0] word;

    frame_ring.delete();
    tower_ring.delete();
    for (int index = 0; index < 2; index++) begin
      segment_record[index].delete();
      segment_arrival[index].delete();
      segment_size[index].delete();
      segment_word[index].delete();
    end
    segment = 0;
    if ($fscanf(
            file, " C %s %d %d %d %d", case_name, ready_mode, ready_percent, ready_after, reset_at
        ) != 5) begin
      return 0;
    end

    forever begin
      void'($fscanf(file, " %s", command));
      case (command)
        "F": begin
          void'($fscanf(file, " %h %h", address, frame_row));
          frame_ring[address] = frame_row;
        end
        "T": begin
          void'($fscanf(file, " %h %h", address, tower_row));
          tower_ring[address] = tower_row;
        end
        "S": void'($fscanf(file, " %d", segment));
        "R": begin
          void'($fscanf(file, " %d %h %d", arrival, record, count));
          segment_record[segment].push_back(record);
          segment_arrival[segment].push_back(arrival);
          segment_size[segment].push_back(count - 1);
          for (int index = 0; index < count; index++) begin
            void'($fscanf(file, " W %h", word));
            segment_word[segment].push_back({index == count - 1, word});
          end
        end
        "E": return 1;
        default: $fatal(1, "unknown stimulus line %s", command);
      endcase
    end
  endfunction

  // CASE RUN
  // The testbench stands in for the acceptance side: a record is presented only when its size
  // fits the derandomizer words not yet sent, and its take is checked against the copy times of
  // the records before it.
  task automatic run_case();
    bit segment;
    int cycle;
    int total_cycles;
    int busy_until;
    int occupancy;
    int packet_words;
    int packets;
    int words;
    bit presented;
    bit was_stalled;
    logic [63:0] stalled_data;
    logic stalled_last;
    logic [64:0] expected;
    logic [`ABD_RDO_COPY_TIME_WIDTH-1:0] copy_time;

    segment = 0;
    packets = 0;
    words = 0;
    total_cycles = 0;
    packet_words = 0;

    forever begin
      // Reset, then the first record may arrive in the first cycle after it
      @(negedge clk);
      rst = 1'b1;
      s_rec_valid = 1'b0;
      m_rdo_ready = 1'b0;
      repeat (3) @(negedge clk);
      rst = 1'b0;
      cycle = 0;
      busy_until = 0;
      occupancy = 0;
      presented = 1'b0;
      was_stalled = 1'b0;
      packet_words = 0;

      forever begin
        // Inputs of this cycle
        if (!presented && segment_record[segment].size() != 0 &&
            cycle >= segment_arrival[segment][0] &&
            occupancy + segment_size[segment][0] <= DERAND_WORDS) begin
          presented = 1'b1;
          occupancy += segment_size[segment][0];
        end
        s_rec_valid  = presented;
        s_rec_record = presented ? segment_record[segment][0] : {`ABD_RD_WIDTH{1'bx}};
        case (ready_mode)
          READY_ALWAYS: m_rdo_ready = 1'b1;
          READY_RANDOM: m_rdo_ready = $urandom_range(99) < ready_percent;
          default: m_rdo_ready = cycle >= ready_after;
        endcase
        #1;

        // Take on the first idle cycle
        if (s_rec_take !== (presented && cycle >= busy_until)) begin
          $display("FAIL %s cycle %0d: take %b, expected %b (engine busy until %0d)", case_name,
                   cycle, s_rec_take, presented && cycle >= busy_until, busy_until);
          errors++;
        end
        if (s_rec_take && presented) begin
          copy_time = segment_record[segment][0][`ABD_RD_COPY_TIME];
          void'(segment_record[segment].pop_front());
          void'(segment_arrival[segment].pop_front());
          void'(segment_size[segment].pop_front());
          busy_until = cycle + int'(copy_time);
          presented  = 1'b0;
        end

        // Port
        if (was_stalled && (m_rdo_valid !== 1'b1 || m_rdo_data !== stalled_data ||
                            m_rdo_last !== stalled_last)) begin
          $display("FAIL %s cycle %0d: word changed under backpressure", case_name, cycle);
          errors++;
        end
        was_stalled  = m_rdo_valid && !m_rdo_ready;
        stalled_data = m_rdo_data;
        stalled_last = m_rdo_last;
        if (sent_word !== (m_rdo_valid && m_rdo_ready && !m_rdo_last) ||
            sent_packet !== (m_rdo_valid && m_rdo_ready && m_rdo_last)) begin
          $display("FAIL %s cycle %0d: sent_word %b sent_packet %b disagree with the port",
                   case_name, cycle, sent_word, sent_packet);
          errors++;
        end
        if (ready_mode == READY_AFTER && cycle == ready_after &&
            (segment_record[segment].size() != 0 || cycle < busy_until)) begin
          $display("FAIL %s: copies not finished when the sink opens", case_name);
          errors++;
        end
        if (ready_mode == READY_AFTER && cycle >= ready_after &&
            segment_word[segment].size() != 0 && m_rdo_valid !== 1'b1) begin
          $display("FAIL %s cycle %0d: gap in a full-rate burst", case_name, cycle);
          errors++;
        end
        if (m_rdo_valid === 1'b1 && m_rdo_ready) begin
          if (segment_word[segment].size() == 0) begin
            $display("FAIL %s cycle %0d: unexpected word %h", case_name, cycle, m_rdo_data);
            errors++;
          end else begin
            expected = segment_word[segment].pop_front();
            if (m_rdo_data !== expected[63:0] || m_rdo_last !== expected[64]) begin
              $display("FAIL %s cycle %0d packet %0d word %0d: %h last %b, expected %h last %b",
                       case_name, cycle, packets, packet_words, m_rdo_data, m_rdo_last,
                       expected[63:0], expected[64]);
              errors++;
            end
            words++;
            packet_words++;
            if (m_rdo_last) begin
              packets++;
              packet_words = 0;
            end else begin
              occupancy--;
            end
          end
        end

        cycle++;
        total_cycles++;
        if (total_cycles > CASE_WATCHDOG) begin
          $display("FAIL %s: watchdog, %0d words and %0d records left", case_name,
                   segment_word[segment].size(), segment_record[segment].size());
          errors++;
          return;
        end
        if (errors > 20) $fatal(1, "too many errors");

        // Core reset in the middle of a packet
        if (segment == 0 && reset_at >= 0 && cycle == reset_at) begin
          if (packet_words == 0) begin
            $display("FAIL %s: no packet in flight at the reset", case_name);
            errors++;
          end
          $display("%s: reset after %0d packets and %0d words of the next", case_name, packets,
                   packet_words);
          segment = 1;
          break;
        end

        if (segment_word[segment].size() == 0 && segment_record[segment].size() == 0 &&
            cycle >= busy_until) begin
          // Nothing may follow the last packet
          repeat (40) begin
            @(negedge clk);
            #1;
            if (m_rdo_valid !== 1'b0) begin
              $display("FAIL %s: word after the last packet", case_name);
              errors++;
              break;
            end
          end
          $display("%s: %0d packets, %0d words, %0d cycles", case_name, packets, words,
                   total_cycles);
          return;
        end
        @(negedge clk);
      end
    end
  endtask

  initial begin
    int file;
    int cases;
    string folder;

    errors = 0;
    ring_errors = 0;
    cases = 0;
    rst = 1'b1;
    s_rec_valid = 1'b0;
    m_rdo_ready = 1'b0;
    if (!$value$plusargs("cases=%s", folder)) folder = "build/rdo_readout";
    file = $fopen({folder, "/readout_cases.txt"}, "r");
    if (file == 0) $fatal(1, "no stimulus in %s", folder);
    while (read_case(
        file
    )) begin
      run_case();
      cases++;
    end
    $fclose(file);
    if (cases == 0) $fatal(1, "no case ran");
    errors += ring_errors;
    if (errors != 0) begin
      $display("FAIL tb_rdo_readout: %0d errors", errors);
    end else begin
      $display("PASS tb_rdo_readout");
    end
    $finish;
  end

endmodule
