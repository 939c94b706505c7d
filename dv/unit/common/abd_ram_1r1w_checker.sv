module abd_ram_1r1w_checker #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic clk,
    input logic driver_reset,
    input logic write_enable,
    input logic [ADDR_WIDTH-1:0] write_address,
    input logic read_enable,
    input logic [ADDR_WIDTH-1:0] read_address
);

  initial begin
    assert (DEPTH <= 2 ** ADDR_WIDTH)
    else $error("abd_ram_1r1w: DEPTH %0d does not fit ADDR_WIDTH %0d", DEPTH, ADDR_WIDTH);
  end

  // DRIVER RESET
  // The inputs come from registers of the driving module that start random, so checks begin on
  // the edge after the first one that sees its reset. A nonblocking write keeps that first edge
  // unchecked whatever the order of processes.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
    @(posedge clk iff driver_reset);
    reset_seen <= 1'b1;
  end

  // A driver whose reset never came would leave every address unchecked, so the run fails
  final
    if (!reset_seen)
      $display("FAIL %m: no reset of the driving module was seen, so no address was checked");

  write_address_in_range :
  assert property (@(posedge clk) reset_seen && write_enable |-> 32'(write_address) < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) reset_seen && read_enable |-> 32'(read_address) < DEPTH);

endmodule

// The wrapper has no reset, so the reset comes from the abd_ram_driver_reset instance bound into
// the module that drives it, found by an upward name.
bind abd_ram_1r1w abd_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_checker (
    .clk(clk),
    .driver_reset(u_ram_driver_reset.rst),
    .write_enable(write_enable),
    .write_address(write_address),
    .read_enable(read_enable),
    .read_address(read_address)
);
