module tb_out;

  localparam int WATCHDOG_CYCLES = 100000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                            rst;
  logic                            s_prp_valid;
  logic [`ABD_SEQ_WIDTH-1:0]       s_prp_seq;
  logic [`ABD_SEED_ID_WIDTH-1:0]   s_prp_base_id;
  logic [3:0]                      s_prp_lane_valid;
  logic [4*`ABD_OUT_WIDTH-1:0]     s_prp_record;
  logic                            s_prp_event_end;
  logic [`ABD_SEQ_WIDTH-1:0]       s_prp_event_seq;
  logic [7:0]                      s_prp_cluster_count;
  logic [`ABD_EVENT_E_WIDTH-1:0]   s_prp_unclustered;
  logic [`ABD_FLAG_WIDTH-1:0]      s_prp_event_flags;
  logic                            s_unp_event_valid;
  logic [`ABD_SEQ_WIDTH-1:0]       s_unp_event_seq;
  logic                            s_unp_event_epoch;
  logic [`ABD_P_WIDTH-1:0]         s_unp_event_p;
  logic [`ABD_BUNCH_WIDTH-1:0]     s_unp_event_bunch;
  logic [`ABD_ORBIT_WIDTH-1:0]     s_unp_event_orbit;
  logic [`ABD_EVENT_E_WIDTH-1:0]   s_unp_event_total;
  logic [`ABD_FLAG_WIDTH-1:0]      s_unp_event_flags;
  logic [`ABD_LANES-1:0]           s_unp_event_usable;
  logic [`ABD_LANES-1:0]           s_unp_event_error_lanes;
  logic                            s_twr_event_valid;
  logic [`ABD_SEQ_WIDTH-1:0]       s_twr_event_seq;
  logic [`ABD_FLAG_WIDTH-1:0]      s_twr_event_flags;
  logic                            frm_start;
  logic [`ABD_SEQ_WIDTH-1:0]       frm_seq;
  logic [`ABD_CS_WIDTH-1:0]        cfg_scalars0;
  logic [`ABD_CS_WIDTH-1:0]        cfg_scalars1;
  logic                            cfg_valid;
  logic                            cfg_write;
  logic [`ABD_CFG_ADDR_WIDTH-1:0]  cfg_addr;
  logic                            stat_clear;
  logic [`ABD_CFG_DATA_WIDTH-1:0]  cfg_rdata;
  logic                            cfg_hit;
  logic [`ABD_OUT_WIDTH-1:0]       m_out_data;
  logic                            m_out_valid;
  logic                            m_out_sof;

  abd_out u_dut (.*);

  // STIMULUS AND COMPARISON
  // Line c of the stimulus is applied in cycle c, and line c of the expected file holds the
  // outputs seen in cycle c.
  initial begin
    int stimulus_file;
    int expected_file;
    int cycle;
    int errors;
    int frames;
    int words;
    int split_headers;
    logic reset_line;
    logic unp_valid, prp_valid, end_valid, frame_valid;
    logic [1:0] unused_line;
    logic expected_valid, expected_sof, expected_hit;
    logic [`ABD_OUT_WIDTH-1:0] expected_data;
    logic [31:0] expected_rdata;
    string folder;

    if (!$value$plusargs("folder=%s", folder)) folder = "build/prp_out";
    stimulus_file = $fopen({folder, "/out_stimulus.txt"}, "r");
    expected_file = $fopen({folder, "/out_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) $fatal(1, "stimulus files missing");
    cycle = 0;
    errors = 0;
    frames = 0;
    words = 0;
    split_headers = 0;
    unused_line = '0;
    s_twr_event_valid = 1'b0;
    s_twr_event_seq = '0;
    s_twr_event_flags = '0;

    while ($fscanf(stimulus_file,
                   " %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                   reset_line, unp_valid, s_unp_event_seq, s_unp_event_epoch, s_unp_event_p,
                   s_unp_event_bunch, s_unp_event_orbit, s_unp_event_total, s_unp_event_flags,
                   s_unp_event_usable, s_unp_event_error_lanes, prp_valid, s_prp_seq, s_prp_base_id,
                   s_prp_lane_valid, s_prp_record, end_valid, s_prp_event_seq, s_prp_cluster_count,
                   s_prp_unclustered, s_prp_event_flags, frame_valid, frm_seq, cfg_scalars0,
                   cfg_scalars1, cfg_valid, cfg_write, cfg_addr, stat_clear) == 29) begin
      if ($fscanf(expected_file, " %h %h %h %h %h", expected_valid, expected_sof, expected_data,
                  expected_hit, expected_rdata) != 5) begin
        $fatal(1, "expected file ends early");
      end
      rst = reset_line;
      s_unp_event_valid = unp_valid;
      s_prp_valid = prp_valid;
      s_prp_event_end = end_valid;
      frm_start = frame_valid;

      if (cycle > 0) begin
        if ({m_out_valid, m_out_sof} !== {expected_valid, expected_sof} || m_out_data !== expected_data) begin
          $display("FAIL cycle %0d: valid %b sof %b data %h, expected %b %b %h", cycle, m_out_valid,
                   m_out_sof, m_out_data, expected_valid, expected_sof, expected_data);
          errors++;
        end
        if (cfg_hit !== expected_hit || cfg_rdata !== expected_rdata) begin
          $display("FAIL cycle %0d: cfg hit %b data %h, expected %b %h", cycle, cfg_hit, cfg_rdata,
                   expected_hit, expected_rdata);
          errors++;
        end
        frames += int'(expected_sof);
        words += int'(expected_valid);
        split_headers += int'(expected_sof && expected_data[`ABD_FH_SPLIT_MODE]);
      end
      if (errors > 20) $fatal(1, "too many errors");
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");

      @(negedge clk);
      cycle++;
    end

    $display("out: %0d cycles, %0d frames and %0d frame words compared", cycle, frames, words);
    $display("out: %0d headers with the split mode compared", split_headers);
    if (frames == 0 || split_headers == 0) begin
      $display("FAIL no frame compared, or none in split mode");
      errors++;
    end
    if (errors == 0) $display("PASS tb_out");
    $finish;
  end

endmodule
