module tb_twr;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int ROW_BITS = `ABD_TOWER_ROW_TOWERS * `ABD_TOWER_OUT_WIDTH;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                                                  rst;
  logic                                                  s_unp_valid;
  logic                                                  s_unp_first;
  logic                                                  s_unp_last;
  logic [`ABD_SEQ_WIDTH-1:0]                             s_unp_seq;
  logic [`ABD_RECORDS_PER_CYCLE-1:0]                     s_unp_tower_valid;
  logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOWER_INDEX_WIDTH-1:0] s_unp_tower_index;
  logic [`ABD_RECORDS_PER_CYCLE*`ABD_TOWER_OUT_WIDTH-1:0]   s_unp_tower_energy;
  logic                                                  cfg_valid;
  logic                                                  cfg_write;
  logic [`ABD_CFG_ADDR_WIDTH-1:0]                        cfg_addr;
  logic                                                  stat_clear;
  logic [`ABD_CFG_DATA_WIDTH-1:0]                        cfg_rdata;
  logic                                                  cfg_hit;
  logic                                                  m_twr_valid;
  logic [`ABD_SEQ_WIDTH-1:0]                             m_twr_seq;
  logic [`ABD_TOWER_ROW_WIDTH-1:0]                       m_twr_row;
  logic [ROW_BITS-1:0]                                   m_twr_sums;
  logic [`ABD_TOWER_NONZERO_WIDTH-1:0]                   m_twr_nonzero;
  logic                                                  m_twr_saturated;
  logic                                                  m_twr_event_valid;
  logic [`ABD_SEQ_WIDTH-1:0]                             m_twr_event_seq;
  logic [`ABD_FLAG_WIDTH-1:0]                            m_twr_event_flags;

  abd_twr u_dut (.*);

  // STIMULUS AND COMPARISON
  // Line c of the stimulus is applied in cycle c, and line c of the expected file holds the
  // outputs seen in cycle c.
  initial begin
    int stimulus_file;
    int expected_file;
    int cycle;
    int errors;
    int rows;
    int events;
    int flagged;
    int answers;
    logic expected_valid;
    logic [`ABD_SEQ_WIDTH-1:0] expected_seq;
    logic [`ABD_TOWER_ROW_WIDTH-1:0] expected_row;
    logic [ROW_BITS-1:0] expected_sums;
    logic [`ABD_TOWER_NONZERO_WIDTH-1:0] expected_nonzero;
    logic expected_saturated;
    logic expected_event_valid;
    logic [`ABD_SEQ_WIDTH-1:0] expected_event_seq;
    logic [`ABD_FLAG_WIDTH-1:0] expected_flags;
    logic expected_hit;
    logic [31:0] expected_rdata;
    string folder;

    if (!$value$plusargs("folder=%s", folder)) folder = "build/twr";
    stimulus_file = $fopen({folder, "/twr_stimulus.txt"}, "r");
    expected_file = $fopen({folder, "/twr_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) $fatal(1, "stimulus files missing");
    cycle = 0;
    errors = 0;
    rows = 0;
    events = 0;
    flagged = 0;
    answers = 0;

    while ($fscanf(stimulus_file, " %h %h %h %h %h %h %h %h %h %h %h %h", rst, s_unp_valid,
                   s_unp_first, s_unp_last, s_unp_seq, s_unp_tower_valid, s_unp_tower_index,
                   s_unp_tower_energy, cfg_valid, cfg_write, cfg_addr, stat_clear) == 12) begin
      if ($fscanf(expected_file, " %h %h %h %h %h %h %h %h %h %h %h", expected_valid,
                  expected_seq, expected_row, expected_sums, expected_nonzero,
                  expected_saturated, expected_event_valid, expected_event_seq, expected_flags,
                  expected_hit, expected_rdata) != 11) begin
        $fatal(1, "expected file ends early");
      end

      if (cycle > 0) begin
        if (m_twr_valid !== expected_valid ||
            expected_valid && ({m_twr_seq, m_twr_row, m_twr_nonzero, m_twr_saturated} !==
                               {expected_seq, expected_row, expected_nonzero, expected_saturated} ||
                               m_twr_sums !== expected_sums)) begin
          $display("FAIL cycle %0d: row valid %b seq %h row %0d nonzero %0d saturated %b, expected %b %h %0d %0d %b",
                   cycle, m_twr_valid, m_twr_seq, m_twr_row, m_twr_nonzero, m_twr_saturated,
                   expected_valid, expected_seq, expected_row, expected_nonzero,
                   expected_saturated);
          for (int tower = 0; tower < `ABD_TOWER_ROW_TOWERS; tower++) begin
            if (m_twr_sums[16*tower+:16] !== expected_sums[16*tower+:16])
              $display("  tower %0d: sum %h, expected %h", 64 * expected_row + tower,
                       m_twr_sums[16*tower+:16], expected_sums[16*tower+:16]);
          end
          errors++;
        end
        if (m_twr_event_valid !== expected_event_valid ||
            expected_event_valid && {m_twr_event_seq, m_twr_event_flags} !==
                                    {expected_event_seq, expected_flags}) begin
          $display("FAIL cycle %0d: event valid %b seq %h flags %h, expected %b %h %h", cycle,
                   m_twr_event_valid, m_twr_event_seq, m_twr_event_flags, expected_event_valid,
                   expected_event_seq, expected_flags);
          errors++;
        end
        if (cfg_hit !== expected_hit || cfg_rdata !== expected_rdata) begin
          $display("FAIL cycle %0d: cfg hit %b data %h, expected %b %h", cycle, cfg_hit, cfg_rdata,
                   expected_hit, expected_rdata);
          errors++;
        end
        rows += int'(expected_valid);
        events += int'(expected_event_valid);
        flagged += int'(expected_event_valid && expected_flags[`ABD_FLAG_TOWER]);
        answers += int'(expected_hit);
      end
      if (errors > 20) $fatal(1, "too many errors");
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");

      @(negedge clk);
      cycle++;
    end

    $display("twr: %0d cycles, %0d rows, %0d events (%0d flagged), %0d statistic answers compared",
             cycle, rows, events, flagged, answers);
    if (rows == 0 || flagged == 0 || answers == 0) begin
      $display("FAIL nothing compared");
      errors++;
    end
    if (errors == 0) $display("PASS tb_twr");
    $finish;
  end

endmodule
