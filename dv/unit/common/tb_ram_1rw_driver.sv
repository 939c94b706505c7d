module tb_ram_1rw_driver #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = 8,
    parameter int OPERATIONS = 6000,
    parameter int MACRO_DEPTH = 0,  // expected macro, 0 for flops
    parameter int MACRO_WIDTH = 0,
    parameter int TILES = 0
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic enable;
  logic write;
  logic [ADDR_WIDTH-1:0] address;
  logic [WIDTH-1:0] write_data;
  logic [WIDTH-1:0] read_data;

  abd_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk(clk),
      .enable(enable),
      .write(write),
      .address(address),
      .write_data(write_data),
      .read_data(read_data)
  );

  // The initial block below drives the RAM from time zero, so its checker may start at once
  abd_ram_driver_reset u_ram_driver_reset (.rst(1'b1));

  // MAPPING
`ifdef ABD_RAM_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  if (MACROS && MACRO_DEPTH > 0) begin : g_macro_check
    initial begin
      if (u_ram.g_macro.MACRO_DEPTH != MACRO_DEPTH || u_ram.g_macro.MACRO_WIDTH != MACRO_WIDTH ||
          u_ram.g_macro.TILES != TILES) begin
        $display(
            "FAIL abd_ram_1rw %0dx%0d: mapped to %0d tiles of %0dx%0d, expected %0d of %0dx%0d",
            DEPTH, WIDTH, u_ram.g_macro.TILES, u_ram.g_macro.MACRO_DEPTH,
            u_ram.g_macro.MACRO_WIDTH, TILES, MACRO_DEPTH, MACRO_WIDTH);
        $stop;
      end
    end
  end

  // REFERENCE ARRAY
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int part = 0; part < (WIDTH + 31) / 32; part++) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  initial begin
    int hot_address;
    done = 0;
    errors = 0;
    checks = 0;
    enable = 0;
    write = 0;
    address = '0;
    write_data = '0;
    expected_known = 0;
    hot_address = $urandom_range(DEPTH - 1);

    @(negedge clk);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);

      // CHECK LAST ACCESS
      if (expected_known) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          $display("FAIL abd_ram_1rw %0dx%0d: read 0x%h, expected 0x%h at operation %0d", DEPTH,
                   WIDTH, read_data, expected, operation);
        end
      end

      // NEXT ACCESS
      if (operation % 500 == 0) hot_address = $urandom_range(DEPTH - 1);
      enable = $urandom_range(9) < 8;
      write = $urandom_range(1) == 1;
      address = ADDR_WIDTH'($urandom_range(3) == 0 ? hot_address : $urandom_range(DEPTH - 1));
      write_data = random_word();
      if (operation < DEPTH) begin
        enable  = 1;
        write   = 1;
        address = ADDR_WIDTH'(operation);
      end

      // Enabled accesses return the old word, and idle cycles hold the output.
      if (enable) begin
        expected = model[address];
        expected_known = written[address];
        if (write) begin
          model[address]   = write_data;
          written[address] = 1;
        end
      end
    end

    enable = 0;
    done   = 1;
  end

endmodule
