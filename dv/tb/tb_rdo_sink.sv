// Readout sink with seeded backpressure that checks valid/ready, assembles packets and checks their CRC.
`include "abd_ctp_defs.vh"
module tb_rdo_sink
  import tb_ctp_pkg::*;
(
    input  logic        clk,
    input  logic        rst_sampled,  // rst at the last rising edge
    input  int          cycle,
    input  logic [63:0] m_rdo_data,
    input  logic        m_rdo_valid,
    input  logic        m_rdo_last,
    output logic        m_rdo_ready
);

  localparam int SHOWN_MAX = 4;
  localparam int BURST_MAX = 64;  // longest run of one ready value in bursty mode

  typedef enum int {
    READY_ALWAYS = 0,
    READY_RANDOM = 1,
    READY_BURSTY = 2,
    READY_STALLS = 3
  } ready_mode_t;

  ready_mode_t mode;
  int duty_permille;
  longint unsigned random_state;
  int burst_left;
  bit burst_ready;
  int stall_max;  // longest stall in stalls mode, in cycles
  int stall_every;  // mean cycles between stall starts
  int stall_left;
  int drain_cycle;  // ready stays high from this cycle on, so the run ends with the port empty

  int origin;  // logged cycles count from here
  int log_file;
  int words;
  int packets;
  int crc_errors;
  int errors;
  logic held_valid;
  logic [64:0] held_word;
  logic [31:0] crc;
  int packet_words;

  initial begin
    m_rdo_ready = 1'b0;
    mode = READY_RANDOM;
    duty_permille = 600;
    random_state = 64'h2545F4914F6CDD1D;
    burst_left = 0;
    burst_ready = 1'b0;
    stall_max = 0;
    stall_every = 0;
    stall_left = 0;
    drain_cycle = 0;
    origin = 0;
    log_file = 0;
    words = 0;
    packets = 0;
    crc_errors = 0;
    errors = 0;
    held_valid = 1'b0;
    held_word = '0;
    crc = '1;
    packet_words = 0;
  end

  task automatic configure(input int ready_mode, input int seed, input int duty,
                           input int log_origin, input string case_dir);
    mode = ready_mode_t'(ready_mode);
    duty_permille = duty;
    random_state = 64'h2545F4914F6CDD1D ^ longint'(seed);
    origin = log_origin;
    read_stalls(case_dir);
    log_file = $fopen({case_dir, "/rdo_words.txt"}, "w");
  endtask

  // The rdo_stall_max, rdo_stall_every and rdo_drain_cycle lines of case.txt
  task automatic read_stalls(input string case_dir);
    int handle;
    string key;
    int value;
    handle = $fopen({case_dir, "/case.txt"}, "r");
    if (handle == 0) return;
    while ($fscanf(handle, " %s %d", key, value) == 2) begin
      if (key == "rdo_stall_max") stall_max = value;
      else if (key == "rdo_stall_every") stall_every = value;
      else if (key == "rdo_drain_cycle") drain_cycle = value;
    end
    $fclose(handle);
    if (mode == READY_STALLS && (stall_max < 1 || stall_every < 1)) begin
      $display("FAIL rdo: stalls mode without rdo_stall_max and rdo_stall_every in case.txt");
      errors++;
    end
  endtask

  task automatic close();
    if (log_file != 0) $fclose(log_file);
    log_file = 0;
  endtask

  // BACKPRESSURE
  function automatic int draw(input int range);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return int'((random_state >> 33) % longint'(range));
  endfunction

  function automatic bit next_ready();
    if (drain_cycle > 0 && cycle >= drain_cycle) return 1'b1;
    case (mode)
      READY_ALWAYS: return 1'b1;
      READY_RANDOM: return draw(1000) < duty_permille;

      // Random ready at the duty, broken by stalls of 1 to stall_max cycles
      READY_STALLS: begin
        if (stall_left == 0 && stall_every > 0 && draw(stall_every) == 0)
          stall_left = 1 + draw(stall_max);
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        return draw(1000) < duty_permille;
      end
      default: begin
        if (burst_left == 0) begin
          burst_ready = draw(1000) < duty_permille;
          burst_left = 1 + draw(BURST_MAX);
        end
        burst_left--;
        return burst_ready;
      end
    endcase
  endfunction

  // TRANSFERS
  // Ready is chosen first, because both halves of the handshake belong to the next rising edge
  initial begin
    forever begin
      @(negedge clk);
      m_rdo_ready = next_ready();

      // A core reset ends any packet in progress. The word shown on the first cycle with rst
      // high was registered before the reset, so it transfers like any other.
      if (rst_sampled) begin
        if (m_rdo_valid && errors++ < SHOWN_MAX)
          $display("rdo: cycle %0d valid after a rising edge with rst high", cycle);
        crc = '1;
        packet_words = 0;
      end else if (m_rdo_valid) begin
        if (held_valid && held_word != {m_rdo_last, m_rdo_data} && errors++ < SHOWN_MAX)
          $display("rdo: cycle %0d word changed before its transfer", cycle);
        if (m_rdo_ready) take(m_rdo_data, m_rdo_last);
      end else if (held_valid && errors++ < SHOWN_MAX) begin
        $display("rdo: cycle %0d valid dropped before its transfer", cycle);
      end
      held_valid = !rst_sampled && m_rdo_valid && !m_rdo_ready;
      held_word = {m_rdo_last, m_rdo_data};
    end
  end

  // PACKET CRC
  // The last word holds the CRC-32 of every earlier word of the packet in bits 31:0
  task automatic take(input logic [63:0] data, input bit last);
    words++;
    if (log_file != 0) $fdisplay(log_file, "%0d %016h %0d", cycle - origin, data, last);
    if (!last) begin
      crc = crc32_step(crc, data);
      packet_words++;
      return;
    end
    packets++;
    if (data[31:0] != ~crc) begin
      crc_errors++;
      if (errors++ < SHOWN_MAX)
        $display("rdo: cycle %0d packet %0d of %0d words has CRC 0x%08h, expected 0x%08h", cycle,
                 packets, packet_words + 1, data[31:0], ~crc);
    end
    crc = '1;
    packet_words = 0;
  endtask

endmodule
