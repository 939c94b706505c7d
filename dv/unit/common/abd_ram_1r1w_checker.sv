module abd_ram_1r1w_checker #(
    parameter int DEPTH = 64,
    parameter int ADDR_WIDTH = 6
) (
    input logic clk,
    input logic write_enable,
    input logic [ADDR_WIDTH-1:0] write_address,
    input logic read_enable,
    input logic [ADDR_WIDTH-1:0] read_address
);

  initial begin
    assert (DEPTH <= 2 ** ADDR_WIDTH)
    else $error("abd_ram_1r1w: DEPTH %0d does not fit ADDR_WIDTH %0d", DEPTH, ADDR_WIDTH);
  end

  write_address_in_range :
  assert property (@(posedge clk) write_enable |-> 32'(write_address) < DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) read_enable |-> 32'(read_address) < DEPTH);

endmodule

bind abd_ram_1r1w abd_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_checker (
    .clk(clk),
    .write_enable(write_enable),
    .write_address(write_address),
    .read_enable(read_enable),
    .read_address(read_address)
);
