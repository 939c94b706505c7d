`include "abd_ctp_defs.vh"

module tb_sed_weight;

  localparam int WIDTH = `ABD_SMOOTH_WIDTH;
  localparam int WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam int FRAC_BITS = `ABD_LOG2_FRAC_BITS;
  localparam real ERROR_LIMIT = 0.06;

  logic clk;
  logic [WIDTH-1:0] value;
  wire [WEIGHT_WIDTH-1:0] weight;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  abd_sed_weight u_dut (
      .clk(clk),
      .s_value(value),
      .m_weight(weight)
  );

  // EXPECTED WEIGHT
  // G = 16 msb(A) + round(16 log2(1 + m / 64)), with m the six bits below the leading one
  function automatic int expected_weight(longint a);
    int msb;
    longint index;
    real fraction;
    if (a < 2) return 0;
    msb = $clog2(a + 1) - 1;
    index = ((a << FRAC_BITS) >> msb) % (64'd1 << FRAC_BITS);
    fraction = 16.0 * $ln(1.0 + real'(index) / real'(64'd1 << FRAC_BITS)) / $ln(2.0);
    return 16 * msb + int'($floor(fraction + 0.5));
  endfunction

  // SWEEP
  // The weight of a value comes one cycle after the value
  initial begin
    longint mismatches;
    longint worst_at;
    real worst;
    real error;
    int expected;

    mismatches = 0;
    worst = 0.0;
    worst_at = 0;
    for (longint a = 0; a < (64'd1 << WIDTH); a++) begin
      value <= WIDTH'(a);
      @(posedge clk);
      @(negedge clk);
      expected = expected_weight(a);
      if (int'(weight) != expected) begin
        mismatches++;
        if (mismatches <= 20)
          $display("FAIL tb_sed_weight: A = %0d gives G = %0d, expected %0d", a, weight, expected);
      end
      if (a >= 2) begin
        error = real'(weight) / 16.0 - $ln(real'(a)) / $ln(2.0);
        if (error < 0.0) error = -error;
        if (error > worst) begin
          worst = error;
          worst_at = a;
        end
      end
    end

    $display("tb_sed_weight: %0d values, %0d mismatches", 64'd1 << WIDTH, mismatches);
    $display("WORST G ERROR %.6f at A = %0d", worst, worst_at);
    if (worst > ERROR_LIMIT)
      $display("FAIL tb_sed_weight: worst error %.6f above %.2f", worst, ERROR_LIMIT);
    if (mismatches == 0 && worst <= ERROR_LIMIT) $display("PASS tb_sed_weight");
    $finish;
  end

endmodule
