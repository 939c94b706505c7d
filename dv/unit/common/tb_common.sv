module tb_common;

  localparam int WATCHDOG_CYCLES = 100000;
  localparam int SORTS = 4;
  localparam int RAMS = 10;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [SORTS-1:0] sort_done;
  int sort_errors[SORTS];
  int sort_checks[SORTS];
  logic [RAMS-1:0] ram_done;
  int ram_errors[RAMS];
  int ram_checks[RAMS];

  // SORT NETWORKS
  tb_sort_driver #(
      .KEY_WIDTH(16),
      .DATA_WIDTH(16),
      .LEVELS_PER_STAGE(3)
  ) u_sort_wide (
      .clk(clk),
      .done(sort_done[0]),
      .errors(sort_errors[0]),
      .checks(sort_checks[0])
  );

  tb_sort_driver #(
      .KEY_WIDTH(4),
      .DATA_WIDTH(9),
      .LEVELS_PER_STAGE(4)
  ) u_sort_narrow (
      .clk(clk),
      .done(sort_done[1]),
      .errors(sort_errors[1]),
      .checks(sort_checks[1])
  );

  tb_sort_driver #(
      .ENTRIES(2),
      .KEY_WIDTH(1),
      .DATA_WIDTH(39),
      .LEVELS_PER_STAGE(5)
  ) u_sort_pair (
      .clk(clk),
      .done(sort_done[2]),
      .errors(sort_errors[2]),
      .checks(sort_checks[2])
  );

  tb_sort_driver #(
      .ENTRIES(8),
      .KEY_WIDTH(3),
      .DATA_WIDTH(12),
      .LEVELS_PER_STAGE(2)
  ) u_sort_eight (
      .clk(clk),
      .done(sort_done[3]),
      .errors(sort_errors[3]),
      .checks(sort_checks[3])
  );

  // SINGLE-PORT RAMS
  tb_ram_1rw_driver #(
      .WIDTH(24),
      .DEPTH(100),
      .ADDR_WIDTH(7)
  ) u_ram_1rw_flops (
      .clk(clk),
      .done(ram_done[0]),
      .errors(ram_errors[0]),
      .checks(ram_checks[0])
  );

  tb_ram_1rw_driver #(
      .WIDTH(90),
      .DEPTH(256),
      .ADDR_WIDTH(8),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(32),
      .TILES(3)
  ) u_ram_1rw_columns (
      .clk(clk),
      .done(ram_done[1]),
      .errors(ram_errors[1]),
      .checks(ram_checks[1])
  );

  tb_ram_1rw_driver #(
      .WIDTH(40),
      .DEPTH(600),
      .ADDR_WIDTH(10),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64),
      .TILES(5)
  ) u_ram_1rw_rows (
      .clk(clk),
      .done(ram_done[2]),
      .errors(ram_errors[2]),
      .checks(ram_checks[2])
  );

  tb_ram_1rw_driver #(
      .WIDTH(39),
      .DEPTH(2048),
      .ADDR_WIDTH(11),
      .OPERATIONS(8000),
      .MACRO_DEPTH(2048),
      .MACRO_WIDTH(39),
      .TILES(1)
  ) u_ram_1rw_deep (
      .clk(clk),
      .done(ram_done[3]),
      .errors(ram_errors[3]),
      .checks(ram_checks[3])
  );

  tb_ram_1rw_driver #(
      .WIDTH(300),
      .DEPTH(30),
      .ADDR_WIDTH(5),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64),
      .TILES(5)
  ) u_ram_1rw_shallow (
      .clk(clk),
      .done(ram_done[4]),
      .errors(ram_errors[4]),
      .checks(ram_checks[4])
  );

  tb_ram_1rw_driver #(
      .WIDTH(500),
      .DEPTH(256),
      .ADDR_WIDTH(8),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(256),
      .TILES(2)
  ) u_ram_1rw_wide (
      .clk(clk),
      .done(ram_done[5]),
      .errors(ram_errors[5]),
      .checks(ram_checks[5])
  );

  // SIMPLE DUAL-PORT RAMS
  tb_ram_1r1w_driver #(
      .WIDTH(16),
      .DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_ram_1r1w_flops (
      .clk(clk),
      .done(ram_done[6]),
      .errors(ram_errors[6]),
      .checks(ram_checks[6])
  );

  tb_ram_1r1w_driver #(
      .WIDTH(70),
      .DEPTH(200),
      .ADDR_WIDTH(8),
      .MACRO_DEPTH(128),
      .MACRO_WIDTH(64),
      .TILES(4)
  ) u_ram_1r1w_tiled (
      .clk(clk),
      .done(ram_done[7]),
      .errors(ram_errors[7]),
      .checks(ram_checks[7])
  );

  tb_ram_1r1w_driver #(
      .WIDTH(138),
      .DEPTH(32),
      .ADDR_WIDTH(5),
      .MACRO_DEPTH(32),
      .MACRO_WIDTH(46),
      .TILES(3)
  ) u_ram_1r1w_narrow (
      .clk(clk),
      .done(ram_done[8]),
      .errors(ram_errors[8]),
      .checks(ram_checks[8])
  );

  tb_ram_1r1w_driver #(
      .WIDTH(92),
      .DEPTH(64),
      .ADDR_WIDTH(6),
      .MACRO_DEPTH(64),
      .MACRO_WIDTH(64),
      .TILES(2)
  ) u_ram_1r1w_padded (
      .clk(clk),
      .done(ram_done[9]),
      .errors(ram_errors[9]),
      .checks(ram_checks[9])
  );

  // SYNCHRONIZERS
  localparam int SYNC_WIDTH = 5;

  logic sync_rst;
  logic [SYNC_WIDTH-1:0] sync_in;
  logic [SYNC_WIDTH-1:0] sync_out;
  logic reset_in;
  logic reset_out;

  abd_sync_bits #(
      .WIDTH(SYNC_WIDTH)
  ) u_sync_bits (
      .clk(clk),
      .rst(sync_rst),
      .s_bits(sync_in),
      .m_bits(sync_out)
  );

  abd_reset_sync u_reset_sync (
      .clk  (clk),
      .s_rst(reset_in),
      .m_rst(reset_out)
  );

  int   sync_errors;
  int   sync_checks;
  logic sync_done;

  // Outputs after posedge t follow the inputs sampled at t - 1, and reset at t or t - 1 clears
  // the bit synchronizer.
  initial begin
    logic [SYNC_WIDTH-1:0] bits_history[2];
    logic rst_history[2];
    logic reset_history;
    sync_errors = 0;
    sync_checks = 0;
    sync_done = 0;
    sync_rst = 1;
    sync_in = '0;
    reset_in = 1;
    bits_history = '{default: '0};
    rst_history = '{default: 1'b1};
    reset_history = 1;

    for (int step = 0; step < 2000; step++) begin
      @(posedge clk);
      bits_history = '{bits_history[1], sync_in};
      rst_history  = '{rst_history[1], sync_rst};
      @(negedge clk);
      if (step >= 2) begin
        sync_checks++;
        if (sync_out !== (rst_history[0] || rst_history[1] ? '0 : bits_history[0]) ||
            reset_out !== reset_history) begin
          sync_errors++;
          $display("FAIL synchronizers at step %0d: bits 0x%h, reset %b", step, sync_out,
                   reset_out);
        end
      end
      reset_history = reset_in;
      sync_in = SYNC_WIDTH'($urandom);
      sync_rst = $urandom_range(15) == 0;
      reset_in = $urandom_range(7) == 0 ? ~reset_in : reset_in;
    end
    sync_done = 1;
  end

  // RESULT
  initial begin
    int errors;
    int checks;
    wait (&sort_done && &ram_done && sync_done);
    errors = sync_errors;
    for (int index = 0; index < SORTS; index++) begin
      errors += sort_errors[index];
      if (sort_checks[index] < 1000) begin
        errors++;
        $display("FAIL sort driver %0d made only %0d checks", index, sort_checks[index]);
      end
    end
    for (int index = 0; index < RAMS; index++) begin
      errors += ram_errors[index];
      if (ram_checks[index] < 1000) begin
        errors++;
        $display("FAIL RAM driver %0d made only %0d checks", index, ram_checks[index]);
      end
    end
    checks = sync_checks;
    for (int index = 0; index < SORTS; index++) checks += sort_checks[index];
    for (int index = 0; index < RAMS; index++) checks += ram_checks[index];
`ifdef ABD_RAM_MACROS
    $display("tb_common with RAM macros: %0d checks, %0d errors", checks, errors);
`else
    $display("tb_common with behavioural RAMs: %0d checks, %0d errors", checks, errors);
`endif
    if (errors == 0) $display("PASS tb_common");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_common: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
