module abd_sort_network_checker #(
    parameter int ENTRIES   = 32,
    parameter int KEY_WIDTH = 16
) (
    input logic clk,
    input logic rst,
    input logic [ENTRIES-1:0] m_valid,
    input logic [ENTRIES*KEY_WIDTH-1:0] m_key
);

  // Valid entries come first
  valid_first :
  assert property (@(posedge clk) disable iff (rst) (m_valid & (m_valid + 1'b1)) == '0);

  // Valid keys ascend
  for (genvar position = 0; position < ENTRIES - 1; position++) begin : g_order
    key_order :
    assert property (@(posedge clk) disable iff (rst)
        m_valid[position+1] |->
        m_key[position*KEY_WIDTH+:KEY_WIDTH] <= m_key[(position+1)*KEY_WIDTH+:KEY_WIDTH]);
  end

endmodule

bind abd_sort_network abd_sort_network_checker #(
    .ENTRIES  (ENTRIES),
    .KEY_WIDTH(KEY_WIDTH)
) u_checker (
    .clk(clk),
    .rst(rst),
    .m_valid(m_valid),
    .m_key(m_key)
);
