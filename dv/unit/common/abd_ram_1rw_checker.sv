module abd_ram_1rw_checker #(
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    input logic clk,
    input logic driver_reset,
    input logic enable,
    input logic [ADDR_WIDTH-1:0] address
);

  initial begin
    assert (DEPTH <= 2 ** ADDR_WIDTH)
    else $error("abd_ram_1rw: DEPTH %0d does not fit ADDR_WIDTH %0d", DEPTH, ADDR_WIDTH);
  end

  // DRIVER RESET
  // Checks begin on the edge after the first one that sees the driving module's reset, as in
  // abd_ram_1r1w_checker.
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

  address_in_range :
  assert property (@(posedge clk) reset_seen && enable |-> 32'(address) < DEPTH);

endmodule

bind abd_ram_1rw abd_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_checker (
    .clk(clk),
    .driver_reset(u_ram_driver_reset.rst),
    .enable(enable),
    .address(address)
);
