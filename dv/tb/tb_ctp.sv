// Top-level testbench that plays one model case through abd_ctp.
`include "abd_ctp_defs.vh"
module tb_ctp
  import tb_ctp_pkg::*;
;

  localparam int CLK_HALF_PS = 1389;  // 360 MHz
  localparam int PCLK_PS = 10000;  // 100 MHz, 3.6 core cycles, unless the case sets pclk_ps
  localparam int PCLK_OFFSET_PS = 1733;
  localparam int RESET_CYCLES = 32;  // at least, and longer than the first APB reset
  localparam int APB_RESET_CYCLES = 8;  // shortest APB reset in core cycles
  localparam int WATCHDOG_CYCLES = 20000;  // past the end of the run
  localparam int APB_POLL_TRIES = 200;
  localparam int APB_LEAD = 12;  // cycles ahead of the model's write cycle
  localparam int APB_SLACK = 96;

  // CLOCKS AND RESETS
  logic clk;
  logic pclk;
  logic rst;
  logic presetn;
  int cycle;  // index of the next rising edge of clk, 0 being the first with rst low
  int pclk_half_ps = PCLK_PS / 2;
  int reset_cycles = RESET_CYCLES;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  // The half period comes from the case and is never zero
  initial begin
    pclk = 1'b0;
    #(PCLK_OFFSET_PS);
    /* verilator lint_off ZERODLY */
    forever #(pclk_half_ps) pclk = ~pclk;
    /* verilator lint_on ZERODLY */
  end

  initial begin
    rst = 1'b1;
    presetn = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // The outputs are flops with a synchronous reset, so they are idle on the cycle after each
  // rising edge that samples rst high, and not on the first cycle with rst high
  logic rst_sampled;

  initial begin
    rst_sampled = 1'b1;
    forever begin
      @(posedge clk);
      rst_sampled = rst;
    end
  end

  // DESIGN
  wire  [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_lane_data;
  wire  [                `ABD_LANES-1:0] s_lane_valid;
  wire                                   s_fc_valid;
  wire                                   s_fc_bc0;
  wire                                   s_fc_l1a;
  wire                                   s_fc_resync;
  wire  [           `ABD_OUT_WIDTH-1:0] m_out_data;
  wire                                   m_out_valid;
  wire                                   m_out_sof;
  wire  [                          63:0] m_rdo_data;
  wire                                   m_rdo_valid;
  wire                                   m_rdo_last;
  wire                                   m_rdo_ready;
  wire                                   m_throttle;
  wire                                   s_apb_psel;
  wire                                   s_apb_penable;
  wire                                   s_apb_pwrite;
  wire  [                          15:0] s_apb_paddr;
  wire  [                          31:0] s_apb_pwdata;
  wire  [                          31:0] s_apb_prdata;
  wire                                   s_apb_pready;
  wire                                   s_apb_pslverr;

  abd_ctp u_dut (
      .clk          (clk),
      .rst          (rst),
      .s_lane_data  (s_lane_data),
      .s_lane_valid (s_lane_valid),
      .s_fc_valid   (s_fc_valid),
      .s_fc_bc0     (s_fc_bc0),
      .s_fc_l1a     (s_fc_l1a),
      .s_fc_resync  (s_fc_resync),
      .m_out_data   (m_out_data),
      .m_out_valid  (m_out_valid),
      .m_out_sof    (m_out_sof),
      .m_rdo_data   (m_rdo_data),
      .m_rdo_valid  (m_rdo_valid),
      .m_rdo_last   (m_rdo_last),
      .m_rdo_ready  (m_rdo_ready),
      .m_throttle   (m_throttle),
      .pclk         (pclk),
      .presetn      (presetn),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  // BUS-FUNCTIONAL MODELS
  tb_ctp_reader u_reader ();
  tb_ctp_scoreboard u_scoreboard ();

  tb_lane_bfm u_lanes (
      .clk         (clk),
      .cycle       (cycle),
      .s_lane_data (s_lane_data),
      .s_lane_valid(s_lane_valid)
  );

  tb_fc_bfm u_fc (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .m_throttle (m_throttle),
      .s_fc_valid (s_fc_valid),
      .s_fc_bc0   (s_fc_bc0),
      .s_fc_l1a   (s_fc_l1a),
      .s_fc_resync(s_fc_resync)
  );

  tb_apb_master u_apb (
      .pclk         (pclk),
      .presetn      (presetn),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  tb_out_monitor u_monitor (
      .clk        (clk),
      .rst_sampled(rst_sampled),
      .cycle      (cycle),
      .m_out_data (m_out_data),
      .m_out_valid(m_out_valid),
      .m_out_sof  (m_out_sof)
  );

  tb_rdo_sink u_rdo (
      .clk        (clk),
      .rst_sampled(rst_sampled),
      .cycle      (cycle),
      .m_rdo_data (m_rdo_data),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last (m_rdo_last),
      .m_rdo_ready(m_rdo_ready)
  );

  // FRAME START MEASUREMENT
  // The last input word of a slot is read 9P - 1 cycles after its crossing's fast-control slot.
  always @(negedge clk) begin
    if (!rst_sampled && m_out_valid && m_out_sof) begin
      int start;
      start = u_fc.crossing_cycle(longint'(m_out_data[`ABD_FH_ORBIT]), int'(m_out_data[`ABD_FH_BUNCH]));
      u_scoreboard.frame_cycle.push_back(cycle);
      u_scoreboard.frame_epoch.push_back(int'(m_out_data[`ABD_FH_EPOCH]));
      u_scoreboard.frame_latency.push_back(
          start < 0 ? -1 : cycle - (start + `ABD_CYCLES_PER_BX * int'(m_out_data[`ABD_FH_P]) - 1));
    end
  end

  // LATE FRAMES
  // The model never sets the late flag, so every frame that carries it fails the run. The first
  // ones are named on their own line, because the word mismatches that follow hide the cause.
  int late_headers;

  initial begin
    late_headers = 0;
    forever begin
      @(negedge clk);
      if (rst_sampled || !m_out_valid || !m_out_sof || !m_out_data[`ABD_FLAG_LATE]) continue;
      if (late_headers++ < 6)
        $display("FAIL out: late frame, seq %0d at cycle %0d with header flags 0x%03h, %0d clusters",
                 m_out_data[`ABD_FH_SEQ], cycle, m_out_data[`ABD_FLAG_WIDTH-1:0],
                 m_out_data[`ABD_FH_CLUSTERS]);
    end
  end

  // BUSY RESETS
  // A reset listed as busy must find throttle low and a readout word transferring on its first
  // cycle, which is the corner the case is placed for
  int busy_errors;

  initial begin
    busy_errors = 0;
    forever begin
      @(negedge clk);
      foreach (u_reader.busy_resets[index]) begin
        if (cycle != u_reader.busy_resets[index]) continue;
        $display("reset: first cycle %0d with throttle %0b, readout valid %0b and ready %0b",
                 cycle, m_throttle, m_rdo_valid, m_rdo_ready);
        if (m_throttle || !m_rdo_valid || !m_rdo_ready) begin
          $display("FAIL tb_ctp: the reset on cycle %0d misses its corner", cycle);
          busy_errors++;
        end
      end
    end
  end

  // CORE RESET SEEN FROM PCLK
  // The interface specification fixes the outcome of an access near a core reset by the rising
  // edges of pclk counted after rst rises or falls. Both clocks are free-running with fixed
  // periods, so the count follows from the times of the edges, with no race against the APB side.
  realtime rst_rise_time[$];
  realtime rst_fall_time[$];
  int reset_read_errors = 0;

  function automatic longint pclk_period();
    return 2 * longint'(pclk_half_ps);
  endfunction

  function automatic longint pclk_first_rise();
    return longint'(PCLK_OFFSET_PS) + longint'(pclk_half_ps);
  endfunction

  // Ordinal of the pclk rising edge at time at among the edges after time change: 1 for the
  // first edge after it, 0 or less for an edge at or before it
  function automatic int edge_after(input realtime change, input realtime at);
    longint first;
    longint change_ps;
    longint first_after;
    first = pclk_first_rise();
    change_ps = longint'(change);
    first_after = change_ps < first ? 0 : (change_ps - first) / pclk_period() + 1;
    return int'((longint'(at) - first) / pclk_period() - first_after + 1);
  endfunction

  function automatic bit on_pclk_edge(input realtime at);
    longint at_ps;
    at_ps = longint'(at);
    return at_ps >= pclk_first_rise() && (at_ps - pclk_first_rise()) % pclk_period() == 0;
  endfunction

  // rst changes half a clk period after a rising edge of clk. A change on a rising edge of pclk
  // would leave the count to the simulator's order of events, so the run fails there.
  task automatic rst_changed(input bit rose);
    if (rose) rst_rise_time.push_back($realtime);
    else rst_fall_time.push_back($realtime);
    if (on_pclk_edge($realtime)) begin
      $display("FAIL tb_ctp: rst %0s on cycle %0d on a rising edge of pclk",
               rose ? "rose" : "fell", cycle);
      reset_read_errors++;
    end
  endtask

  // Expected outcome of a read from the edges that ended its setup phase and raised PREADY, for
  // the core reset that rose last before the master took PREADY:
  // - setup ended on the third edge after the fall or later, or no such reset: performed;
  // - setup ended from the third edge after the rise through the second after the fall: PSLVERR
  //   on its first access cycle;
  // - setup ended earlier, so the read was under way when the reset came: PREADY raised by the
  //   third edge after the rise, with PSLVERR if raised on that edge.
  // The specification counts the edge from which the slave drives PREADY, as in its wait bound,
  // so the master takes PREADY on the edge after it.
  task automatic check_reset_read(input check_t check, input logic [31:0] value, input bit slverr);
    realtime setup;
    realtime ready;
    int reset;
    int setup_after_rise;
    int setup_after_fall;
    int ready_after_rise;
    string expected;
    bit outcome_ok;
    setup = u_apb.setup_time;
    ready = u_apb.ready_time;
    if (!on_pclk_edge(setup) || !on_pclk_edge(ready)) begin
      $display("FAIL tb_ctp: the read of 0x%04h is not timed on rising edges of pclk",
               check.addr);
      reset_read_errors++;
      return;
    end
    reset = -1;
    foreach (rst_rise_time[index]) if (rst_rise_time[index] < ready) reset = index;
    setup_after_rise = reset < 0 ? 0 : edge_after(rst_rise_time[reset], setup);
    setup_after_fall = reset < 0 || reset >= rst_fall_time.size() ? 0 :
        edge_after(rst_fall_time[reset], setup);
    ready_after_rise = reset < 0 ? 0 : edge_after(rst_rise_time[reset], ready) - 1;
    if (reset < 0 || setup_after_fall >= 3) begin
      expected = "performed";
      outcome_ok = !slverr && (value & check.mask) == (check.data & check.mask);
    end else if (setup_after_rise >= 3) begin
      expected = "refused on its first access cycle";
      outcome_ok = slverr && edge_after(setup, ready) == 1;
    end else if (ready_after_rise < 3) begin
      expected = "performed before the reset reached the APB side";
      outcome_ok = !slverr && (value & check.mask) == (check.data & check.mask);
    end else begin
      expected = "refused from the third edge after rst rose";
      outcome_ok = slverr && ready_after_rise == 3;
    end
    $write("apb: read of 0x%04h set up to edge %0d after rst rose and %0d after it fell, ",
           check.addr, setup_after_rise, setup_after_fall);
    $display("PREADY raised on edge %0d after it rose, %0s 0x%08h, expected %0s", ready_after_rise,
             slverr ? "PSLVERR" : "data", value, expected);
    if (!outcome_ok) begin
      $display("FAIL apb: read of 0x%04h for cycle %0d does not match the outcome at its edges",
               check.addr, check.at);
      reset_read_errors++;
    end
  endtask

  // A read placed so that its setup phase ends on the given rising edge of pclk after rst falls.
  // Edge 2 is the last that the APB side still takes as inside the reset, edge 3 the first after.
  task automatic read_after_core_reset(input check_t check, input int setup_edge, output bit ok);
    logic [31:0] value;
    bit slverr;
    int now;
    ok = 1'b0;
    while (rst || rst_fall_time.size() == 0) @(posedge pclk);
    now = edge_after(rst_fall_time[$], $realtime);
    if (now >= setup_edge) begin
      $display("FAIL apb: read of 0x%04h reached edge %0d after rst fell, too late for %0d",
               check.addr, now, setup_edge);
      reset_read_errors++;
      return;
    end
    repeat (setup_edge - 1 - now) @(posedge pclk);
    u_apb.read(check.addr, value, slverr, ok);
    if (!ok) return;
    if (edge_after(rst_fall_time[$], u_apb.setup_time) != setup_edge) begin
      $display("FAIL apb: read of 0x%04h missed edge %0d after rst fell", check.addr, setup_edge);
      reset_read_errors++;
    end
    check_reset_read(check, value, slverr);
  endtask

  // STIMULUS PLAYERS
  int stimulus_errors = 0;
  int stat_file = 0;
  int lane_stat_file = 0;
  string test_name = "";
  int apb_resets_first[$];
  int apb_resets_length[$];
  int apb_late = 0;

  // Packets are formed well ahead of their first read, which the lane player walks 28 cycles ahead
  localparam int PACKET_LEAD = 64;

  task automatic play_lanes();
    lane_packet packet;
    bit ok;
    fork
      u_lanes.play(u_reader.run_cycles);
      forever begin
        u_reader.next_packet(packet, ok);
        if (!ok) break;
        while (cycle < packet.start - PACKET_LEAD) @(negedge clk);
        u_lanes.send_packet(packet);
      end
    join
  endtask

  // DIRECTED LANE TESTS
  // Each selection sets skews and faults through the lane model's tasks before traffic starts.
  // The events are slots of the case top_directed: P = 6 and 170 slots per orbit, so slot 170
  // starts orbit 1 with a BC0 header.
  localparam int DIRECTED_CRC_WORD = `ABD_CYCLES_PER_BX * 6 - 1;

  // A lane lost in orbit 0 hunts until the BC0 header of slot 170
  task automatic expect_realign(input int index, input int lane);
    u_lanes.expect_lane(index, lane, "hunting", 0);
    u_lanes.expect_lane(169, lane, "hunting", 0);
    u_lanes.expect_lane(170, lane, "usable", 0);
  endtask

  // Lane 4 leads by skew words with its row-63 records from word 9P - 3 - skew on, so the vote
  // falls on word 9P - skew
  task automatic slipped_before_bc0(input int skew);
    u_lanes.use_event(169, "full", 705);
    u_lanes.set_skew(4, skew);
    u_lanes.rows_outside(169, 4, DIRECTED_CRC_WORD - 2 - skew);
    u_lanes.delay_words(169, 4, DIRECTED_CRC_WORD, 1);
    u_lanes.expect_lane(169, 4, "vote", DIRECTED_CRC_WORD + 1 - skew);
    u_lanes.expect_lane(170, 4, "usable", 0);
  endtask

  // GAPLESS ORBIT TESTS
  // The case top_directed_gapless has 171 slots of P = 6 in an orbit of 1026 crossings, so the
  // BC0 slot 171 follows slot 170 with no tail gap.
  localparam int GAPLESS_LAST = 170;
  localparam int GAPLESS_READ = 1100;  // crossing of the statistic reads, after slot 171
  localparam int WORDS = 0;
  localparam int PACKETS = 1;
  localparam int HEADER_ERRORS = 2;
  localparam int ALIGNMENT_LOSSES = 4;
  localparam int LANE_STATUS = 6;
  // Crossings of the reads around the losses of slot 170. The loss reads sit closest, the earlier
  // one ending before word 49 is read if it takes at most 31 cycles, the later one starting 9
  // cycles after the latest loss that these tests count (word 0 of slot 171).
  localparam int GAPLESS_BEFORE = 1016;
  localparam int GAPLESS_LOSS_BEFORE = 1022;
  localparam int GAPLESS_LOSS_AFTER = 1027;
  localparam int GAPLESS_AFTER = 1028;

  function automatic logic [15:0] lane_stat(input int lane, input int index);
    return 16'h0800 + 16'(32 * lane + 4 * index);
  endfunction

  // Lane 4 loses the last lead words of slot 170, so it reads the BC0 header of slot 171 lead
  // cycles early, and it is voted out on the judged word. The skew must let that header arrive
  // no earlier than the judged word, and a bad header keeps its marker and BC0 flag.
  task automatic ahead_at_bc0(input int lead, input int skew, input int judged, input string fault);
    u_lanes.use_event(GAPLESS_LAST, "full", 705);
    u_lanes.set_skew(4, skew);
    u_lanes.rows_outside(GAPLESS_LAST, 4, judged - 3);
    if (lead > 0) u_lanes.silence(GAPLESS_LAST, 4, DIRECTED_CRC_WORD + 1 - lead, lead);
    u_lanes.expect_lane(GAPLESS_LAST, 4, "vote", judged);
    case (fault)
      "": u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "usable", 0);
      "badtag", "badlength": begin
        if (fault == "badtag") u_lanes.corrupt_tag(GAPLESS_LAST + 1, 4);
        else u_lanes.corrupt_length(GAPLESS_LAST + 1, 4);
        u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "header", 0);
      end
      default: begin
        $display("FAIL tb_ctp: unknown header fault %0s", fault);
        stimulus_errors++;
      end
    endcase
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, HEADER_ERRORS));
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, ALIGNMENT_LOSSES));
  endtask

  // Lane 4's status and losses are read ahead of slot 170's last words, its losses, status, words
  // and packets after the vote, and its words, packets and status beside the steady counts
  task automatic lane_stat_windows();
    u_lanes.expect_stat_window(GAPLESS_BEFORE, 0, lane_stat(4, LANE_STATUS));
    u_lanes.expect_stat_window(GAPLESS_LOSS_BEFORE, 0, lane_stat(4, ALIGNMENT_LOSSES));
    u_lanes.expect_stat_window(GAPLESS_LOSS_AFTER, 0, lane_stat(4, ALIGNMENT_LOSSES));
    u_lanes.expect_stat_window(GAPLESS_AFTER, 0, lane_stat(4, LANE_STATUS));
    u_lanes.expect_stat_window(GAPLESS_AFTER, 0, lane_stat(4, WORDS));
    u_lanes.expect_stat_window(GAPLESS_AFTER, 0, lane_stat(4, PACKETS));
    u_lanes.expect_stat_window(GAPLESS_READ, 0, lane_stat(4, WORDS));
    u_lanes.expect_stat_window(GAPLESS_READ, 0, lane_stat(4, PACKETS));
    u_lanes.expect_stat_window(GAPLESS_READ, 0, lane_stat(4, LANE_STATUS));
  endtask

  // Lane 4 is voted out on word 49 of slot 170 and reads its FIFO empty before the vote is known,
  // while the BC0 header of slot 171 arrives. It hunts from the judged read, so it must align on
  // that header with a single loss.
  localparam int WINDOW_JUDGED = 49;

  task automatic vote_window(input int skew, input string order);
    u_lanes.use_event(GAPLESS_LAST, "full", 705);
    u_lanes.set_skew(4, skew);
    u_lanes.rows_outside(GAPLESS_LAST, 4, WINDOW_JUDGED - 3);
    u_lanes.expect_lane(GAPLESS_LAST, 4, "vote", WINDOW_JUDGED);
    u_lanes.expect_window(GAPLESS_LAST, 4, order);
    u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "usable", 0);
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, HEADER_ERRORS));
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, ALIGNMENT_LOSSES));
    lane_stat_windows();
  endtask

  // Lane 4 at skew 2 loses word 51 of slot 170, whose word 52 has the header marker and BC0 flag,
  // so it reads its FIFO empty three cycles before the BC0 slot with that word held and no vote
  // pending. The BC0 header of slot 171 arrives on the next cycle, after the loss, and the lane
  // must align on it at word 0.
  task automatic alone_second_bc0();
    u_lanes.use_event(GAPLESS_LAST, "full", 705);
    u_lanes.set_skew(4, 2);
    u_lanes.bc0_word(GAPLESS_LAST, 4, DIRECTED_CRC_WORD - 1);
    u_lanes.silence(GAPLESS_LAST, 4, DIRECTED_CRC_WORD - 2, 1);
    u_lanes.expect_lane(GAPLESS_LAST, 4, "empty", DIRECTED_CRC_WORD - 2);
    u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "usable", 0);
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, HEADER_ERRORS));
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, ALIGNMENT_LOSSES));
    lane_stat_windows();
  endtask

  // Lane 4 at skew 4 loses the CRC word of slot 170, so it reads the BC0 header of slot 171 one
  // word early and fails the check of word 0, while the vote on word 51 is pending. That header
  // arrived a cycle before the judged read, so the lane hunts past it with one loss and no header
  // error, and it is not usable in slot 171.
  task automatic vote_header_before_judged();
    u_lanes.use_event(GAPLESS_LAST, "full", 705);
    u_lanes.set_skew(4, 4);
    u_lanes.rows_outside(GAPLESS_LAST, 4, DIRECTED_CRC_WORD - 5);
    u_lanes.silence(GAPLESS_LAST, 4, DIRECTED_CRC_WORD, 1);
    u_lanes.expect_lane(GAPLESS_LAST, 4, "vote", DIRECTED_CRC_WORD - 2);
    u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "hunting", 0);
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, HEADER_ERRORS));
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, ALIGNMENT_LOSSES));
    lane_stat_windows();
  endtask

  // Lane 4 at skew 2 has a word with the header marker and BC0 flag as word 52 of slot 170 and
  // loses the CRC word, so it reads its FIFO empty on the cycle before word 0 of slot 171 with
  // that word and the BC0 header of slot 171 among its last four words. The vote on word 51,
  // read between their arrivals, is known two cycles after that word 0. A hunt from the judged
  // read finds the BC0 header first, so the lane must align on it at word 0 with one loss.
  task automatic vote_between_two_bc0();
    u_lanes.use_event(GAPLESS_LAST, "full", 705);
    u_lanes.set_skew(4, 2);
    u_lanes.rows_outside(GAPLESS_LAST, 4, DIRECTED_CRC_WORD - 5);
    u_lanes.bc0_word(GAPLESS_LAST, 4, DIRECTED_CRC_WORD - 1);
    u_lanes.silence(GAPLESS_LAST, 4, DIRECTED_CRC_WORD, 1);
    u_lanes.expect_lane(GAPLESS_LAST, 4, "vote", DIRECTED_CRC_WORD - 2);
    u_lanes.expect_window(GAPLESS_LAST, 4, "two_headers");
    u_lanes.expect_lane(GAPLESS_LAST + 1, 4, "usable", 0);
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, HEADER_ERRORS));
    u_lanes.expect_stat(GAPLESS_READ, lane_stat(4, ALIGNMENT_LOSSES));
    lane_stat_windows();
  endtask

  // The lane loses the last skew - 1 words of slot 170, so the BC0 header arrives 5 - skew cycles
  // after the judged read and the next read finds only that header, too new to be read
  task automatic bc0_then_missing(input int skew);
    vote_window(skew, "header_first");
    u_lanes.silence(GAPLESS_LAST, 4, DIRECTED_CRC_WORD + 2 - skew, skew - 1);
  endtask

  // A gapless test is named lead<L>_skew<S>_vote<J>, with _badtag or _badlength for a bad header.
  // The fields are split by hand, because $sscanf takes an underscore as part of a number.
  task automatic gapless_test(input string name, output bit found);
    string fields[$];
    string field;
    int lead;
    int skew;
    int judged;
    field = "";
    for (int index = 0; index < name.len(); index++) begin
      if (name[index] == "_") begin
        fields.push_back(field);
        field = "";
      end else begin
        field = {field, name[index]};
      end
    end
    fields.push_back(field);
    found = fields.size() inside {3, 4} && $sscanf(fields[0], "lead%d", lead) == 1 &&
        $sscanf(fields[1], "skew%d", skew) == 1 && $sscanf(fields[2], "vote%d", judged) == 1;
    if (found) ahead_at_bc0(lead, skew, judged, fields.size() == 4 ? fields[3] : "");
  endtask

  task automatic directed_test(input string name);
    case (name)
      "skew": begin
        u_lanes.set_skew(0, 2);
        u_lanes.set_skew(5, 28);
        u_lanes.set_skew(9, 2);
        u_lanes.set_skew(14, 28);
      end
      "crc": begin
        u_lanes.crc_error(5, 3);
        u_lanes.crc_error(6, 3);
        u_lanes.crc_error(6, 12);
      end
      "header": u_lanes.corrupt_header(8, 9);
      "slip": u_lanes.slip_word(10, 4, 30);
      "drop": u_lanes.drop_word(12, 6, 20);
      "silent": u_lanes.silence(14, 11, 25, 400);
      "late_bc0": u_lanes.delay_words(170, 2, 0, 30);

      // Slot 22 is sparse, two rows per cycle, so a lane one word ahead disagrees every cycle
      "lost_mid": begin
        u_lanes.drop_word(22, 2, 20);
        u_lanes.expect_lane(22, 2, "vote", 23);
        expect_realign(23, 2);
      end

      // The vote runs only in the TC section, which ends by word 9P - 2, so the CRC word can
      // only be lost by an empty read. Lane 10 at the smallest skew misses its CRC word.
      "misaligned_last1": begin
        u_lanes.use_event(40, "full", 705);
        u_lanes.set_skew(10, 2);
        u_lanes.silence(40, 10, DIRECTED_CRC_WORD, 1);
        u_lanes.expect_lane(40, 10, "empty", DIRECTED_CRC_WORD);
        expect_realign(41, 10);
      end

      // Full TC sections up to word 9P - 2; the fourth row-63 word is the judged one. The bad
      // CRC of last2 is read after the declaration and must not count.
      "misaligned_last2": begin
        u_lanes.use_event(40, "full", 705);
        u_lanes.rows_outside(40, 7, DIRECTED_CRC_WORD - 4);
        u_lanes.crc_error(40, 7);
        u_lanes.expect_lane(40, 7, "vote", DIRECTED_CRC_WORD - 1);
        expect_realign(41, 7);
      end
      "misaligned_last3": begin
        u_lanes.use_event(40, "full", 705);
        u_lanes.rows_outside(40, 12, DIRECTED_CRC_WORD - 5);
        u_lanes.expect_lane(40, 12, "vote", DIRECTED_CRC_WORD - 2);
        expect_realign(41, 12);
      end

      // Lane 4 is voted out on a late TC word of slot 169, the last slot of orbit 0, and loses
      // the CRC word of that slot. It must align at the BC0 header of slot 170. The 4-bunch tail
      // gap puts the vote pulse well ahead of the BC0 read, so the lane is already hunting there.
      "misaligned_before_bc0": slipped_before_bc0(3);
      "misaligned_before_bc0_last4": slipped_before_bc0(4);

      // Gapless vote windows, the header first at every cycle that leaves room for the empty read
      "vote_bc0_then_missing_skew2": bc0_then_missing(2);
      "vote_bc0_then_missing_skew3": bc0_then_missing(3);
      "vote_bc0_then_missing_skew4": bc0_then_missing(4);
      "vote_bc0_then_missing_skew5": bc0_then_missing(5);

      // At skew 2 a word lost or one cycle late two words after the judged one empties the FIFO
      // a cycle before the header arrives
      "vote_missing_then_bc0": begin
        vote_window(2, "loss_first");
        u_lanes.silence(GAPLESS_LAST, 4, WINDOW_JUDGED + 2, 1);
      end
      "vote_late_then_bc0": begin
        vote_window(2, "loss_first");
        u_lanes.delay_words(GAPLESS_LAST, 4, WINDOW_JUDGED + 2, 1);
      end

      "alone_second_bc0": alone_second_bc0();
      "vote_header_before_judged": vote_header_before_judged();
      "vote_between_two_bc0": vote_between_two_bc0();

      default: begin
        bit found;
        gapless_test(name, found);
        if (!found) begin
          $display("FAIL tb_ctp: unknown directed test %0s", name);
          stimulus_errors++;
        end
      end
    endcase
  endtask

  task automatic play_resets();
    for (int index = 0; index < u_reader.resets_first.size(); index++) begin
      while (cycle < u_reader.resets_first[index]) @(negedge clk);
      rst = 1'b1;
      rst_changed(1'b1);
      while (cycle <= u_reader.resets_last[index]) @(negedge clk);
      rst = 1'b0;
      rst_changed(1'b0);
      $display("reset: core held in reset on cycles %0d to %0d", u_reader.resets_first[index],
               u_reader.resets_last[index]);
    end
  endtask

  // An APB reset runs beside the access player, so that it can cut an access short
  task automatic play_apb_resets();
    foreach (apb_resets_first[index]) begin
      while (cycle < apb_resets_first[index]) @(posedge pclk);
      apb_reset(apb_resets_length[index]);
    end
  endtask

  task automatic apb_reset(input int length);
    @(posedge pclk);
    presetn <= 1'b0;
    $display("reset: APB reset from cycle %0d for %0d APB cycles", cycle, length);
    repeat (length) @(posedge pclk);
    presetn <= 1'b1;
  endtask

  // The model's writes and the testbench's own accesses share one master, in cycle order.
  // A write is started a few cycles ahead of the cycle at which the model applies it.
  task automatic play_apb();
    int write_at;
    logic [15:0] write_addr;
    logic [31:0] write_data;
    bit refused;
    bit write_ok;
    check_t check;
    logic [31:0] status;
    bit slverr;
    bit check_ok;
    bit ok;
    u_reader.next_apb(write_at, write_addr, write_data, refused, write_ok);
    u_reader.next_check(check, check_ok);
    while (write_ok || check_ok) begin
      if (write_ok && (!check_ok || write_at <= check.at)) begin
        while (cycle < write_at - APB_LEAD) @(posedge pclk);
        u_apb.write(write_addr, write_data, refused, ok);
        if (cycle > write_at + APB_SLACK && apb_late++ < 4)
          $display("apb: write to 0x%04h for cycle %0d finished on cycle %0d", write_addr,
                   write_at, cycle);
        u_reader.next_apb(write_at, write_addr, write_data, refused, write_ok);
        continue;
      end
      while (cycle < check.at) @(posedge pclk);
      case (check.op)
        "r": u_apb.expect_read(check.addr, check.data, check.mask, 1'b0, ok);
        "re": u_apb.expect_read(check.addr, '0, '0, 1'b1, ok);
        // A read placed inside an APB reset, so that its setup phase is the first cycle after it
        "ra": begin
          u_apb.expect_read(check.addr, check.data, check.mask, 1'b0, ok);
          if (!u_apb.waited_reset) begin
            $display("FAIL apb: read of 0x%04h for cycle %0d did not wait for an APB reset",
                     check.addr, check.at);
            stimulus_errors++;
          end else begin
            $display("apb: read of 0x%04h set up on the first cycle after the APB reset", check.addr);
          end
        end
        "w": u_apb.write(check.addr, check.data, 1'b0, ok);
        "we": u_apb.write(check.addr, check.data, 1'b1, ok);
        "wt": u_apb.wait_read(check.addr, check.data, check.mask, APB_POLL_TRIES, ok);
        "wc": begin
          u_apb.write(check.addr, check.data, 1'b0, ok);
          $display("apb: write to 0x%04h %0s", check.addr,
                   u_apb.cut ? "cut by the APB reset" : "completed before the APB reset");
        end
        // Counters are taken on both sides of the access, since either value may be read
        "ec", "oc": begin
          int count_before;
          int count_after;
          logic [31:0] value;
          count_before = check.op == "ec" ? u_fc.event_count : u_fc.orbit_count();
          u_apb.read(check.addr, value, slverr, ok);
          count_after = check.op == "ec" ? u_fc.event_count : u_fc.orbit_count();
          if (ok && (slverr || (value != count_before && value != count_after))) begin
            $display("apb: %0s read 0x%08h at cycle %0d, expected %0d or %0d",
                     check.op == "ec" ? "EVENT_COUNT" : "ORBIT_COUNT", value, cycle, count_before,
                     count_after);
            u_apb.errors++;
          end else begin
            $display("apb: %0s reads %0d at cycle %0d", check.op == "ec" ? "EVENT_COUNT" :
                     "ORBIT_COUNT", value, cycle);
          end
        end
        // Reads near a core reset take their outcome from the pclk edges around it. rl and rf
        // are placed to end their setup phase on the second and the third edge after rst falls.
        "rc": begin
          logic [31:0] value;
          u_apb.read(check.addr, value, slverr, ok);
          if (ok) check_reset_read(check, value, slverr);
        end
        "rl": read_after_core_reset(check, 2, ok);
        "rf": read_after_core_reset(check, 3, ok);
        "cut": begin
          u_apb.read(16'h0004, status, slverr, ok);
          if (ok && (slverr || !status[4])) begin
            $display("apb: STATUS 0x%08h does not show the cut access", status);
            u_apb.errors++;
          end
          if (ok) u_apb.expect_read(check.addr, status[5] ? check.data : check.mask, '1, 1'b0, ok);
          $display("apb: cut access %0s", status[5] ? "was performed" : "was not performed");
        end
        // Readout statistics depend on the port timing, so the model checks them after the run
        "rs": begin
          logic [31:0] value;
          u_apb.read(check.addr, value, slverr, ok);
          if (ok && slverr) begin
            $display("apb: read of statistic 0x%04h refused on cycle %0d", check.addr, cycle);
            u_apb.errors++;
          end else if (ok) begin
            if (stat_file == 0) stat_file = $fopen({u_reader.case_dir, "/stat_reads.txt"}, "w");
            $fdisplay(stat_file, "%0d %04h %08h", cycle - u_reader.lock_cycle, check.addr, value);
            $fflush(stat_file);
          end
        end
        // Lane statistics are logged with the cycles that the access spans, for the check after
        // the run
        "ls": begin
          int first;
          logic [31:0] value;
          first = cycle;
          u_apb.read(check.addr, value, slverr, ok);
          if (ok && slverr) begin
            $display("apb: read of statistic 0x%04h refused on cycle %0d", check.addr, cycle);
            u_apb.errors++;
          end else if (ok) begin
            if (lane_stat_file == 0)
              lane_stat_file = $fopen({u_reader.case_dir, "/lane_stat_reads.txt"}, "w");
            $fdisplay(lane_stat_file, "%0d %0d %04h %08h", first - u_reader.lock_cycle,
                      cycle - u_reader.lock_cycle, check.addr, value);
            $fflush(lane_stat_file);
          end
        end
        default: begin
          $display("FAIL apb: unknown operation %0s", check.op);
          stimulus_errors++;
        end
      endcase
      // An access that an APB reset cuts short leaves its check undone, unless the cut is the case
      if (u_apb.cut && check.op != "wc") begin
        $display("FAIL apb: %0s access to 0x%04h for cycle %0d was cut by an APB reset", check.op,
                 check.addr, check.at);
        stimulus_errors++;
      end
      u_reader.next_check(check, check_ok);
    end
  endtask

  // RUN
  initial begin
    bit ok;
    int seq;
    int frame;
    int cells;
    int clustered;
    int counted;
    int shared;
    int last_expected;
    logic [`ABD_OUT_WIDTH-1:0] data;
    bit sof;
    string plan_name;

    // A plan run only lists the directed test's skews and faults for the model
    if ($value$plusargs("test=%s", test_name) && $value$plusargs("plan=%s", plan_name)) begin
      u_lanes.plan_file = $fopen(plan_name, "w");
      if (u_lanes.plan_file == 0) $fatal(1, "cannot write %0s", plan_name);
      directed_test(test_name);
      $fclose(u_lanes.plan_file);
      if (stimulus_errors != 0) $fatal(1, "no plan for directed test %0s", test_name);
      $display("plan of directed test %0s written to %0s", test_name, plan_name);
      $finish;
    end

    u_reader.open_case(ok);
    if (!ok) $fatal(1, "case files missing");

    // The first core reset lasts at least five APB cycles, so that it covers the first APB reset
    // and the APB side sees it at any pclk. Both are set before the first clock edge.
    if (u_reader.pclk_ps > 0) pclk_half_ps = u_reader.pclk_ps / 2;
    reset_cycles = (10 * pclk_half_ps + 2 * CLK_HALF_PS - 1) / (2 * CLK_HALF_PS);
    if (reset_cycles < RESET_CYCLES) reset_cycles = RESET_CYCLES;
    cycle = -reset_cycles;
    u_reader.read_lane_settings(ok);
    if (!ok) $fatal(1, "lane settings unreadable");
    u_fc.configure(u_reader.case_dir, ok);
    if (!ok) $fatal(1, "fast-control settings unreadable");
    for (int lane = 0; lane < `ABD_LANES; lane++) u_lanes.skew[lane] = u_reader.skew[lane];
    foreach (u_reader.faults[index])
      u_lanes.faults.push_back(u_reader.faults[index]);
    if (test_name != "") directed_test(test_name);
    u_lanes.start(u_reader.first_read, u_reader.run_cycles);
    u_rdo.configure(u_reader.rdo_mode, u_reader.rdo_seed, u_reader.rdo_duty,
                    u_reader.lock_cycle, u_reader.case_dir);
    for (int index = 0; index < u_reader.checks.size(); index++) begin
      if (u_reader.checks[index].op != "areset") continue;
      apb_resets_first.push_back(u_reader.checks[index].at);
      apb_resets_length.push_back(int'(u_reader.checks[index].data));
    end
    forever begin
      u_reader.next_out(frame, sof, data, ok);
      if (!ok) break;
      u_scoreboard.expected.push_back('{frame, sof, data});
    end
    forever begin
      u_reader.next_event(seq, frame, cells, clustered, counted, shared, ok);
      if (!ok) break;
      u_scoreboard.events[frame] = '{seq, frame, cells, clustered, counted, shared};
    end
    last_expected = u_scoreboard.expected.size() > 0 ?
        u_scoreboard.expected[$].cycle : 0;
    $display("case %0s: %0d cycles, schedule locked on cycle %0d, %0d expected words",
             u_reader.case_dir, u_reader.run_cycles, u_reader.lock_cycle,
             u_scoreboard.expected.size());

    repeat (4) @(posedge pclk);
    while (cycle < APB_RESET_CYCLES - reset_cycles) @(posedge pclk);
    presetn <= 1'b1;
    rst_rise_time.push_back(0.0);
    while (cycle < 0) @(negedge clk);
    rst = 1'b0;
    rst_changed(1'b0);

    fork
      play_lanes();
      u_fc.play(u_reader.case_dir);
      play_resets();
      play_apb_resets();
      play_apb();
    join

    u_scoreboard.horizon = u_reader.run_cycles;

    // The model's horizon ends the run, because frames of slots past it are not in its files
    while (cycle < u_reader.run_cycles) @(negedge clk);
    if (last_expected >= u_reader.run_cycles) begin
      $display("FAIL reader: expected word at cycle %0d past the run", last_expected);
      stimulus_errors++;
    end
    finish_run();
  end

  // WATCHDOG
  always @(negedge clk) begin
    if (u_reader.run_cycles > 0 && cycle > u_reader.run_cycles + WATCHDOG_CYCLES) begin
      $display("FAIL tb_ctp: watchdog at cycle %0d, stimulus still running", cycle);
      $finish;
    end
  end

  task automatic finish_run();
    int errors;
    u_scoreboard.compare(u_monitor.captured);
    u_scoreboard.check_frames(u_monitor.captured);
    u_scoreboard.check_latency();
    $display("out: %0d words compared, %0d frames checked, %0d mismatches, %0d late frames",
             u_scoreboard.compared, u_scoreboard.frames, u_scoreboard.mismatches, late_headers);
    $display("lanes: %0d words, fast control: %0d slots with %0d L1As, apb: %0d accesses",
             u_lanes.words, u_fc.slots, u_fc.l1as, u_apb.accesses);
    $display("fast control: %0d L1As held back by throttle, throttle high on %0d of %0d crossings",
             u_fc.suppressed, u_fc.throttle_high, u_fc.throttle_crossings);
    $display("rdo: %0d words and %0d packets, %0d CRC errors, checked against the model after the run",
             u_rdo.words, u_rdo.packets, u_rdo.crc_errors);
    u_rdo.close();
    errors = u_scoreboard.errors() + u_monitor.idle_errors + u_rdo.errors + u_apb.errors +
        apb_late + stimulus_errors + busy_errors + reset_read_errors + late_headers;
    if (errors == 0) $display("PASS tb_ctp");
    else $display("FAIL tb_ctp: %0d errors", errors);
    $finish;
  endtask

endmodule
