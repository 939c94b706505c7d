// Readout sink with random backpressure that checks the valid/ready rule.
`include "abd_ctp_defs.vh"
module tb_rdo_sink (
    input  logic        clk,
    input  logic        rst,
    input  int          cycle,
    input  logic [63:0] m_rdo_data,
    input  logic        m_rdo_valid,
    input  logic        m_rdo_last,
    output logic        m_rdo_ready
);

  int ready_percent;
  bit expect_none;  // no readout is modelled yet, so any word is unexpected
  int words;
  int packets;
  int errors;
  logic held_valid;
  logic [64:0] held_word;

  initial begin
    m_rdo_ready = 1'b0;
    ready_percent = 60;
    expect_none = 1'b1;
    words = 0;
    packets = 0;
    errors = 0;
    held_valid = 1'b0;
  end

  // Ready is chosen first, because both halves of the handshake belong to the next rising edge
  initial begin
    forever begin
      @(negedge clk);
      m_rdo_ready = $urandom_range(99) < ready_percent;
      if (!rst && m_rdo_valid) begin
        if (held_valid && held_word != {m_rdo_last, m_rdo_data} && errors++ < 4)
          $display("rdo: cycle %0d word changed before its transfer", cycle);
        if (expect_none && words == 0 && errors++ < 4)
          $display("rdo: cycle %0d readout word 0x%016h where none is expected", cycle,
                   m_rdo_data);
        if (m_rdo_ready) begin
          words++;
          if (m_rdo_last) packets++;
        end
      end else if (!rst && held_valid && errors++ < 4) begin
        $display("rdo: cycle %0d valid dropped before its transfer", cycle);
      end
      held_valid = !rst && m_rdo_valid && !m_rdo_ready;
      held_word = {m_rdo_last, m_rdo_data};
    end
  end

endmodule
