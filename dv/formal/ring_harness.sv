module ring_harness (
    input logic        clk,
    input logic        rst,
    input logic        write_valid,
    input logic [ 3:0] write_addr,
    input logic [31:0] write_data,
    input logic        read_valid,
    input logic [ 3:0] read_addr,
    input logic [ 3:0] track_pick
);

  // A ring of 16 rows of 32 bits in two banks of eight, with the product's queue of four rows
  localparam int ADDR_WIDTH = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_BOUND = 1;

  // START IN RESET
  logic started_reg = 1'b0;

  always_ff @(posedge clk) started_reg <= 1'b1;

  always_comb begin
    if (!started_reg) assume (rst);
  end

  // WRITERS AND COPY ENGINE
  // Both ring writers write rows in address order, one per cycle at most, and the copy engine
  // reads consecutive rows within a record with idle cycles between records. So neither side
  // touches one bank on two cycles in a row.
  logic last_write_reg;
  logic last_write_bank_reg;
  logic last_read_reg;
  logic last_read_bank_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_write_reg <= 1'b0;
      last_read_reg  <= 1'b0;
    end else begin
      last_write_reg <= write_valid;
      last_read_reg  <= read_valid;
    end
    last_write_bank_reg <= write_addr[0];
    last_read_bank_reg  <= read_addr[0];
  end

  always_comb begin
    if (last_write_reg && write_valid) assume (write_addr[0] != last_write_bank_reg);
    if (last_read_reg && read_valid) assume (read_addr[0] != last_read_bank_reg);
  end

  // DUT
  logic [31:0] read_data;

  abd_rdo_ring #(
      .WIDTH      (32),
      .DEPTH      (2 ** ADDR_WIDTH),
      .ADDR_WIDTH (ADDR_WIDTH),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_ring (
      .clk          (clk),
      .rst          (rst),
      .s_write_valid(write_valid),
      .s_write_addr (write_addr),
      .s_write_data (write_data),
      .s_read_valid (read_valid),
      .s_read_addr  (read_addr),
      .m_read_data  (read_data)
  );

  // TRACKED ROW
  // One row, chosen at reset, keeps its last written value. The copy engine reads only events
  // whose rows were written some cycles earlier, here at least three.
  localparam int BANK_ADDR_WIDTH = ADDR_WIDTH - 1;

  logic [ADDR_WIDTH-1:0] tracked_reg;
  logic                  shadow_valid_reg;
  logic [          31:0] shadow_reg;
  logic [           1:0] since_write_reg;
  logic                  tracked_write;
  logic                  tracked_read;
  logic [           1:0] check_reg;
  logic [          31:0] expected_reg     [2];

  assign tracked_write = write_valid && write_addr == tracked_reg;
  assign tracked_read  = read_valid && read_addr == tracked_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_reg      <= track_pick;
      shadow_valid_reg <= 1'b0;
      since_write_reg  <= 2'd3;
      check_reg        <= 2'b00;
    end else begin
      if (tracked_write) begin
        shadow_valid_reg <= 1'b1;
        shadow_reg       <= write_data;
        since_write_reg  <= 2'd0;
      end else if (since_write_reg != 2'd3) begin
        since_write_reg <= since_write_reg + 2'd1;
      end
      check_reg <= {check_reg[0], tracked_read && shadow_valid_reg};
    end
    expected_reg[0] <= shadow_reg;
    expected_reg[1] <= expected_reg[0];
  end

  always_comb begin
    if (tracked_read) assume (since_write_reg == 2'd3);
    if (tracked_write) assume (since_write_reg == 2'd3);
  end

  // Where the tracked row's latest value sits: the bank's queue head, the pin registers on their
  // way into the macro, or the macro itself
  logic        queue_hit   [2];
  logic        pin_hit     [2];
  logic [31:0] queue_value [2];
  logic [31:0] pin_value   [2];
  logic [31:0] stored_value[2];
  logic        copies_agree[2];

  assign queue_hit[0] = u_ring.g_bank[0].count_reg != '0 &&
      u_ring.g_bank[0].queue_addr_reg[u_ring.g_bank[0].head_reg] == tracked_reg[ADDR_WIDTH-1:1];
  assign queue_hit[1] = u_ring.g_bank[1].count_reg != '0 &&
      u_ring.g_bank[1].queue_addr_reg[u_ring.g_bank[1].head_reg] == tracked_reg[ADDR_WIDTH-1:1];
  assign queue_value[0] = u_ring.g_bank[0].queue_data_reg[u_ring.g_bank[0].head_reg];
  assign queue_value[1] = u_ring.g_bank[1].queue_data_reg[u_ring.g_bank[1].head_reg];
  assign pin_hit[0] = u_ring.g_bank[0].g_part[0].g_column[0].enable_reg &&
      u_ring.g_bank[0].g_part[0].g_column[0].write_reg &&
      u_ring.g_bank[0].g_part[0].g_column[0].address_reg == tracked_reg[ADDR_WIDTH-1:1];
  assign pin_hit[1] = u_ring.g_bank[1].g_part[0].g_column[0].enable_reg &&
      u_ring.g_bank[1].g_part[0].g_column[0].write_reg &&
      u_ring.g_bank[1].g_part[0].g_column[0].address_reg == tracked_reg[ADDR_WIDTH-1:1];
  assign pin_value[0] = u_ring.g_bank[0].g_part[0].g_column[0].write_data_reg;
  assign pin_value[1] = u_ring.g_bank[1].g_part[0].g_column[0].write_data_reg;
  assign stored_value[0] =
      u_ring.g_bank[0].g_part[0].g_column[0].u_ram.g_array.memory[tracked_reg[ADDR_WIDTH-1:1]];
  assign stored_value[1] =
      u_ring.g_bank[1].g_part[0].g_column[0].u_ram.g_array.memory[tracked_reg[ADDR_WIDTH-1:1]];
  assign copies_agree[0] =
      u_ring.g_bank[0].g_write_select[0].head_copy_reg == u_ring.g_bank[0].head_reg &&
      u_ring.g_bank[0].g_write_select[0].queued_copy_reg == (u_ring.g_bank[0].count_reg != '0);
  assign copies_agree[1] =
      u_ring.g_bank[1].g_write_select[0].head_copy_reg == u_ring.g_bank[1].head_reg &&
      u_ring.g_bank[1].g_write_select[0].queued_copy_reg == (u_ring.g_bank[1].count_reg != '0);

  logic tracked_bank;
  logic latest_in_place;

  assign tracked_bank = tracked_reg[0];
  assign latest_in_place = queue_hit[tracked_bank] ? queue_value[tracked_bank] == shadow_reg :
      pin_hit[tracked_bank] ? pin_value[tracked_bank] == shadow_reg :
      stored_value[tracked_bank] == shadow_reg;

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_reg && !rst) begin
      select_copies_agree : assert (copies_agree[0] && copies_agree[1]);
      bank0_pointers_agree :
      assert (u_ring.g_bank[0].tail_reg == u_ring.g_bank[0].head_reg + u_ring.g_bank[0].count_reg[1:0]);
      bank1_pointers_agree :
      assert (u_ring.g_bank[1].tail_reg == u_ring.g_bank[1].head_reg + u_ring.g_bank[1].count_reg[1:0]);
      tracked_row_in_place : assert (!shadow_valid_reg || latest_in_place);
      no_write_lost : assert (!check_reg[1] || read_data == expected_reg[1]);
      cover_tracked_read : cover (check_reg[1]);

      bank0_queue_bound : assert (int'(u_ring.g_bank[0].count_reg) <= QUEUE_BOUND);
      bank1_queue_bound : assert (int'(u_ring.g_bank[1].count_reg) <= QUEUE_BOUND);
      no_queue_overflow : assert (u_ring.overflow == 2'b00);

      cover_bank0_queued : cover (u_ring.g_bank[0].count_reg != '0);
      cover_bank1_queued : cover (u_ring.g_bank[1].count_reg != '0);
    end
  end

endmodule
