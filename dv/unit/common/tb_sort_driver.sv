module tb_sort_driver #(
    parameter int ENTRIES = 32,
    parameter int KEY_WIDTH = 16,
    parameter int DATA_WIDTH = 16,
    parameter int LEVELS_PER_STAGE = 3,
    parameter int SETS = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ORDER = $clog2(ENTRIES);
  localparam int LEVELS = ORDER * (ORDER + 1) / 2;
  localparam int LATENCY = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int HISTORY = 64;
  localparam int ENTRY_WIDTH = 1 + KEY_WIDTH + DATA_WIDTH;

  typedef logic [ENTRY_WIDTH-1:0] entry_t;  // {invalid, key, data}

  logic rst;
  logic [ENTRIES-1:0] s_valid;
  logic [ENTRIES*KEY_WIDTH-1:0] s_key;
  logic [ENTRIES*DATA_WIDTH-1:0] s_data;
  logic [ENTRIES-1:0] m_valid;
  logic [ENTRIES*KEY_WIDTH-1:0] m_key;
  logic [ENTRIES*DATA_WIDTH-1:0] m_data;

  abd_sort_network #(
      .ENTRIES(ENTRIES),
      .KEY_WIDTH(KEY_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .LEVELS_PER_STAGE(LEVELS_PER_STAGE)
  ) u_sort (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_key(s_key),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_key(m_key),
      .m_data(m_data)
  );

  // SAMPLED INPUTS
  entry_t input_history[HISTORY][ENTRIES];
  bit reset_history[HISTORY];
  int cycle;

  always @(posedge clk) begin
    for (int position = 0; position < ENTRIES; position++) begin
      input_history[cycle%HISTORY][position] <= {
        ~s_valid[position],
        s_key[position*KEY_WIDTH+:KEY_WIDTH],
        s_data[position*DATA_WIDTH+:DATA_WIDTH]
      };
    end
    reset_history[cycle%HISTORY] <= rst;
    cycle <= cycle + 1;
  end

  // OUTPUT CHECK
  // After posedge t the outputs hold the set sampled at t - LATENCY + 1, cleared if reset was
  // sampled in any of its LATENCY cycles in the pipeline.
  task automatic check_output();
    entry_t expected[$];
    entry_t actual[$];
    entry_t actual_sorted[$];
    bit cleared;
    int first;

    first = cycle - LATENCY;
    if (first < 1) return;
    cleared = 0;
    for (int offset = 0; offset < LATENCY; offset++)
      cleared |= reset_history[(first+offset)%HISTORY];
    checks++;

    if (cleared) begin
      if (m_valid !== '0) begin
        errors++;
        $display("FAIL abd_sort_network %0d/%0d/%0d/%0d: m_valid 0x%h after reset", ENTRIES,
                 KEY_WIDTH, DATA_WIDTH, LEVELS_PER_STAGE, m_valid);
      end
      return;
    end

    for (int position = 0; position < ENTRIES; position++) begin
      expected.push_back(input_history[first%HISTORY][position]);
      actual.push_back({
                       ~m_valid[position],
                       m_key[position*KEY_WIDTH+:KEY_WIDTH],
                       m_data[position*DATA_WIDTH+:DATA_WIDTH]
                       });
    end
    expected.sort();
    actual_sorted = actual;
    actual_sorted.sort();

    // Ranks in reference order, and the same entries overall
    for (int position = 0; position < ENTRIES; position++) begin
      if (actual[position][ENTRY_WIDTH-1:DATA_WIDTH] !== expected[position][ENTRY_WIDTH-1:DATA_WIDTH] ||
          actual_sorted[position] !== expected[position]) begin
        errors++;
        $display(
            "FAIL abd_sort_network %0d/%0d/%0d/%0d: set of cycle %0d, position %0d is 0x%h, expected 0x%h",
            ENTRIES, KEY_WIDTH, DATA_WIDTH, LEVELS_PER_STAGE, first, position, actual[position],
            expected[position]);
        break;
      end
    end
  endtask

  // STIMULUS
  task automatic drive_set();
    int density;
    int key_range;
    density   = $urandom_range(5);
    key_range = $urandom_range(2) == 0 ? 3 : (1 << KEY_WIDTH) - 1;
    for (int position = 0; position < ENTRIES; position++) begin
      case (density)
        0: s_valid[position] = 1'b0;
        1, 2: s_valid[position] = 1'b1;
        default: s_valid[position] = $urandom_range(density) > 2;
      endcase
      s_key[position*KEY_WIDTH+:KEY_WIDTH] = KEY_WIDTH'($urandom_range(key_range));
      s_data[position*DATA_WIDTH+:DATA_WIDTH] = DATA_WIDTH'($urandom);
    end
  endtask

  initial begin
    done = 0;
    errors = 0;
    checks = 0;
    cycle = 0;
    rst = 1;
    s_valid = '0;
    s_key = '0;
    s_data = '0;

    if (u_sort.LATENCY != LATENCY) begin
      errors++;
      $display("FAIL abd_sort_network: LATENCY is %0d, expected %0d", u_sort.LATENCY, LATENCY);
    end

    repeat (3) @(negedge clk);
    rst = 0;
    for (int set = 0; set < SETS + LATENCY; set++) begin
      check_output();
      drive_set();

      // Reset in mid-traffic, with traffic on the first cycle after it
      if (set == SETS / 3 || set == 2 * SETS / 3) rst = 1;
      else if (set == SETS / 3 + 2 || set == 2 * SETS / 3 + LATENCY + 1) rst = 0;
      @(negedge clk);
    end

    done = 1;
  end

endmodule
