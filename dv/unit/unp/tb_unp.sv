`include "abd_ctp_defs.vh"

module tb_unp;

  localparam int MAX_CYCLES = 20000;
  localparam int SLOTS = `ABD_RECORDS_PER_CYCLE;
  localparam int CELL_WIDTH = `ABD_CELL_WIDTH;
  localparam int TOA_WIDTH = `ABD_TOA_WIDTH;

  typedef struct packed {
    logic rst;
    logic valid;
    logic [7:0] word;
    logic first;
    logic last;
    logic [15:0] seq;
    logic epoch;
    logic [4:0] p;
    logic [11:0] bunch;
    logic [31:0] orbit;
    logic [1023:0] data;
    logic [15:0] usable;
    logic [15:0] tc;
    logic [15:0] tower;
    logic [7:0] tc_max;
    logic [15:0] header_error;
    logic [15:0] crc_error;
    logic [15:0] align_error;
    logic cfg_valid;
    logic cfg_write;
    logic [13:0] cfg_addr;
    logic [31:0] cfg_wdata;
    logic cfg_bank;
    logic cfg_copy;
    logic stat_clear;
    logic [`ABD_CS_WIDTH-1:0] scalars0;
    logic [`ABD_CS_WIDTH-1:0] scalars1;
  } stimulus_t;

  typedef struct packed {
    logic [15:0] misaligned;
    logic valid;
    logic [7:0] word;
    logic first;
    logic last;
    logic [15:0] seq;
    logic epoch;
    logic tc;
    logic tc_end;
    logic [6:0] open_row;
    logic [6:0] open_next;
    logic [5:0] pair;
    logic [SLOTS-1:0] cell_valid;
    logic [SLOTS*CELL_WIDTH-1:0] cells;
    logic [SLOTS*TOA_WIDTH-1:0] cell_toa;
    logic [SLOTS-1:0] tower_valid;
    logic [SLOTS*11-1:0] tower_index;
    logic [SLOTS*16-1:0] tower_energy;
    logic event_valid;
    logic [15:0] event_seq;
    logic event_epoch;
    logic [4:0] event_p;
    logic [11:0] event_bunch;
    logic [31:0] event_orbit;
    logic [31:0] event_total;
    logic [9:0] event_flags;
    logic [15:0] event_usable;
    logic [15:0] event_error_lanes;
    logic [31:0] cfg_rdata;
    logic cfg_hit;
  } outputs_t;

  typedef struct packed {
    logic check;
    outputs_t outputs;
  } expected_t;

  logic clk;
  stimulus_t stimulus;
  outputs_t observed;
  stimulus_t stimuli[$];
  expected_t expectations[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DEVICE UNDER TEST
  abd_unp u_dut (
      .clk                    (clk),
      .rst                    (stimulus.rst),
      .s_lnk_valid            (stimulus.valid),
      .s_lnk_word             (stimulus.word),
      .s_lnk_first            (stimulus.first),
      .s_lnk_last             (stimulus.last),
      .s_lnk_seq              (stimulus.seq),
      .s_lnk_epoch            (stimulus.epoch),
      .s_lnk_p                (stimulus.p),
      .s_lnk_bunch            (stimulus.bunch),
      .s_lnk_orbit            (stimulus.orbit),
      .s_lnk_data             (stimulus.data),
      .s_lnk_lane_usable      (stimulus.usable),
      .s_lnk_lane_tc          (stimulus.tc),
      .s_lnk_lane_tower       (stimulus.tower),
      .s_lnk_tc_max           (stimulus.tc_max),
      .s_lnk_lane_header_error(stimulus.header_error),
      .s_lnk_lane_crc_error   (stimulus.crc_error),
      .s_lnk_lane_align_error (stimulus.align_error),
      .cfg_valid              (stimulus.cfg_valid),
      .cfg_write              (stimulus.cfg_write),
      .cfg_addr               (stimulus.cfg_addr),
      .cfg_wdata              (stimulus.cfg_wdata[`ABD_CFG_WDATA_UNP]),
      .cfg_bank               (stimulus.cfg_bank),
      .cfg_copy               (stimulus.cfg_copy),
      .stat_clear             (stimulus.stat_clear),
      .cfg_rdata              (observed.cfg_rdata),
      .cfg_hit                (observed.cfg_hit),
      .cfg_scalars0           (stimulus.scalars0),
      .cfg_scalars1           (stimulus.scalars1),
      .m_unp_lane_misaligned  (observed.misaligned),
      .m_unp_valid            (observed.valid),
      .m_unp_word             (observed.word),
      .m_unp_first            (observed.first),
      .m_unp_last             (observed.last),
      .m_unp_seq              (observed.seq),
      .m_unp_epoch            (observed.epoch),
      .m_unp_tc               (observed.tc),
      .m_unp_tc_end           (observed.tc_end),
      .m_unp_open_row         (observed.open_row),
      .m_unp_open_next        (observed.open_next),
      .m_unp_pair             (observed.pair),
      .m_unp_cell_valid       (observed.cell_valid),
      .m_unp_cell             (observed.cells),
      .m_unp_cell_toa         (observed.cell_toa),
      .m_unp_tower_valid      (observed.tower_valid),
      .m_unp_tower_index      (observed.tower_index),
      .m_unp_tower_energy     (observed.tower_energy),
      .m_unp_event_valid      (observed.event_valid),
      .m_unp_event_seq        (observed.event_seq),
      .m_unp_event_epoch      (observed.event_epoch),
      .m_unp_event_p          (observed.event_p),
      .m_unp_event_bunch      (observed.event_bunch),
      .m_unp_event_orbit      (observed.event_orbit),
      .m_unp_event_total      (observed.event_total),
      .m_unp_event_flags      (observed.event_flags),
      .m_unp_event_usable     (observed.event_usable),
      .m_unp_event_error_lanes(observed.event_error_lanes)
  );

  // VECTORS
  task automatic load(input string path);
    int handle;
    stimulus_t stimulus_line;
    expected_t expected_line;
    handle = $fopen({path, "/stimulus.hex"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/stimulus.hex", path);
    while ($fscanf(handle, "%h\n", stimulus_line) == 1) stimuli.push_back(stimulus_line);
    $fclose(handle);
    handle = $fopen({path, "/expected.hex"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/expected.hex", path);
    while ($fscanf(handle, "%h\n", expected_line) == 1) expectations.push_back(expected_line);
    $fclose(handle);
    if (stimuli.size() != expectations.size() || stimuli.size() == 0)
      $fatal(1, "vector files disagree: %0d stimulus lines, %0d expected lines", stimuli.size(),
             expectations.size());
  endtask

  // COMPARISON
  int errors = 0;
  int checks = 0;
  int cells_seen = 0;
  int towers_seen = 0;
  int events_seen = 0;
  int pulses_seen = 0;
  int timed_seen = 0;

`define UNP_COMPARE(field) \
    if (observed.field !== want.field) begin \
      errors++; \
      if (errors <= 20) \
        $display("FAIL cycle %0d %s: got %0h, expected %0h", cycle, `"field`", observed.field, \
                 want.field); \
    end

  task automatic compare(input int cycle, input outputs_t want);
    checks++;
    `UNP_COMPARE(misaligned)
    `UNP_COMPARE(valid)
    `UNP_COMPARE(first)
    `UNP_COMPARE(last)
    `UNP_COMPARE(tc)
    `UNP_COMPARE(tc_end)
    if (want.valid) begin
      `UNP_COMPARE(word)
      `UNP_COMPARE(seq)
      `UNP_COMPARE(epoch)
      `UNP_COMPARE(open_row)
      `UNP_COMPARE(open_next)
    end
    if (want.tc) begin
      `UNP_COMPARE(pair)
    end
    `UNP_COMPARE(cell_valid)
    for (int slot = 0; slot < SLOTS; slot++) begin
      `UNP_COMPARE(cells[slot*CELL_WIDTH+:CELL_WIDTH])
      `UNP_COMPARE(cell_toa[slot*TOA_WIDTH+:TOA_WIDTH])
      if (want.cell_toa[slot*TOA_WIDTH+:TOA_WIDTH] != 0) timed_seen++;
    end
    `UNP_COMPARE(tower_valid)
    `UNP_COMPARE(tower_index)
    `UNP_COMPARE(tower_energy)
    `UNP_COMPARE(event_valid)
    `UNP_COMPARE(event_seq)
    `UNP_COMPARE(event_epoch)
    `UNP_COMPARE(event_p)
    `UNP_COMPARE(event_bunch)
    `UNP_COMPARE(event_orbit)
    `UNP_COMPARE(event_total)
    `UNP_COMPARE(event_flags)
    `UNP_COMPARE(event_usable)
    `UNP_COMPARE(event_error_lanes)
    `UNP_COMPARE(cfg_hit)
    `UNP_COMPARE(cfg_rdata)
    cells_seen += $countones(want.cell_valid);
    towers_seen += $countones(want.tower_valid);
    events_seen += int'(want.event_valid);
    pulses_seen += $countones(want.misaligned);
  endtask

  // SEQUENCE
  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=<folder>");
    load(path);
    if (stimuli.size() > MAX_CYCLES) $fatal(1, "more vectors than the watchdog allows");

    // Inputs change on the falling edge, so outputs read there belong to the previous rise
    stimulus = stimuli[0];
    for (int cycle = 0; cycle < stimuli.size(); cycle++) begin
      @(negedge clk);
      if (cycle > 0 && expectations[cycle].check) compare(cycle, expectations[cycle].outputs);
      stimulus = stimuli[cycle];
    end
    @(negedge clk);

    $display("unp: %0d cycles compared, %0d cells, %0d timed, %0d towers, %0d events, %0d misalignments",
             checks, cells_seen, timed_seen, towers_seen, events_seen, pulses_seen);
    if (errors != 0) begin
      $display("FAIL tb_unp: %0d mismatches", errors);
      $fatal(1);
    end
    $display("PASS tb_unp");
    $finish;
  end

  initial begin
    #(2 * MAX_CYCLES + 100);
    $display("FAIL tb_unp: watchdog");
    $fatal(1);
  end

endmodule
