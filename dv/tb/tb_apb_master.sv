// APB master on pclk with random idle gaps, cut short by its own reset.
`include "abd_ctp_defs.vh"
module tb_apb_master #(
    parameter int TIMEOUT_CYCLES = 4000
) (
    input  logic        pclk,
    input  logic        presetn,
    output logic        s_apb_psel,
    output logic        s_apb_penable,
    output logic        s_apb_pwrite,
    output logic [15:0] s_apb_paddr,
    output logic [31:0] s_apb_pwdata,
    input  logic [31:0] s_apb_prdata,
    input  logic        s_apb_pready,
    input  logic        s_apb_pslverr
);

  int gap_max;
  int accesses;
  int errors;
  bit cut;  // the last access was ended by presetn
  bit waited_reset;  // the last access waited for the end of an APB reset
  realtime setup_time;  // rising edge of pclk that ended the setup phase of the last access
  realtime ready_time;  // rising edge of pclk that took PREADY of the last access

  // BUS DRIVE
  // The tasks set these with blocking assignments just after a rising edge, and the bus follows on
  // the falling edge, so the slave samples them on the next rising edge. The end of an access and
  // the setup of the next one often fall in the same time step, and Verilator 5.052 applied two
  // nonblocking assignments to the bus in that step out of order, which lost the setup phase.
  logic        select;
  logic        enable;
  logic        write_bit;
  logic [15:0] address;
  logic [31:0] write_data;

  initial begin
    select = 1'b0;
    enable = 1'b0;
    write_bit = 1'b0;
    address = '0;
    write_data = '0;
    gap_max = 3;
    accesses = 0;
    errors = 0;
    cut = 1'b0;
    waited_reset = 1'b0;
    setup_time = 0.0;
    ready_time = 0.0;
  end

  always @(negedge pclk) begin
    s_apb_psel <= select;
    s_apb_penable <= enable;
    s_apb_pwrite <= write_bit;
    s_apb_paddr <= address;
    s_apb_pwdata <= write_data;
  end

  task automatic gap();
    repeat ($urandom_range(gap_max)) @(posedge pclk);
  endtask

  task automatic access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output bit slverr, output bit ok);
    int waited;
    ok = 1'b0;
    cut = 1'b0;
    rdata = 'x;
    slverr = 1'b0;
    // An access waiting for the end of an APB reset starts on the edge that ends it
    waited_reset = !presetn;
    if (!presetn) @(posedge presetn);

    // SETUP
    select = 1'b1;
    enable = 1'b0;
    write_bit = write;
    address = addr;
    write_data = write ? wdata : 32'($urandom);
    @(posedge pclk);
    setup_time = $realtime;

    // ACCESS
    enable = 1'b1;
    waited = 0;
    forever begin
      @(posedge pclk);
      if (!presetn) begin
        cut = 1'b1;
        break;
      end
      if (s_apb_pready) begin
        ready_time = $realtime;
        rdata = s_apb_prdata;
        slverr = s_apb_pslverr;
        ok = 1'b1;
        break;
      end
      if (++waited == TIMEOUT_CYCLES) begin
        $display("FAIL apb: no PREADY within %0d cycles at address 0x%04h", TIMEOUT_CYCLES,
                 addr);
        errors++;
        break;
      end
    end
    select = 1'b0;
    enable = 1'b0;
    accesses++;
    gap();
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, input bit expect_error,
                       output bit ok);
    logic [31:0] unused_rdata;
    bit slverr;
    access(1'b1, addr, data, unused_rdata, slverr, ok);
    if (ok && slverr != expect_error) begin
      $display("apb: write 0x%08h to 0x%04h completed with PSLVERR %0d, expected %0d", data, addr,
               slverr, expect_error);
      errors++;
    end
  endtask

  task automatic write_status(input logic [15:0] addr, input logic [31:0] data, output bit slverr,
                              output bit ok);
    logic [31:0] unused_rdata;
    access(1'b1, addr, data, unused_rdata, slverr, ok);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit slverr,
                      output bit ok);
    access(1'b0, addr, '0, data, slverr, ok);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] data,
                             input logic [31:0] mask, input bit expect_error, output bit ok);
    logic [31:0] rdata;
    bit slverr;
    read(addr, rdata, slverr, ok);
    if (!ok) return;
    if (slverr != expect_error) begin
      $display("apb: read of 0x%04h completed with PSLVERR %0d, expected %0d", addr, slverr,
               expect_error);
      errors++;
    end else if (!expect_error && (rdata & mask) !== (data & mask)) begin
      $display("apb: read of 0x%04h returned 0x%08h, expected 0x%08h under mask 0x%08h", addr,
               rdata, data, mask);
      errors++;
    end
  endtask

  // Poll until the masked read data match, for status bits that settle in their own time
  task automatic wait_read(input logic [15:0] addr, input logic [31:0] data,
                           input logic [31:0] mask, input int tries, output bit ok);
    logic [31:0] rdata;
    bit slverr;
    for (int attempt = 0; attempt < tries; attempt++) begin
      read(addr, rdata, slverr, ok);
      if (ok && !slverr && (rdata & mask) == (data & mask)) return;
    end
    $display("apb: 0x%04h did not reach 0x%08h under mask 0x%08h in %0d reads (last 0x%08h)", addr,
             data, mask, tries, rdata);
    errors++;
    ok = 1'b0;
  endtask

endmodule
