module tb_ram_1r1w_driver #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6,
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

  logic write_enable;
  logic [ADDR_WIDTH-1:0] write_address;
  logic [WIDTH-1:0] write_data;
  logic read_enable;
  logic [ADDR_WIDTH-1:0] read_address;
  logic [WIDTH-1:0] read_data;

  abd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_address),
      .write_data(write_data),
      .read_enable(read_enable),
      .read_address(read_address),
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
            "FAIL abd_ram_1r1w %0dx%0d: mapped to %0d tiles of %0dx%0d, expected %0d of %0dx%0d",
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
    int collisions;
    done = 0;
    errors = 0;
    checks = 0;
    collisions = 0;
    write_enable = 0;
    read_enable = 0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    expected_known = 0;

    @(negedge clk);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);

      // CHECK LAST READ
      if (expected_known) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          $display("FAIL abd_ram_1r1w %0dx%0d: read 0x%h, expected 0x%h at operation %0d", DEPTH,
                   WIDTH, read_data, expected, operation);
        end
      end

      // NEXT ACCESS
      write_enable  = $urandom_range(9) < 7;
      read_enable   = $urandom_range(9) < 7;
      write_address = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      read_address  = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      if ($urandom_range(3) == 0) read_address = write_address;
      write_data = random_word();
      if (operation < DEPTH) begin
        write_enable  = 1;
        write_address = ADDR_WIDTH'(operation);
      end

      // A read of the address being written returns the old word.
      if (read_enable) begin
        expected = model[read_address];
        expected_known = written[read_address];
        if (write_enable && read_address == write_address && written[read_address]) collisions++;
      end
      if (write_enable) begin
        model[write_address]   = write_data;
        written[write_address] = 1;
      end
    end

    if (collisions < OPERATIONS / 20) begin
      errors++;
      $display("FAIL abd_ram_1r1w %0dx%0d: only %0d reads during a write", DEPTH, WIDTH,
               collisions);
    end
    write_enable = 0;
    read_enable = 0;
    done = 1;
  end

endmodule
