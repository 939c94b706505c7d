// Forms the lane packets of every event slot and plays them with skew and faults.
`include "abd_ctp_defs.vh"
module tb_lane_bfm
  import tb_ctp_pkg::*;
(
    input  logic                                  clk,
    input  int                                    cycle,
    output logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_lane_data,
    output logic [       `ABD_LANES-1:0]          s_lane_valid
);

  localparam logic [7:0] MARKER = 8'hD5;
  localparam int ARRIVE_MAX = 28;
  localparam int GARBAGE_WORDS = 8;
  localparam logic [31:0] GARBAGE_SLOT0 = {6'd1, 6'd63, 8'd5, 2'd0, 10'd100};
  localparam logic [31:0] GARBAGE_SLOT1 = {6'd1, 6'd63, 8'd6, 2'd0, 10'd100};
  localparam logic [63:0] BC0_LOOKALIKE = {MARKER, 1'b1, 55'd0};

  int skew[`ABD_LANES];  // arrival lead in cycles, 2 to 28
  lane_fault_t faults[$];
  int end_cycle;  // no word arrives from here on
  int words;

  // Words by read cycle, and by arrival cycle once walked
  logic [63:0] formed[`ABD_LANES][int];
  int delay[`ABD_LANES][int];
  bit missing[`ABD_LANES][int];
  logic [63:0] arrival[`ABD_LANES][int];
  int walked;
  bit started;

  // The directed tests list what they set, so the model can be given the same faults
  int plan_file;

  // +lane_dump=FILE writes every cycle as the model's stimulus has it: the valid mask, then the
  // words of lanes 15 down to 0 with idle lanes as zero
  int dump_file;
  string dump_name;

  initial begin
    s_lane_valid = '0;
    s_lane_data = '0;
    words = 0;
    end_cycle = 0;
    walked = 0;
    started = 1'b0;
    plan_file = 0;
    dump_file = 0;
    if ($value$plusargs("lane_dump=%s", dump_name)) dump_file = $fopen(dump_name, "w");
    for (int lane = 0; lane < `ABD_LANES; lane++) skew[lane] = 2;
  end

  // CONFIGURATION TASKS
  task automatic set_skew(input int lane, input int lead);
    skew[lane] = lead;
    if (plan_file != 0) $fdisplay(plan_file, "skew %0d %0d", lane, lead);
  endtask

  task automatic add_fault(input int index, input int lane, input string kind, input int word,
                           input int cycles);
    faults.push_back('{index, lane, kind, word, cycles});
    if (plan_file != 0)
      $fdisplay(plan_file, "fault %0d %0d %0s %0d %0d", index, lane, kind, word, cycles);
  endtask

  task automatic crc_error(input int index, input int lane);
    add_fault(index, lane, "crc", 0, 1);
  endtask

  task automatic corrupt_header(input int index, input int lane);
    add_fault(index, lane, "header", 0, 1);
  endtask

  // Word j is lost and the rest of the packet moves up; a filler word keeps the next on time
  task automatic drop_word(input int index, input int lane, input int word);
    add_fault(index, lane, "skip", word, 1);
  endtask

  // s_lane_valid low at word j, the rest of the packet one cycle late and its CRC word lost
  task automatic slip_word(input int index, input int lane, input int word);
    add_fault(index, lane, "slip", word, 1);
  endtask

  task automatic silence(input int index, input int lane, input int word, input int cycles);
    add_fault(index, lane, "down", word, cycles);
  endtask

  // From word j on the packet arrives late by the given cycles, and its last words are lost
  task automatic delay_words(input int index, input int lane, input int word, input int cycles);
    add_fault(index, lane, "late", word, cycles);
  endtask

  task automatic rows_outside(input int index, input int lane, input int word);
    add_fault(index, lane, "garbage", word, 1);
  endtask

  // Headers that keep their marker and BC0 flag: crossing tag 1, or T + W + 2 above 9P
  task automatic corrupt_tag(input int index, input int lane);
    add_fault(index, lane, "tag", 0, 1);
  endtask

  task automatic corrupt_length(input int index, input int lane);
    add_fault(index, lane, "length", 0, 1);
  endtask

  // A word with the header marker and BC0 flag in place of word j
  task automatic bc0_word(input int index, input int lane, input int word);
    add_fault(index, lane, "bc0word", word, 1);
  endtask

  // PLAN-ONLY ENTRIES
  // The model places the event and checks the lane state; the packets come back in the case
  task automatic use_event(input int index, input string kind, input int seed);
    if (plan_file != 0) $fdisplay(plan_file, "event %0d %0s %0d", index, kind, seed);
  endtask

  // State is vote, empty, header, hunting or usable, on the given word of the slot
  task automatic expect_lane(input int index, input int lane, input string state, input int word);
    if (plan_file != 0) $fdisplay(plan_file, "expect %0d %0d %0s %0d", index, lane, state, word);
  endtask

  // The lane's own empty read and a BC0 header arrival both fall between its judged read and the
  // vote; order is header_first, loss_first, or two_headers for header_first with a second BC0
  // header held from before the judged read
  task automatic expect_window(input int index, input int lane, input string order);
    if (plan_file != 0) $fdisplay(plan_file, "window %0d %0d %0s", index, lane, order);
  endtask

  // A statistic read at a crossing, checked against the model's count on that cycle
  task automatic expect_stat(input int crossing, input logic [15:0] addr);
    if (plan_file != 0) $fdisplay(plan_file, "stat %0d 0x%04h", crossing, addr);
  endtask

  // A LANE_STAT read at a crossing and offset, checked after the run against every value that
  // the model shows over the cycles on which the core can sample it
  task automatic expect_stat_window(input int crossing, input int offset, input logic [15:0] addr);
    if (plan_file != 0) $fdisplay(plan_file, "lstat %0d %0d 0x%04h", crossing, offset, addr);
  endtask

  task automatic start(input int first, input int last);
    walked = first;
    end_cycle = last;
    started = 1'b1;
  endtask

  // PACKET FORMING
  task automatic send_packet(input lane_packet packet);
    for (int lane = 0; lane < `ABD_LANES; lane++) begin
      logic [63:0] packet_words[$];
      logic [31:0] slots[2][$];
      logic [31:0] crc;
      int tc_words;
      int tower_words;

      // Tower partials travel on lane t mod 16 in slot (t div 16) mod 2
      foreach (packet.tower[index]) begin
        int tower;
        tower = packet.tower[index];
        if (tower % `ABD_LANES == lane)
          slots[(tower/`ABD_LANES)%2].push_back({1'b1, 4'd0, 11'(tower), packet.tower_energy[index]});
      end
      tc_words = packet.tc[lane].size() / 2;
      tower_words = slots[0].size() > slots[1].size() ? slots[0].size() : slots[1].size();

      // Header, sections, idle words and CRC
      packet_words.push_back({MARKER, packet.bunch == 0, 7'd0, 12'(packet.bunch), 20'd0,
                              8'(tc_words), 8'(tower_words)});
      for (int index = 0; index < tc_words; index++)
        packet_words.push_back({packet.tc[lane][2*index+1], packet.tc[lane][2*index]});
      for (int index = 0; index < tower_words; index++)
        packet_words.push_back({
          index < slots[1].size() ? slots[1][index] : 32'd0,
          index < slots[0].size() ? slots[0][index] : 32'd0
        });
      while (packet_words.size() < `ABD_CYCLES_PER_BX * packet.p - 1) packet_words.push_back('0);
      crc = packet_crc(packet_words);
      packet_words.push_back({32'd0, crc});

      apply_word_faults(packet.index, lane, packet_words);
      foreach (packet_words[index]) formed[lane][packet.start+index] = packet_words[index];
      apply_stream_faults(packet, lane);
    end
  endtask

  function automatic logic [31:0] packet_crc(ref logic [63:0] packet_words[$]);
    logic [31:0] crc;
    crc = '1;
    for (int index = 0; index < packet_words.size(); index++)
      crc = crc32_step(crc, packet_words[index]);
    return ~crc;
  endfunction

  // FAULTS
  task automatic apply_word_faults(input int index, input int lane,
                                   ref logic [63:0] packet_words[$]);
    logic [31:0] crc;
    foreach (faults[number]) begin
      lane_fault_t fault;
      fault = faults[number];
      if (fault.index != index || fault.lane != lane) continue;
      case (fault.kind)
        "crc": packet_words[packet_words.size()-1] ^= 64'd1;
        "header": packet_words[0] ^= 64'd1 << 60;
        "tag": packet_words[0] ^= 64'd1 << (36 + fault.word);
        "length": packet_words[0][15:8] = 8'hFF;
        "bc0word": packet_words[fault.word] = BC0_LOOKALIKE;
        "skip": begin
          packet_words.delete(fault.word);
          packet_words.push_back('0);
        end
        "garbage": begin
          for (int word = fault.word; word < packet_words.size() - 1 &&
               word < fault.word + GARBAGE_WORDS; word++)
            packet_words[word] = {GARBAGE_SLOT1, GARBAGE_SLOT0};
          void'(packet_words.pop_back());
          crc = packet_crc(packet_words);
          packet_words.push_back({32'd0, crc});
        end
        default: ;
      endcase
    end
  endtask

  task automatic apply_stream_faults(input lane_packet packet, input int lane);
    foreach (faults[number]) begin
      lane_fault_t fault;
      int at;
      int last;
      int lateness;
      fault = faults[number];
      if (fault.index != packet.index || fault.lane != lane) continue;
      at = packet.start + fault.word;
      last = packet.start + `ABD_CYCLES_PER_BX * packet.p - 1;
      if (fault.kind == "slip" || fault.kind == "late") begin
        lateness = fault.kind == "slip" ? 1 : fault.cycles;
        for (int read = at; read <= last - lateness; read++) delay[lane][read] = lateness;
        for (int read = last - lateness + 1; read <= last; read++) missing[lane][read] = 1'b1;
      end else if (fault.kind == "down") begin
        for (int read = at; read < at + fault.cycles; read++) missing[lane][read] = 1'b1;
      end
    end
  endtask

  // PLAYER
  // Reads are walked in order and a later read wins an arrival cycle, as in the model
  task automatic walk(input int last_read);
    for (; walked <= last_read; walked++) begin
      for (int lane = 0; lane < `ABD_LANES; lane++) begin
        int at;
        if (missing[lane].exists(walked)) begin
          missing[lane].delete(walked);
          delay[lane].delete(walked);
          formed[lane].delete(walked);
          continue;
        end
        at = walked - skew[lane] + (delay[lane].exists(walked) ? delay[lane][walked] : 0);
        if (at < end_cycle) arrival[lane][at] = formed[lane].exists(walked) ? formed[lane][walked] : '0;
        delay[lane].delete(walked);
        formed[lane].delete(walked);
      end
    end
  endtask

  // Idle lanes carry random bits, so a design that reads data without valid is caught
  function automatic logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] noise();
    logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] value;
    for (int index = 0; index < `ABD_LANES * `ABD_LANE_WIDTH / 32; index++)
      value[32*index+:32] = $urandom;
    return value;
  endfunction

  function automatic void dump_cycle();
    logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] shown;
    for (int lane = 0; lane < `ABD_LANES; lane++)
      shown[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH] = s_lane_valid[lane] ?
          s_lane_data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH] : '0;
    $fdisplay(dump_file, "%h%h", s_lane_valid, shown);
  endfunction

  // Words of read r are placed by the time the cycle r - 28 is driven; packets must be sent
  // before their first read is walked
  task automatic play(input int last_cycle);
    while (cycle < last_cycle) begin
      logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] filler;
      @(negedge clk);
      if (started) walk(cycle + ARRIVE_MAX);
      filler = noise();
      for (int lane = 0; lane < `ABD_LANES; lane++) begin
        s_lane_valid[lane] = arrival[lane].exists(cycle);
        s_lane_data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH] = s_lane_valid[lane] ?
            arrival[lane][cycle] : filler[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH];
        if (s_lane_valid[lane]) begin
          arrival[lane].delete(cycle);
          words++;
        end
      end
      if (dump_file != 0 && cycle >= 0) dump_cycle();
    end
    s_lane_valid = '0;
  endtask

endmodule
