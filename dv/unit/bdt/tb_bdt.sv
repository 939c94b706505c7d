module tb_bdt;

  localparam int RECORD_BITS = 4 * `ABD_OUT_WIDTH;
  localparam int ERROR_LIMIT = 20;

  logic clk;
  logic rst = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                           s_sch_valid = 1'b0;
  logic                           s_sch_first = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0]      s_sch_seq = '0;
  logic                           s_sch_epoch = 1'b0;
  logic                           s_prp_valid = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0]      s_prp_seq = '0;
  logic [`ABD_SEED_ID_WIDTH-1:0]  s_prp_base_id = '0;
  logic [3:0]                     s_prp_lane_valid = '0;
  logic [RECORD_BITS-1:0]         s_prp_record = '0;
  logic                           s_prp_event_end = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0]      s_prp_event_seq = '0;
  logic [7:0]                     s_prp_cluster_count = '0;
  logic [`ABD_EVENT_E_WIDTH-1:0]  s_prp_unclustered = '0;
  logic [`ABD_FLAG_WIDTH-1:0]     s_prp_event_flags = '0;
  logic [`ABD_CS_WIDTH-1:0]       cfg_scalars0 = '0;
  logic [`ABD_CS_WIDTH-1:0]       cfg_scalars1 = '0;
  logic                           cfg_valid = 1'b0;
  logic                           cfg_write = 1'b0;
  logic [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr = '0;
  logic [     `ABD_CFG_WDATA_BDT] cfg_wdata = '0;
  logic                           cfg_bank = 1'b0;
  logic                           cfg_copy = 1'b0;
  logic [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata;
  logic                           cfg_hit;
  logic                           m_bdt_valid;
  logic [`ABD_SEQ_WIDTH-1:0]      m_bdt_seq;
  logic [`ABD_SEED_ID_WIDTH-1:0]  m_bdt_base_id;
  logic [3:0]                     m_bdt_lane_valid;
  logic [RECORD_BITS-1:0]         m_bdt_record;
  logic                           m_bdt_event_end;
  logic [`ABD_SEQ_WIDTH-1:0]      m_bdt_event_seq;
  logic [7:0]                     m_bdt_cluster_count;
  logic [`ABD_EVENT_E_WIDTH-1:0]  m_bdt_unclustered;
  logic [`ABD_FLAG_WIDTH-1:0]     m_bdt_event_flags;

  abd_bdt u_dut (.*);

  // EXPECTED OUTPUTS OF ONE CYCLE
  typedef struct {
    logic                          valid;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [3:0]                    lane_valid;
    logic [RECORD_BITS-1:0]        record;
    logic                          event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     event_seq;
    logic [7:0]                    cluster_count;
    logic [31:0]                   unclustered;
    logic [`ABD_FLAG_WIDTH-1:0]    event_flags;
    logic                          hit;
    logic [31:0]                   rdata;
  } expected_t;

  int errors = 0;
  int groups_checked = 0;
  int scores_checked = 0;
  int ends_checked = 0;
  int answers_checked = 0;

  function automatic void fail(input int cycle, input string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    errors++;
    if (errors > ERROR_LIMIT) $fatal(1, "too many errors");
  endfunction

  task automatic check(input int cycle, input expected_t item);
    if (m_bdt_valid !== item.valid) fail(cycle, $sformatf("valid %b, expected %b", m_bdt_valid, item.valid));
    if (m_bdt_event_end !== item.event_end)
      fail(cycle, $sformatf("event end %b, expected %b", m_bdt_event_end, item.event_end));
    if (cfg_hit !== item.hit) fail(cycle, $sformatf("cfg_hit %b, expected %b", cfg_hit, item.hit));
    if (cfg_rdata !== item.rdata)
      fail(cycle, $sformatf("cfg_rdata %h, expected %h", cfg_rdata, item.rdata));
    if (item.hit) answers_checked++;

    if (item.valid && m_bdt_valid === 1'b1) begin
      groups_checked++;
      if ({m_bdt_seq, m_bdt_base_id, m_bdt_lane_valid} !== {item.seq, item.base_id, item.lane_valid})
        fail(cycle, $sformatf("seq %h base %h lanes %b, expected %h %h %b", m_bdt_seq, m_bdt_base_id,
                              m_bdt_lane_valid, item.seq, item.base_id, item.lane_valid));
      for (int lane = 0; lane < 4; lane++) begin
        if (item.lane_valid[lane]) scores_checked++;
        for (int field = 0; field < 16; field++) begin
          if (m_bdt_record[lane*256+field*16+:16] !== item.record[lane*256+field*16+:16])
            fail(cycle, $sformatf("lane %0d bits %0d+:16 got %h expected %h", lane, field * 16,
                                  m_bdt_record[lane*256+field*16+:16],
                                  item.record[lane*256+field*16+:16]));
        end
      end
    end

    if (item.event_end && m_bdt_event_end === 1'b1) begin
      ends_checked++;
      if ({m_bdt_event_seq, m_bdt_cluster_count, m_bdt_unclustered, m_bdt_event_flags} !==
          {item.event_seq, item.cluster_count, item.unclustered, item.event_flags})
        fail(cycle, $sformatf("event end %h %h %h %h, expected %h %h %h %h", m_bdt_event_seq,
                              m_bdt_cluster_count, m_bdt_unclustered, m_bdt_event_flags,
                              item.event_seq, item.cluster_count, item.unclustered,
                              item.event_flags));
    end
  endtask

  // DRIVER AND MONITOR
  // Line i of the stimulus is driven after negedge i and sampled on the next rising edge; line i
  // of the expected file is compared at negedge i, before line i is driven.
  initial begin
    int stimulus_file;
    int expected_file;
    int cycle;
    string folder;
    expected_t item;
    logic [`ABD_CS_WIDTH-1:0] scalars0, scalars1;
    logic line_rst, sch_valid, sch_first, sch_epoch, prp_valid, event_end;
    logic [15:0] sch_seq, prp_seq, event_seq;
    logic [6:0] base_id;
    logic [3:0] lane_valid;
    logic [RECORD_BITS-1:0] record;
    logic [7:0] cluster_count;
    logic [31:0] unclustered;
    logic [`ABD_CFG_WDATA_BDT] wdata;
    logic [9:0] flags;
    logic valid, write, bank, copy;
    logic [13:0] address;

    if (!$value$plusargs("folder=%s", folder)) folder = "build/bdt";
    stimulus_file = $fopen({folder, "/bdt_stimulus.txt"}, "r");
    expected_file = $fopen({folder, "/bdt_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) $fatal(1, "stimulus files missing in %s", folder);

    cycle = 0;
    forever begin
      @(negedge clk);
      if ($fscanf(expected_file, " %h %h %h %h %h %h %h %h %h %h %h %h", item.valid, item.seq,
                  item.base_id, item.lane_valid, item.record, item.event_end, item.event_seq,
                  item.cluster_count, item.unclustered, item.event_flags, item.hit,
                  item.rdata) != 12)
        break;
      if (cycle > 0) check(cycle, item);

      if ($fscanf(stimulus_file, " %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                  line_rst, sch_valid, sch_first, sch_seq, sch_epoch, prp_valid, prp_seq, base_id,
                  lane_valid, record, event_end, event_seq, cluster_count, unclustered, flags,
                  valid, write, address, wdata, bank, copy, scalars0, scalars1) != 23) begin
        line_rst = 1'b0;
        {sch_valid, prp_valid, event_end, valid, copy} = '0;
      end
      rst                 = line_rst;
      s_sch_valid         = sch_valid;
      s_sch_first         = sch_first;
      s_sch_seq           = sch_seq;
      s_sch_epoch         = sch_epoch;
      s_prp_valid         = prp_valid;
      s_prp_seq           = prp_seq;
      s_prp_base_id       = base_id;
      s_prp_lane_valid    = lane_valid;
      s_prp_record        = record;
      s_prp_event_end     = event_end;
      s_prp_event_seq     = event_seq;
      s_prp_cluster_count = cluster_count;
      s_prp_unclustered   = unclustered;
      s_prp_event_flags   = flags;
      cfg_valid           = valid;
      cfg_write           = write;
      cfg_addr            = address;
      cfg_wdata           = wdata;
      cfg_bank            = bank;
      cfg_copy            = copy;
      cfg_scalars0        = scalars0;
      cfg_scalars1        = scalars1;
      cycle++;
    end

    $display("bdt: %0d cycles, %0d groups with %0d scores, %0d event ends, %0d configuration answers",
             cycle, groups_checked, scores_checked, ends_checked, answers_checked);
    if (groups_checked == 0 || ends_checked == 0 || answers_checked == 0) fail(cycle, "nothing checked");
    if (errors == 0) $display("PASS tb_bdt");
    $finish;
  end

endmodule
