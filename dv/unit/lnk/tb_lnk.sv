`include "abd_ctp_defs.vh"

module tb_lnk;

  localparam int LANES = `ABD_LANES;
  localparam int MAX_ERRORS = 20;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                                  rst;
  logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_lane_data;
  logic [                `ABD_LANES-1:0] s_lane_valid;
  logic                                  s_sch_valid;
  logic [     `ABD_WORD_INDEX_WIDTH-1:0] s_sch_word;
  logic                                  s_sch_first;
  logic                                  s_sch_last;
  logic [            `ABD_SEQ_WIDTH-1:0] s_sch_seq;
  logic                                  s_sch_epoch;
  logic [              `ABD_P_WIDTH-1:0] s_sch_p;
  logic [          `ABD_BUNCH_WIDTH-1:0] s_sch_bunch;
  logic [          `ABD_ORBIT_WIDTH-1:0] s_sch_orbit;
  logic [           `ABD_SCH_COPIES-1:0] s_sch_lane_valid;
  logic [           `ABD_SCH_COPIES-1:0] s_sch_lane_bc0;
  logic [             `ABD_CS_WIDTH-1:0] cfg_scalars0;
  logic [             `ABD_CS_WIDTH-1:0] cfg_scalars1;
  logic                                  cfg_valid;
  logic                                  cfg_write;
  logic [       `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  logic [       `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata;
  logic                                  cfg_hit;
  logic                                  stat_clear;
  logic [                `ABD_LANES-1:0] s_unp_lane_misaligned;
  logic                                  m_lnk_valid;
  logic [     `ABD_WORD_INDEX_WIDTH-1:0] m_lnk_word;
  logic                                  m_lnk_first;
  logic                                  m_lnk_last;
  logic [            `ABD_SEQ_WIDTH-1:0] m_lnk_seq;
  logic                                  m_lnk_epoch;
  logic [              `ABD_P_WIDTH-1:0] m_lnk_p;
  logic [          `ABD_BUNCH_WIDTH-1:0] m_lnk_bunch;
  logic [          `ABD_ORBIT_WIDTH-1:0] m_lnk_orbit;
  logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] m_lnk_data;
  logic [                `ABD_LANES-1:0] m_lnk_lane_usable;
  logic [                `ABD_LANES-1:0] m_lnk_lane_tc;
  logic [                `ABD_LANES-1:0] m_lnk_lane_tower;
  logic [     `ABD_WORD_INDEX_WIDTH-1:0] m_lnk_tc_max;
  logic [                `ABD_LANES-1:0] m_lnk_lane_header_error;
  logic [                `ABD_LANES-1:0] m_lnk_lane_crc_error;
  logic [                `ABD_LANES-1:0] m_lnk_lane_align_error;

  abd_lnk dut (.*);

  // tfc drives every group copy of the strobe and the bunch 0 slot flag with the same value
  assign s_sch_lane_valid = {`ABD_SCH_COPIES{s_sch_valid}};
  assign s_sch_lane_bc0   = {`ABD_SCH_COPIES{s_sch_first && s_sch_bunch == 0}};

  // EXPECTED VALUES OF ONE CYCLE
  typedef struct {
    logic [63:0] valid;
    logic [63:0] word;
    logic [63:0] first;
    logic [63:0] last;
    logic [63:0] seq;
    logic [63:0] epoch;
    logic [63:0] p;
    logic [63:0] bunch;
    logic [63:0] orbit;
    logic [63:0] usable;
    logic [63:0] tc;
    logic [63:0] tower;
    logic [63:0] tc_max;
    logic [63:0] header_error;
    logic [63:0] crc_error;
    logic [63:0] align_error;
    logic [63:0] hit;
    logic [63:0] rdata;
    logic [63:0] data[LANES];
  } expected_t;

  int errors;
  int words_checked;
  int usable_words;
  int reads_checked;
  logic [LANES-1:0] crc_lanes;
  logic [LANES-1:0] header_lanes;
  logic [LANES-1:0] align_lanes;

  task automatic fail(int cycle, string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [63:0] scan(int fd);
    logic [63:0] value;
    int count;
    count = $fscanf(fd, "%h", value);
    if (count != 1) value = 'x;
    return value;
  endfunction

  task automatic compare(int cycle, expected_t e);
    if (m_lnk_valid !== e.valid[0]) fail(cycle, $sformatf("m_lnk_valid %0b", m_lnk_valid));
    if (e.valid[0]) begin
      words_checked++;
      if (m_lnk_word !== e.word[7:0] || m_lnk_first !== e.first[0] || m_lnk_last !== e.last[0]
          || m_lnk_seq !== e.seq[15:0] || m_lnk_epoch !== e.epoch[0] || m_lnk_p !== e.p[4:0]
          || m_lnk_bunch !== e.bunch[11:0] || m_lnk_orbit !== e.orbit[31:0]) begin
        fail(cycle, $sformatf(
             "word tags %0d/%0d seq %0d/%0d bunch %0d/%0d",
             m_lnk_word,
             e.word,
             m_lnk_seq,
             e.seq,
             m_lnk_bunch,
             e.bunch
             ));
      end
      if (m_lnk_lane_usable !== e.usable[15:0]) begin
        fail(cycle, $sformatf("usable %04h expected %04h", m_lnk_lane_usable, e.usable[15:0]));
      end
      if (m_lnk_lane_tc !== e.tc[15:0] || m_lnk_lane_tower !== e.tower[15:0]) begin
        fail(cycle, $sformatf(
             "tc %04h/%04h tower %04h/%04h",
             m_lnk_lane_tc,
             e.tc[15:0],
             m_lnk_lane_tower,
             e.tower[15:0]
             ));
      end
      if (m_lnk_tc_max !== e.tc_max[7:0]) begin
        fail(cycle, $sformatf("tc_max %0d expected %0d", m_lnk_tc_max, e.tc_max));
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (e.usable[lane]) begin
          usable_words++;
          if (m_lnk_data[64*lane+:64] !== e.data[lane]) begin
            fail(cycle, $sformatf(
                 "lane %0d data %016h expected %016h", lane, m_lnk_data[64*lane+:64], e.data[lane]
                 ));
          end
        end
      end
    end
    if (m_lnk_lane_header_error !== e.header_error[15:0]
        || m_lnk_lane_crc_error !== e.crc_error[15:0]
        || m_lnk_lane_align_error !== e.align_error[15:0]) begin
      fail(cycle, $sformatf(
           "errors header %04h/%04h crc %04h/%04h align %04h/%04h",
           m_lnk_lane_header_error,
           e.header_error[15:0],
           m_lnk_lane_crc_error,
           e.crc_error[15:0],
           m_lnk_lane_align_error,
           e.align_error[15:0]
           ));
    end
    header_lanes |= m_lnk_lane_header_error;
    crc_lanes |= m_lnk_lane_crc_error;
    align_lanes |= m_lnk_lane_align_error;
    if (cfg_hit !== e.hit[0] || cfg_rdata !== e.rdata[31:0]) begin
      fail(cycle, $sformatf("cfg %0b %0d expected %0b %0d", cfg_hit, cfg_rdata, e.hit, e.rdata));
    end
    if (e.hit[0]) reads_checked++;
  endtask

  // STIMULUS AND CHECKS
  initial begin
    string directory;
    int stimulus_file;
    int expected_file;
    int cycles;
    int count;
    logic [15:0] mask0;
    logic [15:0] mask1;
    expected_t e;

    rst = 1'b1;
    s_lane_valid = '0;
    s_lane_data = '0;
    s_sch_valid = 1'b0;
    s_unp_lane_misaligned = '0;
    cfg_valid = 1'b0;
    cfg_write = 1'b0;
    cfg_addr = '0;
    stat_clear = 1'b0;
    errors = 0;
    header_lanes = '0;
    crc_lanes = '0;
    align_lanes = '0;

    if (!$value$plusargs("cases=%s", directory)) directory = "build/frontend/lnk";
    stimulus_file = $fopen({directory, "/lnk_stimulus.hex"}, "r");
    expected_file = $fopen({directory, "/lnk_expected.hex"}, "r");
    if (stimulus_file == 0 || expected_file == 0) begin
      $display("FAIL tb_lnk: cannot open the files in %s", directory);
      $finish;
    end
    count = $fscanf(stimulus_file, "%h %h %h", cycles, mask0, mask1);
    if (count != 3) begin
      $display("FAIL tb_lnk: bad stimulus header");
      $finish;
    end
    cfg_scalars0 = '0;
    cfg_scalars1 = '0;
    cfg_scalars0[`ABD_CS_LANE_MASK] = mask0;
    cfg_scalars1[`ABD_CS_LANE_MASK] = mask1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);

      // Outputs of this cycle
      e.valid = scan(expected_file);
      e.word = scan(expected_file);
      e.first = scan(expected_file);
      e.last = scan(expected_file);
      e.seq = scan(expected_file);
      e.epoch = scan(expected_file);
      e.p = scan(expected_file);
      e.bunch = scan(expected_file);
      e.orbit = scan(expected_file);
      e.usable = scan(expected_file);
      e.tc = scan(expected_file);
      e.tower = scan(expected_file);
      e.tc_max = scan(expected_file);
      e.header_error = scan(expected_file);
      e.crc_error = scan(expected_file);
      e.align_error = scan(expected_file);
      e.hit = scan(expected_file);
      e.rdata = scan(expected_file);
      for (int lane = 0; lane < LANES; lane++) e.data[lane] = scan(expected_file);
      compare(cycle, e);

      // Inputs of this cycle
      rst <= scan(stimulus_file) != 0;
      s_lane_valid <= 16'(scan(stimulus_file));
      s_unp_lane_misaligned <= 16'(scan(stimulus_file));
      s_sch_valid <= scan(stimulus_file) != 0;
      s_sch_word <= 8'(scan(stimulus_file));
      s_sch_first <= scan(stimulus_file) != 0;
      s_sch_last <= scan(stimulus_file) != 0;
      s_sch_seq <= 16'(scan(stimulus_file));
      s_sch_epoch <= scan(stimulus_file) != 0;
      s_sch_p <= 5'(scan(stimulus_file));
      s_sch_bunch <= 12'(scan(stimulus_file));
      s_sch_orbit <= 32'(scan(stimulus_file));
      cfg_valid <= scan(stimulus_file) != 0;
      cfg_addr <= 14'(scan(stimulus_file));
      stat_clear <= scan(stimulus_file) != 0;
      for (int lane = 0; lane < LANES; lane++) s_lane_data[64*lane+:64] <= scan(stimulus_file);
    end

    $display("lnk: %0d words, %0d usable lane words, %0d register reads checked", words_checked,
             usable_words, reads_checked);
    $display("lnk: lanes flagged with header errors %04h, CRC errors %04h, alignment errors %04h",
             header_lanes, crc_lanes, align_lanes);
    if (errors != 0 || words_checked < 1000 || reads_checked < 200) begin
      $display("FAIL tb_lnk: %0d mismatches", errors);
    end else begin
      $display("PASS tb_lnk");
    end
    $finish;
  end

endmodule
