// Top-level testbench that plays one model case through abd_ctp.
`include "abd_ctp_defs.vh"
module tb_ctp
  import tb_ctp_pkg::*;
;

  localparam int CLK_HALF_PS = 1389;  // 360 MHz
  localparam int PCLK_HALF_PS = 5000;  // 100 MHz, 3.6 core cycles per APB cycle
  localparam int PCLK_OFFSET_PS = 1733;
  localparam int RESET_CYCLES = 32;  // covers the four APB cycles of the first APB reset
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

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(PCLK_OFFSET_PS);
    forever #(PCLK_HALF_PS) pclk = ~pclk;
  end

  initial begin
    cycle = -RESET_CYCLES;
    rst = 1'b1;
    presetn = 1'b0;
  end

  always @(posedge clk) cycle <= cycle + 1;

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

  tb_lane_driver u_lanes (
      .clk         (clk),
      .cycle       (cycle),
      .s_lane_data (s_lane_data),
      .s_lane_valid(s_lane_valid)
  );

  tb_fc_driver u_fc (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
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
      .rst        (rst),
      .cycle      (cycle),
      .m_out_data (m_out_data),
      .m_out_valid(m_out_valid),
      .m_out_sof  (m_out_sof)
  );

  tb_rdo_sink u_rdo (
      .clk        (clk),
      .rst        (rst),
      .cycle      (cycle),
      .m_rdo_data (m_rdo_data),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last (m_rdo_last),
      .m_rdo_ready(m_rdo_ready)
  );

  // FRAME START MEASUREMENT
  // The last input word of a slot is read 9P - 1 cycles after its crossing's fast-control slot.
  always @(negedge clk) begin
    if (!rst && m_out_valid && m_out_sof) begin
      int start;
      start = u_fc.crossing_cycle(longint'(m_out_data[127:96]), int'(m_out_data[47:36]));
      u_scoreboard.frame_cycle.push_back(cycle);
      u_scoreboard.frame_epoch.push_back(int'(m_out_data[55]));
      u_scoreboard.frame_latency.push_back(
          start < 0 ? -1 : cycle - (start + `ABD_CYCLES_PER_BX * int'(m_out_data[54:50]) - 1));
    end
  end

  // STIMULUS PLAYERS
  int stimulus_errors = 0;
  int apb_resets_first[$];
  int apb_resets_length[$];
  int apb_late = 0;

  task automatic play_lanes();
    int at;
    logic [`ABD_LANES-1:0] valid;
    logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] data;
    bit ok;
    forever begin
      u_reader.next_lane(at, valid, data, ok);
      if (!ok) break;
      u_lanes.drive_at(at, valid, data);
    end
    u_lanes.idle();
  endtask

  task automatic play_fc();
    int at;
    bit bc0;
    bit l1a;
    bit resync;
    bit ok;
    forever begin
      u_reader.next_fc(at, bc0, l1a, resync, ok);
      if (!ok) break;
      u_fc.drive_at(at, bc0, l1a, resync);
    end
    u_fc.idle();
  endtask

  task automatic play_resets();
    for (int index = 0; index < u_reader.resets_first.size(); index++) begin
      while (cycle < u_reader.resets_first[index]) @(negedge clk);
      rst = 1'b1;
      while (cycle <= u_reader.resets_last[index]) @(negedge clk);
      rst = 1'b0;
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
        // The first access after a core reset may still meet the reset, so a refusal is allowed
        "rx": begin
          logic [31:0] value;
          u_apb.read(check.addr, value, slverr, ok);
          if (ok && !slverr && (value & check.mask) != (check.data & check.mask)) begin
            $display("apb: read of 0x%04h returned 0x%08h, expected 0x%08h", check.addr, value,
                     check.data);
            u_apb.errors++;
          end
          $display("apb: read of 0x%04h on cycle %0d %0s", check.addr, cycle,
                   slverr ? "refused" : "performed");
        end
        "wx": begin
          u_apb.write_status(check.addr, check.data, slverr, ok);
          $display("apb: write to 0x%04h on cycle %0d %0s", check.addr, cycle,
                   slverr ? "refused" : "performed");
          if (ok) u_apb.expect_read(check.addr, slverr ? check.mask : check.data, '1, 1'b0, ok);
        end
        "cut": begin
          u_apb.read(16'h0004, status, slverr, ok);
          if (ok && (slverr || !status[4])) begin
            $display("apb: STATUS 0x%08h does not show the cut access", status);
            u_apb.errors++;
          end
          if (ok) u_apb.expect_read(check.addr, status[5] ? check.data : check.mask, '1, 1'b0, ok);
          $display("apb: cut access %0s", status[5] ? "was performed" : "was not performed");
        end
        default: begin
          $display("FAIL apb: unknown operation %0s", check.op);
          stimulus_errors++;
        end
      endcase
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
    int last_expected;
    logic [`ABD_OUT_WIDTH-1:0] data;
    bit sof;

    u_reader.open_case(ok);
    if (!ok) $fatal(1, "case files missing");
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
      u_reader.next_event(seq, frame, cells, clustered, counted, ok);
      if (!ok) break;
      u_scoreboard.events[seq] = '{frame, cells, clustered, counted};
    end
    last_expected = u_scoreboard.expected.size() > 0 ?
        u_scoreboard.expected[$].cycle : 0;
    $display("case %0s: %0d cycles, schedule locked on cycle %0d, %0d expected words",
             u_reader.case_dir, u_reader.run_cycles, u_reader.lock_cycle,
             u_scoreboard.expected.size());

    repeat (4) @(posedge pclk);
    presetn <= 1'b1;
    while (cycle < 0) @(negedge clk);
    rst = 1'b0;

    fork
      play_lanes();
      play_fc();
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
    $display("out: %0d words compared, %0d frames checked, %0d mismatches, %0d late flags",
             u_scoreboard.compared, u_scoreboard.frames, u_scoreboard.mismatches,
             u_scoreboard.late_frames);
    $display("lanes: %0d words, fast control: %0d slots with %0d L1As, apb: %0d accesses",
             u_lanes.words, u_fc.slots, u_fc.l1as, u_apb.accesses);
    $display("rdo: readout not built, %0d words and %0d packets seen, throttle at end %0b",
             u_rdo.words, u_rdo.packets, m_throttle);
    errors = u_scoreboard.errors() + u_monitor.idle_errors + u_rdo.errors + u_apb.errors +
        apb_late + stimulus_errors;
    if (errors == 0) $display("PASS tb_ctp");
    else $display("FAIL tb_ctp: %0d errors", errors);
    $finish;
  endtask

endmodule
