`include "abd_ctp_defs.vh"

module tb_clu;

  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int CELL_W = `ABD_CELL_WIDTH;
  localparam int SEED_W = `ABD_SEED_POS_WIDTH;
  localparam int LAYERS = `ABD_LAYERS;
  localparam int TOA_W = `ABD_TOA_WIDTH;
  localparam int CS_W = `ABD_CS_WIDTH;
  localparam int WEIGHT_W = `ABD_SEED_WEIGHT_WIDTH;
  localparam int ENERGY_W = `ABD_ENERGY_WIDTH;
  localparam int ATTEN_ENTRIES = `ABD_SPLIT_ATTEN_ENTRIES;
  localparam int UNP_W = 1 + 16 + 1 + 1 + 1 + 7 + 7 + 6 + 32 + CELLS * CELL_W + 2 + 2 + 5 +
      CELLS * TOA_W;
  localparam int SED_W = 1 + 16 + 32 + 32 * SEED_W + 32 * WEIGHT_W + 8 + 7 + 1 + 8 + 1 + 1;
  localparam int WORD_W = 32 + 16 + 7 + 32 + CELLS * CELL_W + 32 + CELLS * 7 + CELLS * TOA_W +
      32 + CELLS * 7 + CELLS * ENERGY_W;
  localparam int END_W = 32 + 16 + 32 + 1 + 1 + 16 + 8;
  localparam int SEED_LINE_W = 16 + 7 + SEED_W;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int R2_RESET = 8;
  localparam int AFTER_RESET_SEQ = 'h8000;
  localparam logic [13:0] Q_CAP_STAT_ADDR = `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_Q_CAP;

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                          s_unp_valid;
  logic [15:0]                   s_unp_seq;
  logic                          s_unp_epoch;
  logic                          s_unp_tc;
  logic                          s_unp_tc_end;
  logic [6:0]                    s_unp_open_row;
  logic [6:0]                    s_unp_open_next;
  logic [5:0]                    s_unp_pair;
  logic [CELLS-1:0]              s_unp_cell_valid;
  logic [CELLS*CELL_W-1:0]       s_unp_cell;
  logic [CELLS*TOA_W-1:0]        s_unp_cell_toa;
  logic                          s_sed_valid;
  logic [15:0]                   s_sed_seq;
  logic [31:0]                   s_sed_seed_valid;
  logic [32*SEED_W-1:0]          s_sed_seed_pos;
  logic [32*WEIGHT_W-1:0]        s_sed_seed_weight;
  logic [7:0]                    s_sed_first_id;
  logic [6:0]                    s_sed_rows_done;
  logic                          s_sed_event_end;
  logic [7:0]                    s_sed_seed_count;
  logic                          s_sed_seed_cap;
  logic                          s_sed_window_cap;
  logic                          cfg_valid;
  logic                          cfg_write;
  logic [13:0]                   cfg_addr;
  logic [`ABD_CFG_WDATA_CLU]     cfg_wdata;
  logic                          cfg_bank;
  logic                          cfg_copy;
  logic                          stat_clear;
  logic [31:0]                   cfg_rdata;
  logic                          cfg_hit;
  logic [`ABD_CS_WIDTH-1:0]      cfg_scalars0;
  logic [`ABD_CS_WIDTH-1:0]      cfg_scalars1;
  logic                          m_clu_valid;
  logic [15:0]                   m_clu_seq;
  logic [CELLS-1:0]              m_clu_cell_valid;
  logic [CELLS*CELL_W-1:0]       m_clu_cell;
  logic [CELLS*TOA_W-1:0]        m_clu_cell_toa;
  logic [CELLS-1:0]              m_clu_cell_clustered;
  logic [CELLS*7-1:0]            m_clu_cell_id;
  logic [CELLS-1:0]              m_clu_cell_shared;
  logic [CELLS*7-1:0]            m_clu_cell_second_id;
  logic [CELLS*ENERGY_W-1:0]     m_clu_cell_second_energy;
  logic [6:0]                    m_clu_floor;
  logic                          m_clu_event_end;
  logic [15:0]                   m_clu_event_seq;
  logic [31:0]                   m_clu_dropped_energy;
  logic                          m_clu_q_cap;

  abd_clu dut (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(s_unp_valid),
      .s_unp_seq(s_unp_seq),
      .s_unp_epoch(s_unp_epoch),
      .s_unp_tc(s_unp_tc),
      .s_unp_tc_end(s_unp_tc_end),
      .s_unp_open_row(s_unp_open_row),
      .s_unp_open_next(s_unp_open_next),
      .s_unp_pair(s_unp_pair),
      .s_unp_cell_valid(s_unp_cell_valid),
      .s_unp_cell(s_unp_cell),
      .s_unp_cell_toa(s_unp_cell_toa),
      .s_sed_valid(s_sed_valid),
      .s_sed_seq(s_sed_seq),
      .s_sed_seed_valid(s_sed_seed_valid),
      .s_sed_seed_pos(s_sed_seed_pos),
      .s_sed_seed_weight(s_sed_seed_weight),
      .s_sed_first_id(s_sed_first_id),
      .s_sed_rows_done(s_sed_rows_done),
      .s_sed_event_end(s_sed_event_end),
      .s_sed_seed_count(s_sed_seed_count),
      .s_sed_seed_cap(s_sed_seed_cap),
      .s_sed_window_cap(s_sed_window_cap),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .stat_clear(stat_clear),
      .cfg_rdata(cfg_rdata),
      .cfg_hit(cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_clu_valid(m_clu_valid),
      .m_clu_seq(m_clu_seq),
      .m_clu_cell_valid(m_clu_cell_valid),
      .m_clu_cell(m_clu_cell),
      .m_clu_cell_toa(m_clu_cell_toa),
      .m_clu_cell_clustered(m_clu_cell_clustered),
      .m_clu_cell_id(m_clu_cell_id),
      .m_clu_cell_shared(m_clu_cell_shared),
      .m_clu_cell_second_id(m_clu_cell_second_id),
      .m_clu_cell_second_energy(m_clu_cell_second_energy),
      .m_clu_floor(m_clu_floor),
      .m_clu_event_end(m_clu_event_end),
      .m_clu_event_seq(m_clu_event_seq),
      .m_clu_dropped_energy(m_clu_dropped_energy),
      .m_clu_q_cap(m_clu_q_cap)
  );

  // CASE FILES
  string cases;
  int total_cycles;
  int word_count;
  int end_count;
  int q_cap_events;
  int reset_cycle;
  int reset_cycles;
  logic [UNP_W-1:0] unp_lines[$];
  logic [SED_W-1:0] sed_lines[$];
  logic [WORD_W-1:0] word_lines[$];
  logic [END_W-1:0] end_lines[$];
  logic [4:0] r2_table[2][LAYERS];
  logic [7:0] atten_table[2][ATTEN_ENTRIES];
  logic [SEED_W-1:0] seed_table[int];  // keyed by seq * 128 + ID
  int event_epoch[int];
  int event_seeds[int];
  int cells_seen[int];

  task automatic load_cases();
    int file;
    int status;
    logic [UNP_W-1:0] unp_line;
    logic [SED_W-1:0] sed_line;
    logic [WORD_W-1:0] word_line;
    logic [END_W-1:0] end_line;
    logic [SEED_LINE_W-1:0] seed_line;
    logic [24:0] event_line;
    logic [7:0] value;

    file = $fopen({cases, "/counts.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/counts.txt", cases);
    status = $fscanf(file, "%d %d %d %d %d %d", total_cycles, word_count, end_count, q_cap_events,
                     reset_cycle, reset_cycles);
    if (status != 6) $fatal(1, "cannot read %s/counts.txt", cases);
    $fclose(file);

    file = $fopen({cases, "/unp.hex"}, "r");
    while ($fscanf(file, "%h", unp_line) == 1) unp_lines.push_back(unp_line);
    $fclose(file);
    file = $fopen({cases, "/sed.hex"}, "r");
    while ($fscanf(file, "%h", sed_line) == 1) sed_lines.push_back(sed_line);
    $fclose(file);
    file = $fopen({cases, "/words.hex"}, "r");
    while ($fscanf(file, "%h", word_line) == 1) word_lines.push_back(word_line);
    $fclose(file);
    file = $fopen({cases, "/ends.hex"}, "r");
    while ($fscanf(file, "%h", end_line) == 1) begin
      end_lines.push_back(end_line);
    end
    $fclose(file);
    file = $fopen({cases, "/events.hex"}, "r");
    while ($fscanf(file, "%h", event_line) == 1) begin
      event_epoch[int'(event_line[24:9])] = int'(event_line[8]);
      event_seeds[int'(event_line[24:9])] = int'(event_line[7:0]);
    end
    $fclose(file);
    file = $fopen({cases, "/seeds.hex"}, "r");
    while ($fscanf(file, "%h", seed_line) == 1) begin
      seed_table[int'(seed_line[36:21])*128+int'(seed_line[20:14])] = seed_line[13:0];
    end
    $fclose(file);
    file = $fopen({cases, "/r2.hex"}, "r");
    for (int bank = 0; bank < 2; bank++) begin
      for (int layer = 0; layer < LAYERS; layer++) begin
        status = $fscanf(file, "%h", value);
        if (status != 1 || value > 18) $fatal(1, "bad R2 table in %s", cases);
        r2_table[bank][layer] = value[4:0];
      end
    end
    $fclose(file);
    file = $fopen({cases, "/atten.hex"}, "r");
    for (int bank = 0; bank < 2; bank++) begin
      for (int d = 0; d < ATTEN_ENTRIES; d++) begin
        status = $fscanf(file, "%h", value);
        if (status != 1) $fatal(1, "bad attenuation table in %s", cases);
        atten_table[bank][d] = value;
      end
    end
    $fclose(file);

    if (unp_lines.size() != total_cycles || sed_lines.size() != total_cycles ||
        word_lines.size() != word_count || end_lines.size() != end_count) begin
      $fatal(1, "case files in %s are incomplete", cases);
    end
  endtask

  // DRIVERS
  task automatic idle_inputs();
    s_unp_valid = 1'b0;
    s_unp_seq = '0;
    s_unp_epoch = 1'b0;
    s_unp_tc = 1'b0;
    s_unp_tc_end = 1'b0;
    s_unp_open_row = '0;
    s_unp_open_next = '0;
    s_unp_pair = '0;
    s_unp_cell_valid = '0;
    s_unp_cell = '0;
    s_unp_cell_toa = '0;
    cfg_scalars0 = '0;
    cfg_scalars1 = '0;
    s_sed_valid = 1'b0;
    s_sed_seq = '0;
    s_sed_seed_valid = '0;
    s_sed_seed_pos = '0;
    s_sed_seed_weight = '0;

    s_sed_first_id = '0;
    s_sed_rows_done = '0;
    s_sed_event_end = 1'b0;
    s_sed_seed_count = '0;
    s_sed_seed_cap = 1'b0;
    s_sed_window_cap = 1'b0;
  endtask

  // The other scalar fields change on every cycle, and clu must read only the time and split modes,
  // and P, which holds the event's own value in the bank of its epoch only while its words arrive
  task automatic drive_cycle(int index);
    logic [1:0] time_mode;
    logic [1:0] split_mode;
    logic [4:0] period;
    {s_unp_valid, s_unp_seq, s_unp_epoch, s_unp_tc, s_unp_tc_end, s_unp_open_row,
     s_unp_open_next, s_unp_pair, s_unp_cell_valid, s_unp_cell, time_mode, split_mode, period,
     s_unp_cell_toa} = unp_lines[index];
    cfg_scalars0 = CS_W'({5{32'(index) * 32'h9e3779b9}});
    cfg_scalars1 = ~cfg_scalars0;
    cfg_scalars0[`ABD_CS_TIME_MODE] = time_mode[0];
    cfg_scalars1[`ABD_CS_TIME_MODE] = time_mode[1];
    cfg_scalars0[`ABD_CS_SPLIT_MODE] = split_mode[0];
    cfg_scalars1[`ABD_CS_SPLIT_MODE] = split_mode[1];
    if (s_unp_valid && s_unp_epoch) cfg_scalars1[`ABD_CS_P] = period;
    if (s_unp_valid && !s_unp_epoch) cfg_scalars0[`ABD_CS_P] = period;
    {s_sed_valid, s_sed_seq, s_sed_seed_valid, s_sed_seed_pos, s_sed_seed_weight, s_sed_first_id,
     s_sed_rows_done, s_sed_event_end, s_sed_seed_count, s_sed_seed_cap,
     s_sed_window_cap} = sed_lines[index];
  endtask

  int errors = 0;

  task automatic cfg_access(input logic write, input logic [13:0] address, input logic bank,
                            input logic [31:0] data, input logic [31:0] expected,
                            input logic expect_hit);
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg_write = write;
    cfg_addr = address;
    cfg_bank = bank;
    cfg_wdata = data[`ABD_CFG_WDATA_CLU];
    @(negedge clk);
    cfg_valid = 1'b0;
    cfg_write = 1'b0;
    if (cfg_hit !== expect_hit || (!write && cfg_rdata !== expected)) begin
      $display({"FAIL cfg %s 0x%04x bank %0d data 0x%08x: hit %0b rdata 0x%08x, ",
                "expected hit %0b rdata 0x%08x"}, write ? "write" : "read", address, bank, data,
               cfg_hit, cfg_rdata, expect_hit, expected);
      errors++;
    end
  endtask

  task automatic cfg_pulse_copy(input logic bank);
    @(negedge clk);
    cfg_copy = 1'b1;
    cfg_bank = bank;
    @(negedge clk);
    cfg_copy = 1'b0;
  endtask

  // Gain and region bits ride along and must be ignored by clu
  function automatic logic [31:0] layer_word(logic [4:0] r2, int layer);
    return {11'h0, r2, 2'b00, 2'(layer), 12'(layer * 37)};
  endfunction

  task automatic program_r2();
    logic [13:0] address;
    for (int layer = 0; layer < LAYERS; layer++) begin
      address = 14'(`ABD_ADDR_LAYER_BASE + layer);
      cfg_access(1'b0, address, 1'b0, 32'h0, 32'(8 << 16), 1'b1);
      cfg_access(1'b1, address, 1'b0, layer_word(r2_table[0][layer], layer), 32'h0, 1'b1);
    end
    cfg_pulse_copy(1'b1);
    for (int layer = 0; layer < LAYERS; layer++) begin
      address = 14'(`ABD_ADDR_LAYER_BASE + layer);
      cfg_access(1'b0, address, 1'b1, 32'h0, 32'(r2_table[0][layer]) << 16, 1'b1);
      cfg_access(1'b1, address, 1'b1, layer_word(r2_table[1][layer], layer), 32'h0, 1'b1);
      cfg_access(1'b0, address, 1'b1, 32'h0, 32'(r2_table[1][layer]) << 16, 1'b1);
      cfg_access(1'b0, address, 1'b0, 32'h0, 32'(r2_table[0][layer]) << 16, 1'b1);
    end
    cfg_access(1'b0, 14'(`ABD_ADDR_LAYER_BASE + LAYERS), 1'b0, 32'h0, 32'h0, 1'b0);
    cfg_access(1'b0, Q_CAP_STAT_ADDR, 1'b0, 32'h0, 32'h0, 1'b1);
  endtask

  // Bits above the field ride along and must be ignored
  function automatic logic [31:0] atten_word(logic [7:0] atten, int d);
    return {11'(d * 91), 5'(d), 8'(d * 13), atten};
  endfunction

  // Bank 0 is written before the R2 tables, whose copy into bank 1 takes it along
  task automatic program_atten_first();
    logic [13:0] address;
    for (int d = 0; d < ATTEN_ENTRIES; d++) begin
      address = 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + d);
      cfg_access(1'b0, address, 1'b0, 32'h0, 32'(8 * d), 1'b1);
      cfg_access(1'b0, address, 1'b1, 32'h0, 32'(8 * d), 1'b1);
      cfg_access(1'b1, address, 1'b0, atten_word(atten_table[0][d], d), 32'h0, 1'b1);
    end
  endtask

  task automatic program_atten();
    logic [13:0] address;
    for (int d = 0; d < ATTEN_ENTRIES; d++) begin
      address = 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + d);
      cfg_access(1'b0, address, 1'b1, 32'h0, 32'(atten_table[0][d]), 1'b1);
      cfg_access(1'b1, address, 1'b1, atten_word(atten_table[1][d], d), 32'h0, 1'b1);
      cfg_access(1'b0, address, 1'b1, 32'h0, 32'(atten_table[1][d]), 1'b1);
      cfg_access(1'b0, address, 1'b0, 32'h0, 32'(atten_table[0][d]), 1'b1);
    end
    cfg_access(1'b0, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + ATTEN_ENTRIES), 1'b0, 32'h0, 32'h0, 1'b0);
    cfg_access(1'b0, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE - 1), 1'b1, 32'h0, 32'h0, 1'b0);
  endtask

  // MONITOR
  int cycle;
  int words_checked = 0;
  int ends_checked = 0;
  int cells_clustered = 0;
  int cells_timed = 0;
  int cells_shared = 0;
  bit running = 1'b0;

  // Events after the reset see both R2 banks at their reset value
  function automatic int radius(int seq, logic [5:0] layer);
    if (seq >= AFTER_RESET_SEQ) return R2_RESET;
    return int'(r2_table[event_epoch[seq]][layer]);
  endfunction

  function automatic void check_word();
    logic [WORD_W-1:0] line;
    int expected_cycle;
    logic [15:0] seq;
    logic [6:0] floor;
    logic [31:0] mask;
    logic [CELLS*CELL_W-1:0] cells;
    logic [31:0] clustered;
    logic [CELLS*7-1:0] ids;
    logic [CELLS*TOA_W-1:0] toa;
    logic [31:0] shared;
    logic [CELLS*7-1:0] second_ids;
    logic [CELLS*ENERGY_W-1:0] second_energy;
    logic [CELL_W-1:0] record;
    logic [SEED_W-1:0] seed;
    int id;
    int drow;
    int dphi;

    if (word_lines.size() == 0) begin
      $display("FAIL cycle %0d: word of event %0d beyond the expected ones", cycle, m_clu_seq);
      errors++;
      return;
    end
    line = word_lines.pop_front();
    {expected_cycle, seq, floor, mask, cells, clustered, ids, toa, shared, second_ids,
     second_energy} = line;
    if (cycle != expected_cycle || m_clu_seq !== seq || m_clu_floor !== floor ||
        m_clu_cell_valid !== mask || m_clu_cell_clustered !== clustered) begin
      $display("FAIL cycle %0d: word seq %0d floor %0d valid %08x clustered %08x, expected cycle %0d seq %0d floor %0d valid %08x clustered %08x",
               cycle, m_clu_seq, m_clu_floor, m_clu_cell_valid, m_clu_cell_clustered,
               expected_cycle, seq, floor, mask, clustered);
      errors++;
    end
    if (m_clu_cell_shared !== shared) begin
      $display("FAIL cycle %0d: seq %0d shared %08x, expected %08x", cycle, seq, m_clu_cell_shared,
               shared);
      errors++;
    end
    // Every slot's ToA and second part, so an empty slot must show 0
    for (int c = 0; c < CELLS; c++) begin
      if (m_clu_cell_second_id[c*7+:7] !== second_ids[c*7+:7] ||
          m_clu_cell_second_energy[c*ENERGY_W+:ENERGY_W] !== second_energy[c*ENERGY_W+:ENERGY_W]) begin
        $display("FAIL cycle %0d: seq %0d slot %0d second part %0d to %0d, expected %0d to %0d",
                 cycle, seq, c, m_clu_cell_second_energy[c*ENERGY_W+:ENERGY_W],
                 m_clu_cell_second_id[c*7+:7], second_energy[c*ENERGY_W+:ENERGY_W],
                 second_ids[c*7+:7]);
        errors++;
      end
      if (shared[c]) cells_shared++;
    end
    for (int c = 0; c < CELLS; c++) begin
      if (m_clu_cell_toa[c*TOA_W+:TOA_W] !== toa[c*TOA_W+:TOA_W]) begin
        $display("FAIL cycle %0d: seq %0d slot %0d ToA %0d, expected %0d", cycle, seq, c,
                 m_clu_cell_toa[c*TOA_W+:TOA_W], toa[c*TOA_W+:TOA_W]);
        errors++;
      end
      if (toa[c*TOA_W+:TOA_W] != 0) cells_timed++;
    end
    for (int c = 0; c < CELLS; c++) begin
      if (!mask[c]) continue;
      record = m_clu_cell[c*CELL_W+:CELL_W];
      if (record !== cells[c*CELL_W+:CELL_W]) begin
        $display("FAIL cycle %0d: seq %0d slot %0d record %014x, expected %014x", cycle, seq, c, record,
                 cells[c*CELL_W+:CELL_W]);
        errors++;
      end
      if (clustered[c] && m_clu_cell_id[c*7+:7] !== ids[c*7+:7]) begin
        $display("FAIL cycle %0d: seq %0d slot %0d ID %0d, expected %0d", cycle, seq, c,
                 m_clu_cell_id[c*7+:7], ids[c*7+:7]);
        errors++;
      end
    end

    // Invariants on what the DUT produced: joined seeds exist, are counted and lie within radius
    for (int c = 0; c < CELLS; c++) begin
      if (!m_clu_cell_valid[c]) continue;
      cells_seen[int'(m_clu_seq)] = cells_seen[int'(m_clu_seq)] + 1;
      if (!m_clu_cell_clustered[c]) continue;
      cells_clustered++;
      record = m_clu_cell[c*CELL_W+:CELL_W];
      id = int'(m_clu_cell_id[c*7+:7]);
      if (id >= event_seeds[int'(m_clu_seq)] || !seed_table.exists(int'(m_clu_seq) * 128 + id)) begin
        $display("FAIL cycle %0d: seq %0d slot %0d joins seed %0d beyond the count %0d", cycle,
                 m_clu_seq, c, id, event_seeds[int'(m_clu_seq)]);
        errors++;
        continue;
      end
      seed = seed_table[int'(m_clu_seq)*128+id];
      drow = int'(record[`ABD_CELL_ROW]) - int'(seed[`ABD_SEED_ROW]);
      dphi = int'(record[`ABD_CELL_PHI]) - int'(seed[`ABD_SEED_PHI]);
      if (drow < -3 || drow > 3 || dphi < -3 || dphi > 3 ||
          drow * drow + dphi * dphi > radius(int'(m_clu_seq), record[`ABD_CELL_LAYER])) begin
        $display("FAIL cycle %0d: seq %0d slot %0d joins seed %0d outside its radius", cycle,
                 m_clu_seq, c, id);
        errors++;
      end
    end
    words_checked++;
  endfunction

  function automatic void check_idle();
    if (m_clu_cell_shared !== '0 || m_clu_cell_second_id !== '0 ||
        m_clu_cell_second_energy !== '0) begin
      $display("FAIL cycle %0d: second parts on a cycle without a word", cycle);
      errors++;
    end
  endfunction

  function automatic void check_end();
    logic [END_W-1:0] line;
    int expected_cycle;
    logic [15:0] seq;
    logic [31:0] dropped;
    logic q_cap;
    logic epoch;
    logic [15:0] released_cells;
    logic [7:0] seeds;

    if (end_lines.size() == 0) begin
      $display("FAIL cycle %0d: event end %0d beyond the expected ones", cycle, m_clu_event_seq);
      errors++;
      return;
    end
    line = end_lines.pop_front();
    {expected_cycle, seq, dropped, q_cap, epoch, released_cells, seeds} = line;
    if (seeds != 8'(event_seeds[int'(seq)]) || epoch != 1'(event_epoch[int'(seq)])) begin
      $display("FAIL event %0d: case tables disagree", seq);
      errors++;
    end
    if (cycle != expected_cycle || m_clu_event_seq !== seq || m_clu_dropped_energy !== dropped ||
        m_clu_q_cap !== q_cap) begin
      $display("FAIL cycle %0d: end seq %0d dropped %0d q_cap %0b, expected cycle %0d seq %0d dropped %0d q_cap %0b",
               cycle, m_clu_event_seq, m_clu_dropped_energy, m_clu_q_cap, expected_cycle, seq,
               dropped, q_cap);
      errors++;
    end
    // Every record stored and not discarded has appeared exactly once
    if (cells_seen[int'(seq)] != int'(released_cells)) begin
      $display("FAIL event %0d: %0d cells released, expected %0d", seq, cells_seen[int'(seq)],
               released_cells);
      errors++;
    end
    ends_checked++;
  endfunction

  always @(posedge clk) begin
    if (running) begin
      cycle <= cycle + 1;
      if (m_clu_valid) check_word();
      else check_idle();
      if (m_clu_event_end) check_end();
    end
  end

  // SEQUENCE
  initial begin
    cycle = 0;
    if (!$value$plusargs("cases=%s", cases)) cases = "build/clu";
    load_cases();
    idle_inputs();
    cfg_valid = 1'b0;
    cfg_write = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_bank = 1'b0;
    cfg_copy = 1'b0;
    stat_clear = 1'b0;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    program_atten_first();
    program_r2();
    program_atten();


    @(negedge clk);
    running = 1'b1;
    // A reset in mid-traffic, then a configuration read on the first cycle after it
    for (int index = 0; index < total_cycles; index++) begin
      drive_cycle(index);
      rst = index >= reset_cycle && index < reset_cycle + reset_cycles;
      cfg_valid = index == reset_cycle + reset_cycles;
      cfg_addr = 14'(`ABD_ADDR_LAYER_BASE + 5);
      cfg_bank = 1'b1;
      @(negedge clk);
      if (index == reset_cycle + reset_cycles &&
          (cfg_hit !== 1'b1 || cfg_rdata !== 32'(R2_RESET) << 16)) begin
        $display("FAIL first read after reset: hit %0b rdata 0x%08x", cfg_hit, cfg_rdata);
        errors++;
      end
    end
    cfg_valid = 1'b0;
    idle_inputs();
    running = 1'b0;

    if (word_lines.size() != 0 || end_lines.size() != 0) begin
      $display("FAIL %0d words and %0d event ends never appeared", word_lines.size(),
               end_lines.size());
      errors++;
    end
    cfg_access(1'b0, Q_CAP_STAT_ADDR, 1'b0, 32'h0, 32'(q_cap_events), 1'b1);
    cfg_access(1'b1, Q_CAP_STAT_ADDR, 1'b0, 32'h5, 32'h0, 1'b1);
    @(negedge clk);
    stat_clear = 1'b1;
    @(negedge clk);
    stat_clear = 1'b0;
    cfg_access(1'b0, Q_CAP_STAT_ADDR, 1'b0, 32'h0, 32'h0, 1'b1);

    // Copy of bank 1 into bank 0
    cfg_access(1'b1, 14'(`ABD_ADDR_LAYER_BASE + 9), 1'b1, layer_word(5'd21, 9), 32'h0, 1'b1);
    cfg_access(1'b1, 14'(`ABD_ADDR_LAYER_BASE + 10), 1'b1, layer_word(5'd3, 10), 32'h0, 1'b1);
    cfg_pulse_copy(1'b0);
    cfg_access(1'b0, 14'(`ABD_ADDR_LAYER_BASE + 9), 1'b0, 32'h0, 32'd21 << 16, 1'b1);
    cfg_access(1'b0, 14'(`ABD_ADDR_LAYER_BASE + 10), 1'b0, 32'h0, 32'd3 << 16, 1'b1);
    cfg_access(1'b0, 14'(`ABD_ADDR_LAYER_BASE + 11), 1'b0, 32'h0, 32'(R2_RESET) << 16, 1'b1);

    // Attenuation copy of bank 0 into bank 1, after the reset left both at 8d
    cfg_access(1'b1, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + 18), 1'b0, atten_word(8'd255, 18), 32'h0,
               1'b1);
    cfg_access(1'b1, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE), 1'b0, atten_word(8'd7, 0), 32'h0, 1'b1);
    cfg_pulse_copy(1'b1);
    cfg_access(1'b0, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + 18), 1'b1, 32'h0, 32'd255, 1'b1);
    cfg_access(1'b0, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE), 1'b1, 32'h0, 32'd7, 1'b1);
    cfg_access(1'b0, 14'(`ABD_ADDR_SPLIT_ATTEN_BASE + 9), 1'b1, 32'h0, 32'd72, 1'b1);


    $display("clu: %0d words, %0d event ends, %0d clustered cells, %0d timed cells, %0d shared cells, %0d Q cap events checked",
             words_checked, ends_checked, cells_clustered, cells_timed, cells_shared, q_cap_events);
    if (errors != 0) $display("FAIL tb_clu: %0d errors", errors);
    else $display("PASS tb_clu");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_clu: watchdog");
    $finish;
  end

endmodule
