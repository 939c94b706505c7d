// Transition gap of the first slot after a commit, recomputed continuously from both banks.
`include "abd_ctp_defs.vh"

module abd_tfc_gap (
    input  wire                          clk,
    input  wire [      `ABD_P_WIDTH-1:0] p_old,
    input  wire [`ABD_LATENCY_WIDTH-1:0] latency_old,
    input  wire [  `ABD_BUNCH_WIDTH-1:0] orbit_length_old,
    input  wire [    `ABD_BUNCH_WIDTH:0] orbit_end,         // bunch at which the last slot ends
    input  wire [      `ABD_P_WIDTH-1:0] p_new,
    input  wire [`ABD_LATENCY_WIDTH-1:0] latency_new,
    output wire [                   5:0] gap
);

  // CROSSING AND LATENCY DIFFERENCES
  // The orbit end is final once the last slot of the orbit has started, at least 54 cycles before
  // the boundary, and the gap is only sampled at the boundary.
  reg signed [14:0] crossings_reg;
  reg signed [ 8:0] latency_reg;

  always @(posedge clk) begin
    crossings_reg <= $signed(
        {10'd0, p_old}
    ) + $signed(
        {2'b00, orbit_end}
    ) - $signed(
        {3'b000, orbit_length_old}
    ) - $signed(
        {10'd0, p_new}
    );
    latency_reg <= $signed({2'b00, latency_old}) - $signed({2'b00, latency_new});
  end

  // CYCLES TO RECOVER
  reg signed [18:0] shortfall_reg;

  always @(posedge clk) begin
    shortfall_reg <= ($signed({{4{crossings_reg[14]}}, crossings_reg}) <<< 3) + $signed(
        {{4{crossings_reg[14]}}, crossings_reg}) + $signed({{10{latency_reg[8]}}, latency_reg});
  end

  // WHOLE CROSSINGS, ROUNDED UP
  // The shortfall is at most 297 cycles, and floor(x / 9) equals (x * 57) >> 9 for x below 512.
  reg short_reg;
  reg [8:0] rounded_reg;
  reg [5:0] gap_reg;
  wire [14:0] scaled = ({6'd0, rounded_reg} << 6) - ({6'd0, rounded_reg} << 3)
      + {6'd0, rounded_reg};

  always @(posedge clk) begin
    short_reg   <= shortfall_reg > 19'sd0;
    rounded_reg <= shortfall_reg[8:0] + 9'd8;
    gap_reg     <= short_reg ? scaled[14:9] : 6'd0;
  end

  assign gap = gap_reg;

endmodule
