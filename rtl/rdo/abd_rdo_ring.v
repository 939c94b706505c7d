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

  localparam RING_ADDR_WIDTH = $clog2(DEPTH);
  localparam BANK_DEPTH = DEPTH / 2;
  localparam BANK_ADDR_WIDTH = RING_ADDR_WIDTH - 1;
  localparam POINTER_WIDTH = $clog2(QUEUE_DEPTH);
  localparam COUNT_WIDTH = POINTER_WIDTH + 1;
  localparam [COUNT_WIDTH-1:0] QUEUE_FULL = QUEUE_DEPTH[COUNT_WIDTH-1:0];

  // SIZE CHECK
  // A ring shorter than its address range wraps at its own depth, which keeps the row order of
  // the writers because the depth is a power of two. The queue pointers wrap in the same way.
  generate
    if (DEPTH < 4 || (DEPTH & (DEPTH - 1)) != 0 || RING_ADDR_WIDTH > ADDR_WIDTH ||
        QUEUE_DEPTH < 2 || (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0)
    begin : g_bad_depth
      abd_rdo_ring_depths_must_be_powers_of_two u_stop ();
    end else if (RING_ADDR_WIDTH < ADDR_WIDTH) begin : g_short
      wire unused_address = ^{
        s_write_addr[ADDR_WIDTH-1:RING_ADDR_WIDTH], s_read_addr[ADDR_WIDTH-1:RING_ADDR_WIDTH]
      };
    end
  endgenerate

  // SLICES
  // Each bank is cut into slices of at most 16 fakeram7_256x256 macros, and every slice has its
  // own pin registers, so no flop drives more than 16 macro pins before placement.
  localparam SLICE_WIDTH = WIDTH < 256 ? WIDTH : 256;
  localparam SLICE_DEPTH = BANK_DEPTH < 4096 ? BANK_DEPTH : 4096;
  localparam SLICE_ADDR_WIDTH = $clog2(SLICE_DEPTH);
  localparam COLUMNS = WIDTH / SLICE_WIDTH;
  localparam PARTS = BANK_DEPTH / SLICE_DEPTH;
  localparam PART_WIDTH = PARTS > 1 ? $clog2(PARTS) : 1;
  localparam SELECT_BITS = 32;  // read data bits per copy of a select register
  localparam SELECTS = WIDTH / SELECT_BITS;

  reg  [SELECTS-1:0] read_bank_reg;
  reg  [SELECTS-1:0] data_bank_reg;
  wire [  WIDTH-1:0] bank_read_data                         [0:1];
  wire [        1:0] overflow;  // read by the bound checker

  // A write whose bank is being read waits in that bank's queue. Rows arrive in address order, so
  // the two banks alternate and each queue drains on the cycles its bank is not read.
  genvar bank;
  genvar column;
  genvar part;
  genvar select;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      reg [BANK_ADDR_WIDTH-1:0] queue_addr_reg[0:QUEUE_DEPTH-1];
      reg [WIDTH-1:0] queue_data_reg[0:QUEUE_DEPTH-1];
      reg [POINTER_WIDTH-1:0] head_reg;
      reg [POINTER_WIDTH-1:0] tail_reg;
      reg [COUNT_WIDTH-1:0] count_reg;

      wire reading = s_read_valid && s_read_addr[0] == bank;
      wire incoming = s_write_valid && s_write_addr[0] == bank;
      wire queued = count_reg != 0;
      wire drain = queued && !reading;
      wire bypass = incoming && !queued && !reading;
      wire push = incoming && !bypass;
      wire writing = drain || bypass;
      wire [COUNT_WIDTH-1:0] count_next = count_reg + {{POINTER_WIDTH{1'b0}}, push} -
          {{POINTER_WIDTH{1'b0}}, drain};
      wire [BANK_ADDR_WIDTH-1:0] write_addr = queued ? queue_addr_reg[head_reg] :
                                                       s_write_addr[RING_ADDR_WIDTH-1:1];
      wire [WIDTH-1:0] write_data;
      wire [BANK_ADDR_WIDTH-1:0] address = writing ? write_addr : s_read_addr[RING_ADDR_WIDTH-1:1];
      wire [PART_WIDTH-1:0] address_part;
      wire [PARTS*WIDTH-1:0] part_read_data;

      always @(posedge clk) begin
        if (rst) begin
          head_reg  <= {POINTER_WIDTH{1'b0}};
          tail_reg  <= {POINTER_WIDTH{1'b0}};
          count_reg <= {COUNT_WIDTH{1'b0}};
        end else begin
          if (drain) head_reg <= head_reg + 1'b1;
          if (push) tail_reg <= tail_reg + 1'b1;
          count_reg <= count_next;
        end
      end

      // Every incoming row is stored at the tail, which only moves on a push. The enables then
      // come from the writer alone, not from the engine's read request.
      always @(posedge clk) begin
        if (incoming) begin
          queue_addr_reg[tail_reg] <= s_write_addr[RING_ADDR_WIDTH-1:1];
          queue_data_reg[tail_reg] <= s_write_data;
        end
      end

      // WRITE DATA
      // The row to write is chosen by the queue state alone, because a read only cancels the
      // write. The head and the queued flag are copied once per 32 bits to bound their fanout.
      for (select = 0; select < SELECTS; select = select + 1) begin : g_write_select
        reg [POINTER_WIDTH-1:0] head_copy_reg;
        reg                     queued_copy_reg;

        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            head_copy_reg   <= {POINTER_WIDTH{1'b0}};
            queued_copy_reg <= 1'b0;
          end else begin
            if (drain) head_copy_reg <= head_copy_reg + 1'b1;
            queued_copy_reg <= count_next != 0;
          end
        end

        assign write_data[SELECT_BITS*select+:SELECT_BITS] = queued_copy_reg ?
            queue_data_reg[head_copy_reg][SELECT_BITS*select+:SELECT_BITS] :
            s_write_data[SELECT_BITS*select+:SELECT_BITS];
      end

      assign overflow[bank] = (push && count_reg == QUEUE_FULL && !drain) || count_reg > QUEUE_FULL;

      if (PARTS > 1) begin : g_parts
        assign address_part = address[BANK_ADDR_WIDTH-1:SLICE_ADDR_WIDTH];
      end else begin : g_one_part
        assign address_part = 1'b0;
      end

      // PIN REGISTERS AND MACROS
      // The access is decided on the request cycle and reaches the macros one cycle later, so read
      // data follow the request by two cycles.
      for (part = 0; part < PARTS; part = part + 1) begin : g_part
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          reg                        enable_reg;
          reg                        write_reg;
          reg [SLICE_ADDR_WIDTH-1:0] address_reg;
          reg [     SLICE_WIDTH-1:0] write_data_reg;

          (* keep *)
          always @(posedge clk) begin
            if (rst) begin
              enable_reg <= 1'b0;
            end else begin
              enable_reg <= (reading || writing) && address_part == part;
            end
          end

          (* keep *)
          always @(posedge clk) begin
            write_reg      <= writing;
            address_reg    <= address[SLICE_ADDR_WIDTH-1:0];
            write_data_reg <= write_data[SLICE_WIDTH*column+:SLICE_WIDTH];
          end

          abd_ram_1rw #(
              .WIDTH     (SLICE_WIDTH),
              .DEPTH     (SLICE_DEPTH),
              .ADDR_WIDTH(SLICE_ADDR_WIDTH)
          ) u_ram (
              .clk       (clk),
              .enable    (enable_reg),
              .write     (write_reg),
              .address   (address_reg),
              .write_data(write_data_reg),
              .read_data (part_read_data[WIDTH*part+SLICE_WIDTH*column+:SLICE_WIDTH])
          );
        end
      end

      if (PARTS > 1) begin : g_part_select
        reg [PART_WIDTH-1:0] read_part_reg;

        always @(posedge clk) begin
          if (reading) read_part_reg <= address_part;
        end

        for (select = 0; select < SELECTS; select = select + 1) begin : g_select
          reg [PART_WIDTH-1:0] data_part_reg;

          (* keep *)
          always @(posedge clk) data_part_reg <= read_part_reg;

          assign bank_read_data[bank][SELECT_BITS*select+:SELECT_BITS] =
              part_read_data[WIDTH*data_part_reg+SELECT_BITS*select+:SELECT_BITS];
        end
      end else begin : g_part_only
        assign bank_read_data[bank] = part_read_data;
      end
    end

    // READ BANK
    for (select = 0; select < SELECTS; select = select + 1) begin : g_select
      (* keep *)
      always @(posedge clk) begin
        if (s_read_valid) read_bank_reg[select] <= s_read_addr[0];
        data_bank_reg[select] <= read_bank_reg[select];
      end

      assign m_read_data[SELECT_BITS*select+:SELECT_BITS] = data_bank_reg[select] ?
          bank_read_data[1][SELECT_BITS*select+:SELECT_BITS] :
          bank_read_data[0][SELECT_BITS*select+:SELECT_BITS];
    end
  endgenerate

endmodule
