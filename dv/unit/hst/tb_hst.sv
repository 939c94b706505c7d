`include "abd_ctp_defs.vh"

module tb_hst;

  localparam int S = `ABD_SEED_DELAY;
  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam int UNP_WIDTH = 1 + 1 + 1 + 1 + 16 + 1 + 1 + 1 + 7 + 7 + 6 + CELLS +
      CELLS * `ABD_CELL_WIDTH;
  localparam int SMOOTH_BUS = 2 * `ABD_PHI_BINS * `ABD_SMOOTH_WIDTH;
  localparam int WATCHDOG = 200000;

  logic clk;
  logic rst = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // UNPACKER BUS
  logic unp_valid = 1'b0;
  logic unp_first = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0] unp_seq = '0;
  logic unp_epoch = 1'b0;
  logic unp_tc = 1'b0;
  logic unp_tc_end = 1'b0;
  logic [6:0] unp_open_row = '0;
  logic [6:0] unp_open_next = '0;
  logic [`ABD_ROW_WIDTH-1:0] unp_pair = '0;
  logic [CELLS-1:0] unp_cell_valid = '0;
  logic [CELLS*`ABD_CELL_WIDTH-1:0] unp_cell = '0;

  // CONFIGURATION
  logic cfg_valid = 1'b0;
  logic cfg_write = 1'b0;
  logic [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr = '0;
  logic [`ABD_CFG_WDATA_HST] cfg_wdata = '0;
  logic cfg_bank = 1'b0;
  logic cfg_copy = 1'b0;
  logic stat_clear = 1'b0;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars[2];
  wire [`ABD_CFG_DATA_WIDTH-1:0] hst_cfg_rdata;
  wire hst_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0] sed_cfg_rdata;
  wire sed_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata = hst_cfg_rdata | sed_cfg_rdata;
  wire cfg_hit = hst_cfg_hit | sed_cfg_hit;

  // SMOOTHED ROWS AND SEEDS
  wire hst_valid;
  wire hst_first;
  wire [`ABD_SEQ_WIDTH-1:0] hst_seq;
  wire hst_epoch;
  wire [1:0] hst_row_valid;
  wire [7:0] hst_row;
  wire [SMOOTH_BUS-1:0] hst_smooth;
  wire hst_event_end;

  wire sed_valid;
  wire [`ABD_SEQ_WIDTH-1:0] sed_seq;
  wire [`ABD_SEED_WINDOW-1:0] sed_seed_valid;
  wire [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] sed_seed_pos;
  wire [`ABD_SEED_WINDOW*WEIGHT_WIDTH-1:0] sed_seed_weight;
  wire [7:0] sed_first_id;
  wire [6:0] sed_rows_done;
  wire sed_event_end;
  wire [7:0] sed_seed_count;
  wire sed_seed_cap;
  wire sed_window_cap;

  abd_hst u_hst (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(unp_valid),
      .s_unp_first(unp_first),
      .s_unp_seq(unp_seq),
      .s_unp_epoch(unp_epoch),
      .s_unp_tc(unp_tc),
      .s_unp_tc_end(unp_tc_end),
      .s_unp_open_row(unp_open_row),
      .s_unp_open_next(unp_open_next),
      .s_unp_pair(unp_pair),
      .s_unp_cell_valid(unp_cell_valid),
      .s_unp_cell(unp_cell),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .cfg_rdata(hst_cfg_rdata),
      .cfg_hit(hst_cfg_hit),
      .cfg_scalars0(cfg_scalars[0]),
      .cfg_scalars1(cfg_scalars[1]),
      .m_hst_valid(hst_valid),
      .m_hst_first(hst_first),
      .m_hst_seq(hst_seq),
      .m_hst_epoch(hst_epoch),
      .m_hst_row_valid(hst_row_valid),
      .m_hst_row(hst_row),
      .m_hst_smooth(hst_smooth),
      .m_hst_event_end(hst_event_end)
  );

  abd_sed u_sed (
      .clk(clk),
      .rst(rst),
      .s_hst_valid(hst_valid),
      .s_hst_first(hst_first),
      .s_hst_seq(hst_seq),
      .s_hst_epoch(hst_epoch),
      .s_hst_row_valid(hst_row_valid),
      .s_hst_row(hst_row),
      .s_hst_smooth(hst_smooth),
      .s_hst_event_end(hst_event_end),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .stat_clear(stat_clear),
      .cfg_rdata(sed_cfg_rdata),
      .cfg_hit(sed_cfg_hit),
      .cfg_scalars0(cfg_scalars[0]),
      .cfg_scalars1(cfg_scalars[1]),
      .m_sed_valid(sed_valid),
      .m_sed_seq(sed_seq),
      .m_sed_seed_valid(sed_seed_valid),
      .m_sed_seed_pos(sed_seed_pos),
      .m_sed_seed_weight(sed_seed_weight),
      .m_sed_first_id(sed_first_id),
      .m_sed_rows_done(sed_rows_done),
      .m_sed_event_end(sed_event_end),
      .m_sed_seed_count(sed_seed_count),
      .m_sed_seed_cap(sed_seed_cap),
      .m_sed_window_cap(sed_window_cap)
  );

  // EXPECTED RESULTS
  typedef struct {
    int seq;
    int count;
    bit seed_cap;
    bit window_cap;
    int rows[$];
    int phis[$];
    int weights[$];
  } event_t;

  event_t expected[$];
  int errors = 0;
  int events_checked = 0;
  int seeds_checked = 0;
  int zero_weights = 0;
  int top_octave_weights = 0;
  int largest_weight = 0;
  int seed_cap_events = 0;
  int window_cap_events = 0;
  int half_width[2][`ABD_ROWS];

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL tb_hst: %s", message);
  endtask

  task automatic load_expected(string path);
    int handle;
    int seq;
    int count;
    logic seed_cap;
    logic window_cap;
    int row;
    int phi;
    int weight;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(handle, "%h %h %h %h", seq, count, seed_cap, window_cap) == 4) begin
      event_t item;
      item.seq = seq;
      item.count = count;
      item.seed_cap = seed_cap;
      item.window_cap = window_cap;
      for (int index = 0; index < count; index++) begin
        void'($fscanf(handle, "%h %h %h", row, phi, weight));
        item.rows.push_back(row);
        item.phis.push_back(phi);
        item.weights.push_back(weight);
      end
      expected.push_back(item);
    end
    $fclose(handle);
  endtask

  task automatic load_config(string path);
    int handle;
    logic [6:0] rows;
    logic [7:0] phi_bins;
    logic [21:0] threshold;
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    for (int bank = 0; bank < 2; bank++) begin
      void'($fscanf(handle, "%h %h %h", rows, phi_bins, threshold));
      for (int word = 0; word < (`ABD_CS_WIDTH + 31) / 32; word++)
        cfg_scalars[bank][word*32+:32] = $urandom;
      cfg_scalars[bank][`ABD_CS_ROWS] = rows;
      cfg_scalars[bank][`ABD_CS_PHI_BINS] = phi_bins;
      cfg_scalars[bank][`ABD_CS_SEED_THRESHOLD] = threshold;
      for (int row = 0; row < `ABD_ROWS; row++) void'($fscanf(handle, "%h", half_width[bank][row]));
    end
    $fclose(handle);
  endtask

  // CONFIGURATION PORT
  task automatic cfg_access(input bit write, input bit bank, input logic [31:0] address,
                            input logic [`ABD_CFG_WDATA_HST] wdata, output logic [31:0] read_data,
                            output logic hit);
    cfg_valid <= 1'b1;
    cfg_write <= write;
    cfg_bank <= bank;
    cfg_addr <= address[`ABD_CFG_ADDR_WIDTH-1:0];
    if (address[31:`ABD_CFG_ADDR_WIDTH] != 0) $fatal(1, "address 0x%h out of range", address);
    cfg_wdata <= wdata;
    @(posedge clk);
    cfg_valid <= 1'b0;
    cfg_write <= 1'b0;
    @(posedge clk);
    read_data = cfg_rdata;
    hit = cfg_hit;
  endtask

  task automatic configure();
    logic [31:0] data;
    logic hit;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < `ABD_ROWS; row++) begin
        cfg_access(1'b1, bank[0], int'(`ABD_ADDR_ROW_BASE) + row, 3'(half_width[bank][row]), data,
                   hit);
        if (!hit || data != 0) fail($sformatf("row %0d write: hit %0b data %h", row, hit, data));
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < `ABD_ROWS; row++) begin
        cfg_access(1'b0, bank[0], int'(`ABD_ADDR_ROW_BASE) + row, 3'd0, data, hit);
        if (!hit || data != (half_width[bank][row] << 8))
          fail($sformatf("bank %0d row %0d read: hit %0b data %h", bank, row, hit, data));
      end
    end
    cfg_access(1'b0, 1'b0, int'(`ABD_ADDR_ROW_BASE) + `ABD_ROWS, 3'd0, data, hit);
    if (hit || data != 0) fail("a read past the row table was answered");
  endtask

  // SEED MONITOR
  int collected_rows[$];
  int collected_phis[$];
  int collected_weights[$];
  int collected_seq = -1;
  int last_rows_done = 0;

  initial forever begin
    @(posedge clk);
    if (rst) begin
      collected_rows.delete();
      collected_phis.delete();
      collected_weights.delete();
      collected_seq = -1;
    end else if (sed_valid) begin
      if (collected_seq < 0) begin
        collected_seq = int'(sed_seq);
        last_rows_done = 0;
        if (expected.size() == 0) fail($sformatf("seeds of an unexpected event %h", sed_seq));
        else if (expected[0].seq != int'(sed_seq))
          fail($sformatf("event %h out of order, expected %h", sed_seq, expected[0].seq));
      end else if (int'(sed_seq) != collected_seq) begin
        fail($sformatf("event %h started before event %h ended", sed_seq, collected_seq));
      end

      if (int'(sed_first_id) != collected_rows.size())
        fail($sformatf("event %h: first ID %0d after %0d seeds", sed_seq, sed_first_id,
                       collected_rows.size()));
      if (int'(sed_rows_done) < last_rows_done)
        fail($sformatf("event %h: rows done fell from %0d to %0d", sed_seq, last_rows_done,
                       sed_rows_done));
      last_rows_done = int'(sed_rows_done);
      if ((sed_seed_valid & (sed_seed_valid + 32'd1)) != 0)
        fail($sformatf("seed valid 0x%h is not a prefix", sed_seed_valid));
      for (int slot = 0; slot < `ABD_SEED_WINDOW; slot++) begin
        if (sed_seed_valid[slot]) begin
          logic [`ABD_SEED_POS_WIDTH-1:0] position;
          position = sed_seed_pos[slot*`ABD_SEED_POS_WIDTH+:`ABD_SEED_POS_WIDTH];
          collected_rows.push_back(int'(position[`ABD_SEED_ROW]));
          collected_phis.push_back(int'(position[`ABD_SEED_PHI]));
          collected_weights.push_back(int'(sed_seed_weight[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH]));
        end
      end

      if (sed_event_end) begin
        check_event();
        collected_rows.delete();
        collected_phis.delete();
        collected_weights.delete();
        collected_seq = -1;
      end
    end
  end

  task automatic check_event();
    event_t item;
    if (expected.size() == 0) return;
    item = expected.pop_front();
    events_checked++;
    seed_cap_events += int'(item.seed_cap);
    window_cap_events += int'(item.window_cap);
    if (sed_rows_done != 7'd64) fail($sformatf("event %h ended at row %0d", item.seq, sed_rows_done));
    if (sed_seed_count != item.count[7:0])
      fail($sformatf("event %h: seed count %0d, expected %0d", item.seq, sed_seed_count, item.count));
    if (sed_seed_cap != item.seed_cap || sed_window_cap != item.window_cap)
      fail($sformatf("event %h: caps %0b/%0b, expected %0b/%0b", item.seq, sed_seed_cap,
                     sed_window_cap, item.seed_cap, item.window_cap));
    if (collected_rows.size() != item.count)
      fail($sformatf("event %h: %0d seeds presented, expected %0d", item.seq, collected_rows.size(),
                     item.count));
    for (int index = 0; index < item.count && index < collected_rows.size(); index++) begin
      seeds_checked++;
      if (collected_rows[index] != item.rows[index] || collected_phis[index] != item.phis[index])
        fail($sformatf("event %h seed %0d at (%0d, %0d), expected (%0d, %0d)", item.seq, index,
                       collected_rows[index], collected_phis[index], item.rows[index],
                       item.phis[index]));
      if (collected_weights[index] != item.weights[index])
        fail($sformatf("event %h seed %0d at (%0d, %0d): weight %0d, expected %0d", item.seq, index,
                       item.rows[index], item.phis[index], collected_weights[index],
                       item.weights[index]));
      zero_weights += int'(item.weights[index] == 0);
      top_octave_weights += int'(item.weights[index] >= 16 * (`ABD_SMOOTH_WIDTH - 1));
      if (item.weights[index] > largest_weight) largest_weight = item.weights[index];
    end
  endtask

  // TIMING CONTRACT
  // A row x closing on cycle k needs rows_done > x - 2 visible by cycle k + S - 1, and the TC
  // end needs the event end by then.
  typedef struct {
    int cycle;
    int seq;
    int rows;
    bit at_end;
  } deadline_t;

  deadline_t deadlines[$];
  int progress_rows[int];
  bit progress_end[int];
  int cycle = 0;
  int worst_close = 0;
  int worst_end = 0;
  int double_close_run = 0;
  int longest_double_close_run = 0;

  initial forever begin
    @(posedge clk);
    if (rst) begin
      deadlines.delete();
    end else begin
      if (unp_valid && (unp_tc || unp_tc_end)) begin
        deadline_t item;
        item.cycle = cycle;
        item.seq = int'(unp_seq);
        item.at_end = unp_tc_end;
        item.rows = unp_tc_end ? 64 : int'(unp_open_next) - 2;
        if (unp_tc_end || unp_open_next > unp_open_row) deadlines.push_back(item);
      end

      if (unp_valid && unp_tc && unp_open_next == unp_open_row + 7'd2) begin
        double_close_run++;
        if (double_close_run > longest_double_close_run)
          longest_double_close_run = double_close_run;
      end else begin
        double_close_run = 0;
      end

      if (sed_valid) begin
        progress_rows[int'(sed_seq)] = int'(sed_rows_done);
        if (sed_event_end) progress_end[int'(sed_seq)] = 1'b1;
      end

      for (int index = deadlines.size() - 1; index >= 0; index--) begin
        deadline_t item;
        bit done;
        item = deadlines[index];
        done = progress_end.exists(item.seq) || (!item.at_end && item.rows <= 0) ||
            (!item.at_end && progress_rows.exists(item.seq) && progress_rows[item.seq] >= item.rows);
        if (done) begin
          if (item.at_end && cycle - item.cycle > worst_end) worst_end = cycle - item.cycle;
          if (!item.at_end && cycle - item.cycle > worst_close) worst_close = cycle - item.cycle;
          deadlines.delete(index);
        end else if (cycle >= item.cycle + S - 1) begin
          fail($sformatf("event %h: %s closed on cycle %0d missed cycle %0d", item.seq,
                         item.at_end ? "TC end" : $sformatf("row %0d", item.rows + 1), item.cycle,
                         item.cycle + S - 1));
          deadlines.delete(index);
        end
      end
      cycle++;
    end
  end

  // STIMULUS
  initial begin
    string cases;
    int handle;
    logic [UNP_WIDTH-1:0] line;
    logic [31:0] data;
    logic hit;
    int lines;
    int resets;

    lines = 0;
    resets = 0;
    if (!$value$plusargs("cases=%s", cases)) $fatal(1, "+cases=<folder> is required");
    load_config({cases, "/config.hex"});
    load_expected({cases, "/expected.hex"});

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    configure();

    handle = $fopen({cases, "/stimulus.hex"}, "r");
    if (handle == 0) $fatal(1, "cannot open the stimulus");
    while ($fscanf(handle, "%h", line) == 1) begin
      if (line[UNP_WIDTH-1]) begin
        // Core reset in mid-event, then the table is written again from the first free cycle
        unp_valid <= 1'b0;
        rst <= 1'b1;
        repeat (3) @(posedge clk);
        rst <= 1'b0;
        seed_cap_events = 0;
        window_cap_events = 0;
        resets++;
        configure();
      end else if (line[UNP_WIDTH-2]) begin
        // New seed threshold of one bank, sent while none of its events is in flight
        cfg_scalars[line[22]][`ABD_CS_SEED_THRESHOLD] <= line[21:0];
        @(posedge clk);
      end else begin
        {unp_valid, unp_first, unp_seq, unp_epoch, unp_tc, unp_tc_end, unp_open_row, unp_open_next,
         unp_pair, unp_cell_valid, unp_cell} <= line[UNP_WIDTH-3:0];
        lines++;
        @(posedge clk);
      end
    end
    $fclose(handle);
    repeat (3 * S) @(posedge clk);

    if (expected.size() != 0) fail($sformatf("%0d events never ended", expected.size()));
    if (deadlines.size() != 0) fail($sformatf("%0d deadlines still open", deadlines.size()));
    if (longest_double_close_run < 32)
      fail($sformatf("longest run of cycles closing two rows is %0d, the cases need 32",
                     longest_double_close_run));
    // The events with T_max = 0 after the lagging tails at P = 6 and 24 must meet a busy engine
    if (u_hst.u_abd_hst_checker.held_starts < 2)
      fail($sformatf("%0d event starts held for the row engine, the cases need 2",
                     u_hst.u_abd_hst_checker.held_starts));

    // STATISTICS
    cfg_access(1'b0, 1'b0, int'(`ABD_ADDR_CHIP_STAT_BASE) + `ABD_CSTAT_SEED_CAP, 3'd0, data, hit);
    if (!hit || data != seed_cap_events)
      fail($sformatf("seed cap events %0d, expected %0d", data, seed_cap_events));
    cfg_access(1'b0, 1'b1, int'(`ABD_ADDR_CHIP_STAT_BASE) + `ABD_CSTAT_WINDOW_CAP, 3'd0, data, hit);
    if (!hit || data != window_cap_events)
      fail($sformatf("window cap events %0d, expected %0d", data, window_cap_events));
    stat_clear <= 1'b1;
    @(posedge clk);
    stat_clear <= 1'b0;
    cfg_access(1'b0, 1'b0, int'(`ABD_ADDR_CHIP_STAT_BASE) + `ABD_CSTAT_SEED_CAP, 3'd0, data, hit);
    if (!hit || data != 0) fail("seed cap events not cleared");

    // BANK COPY
    cfg_copy <= 1'b1;
    cfg_bank <= 1'b0;
    @(posedge clk);
    cfg_copy <= 1'b0;
    for (int row = 0; row < `ABD_ROWS; row += 7) begin
      cfg_access(1'b0, 1'b0, int'(`ABD_ADDR_ROW_BASE) + row, 3'd0, data, hit);
      if (data != (half_width[1][row] << 8)) fail($sformatf("row %0d not copied", row));
    end

    $display("tb_hst: %0d cycles, %0d events, %0d seeds checked, %0d resets", lines, events_checked,
             seeds_checked, resets);
    $display("tb_hst: seed weights %0d of G = 0, %0d in the top octave, largest G %0d",
             zero_weights, top_octave_weights, largest_weight);
    $display("tb_hst: longest run of cycles closing two rows %0d", longest_double_close_run);
    $display("tb_hst: %0d event starts held for the row engine",
             u_hst.u_abd_hst_checker.held_starts);
    $display("tb_hst: worst row close to rows_done %0d cycles, TC end to event end %0d cycles (S = %0d allows %0d)",
             worst_close, worst_end, S, S - 1);
    if (errors == 0) $display("PASS tb_hst");
    else $display("FAIL tb_hst: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL tb_hst: watchdog");
    $finish;
  end

endmodule
