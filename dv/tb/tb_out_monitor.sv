// Captures every output frame word with the cycle on which it is presented.
`include "abd_ctp_defs.vh"
module tb_out_monitor
  import tb_ctp_pkg::*;
(
    input logic                      clk,
    input logic                      rst_sampled,  // rst at the last rising edge
    input int                        cycle,
    input logic [`ABD_OUT_WIDTH-1:0] m_out_data,
    input logic                      m_out_valid,
    input logic                      m_out_sof
);

  word_t captured[$];
  int idle_errors;

  int dump_file;
  string dump_name;

  // +out_dump=FILE writes the observed words in the format of the expected file
  initial begin
    idle_errors = 0;
    dump_file = 0;
    if ($value$plusargs("out_dump=%s", dump_name)) dump_file = $fopen(dump_name, "w");
  end

  // Sampled on the falling edge, so a word belongs to the rising edge that follows
  initial begin
    forever begin
      @(negedge clk);
      if (m_out_valid) begin
        captured.push_back('{cycle, m_out_sof, m_out_data});
        if (dump_file != 0) $fdisplay(dump_file, "%08h %0d %064h", cycle, m_out_sof, m_out_data);
      end else if (!rst_sampled && m_out_data != '0 && idle_errors++ < 4) begin
        $display("out: cycle %0d carries data 0x%064h without m_out_valid", cycle, m_out_data);
      end
    end
  end

endmodule
