module tb_acc;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CELLS = `ABD_RECORDS_PER_CYCLE;
  localparam int CSUM_BITS = `ABD_CSUM_WIDTH;
  localparam int END_SLACK = 12;  // clu event end to hand-off event end, beyond the backlog

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                                         s_clu_valid;
  logic [`ABD_SEQ_WIDTH-1:0]                    s_clu_seq;
  logic [CELLS-1:0]                             s_clu_cell_valid;
  logic [CELLS*`ABD_CELL_WIDTH-1:0]             s_clu_cell;
  logic [CELLS*`ABD_TOA_WIDTH-1:0]              s_clu_cell_toa;
  logic [CELLS-1:0]                             s_clu_cell_clustered;
  logic [CELLS*`ABD_SEED_ID_WIDTH-1:0]          s_clu_cell_id;
  logic [CELLS-1:0]                             s_clu_cell_shared;
  logic [CELLS*`ABD_SEED_ID_WIDTH-1:0]          s_clu_cell_second_id;
  logic [CELLS*`ABD_ENERGY_WIDTH-1:0]           s_clu_cell_second_energy;
  logic [6:0]                                   s_clu_floor;
  logic                                         s_clu_event_end;
  logic [`ABD_SEQ_WIDTH-1:0]                    s_clu_event_seq;
  logic [`ABD_EVENT_E_WIDTH-1:0]                s_clu_dropped_energy;
  logic                                         s_clu_q_cap;
  logic                                         s_sed_valid;
  logic [`ABD_SEQ_WIDTH-1:0]                    s_sed_seq;
  logic [`ABD_SEED_WINDOW-1:0]                  s_sed_seed_valid;
  logic [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] s_sed_seed_pos;
  logic [7:0]                                   s_sed_first_id;
  logic [6:0]                                   s_sed_rows_done;
  logic                                         s_sed_event_end;
  logic [7:0]                                   s_sed_seed_count;
  logic                                         s_sed_seed_cap;
  logic                                         s_sed_window_cap;
  logic                                         m_acc_valid;
  logic [`ABD_SEQ_WIDTH-1:0]                    m_acc_seq;
  logic [`ABD_SEED_ID_WIDTH-1:0]                m_acc_base_id;
  logic [3:0]                                   m_acc_lane_valid;
  logic [4*CSUM_BITS-1:0]                       m_acc_csum;
  logic                                         m_acc_event_end;
  logic [`ABD_SEQ_WIDTH-1:0]                    m_acc_event_seq;
  logic [7:0]                                   m_acc_cluster_count;
  logic [`ABD_EVENT_E_WIDTH-1:0]                m_acc_unclustered;
  logic [`ABD_FLAG_WIDTH-1:0]                   m_acc_event_flags;

  abd_acc u_dut (.*);

  // EXPECTED HAND-OFF
  typedef struct {
    bit                            event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [7:0]                    base_or_count;
    logic [3:0]                    lane_valid;
    int                            close_cycle;
    logic [CSUM_BITS-1:0]          csum[4];
    logic [31:0]                   unclustered;
    logic [`ABD_FLAG_WIDTH-1:0]    flags;
  } transfer_t;

  transfer_t expected[$];
  int cycle;
  int file_start;
  int errors;
  int groups_checked;
  int ends_checked;
  bit checking;

  // Input energy per event, summed here from the driven cells
  longint unsigned input_energy[int];
  longint unsigned cluster_energy[int];
  int ends_after[int];
  int end_cycle[int];
  int handoffs_at_end[int];
  int handoffs;
  int close_latency_min;
  int close_latency_max;
  int end_latency_max;

  task automatic load_expected(string name);
    int file;
    int kind;
    int status;
    transfer_t item;
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    forever begin
      status = $fscanf(file, "%h", kind);
      if (status != 1) break;
      item = '{default: '0};
      item.event_end = kind == 1;
      if (kind == 0) begin
        status = $fscanf(file, "%h %h %h %h", item.seq, item.base_or_count, item.lane_valid, item.close_cycle);
        for (int lane = 0; lane < 4; lane++) status = $fscanf(file, "%h", item.csum[lane]);
      end else begin
        status = $fscanf(file, "%h %h %h %h %h", item.seq, item.base_or_count, item.unclustered,
                         item.flags, item.close_cycle);
      end
      expected.push_back(item);
    end
    $fclose(file);
  endtask

  // DRIVER
  task automatic idle_inputs();
    s_clu_valid = 1'b0;
    s_clu_cell_valid = '0;
    s_clu_event_end = 1'b0;
    s_sed_valid = 1'b0;
    s_sed_event_end = 1'b0;
    s_sed_seed_valid = '0;
  endtask

  task automatic drive_file(string name, int stop_cycle);
    int file;
    int status;
    logic [63:0] field[17];
    logic [`ABD_CELL_WIDTH-1:0] record;
    logic [`ABD_SEED_POS_WIDTH-1:0] value;
    logic [`ABD_TOA_WIDTH-1:0] toa;
    logic shared;
    logic [`ABD_SEED_ID_WIDTH-1:0] second_id;
    logic [`ABD_ENERGY_WIDTH-1:0] second_energy;
    int lines;
    file = $fopen(name, "r");
    if (file == 0) $fatal(1, "cannot open %s", name);
    lines = 0;
    file_start = cycle;
    forever begin
      for (int index = 0; index < 17; index++) status = $fscanf(file, "%h", field[index]);
      if (status != 1 || (stop_cycle >= 0 && lines == stop_cycle)) break;
      s_clu_valid = field[0][0];
      s_clu_seq = field[1][15:0];
      s_clu_cell_valid = field[2][31:0];
      s_clu_cell_clustered = field[3][31:0];
      s_clu_floor = field[4][6:0];
      s_clu_event_end = field[5][0];
      s_clu_event_seq = field[6][15:0];
      s_clu_dropped_energy = field[7][31:0];
      s_clu_q_cap = field[8][0];
      s_sed_valid = field[9][0];
      s_sed_seq = field[10][15:0];
      s_sed_seed_valid = field[11][31:0];
      s_sed_first_id = field[12][7:0];
      s_sed_event_end = field[13][0];
      s_sed_seed_count = field[14][7:0];
      s_sed_seed_cap = field[15][0];
      s_sed_window_cap = field[16][0];
      s_sed_rows_done = 7'($urandom_range(0, 64));
      for (int position = 0; position < CELLS; position++) begin
        status = $fscanf(file, "%h %h %h %h %h %h", record, value, toa, shared, second_id, second_energy);
        s_clu_cell[position*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH] = record;
        s_clu_cell_id[position*7+:7] = value[6:0];
        s_clu_cell_toa[position*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH] = toa;
        s_clu_cell_shared[position] = shared;
        s_clu_cell_second_id[position*7+:7] = second_id;
        s_clu_cell_second_energy[position*`ABD_ENERGY_WIDTH+:`ABD_ENERGY_WIDTH] = second_energy;
        if (s_clu_valid && s_clu_cell_valid[position]) begin
          if (!input_energy.exists(int'(s_clu_seq))) input_energy[int'(s_clu_seq)] = 0;
          input_energy[int'(s_clu_seq)] += longint'(record[`ABD_CELL_ENERGY]);
          // A shared cell's energy is the sum of its two parts
          if (s_clu_cell_clustered[position] && shared)
            input_energy[int'(s_clu_seq)] += longint'(second_energy);
        end
      end
      for (int lane = 0; lane < `ABD_SEED_WINDOW; lane++) begin
        status = $fscanf(file, "%h", value);
        s_sed_seed_pos[lane*`ABD_SEED_POS_WIDTH+:`ABD_SEED_POS_WIDTH] = value;
      end
      if (s_clu_event_end) begin
        if (!input_energy.exists(int'(s_clu_event_seq))) input_energy[int'(s_clu_event_seq)] = 0;
        input_energy[int'(s_clu_event_seq)] += longint'(s_clu_dropped_energy);
        end_cycle[int'(s_clu_event_seq)] = cycle;
        handoffs_at_end[int'(s_clu_event_seq)] = handoffs;
      end
      lines++;
      @(negedge clk);
    end
    $fclose(file);
    idle_inputs();
  endtask

  // MONITOR
  initial begin
    forever begin
      @(posedge clk);
      monitor();
    end
  end

  task automatic monitor();
    if (!rst) cycle++;
    if (!rst && (m_acc_valid || m_acc_event_end)) handoffs++;
    if (!rst && checking && m_acc_valid) begin
      transfer_t item;
      groups_checked++;
      if (expected.size() == 0 || expected[0].event_end) begin
        $display("FAIL unexpected group seq %0d base %0d", m_acc_seq, m_acc_base_id);
        errors++;
      end else begin
        item = expected.pop_front();
        if (m_acc_seq != item.seq || 8'(m_acc_base_id) != item.base_or_count ||
            m_acc_lane_valid != item.lane_valid) begin
          $display("FAIL group seq %0d base %0d lanes %b, expected seq %0d base %0d lanes %b", m_acc_seq,
                   m_acc_base_id, m_acc_lane_valid, item.seq, item.base_or_count, item.lane_valid);
          errors++;
        end
        for (int lane = 0; lane < 4; lane++) begin
          if (item.lane_valid[lane]) begin
            if (m_acc_csum[lane*CSUM_BITS+:CSUM_BITS] !== item.csum[lane]) begin
              $display("FAIL cluster %0d of event %0d: sums %h, expected %h", item.base_or_count + 8'(lane),
                       item.seq, m_acc_csum[lane*CSUM_BITS+:CSUM_BITS], item.csum[lane]);
              errors++;
            end
            if (!cluster_energy.exists(int'(m_acc_seq))) cluster_energy[int'(m_acc_seq)] = 0;
            cluster_energy[int'(m_acc_seq)] += longint'(m_acc_csum[lane*CSUM_BITS+:`ABD_SUM_E_WIDTH]);
          end
        end
        if (cycle - (file_start + item.close_cycle) < close_latency_min)
          close_latency_min = cycle - (file_start + item.close_cycle);
        if (cycle - (file_start + item.close_cycle) > close_latency_max)
          close_latency_max = cycle - (file_start + item.close_cycle);
      end
    end

    if (!rst && checking && m_acc_event_end) begin
      transfer_t item;
      int key;
      int latency;
      ends_checked++;
      key = int'(m_acc_event_seq);
      if (expected.size() == 0 || !expected[0].event_end) begin
        $display("FAIL unexpected event end seq %0d", m_acc_event_seq);
        errors++;
      end else begin
        item = expected.pop_front();
        if (m_acc_event_seq != item.seq || m_acc_cluster_count != item.base_or_count ||
            m_acc_unclustered != item.unclustered || m_acc_event_flags != item.flags) begin
          $display("FAIL event end seq %0d count %0d unclustered %0d flags %h, expected %0d %0d %0d %h",
                   m_acc_event_seq, m_acc_cluster_count, m_acc_unclustered, m_acc_event_flags, item.seq,
                   item.base_or_count, item.unclustered, item.flags);
          errors++;
        end
      end

      // Energy invariant, from the driven cells alone
      if ((cluster_energy.exists(key) ? cluster_energy[key] : 0) + longint'(m_acc_unclustered) !=
          (input_energy.exists(key) ? input_energy[key] : 0)) begin
        $display("FAIL energy invariant of event %0d: clusters %0d unclustered %0d input %0d", key,
                 cluster_energy.exists(key) ? cluster_energy[key] : 0, m_acc_unclustered,
                 input_energy.exists(key) ? input_energy[key] : 0);
        errors++;
      end

      latency = cycle - end_cycle[key] - (handoffs - handoffs_at_end[key]);
      if (latency > end_latency_max) end_latency_max = latency;
      if (latency > END_SLACK) begin
        $display("FAIL event %0d ended %0d cycles after its clu event end beyond its backlog", key, latency);
        errors++;
      end
      cluster_energy.delete(key);
      input_energy.delete(key);
    end
  endtask

  task automatic drain(string name);
    int waited;
    waited = 0;
    while (expected.size() != 0 && waited < WATCHDOG_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (expected.size() != 0) begin
      $display("FAIL %s: %0d transfers missing after the watchdog", name, expected.size());
      errors++;
      expected.delete();
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic reset_unit(int cycles);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
    input_energy.delete();
    cluster_energy.delete();
    end_cycle.delete();
    handoffs_at_end.delete();
  endtask

  string folder;

  task automatic run_case(string name);
    load_expected({folder, "/", name, "_expected.hex"});
    checking = 1'b1;
    drive_file({folder, "/", name, "_stimulus.hex"}, -1);
    drain(name);
    $display("%s: %0d groups and %0d event ends checked so far", name, groups_checked, ends_checked);
  endtask

  string only;

  initial begin
    rst = 1'b1;
    handoffs = 0;
    errors = 0;
    cycle = 0;
    close_latency_min = 1 << 30;
    close_latency_max = 0;
    end_latency_max = 0;
    checking = 1'b0;
    idle_inputs();
    s_clu_seq = '0;
    s_clu_floor = '0;
    s_clu_event_seq = '0;
    s_clu_dropped_energy = '0;
    s_clu_q_cap = 1'b0;
    s_clu_cell = '0;
    s_clu_cell_toa = '0;
    s_clu_cell_clustered = '0;
    s_clu_cell_id = '0;
    s_clu_cell_shared = '0;
    s_clu_cell_second_id = '0;
    s_clu_cell_second_energy = '0;
    s_sed_seq = '0;
    s_sed_seed_pos = '0;
    s_sed_first_id = '0;
    s_sed_rows_done = '0;
    s_sed_seed_count = '0;
    s_sed_seed_cap = 1'b0;
    s_sed_window_cap = 1'b0;
    @(negedge clk);
    reset_unit(4);

    if (!$value$plusargs("only=%s", only)) only = "";
    if (!$value$plusargs("folder=%s", folder)) folder = "build/acc";
    if (only == "" || only == "directed") run_case("directed");
    reset_unit(2);
    if (only == "" || only == "random") run_case("random");

    // Reset in mid-traffic, then traffic from the first cycle after it
    checking = 1'b0;
    reset_unit(2);
    if (only == "" || only == "reset") drive_file({folder, "/directed_stimulus.hex"}, 380);
    reset_unit(3);
    if (only == "" || only == "tight" || only == "reset") run_case("tight");
    reset_unit(2);
    if (only == "" || only == "timed") run_case("timed");
    reset_unit(2);
    if (only == "" || only == "timed") run_case("timed_tight");
    reset_unit(2);
    if (only == "" || only == "split") run_case("split");
    reset_unit(2);
    if (only == "" || only == "split") run_case("split_timed");
    reset_unit(2);
    if (only == "" || only == "late") run_case("late");

    $display("LATENCY closing word at the clu port to m_acc_valid: %0d to %0d cycles", close_latency_min,
             close_latency_max);
    $display("LATENCY clu event end to m_acc_event_end beyond the backlog: at most %0d cycles", end_latency_max);
    if (errors == 0) $display("PASS tb_acc");
    else $display("FAIL tb_acc: %0d errors", errors);
    $finish;
  end

endmodule
