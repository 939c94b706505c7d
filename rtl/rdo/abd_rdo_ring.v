// Event ring in two single-port banks by row parity, with write queues so that reads never wait.
`include "abd_ctp_defs.vh"

module abd_rdo_ring #(
    parameter WIDTH = 256,
    parameter DEPTH = 16384,
    parameter ADDR_WIDTH = 14,
    parameter QUEUE_DEPTH = 4
) (
    input                   clk,
    input                   rst,
    input                   s_write_valid,
    input  [ADDR_WIDTH-1:0] s_write_addr,
    input  [     WIDTH-1:0] s_write_data,
    input                   s_read_valid,
    input  [ADDR_WIDTH-1:0] s_read_addr,
    output [     WIDTH-1:0] m_read_data
);

  localparam BANK_DEPTH = DEPTH / 2;
  localparam BANK_ADDR_WIDTH = ADDR_WIDTH - 1;
  localparam POINTER_WIDTH = $clog2(QUEUE_DEPTH);
  localparam COUNT_WIDTH = POINTER_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_DEPTH;

  reg              read_bank_reg;
  wire [WIDTH-1:0] bank_read_data                         [0:1];
  wire [      1:0] overflow;  // read by the bound checker

  // A write whose bank is being read waits in that bank's queue. Rows arrive in address order, so
  // the two banks alternate and each queue drains on the cycles its bank is not read.
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [BANK_ADDR_WIDTH-1:0] queue_addr_reg[0:QUEUE_DEPTH-1];
      reg [WIDTH-1:0] queue_data_reg[0:QUEUE_DEPTH-1];
      reg [POINTER_WIDTH-1:0] head_reg;
      reg [POINTER_WIDTH-1:0] tail_reg;
      reg [COUNT_WIDTH-1:0] count_reg;

      wire reading = s_read_valid && s_read_addr[0] == bank;
      wire incoming = s_write_valid && s_write_addr[0] == bank;
      wire drain = count_reg != 0 && !reading;
      wire bypass = incoming && count_reg == 0 && !reading;
      wire push = incoming && !bypass;
      wire writing = drain || bypass;
      wire [BANK_ADDR_WIDTH-1:0] write_addr = drain ? queue_addr_reg[head_reg] :
                                                      s_write_addr[ADDR_WIDTH-1:1];
      wire [WIDTH-1:0] write_data = drain ? queue_data_reg[head_reg] : s_write_data;

      always @(posedge clk) begin
        if (rst) begin
          head_reg  <= {POINTER_WIDTH{1'b0}};
          tail_reg  <= {POINTER_WIDTH{1'b0}};
          count_reg <= {COUNT_WIDTH{1'b0}};
        end else begin
          if (drain) head_reg <= head_reg + 1'b1;
          if (push) tail_reg <= tail_reg + 1'b1;
          count_reg <= count_reg + {{POINTER_WIDTH{1'b0}}, push} - {{POINTER_WIDTH{1'b0}}, drain};
        end
      end

      always @(posedge clk) begin
        if (push) begin
          queue_addr_reg[tail_reg] <= s_write_addr[ADDR_WIDTH-1:1];
          queue_data_reg[tail_reg] <= s_write_data;
        end
      end

      assign overflow[bank] = push && count_reg == QUEUE_FULL && !drain;

      abd_ram_1rw #(
          .WIDTH     (WIDTH),
          .DEPTH     (BANK_DEPTH),
          .ADDR_WIDTH(BANK_ADDR_WIDTH)
      ) u_ram (
          .clk       (clk),
          .enable    (reading || writing),
          .write     (writing),
          .address   (writing ? write_addr : s_read_addr[ADDR_WIDTH-1:1]),
          .write_data(write_data),
          .read_data (bank_read_data[bank])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (s_read_valid) read_bank_reg <= s_read_addr[0];
  end

  assign m_read_data = read_bank_reg ? bank_read_data[1] : bank_read_data[0];

endmodule
