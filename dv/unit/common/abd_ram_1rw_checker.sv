module abd_ram_1rw_checker #(
    parameter int DEPTH = 256,
    parameter int ADDR_WIDTH = 8
) (
    input logic clk,
    input logic enable,
    input logic [ADDR_WIDTH-1:0] address
);

  initial begin
    assert (DEPTH <= 2 ** ADDR_WIDTH)
    else $error("abd_ram_1rw: DEPTH %0d does not fit ADDR_WIDTH %0d", DEPTH, ADDR_WIDTH);
  end

  address_in_range :
  assert property (@(posedge clk) enable |-> 32'(address) < DEPTH);

endmodule

bind abd_ram_1rw abd_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_checker (
    .clk(clk),
    .enable(enable),
    .address(address)
);
