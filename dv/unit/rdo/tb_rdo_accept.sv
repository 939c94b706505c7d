`include "abd_ctp_defs.vh"

module tb_rdo_accept;

  localparam int CLK_HALF = 1389;
  localparam int PCLK_HALF = 4999;
  localparam int OFFSET = 40;  // testbench cycle of port cycle 0

  // CLOCKS AND RESETS
  logic clk;
  logic pclk;
  logic rst;
  logic presetn;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(777);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  // DUT PORTS
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  // Configuration outputs and the readout port are not looked at, because the port is held not ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`ABD_CFG_UNITS-1:0] cfg_valid;
  logic [`ABD_CFG_UNITS-1:0] cfg_write;
  logic [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  logic [`ABD_CFG_WDATA_COPY_WIDTH-1:0] cfg_wdata;
  logic [`ABD_CFG_BANK_UNITS-1:0] cfg_bank;
  logic [`ABD_CFG_BANK_UNITS-1:0] cfg_copy;
  logic [`ABD_CFG_CLEAR_UNITS-1:0] stat_clear;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars0;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars1;
  logic commit_req;
  logic [63:0] rdo_data;
  logic rdo_valid;
  logic rdo_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sched_locked;
  logic phase0;
  logic l1a_valid;
  logic [`ABD_BUNCH_WIDTH-1:0] l1a_bunch;
  logic [`ABD_ORBIT_WIDTH-1:0] l1a_orbit;
  logic [`ABD_EVENT_COUNT_WIDTH-1:0] l1a_event;
  logic sch_valid;
  logic sch_first;
  logic [`ABD_SEQ_WIDTH-1:0] sch_seq;
  logic [`ABD_OUT_WIDTH-1:0] out_data;
  logic out_valid;
  logic out_sof;
  logic twr_valid;
  logic [`ABD_SEQ_WIDTH-1:0] twr_seq;
  logic [`ABD_TOWER_ROW_WIDTH-1:0] twr_row;
  logic [`ABD_RDO_TOWER_ROW_WIDTH-1:0] twr_sums;
  logic [`ABD_TOWER_NONZERO_WIDTH-1:0] twr_nonzero;
  logic twr_saturated;
  logic throttle;

  abd_rdo u_dut (
      .pclk           (pclk),
      .presetn        (presetn),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .clk            (clk),
      .rst            (rst),
      .cfg_valid      (cfg_valid),
      .cfg_write      (cfg_write),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_bank       (cfg_bank),
      .cfg_copy       (cfg_copy),
      .stat_clear     (stat_clear),
      .cfg_rdata      ('0),
      .cfg_hit        (1'b0),
      .cfg_scalars0   (cfg_scalars0),
      .cfg_scalars1   (cfg_scalars1),
      .commit_req     (commit_req),
      .commit_pending (1'b0),
      .commit_busy    (1'b0),
      .commit_done    (1'b0),
      .active_epoch   (1'b0),
      .sched_locked   (sched_locked),
      .phase0         (phase0),
      .s_l1a_valid    (l1a_valid),
      .s_l1a_bunch    (l1a_bunch),
      .s_l1a_orbit    (l1a_orbit),
      .s_l1a_event    (l1a_event),
      .s_sch_valid    (sch_valid),
      .s_sch_first    (sch_first),
      .s_sch_seq      (sch_seq),
      .s_out_data     (out_data),
      .s_out_valid    (out_valid),
      .s_out_sof      (out_sof),
      .s_twr_valid    (twr_valid),
      .s_twr_seq      (twr_seq),
      .s_twr_row      (twr_row),
      .s_twr_sums     (twr_sums),
      .s_twr_nonzero  (twr_nonzero),
      .s_twr_saturated(twr_saturated),
      .m_rdo_data     (rdo_data),
      .m_rdo_valid    (rdo_valid),
      .m_rdo_last     (rdo_last),
      .m_rdo_ready    (1'b0),
      .m_throttle     (throttle)
  );

  int errors = 0;
  string folder;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("FAIL %0t: %s", $time, message);
  endtask

  // EXPECTED RECORDS
  // Compared where the record enters the queue, so the check does not depend on the copy engine
  int records_file;
  int records_seen;

  always @(posedge clk) begin
    int crossing;
    logic [63:0] header;
    logic [63:0] tag;
    int start;
    int sent;
    int slot;
    int copy_time;
    logic [`ABD_RD_WIDTH-1:0] record;
    if (rst) records_seen <= 0;
    if (!rst && u_dut.u_accept.push) begin
      record = u_dut.u_accept.record;
      if ($fscanf(
              records_file,
              "%d %h %h %h %h %h %h",
              crossing,
              header,
              tag,
              start,
              sent,
              slot,
              copy_time
          ) != 7) begin
        fail("record pushed beyond the expected list");
      end else begin
        records_seen <= records_seen + 1;
        if (record[`ABD_RD_HEADER] !== header || record[`ABD_RD_TAG] !== tag)
          fail($sformatf(
               "L1A of crossing %0d: header %h tag %h, expected %h %h",
               crossing,
               record[`ABD_RD_HEADER],
               record[`ABD_RD_TAG],
               header,
               tag
               ));
        if (record[`ABD_RD_COPY_TIME] !== copy_time[`ABD_RDO_COPY_TIME_WIDTH-1:0])
          fail($sformatf(
               "L1A of crossing %0d: copy time %0d, expected %0d",
               crossing,
               record[`ABD_RD_COPY_TIME],
               copy_time
               ));
        if (header[`ABD_RH_FULL] && (record[`ABD_RD_FRAME_START] !== 14'(start) ||
            record[`ABD_RD_SENT] !== 8'(sent) || record[`ABD_RD_TOWER_SLOT] !== 8'(slot)))
          fail($sformatf(
               "L1A of crossing %0d: ring pointers %0d %0d %0d, expected %0d %0d %0d",
               crossing,
               record[`ABD_RD_FRAME_START],
               record[`ABD_RD_SENT],
               record[`ABD_RD_TOWER_SLOT],
               start,
               sent,
               slot
               ));
      end
    end
  end

  // STIMULUS
  int stimulus_file;
  int throttle_file;
  int cycle = 0;
  int throttle_checks = 0;

  task automatic clear_inputs();
    phase0 = 1'b0;
    l1a_valid = 1'b0;
    sch_valid = 1'b0;
    sch_first = 1'b0;
    twr_valid = 1'b0;
    out_valid = 1'b0;
    out_sof = 1'b0;
    out_data = '0;
  endtask

  task automatic apply(input string kind, input string line);
    int value[5];
    int when;
    string name;
    logic [1023:0] sums;
    logic [63:0] word;
    void'($sscanf(line, "%d %s", when, name));
    case (kind)
      "P": begin
        phase0 = 1'b1;
        sched_locked = 1'b1;
      end
      "S": begin
        void'($sscanf(line, "%d %s %h", when, name, value[0]));
        sch_valid = 1'b1;
        sch_first = 1'b1;
        sch_seq   = 16'(value[0]);
      end
      "T": begin
        void'($sscanf(
            line, "%d %s %h %h %h %h %h", when, name, value[0], value[1], value[2], value[3], sums
        ));
        twr_valid = 1'b1;
        twr_seq = 16'(value[0]);
        twr_row = 5'(value[1]);
        twr_nonzero = 12'(value[2]);
        twr_saturated = value[3][0];
        twr_sums = sums;
      end
      "H": begin
        void'($sscanf(
            line, "%d %s %h %h %h %h", when, name, value[0], value[1], value[2], value[3]
        ));
        out_valid = 1'b1;
        out_sof = 1'b1;
        out_data = '0;
        out_data[`ABD_FH_MARKER] = `ABD_OUT_MARKER;
        out_data[`ABD_FH_EPOCH] = value[2][0];
        out_data[`ABD_FH_P] = 5'(value[1]);
        out_data[`ABD_FH_SEQ] = 16'(value[0]);
        out_data[`ABD_FH_SENT] = 8'(value[3]);
      end
      "C": begin
        void'($sscanf(line, "%d %s %h", when, name, word));
        out_valid = 1'b1;
        out_data  = {4{word}};
      end
      "L": begin
        void'($sscanf(line, "%d %s %h %h %h", when, name, value[0], value[1], value[2]));
        l1a_valid = 1'b1;
        l1a_bunch = 12'(value[0]);
        l1a_orbit = 32'(value[1]);
        l1a_event = 24'(value[2]);
      end
      default: fail($sformatf("unknown stimulus line %s", line));
    endcase
    if (name != kind || when + OFFSET != cycle)
      fail($sformatf("stimulus line %s out of step", line));
  endtask

  task automatic run_stimulus();
    string line;
    int when;
    string kind;
    bit done = 0;
    bit have_line = 0;
    int crossing;
    int level;
    while (!done) begin
      @(negedge clk);
      cycle++;
      clear_inputs();

      // Throttle of crossing X, checked on its phase 0 cycle
      if (cycle >= OFFSET && (cycle - OFFSET) % 9 == 0 && cycle > OFFSET) begin
        if ($fscanf(throttle_file, "%d %d", crossing, level) == 2) begin
          throttle_checks++;
          if (crossing * 9 + OFFSET != cycle) fail("throttle file out of step");
          if (throttle !== level[0])
            fail($sformatf("throttle of crossing %0d is %b, expected %0d", crossing, throttle, level
                 ));
        end
      end

      forever begin
        if (!have_line) begin
          if ($fgets(line, stimulus_file) == 0) begin
            done = 1;
            break;
          end
          void'($sscanf(line, "%d %s", when, kind));
          have_line = 1;
        end
        if (when + OFFSET != cycle) break;
        have_line = 0;
        if (kind == "E") begin
          done = 1;
          break;
        end
        apply(kind, line);
      end
    end
  endtask

  // APB READ
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data, output bit error);
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge pclk);
    penable = 1'b1;
    while (!pready) @(negedge pclk);
    data  = prdata;
    error = pslverr;
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // MAIN
  initial begin
    int expected_stats[7];
    logic [31:0] data;
    bit error;
    if (!$value$plusargs("folder=%s", folder)) begin
      $display("FAIL tb_rdo_accept: no +folder");
      $fatal(1);
    end
    stimulus_file = $fopen({folder, "/stimulus.txt"}, "r");
    records_file  = $fopen({folder, "/records.txt"}, "r");
    throttle_file = $fopen({folder, "/throttle.txt"}, "r");
    begin
      automatic int stats_file = $fopen({folder, "/stats.txt"}, "r");
      void'($fscanf(
          stats_file,
          "%d %d %d %d %d %d %d",
          expected_stats[0],
          expected_stats[1],
          expected_stats[2],
          expected_stats[3],
          expected_stats[4],
          expected_stats[5],
          expected_stats[6]
      ));
      $fclose(stats_file);
    end
    if (stimulus_file == 0 || records_file == 0 || throttle_file == 0) begin
      $display("FAIL tb_rdo_accept: case files missing in %s", folder);
      $fatal(1);
    end

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    sched_locked = 1'b0;
    sch_seq = '0;
    twr_seq = '0;
    twr_row = '0;
    twr_sums = '0;
    twr_nonzero = '0;
    twr_saturated = 1'b0;
    l1a_bunch = '0;
    l1a_orbit = '0;
    l1a_event = '0;
    clear_inputs();
    rst = 1'b1;
    presetn = 1'b0;
    repeat (10) @(posedge pclk);
    presetn = 1'b1;
    @(negedge clk);
    rst = 1'b0;

    run_stimulus();
    repeat (20) @(posedge clk);

    begin
      int crossing;
      logic [63:0] header;
      if ($fscanf(records_file, "%d %h", crossing, header) == 2)
        fail($sformatf("record %h of the L1A of crossing %0d never pushed", header, crossing));
    end
    if (throttle_checks < 100) fail($sformatf("only %0d throttle checks", throttle_checks));

    // Statistics CHIP_STAT 9 to 15
    for (int index = 0; index < 7; index++) begin
      apb_read(16'h0A24 + 16'(4 * index), data, error);
      if (error || data !== 32'(expected_stats[index]))
        fail($sformatf(
             "CHIP_STAT %0d reads %0d (error %0b), expected %0d",
             9 + index,
             data,
             error,
             expected_stats[index]
             ));
    end

    $display("rdo acceptance: %0d records, %0d throttle crossings checked", records_seen,
             throttle_checks);
    if (errors != 0) begin
      $display("FAIL tb_rdo_accept: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_rdo_accept");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("FAIL tb_rdo_accept: watchdog");
    $fatal(1);
  end

endmodule
