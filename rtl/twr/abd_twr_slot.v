// Tower banks of one partial slot, with the read-modify-write and the drain port.
`include "abd_ctp_defs.vh"

module abd_twr_slot #(
    parameter ROWS = `ABD_TOWER_ROWS
) (
    input                               clk,
    input                               rst,
    // partial of this slot
    input                               s_valid,
    input                               s_half,
    input                               s_high,       // upper bank of the slot
    input  [          $clog2(ROWS)-1:0] s_row,        // tower index above the bank
    input  [  `ABD_TOWER_OUT_WIDTH-1:0] s_energy,
    // drain read and clear
    input                               drain_valid,
    input                               drain_half,
    input  [          $clog2(ROWS)-1:0] drain_row,
    input  [                       1:0] clear_valid,  // one bit per half
    input  [          $clog2(ROWS)-1:0] clear_row,
    output                              m_drop,
    output [2*`ABD_TOWER_SUM_WIDTH-1:0] m_drain_sums  // upper bank above lower bank
);

  localparam SUM_WIDTH = `ABD_TOWER_SUM_WIDTH;
  localparam COUNT_WIDTH = 3;
  localparam ENTRY_WIDTH = COUNT_WIDTH + SUM_WIDTH;
  localparam ROW_WIDTH = $clog2(ROWS);
  localparam [COUNT_WIDTH-1:0] PARTIALS_MAX = `ABD_TOWER_PARTIALS_MAX;

  // UPDATE STAGE
  reg                 update_valid_reg;
  reg                 update_half_reg;
  reg                 update_high_reg;
  reg [ROW_WIDTH-1:0] update_row_reg;
  reg [SUM_WIDTH-1:0] update_energy_reg;

  always @(posedge clk) begin
    if (rst) update_valid_reg <= 1'b0;
    else update_valid_reg <= s_valid;
    update_half_reg   <= s_half;
    update_high_reg   <= s_high;
    update_row_reg    <= s_row;
    update_energy_reg <= {{(SUM_WIDTH - `ABD_TOWER_OUT_WIDTH) {1'b0}}, s_energy};
  end

  // BANKS
  // Bank (half, high) is RAM 2 * half + high
  wire [              3:0] fill_read;
  wire [              3:0] drain_read;
  wire [              3:0] fill_write;
  wire [              3:0] clear_write;
  wire [       4*ROWS-1:0] empty;  // entry reads as zero
  wire [4*ENTRY_WIDTH-1:0] read_data;
  wire [  ENTRY_WIDTH-1:0] update_entry;
  wire                     update_full;

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      localparam HALF = bank >= 2 ? 1'b1 : 1'b0;
      localparam HIGH = bank % 2 == 1 ? 1'b1 : 1'b0;

      assign fill_read[bank] = s_valid && s_half == HALF && s_high == HIGH;
      assign drain_read[bank] = drain_valid && drain_half == HALF;
      assign fill_write[bank] = update_valid_reg && !update_full && update_half_reg == HALF &&
          update_high_reg == HIGH;
      assign clear_write[bank] = clear_valid[HALF];

      // A drained row is marked empty rather than written, so the write port serves the fill
      // alone, and a reset empties the whole store at once.
      reg [ROWS-1:0] empty_reg;

      always @(posedge clk) begin
        if (rst) empty_reg <= {ROWS{1'b1}};
        else begin
          if (fill_write[bank]) empty_reg[update_row_reg] <= 1'b0;
          if (clear_write[bank]) empty_reg[clear_row] <= 1'b1;
        end
      end

      assign empty[ROWS*bank+:ROWS] = empty_reg;

      abd_ram_1r1w #(
          .WIDTH     (ENTRY_WIDTH),
          .DEPTH     (ROWS),
          .ADDR_WIDTH(ROW_WIDTH)
      ) u_ram (
          .clk          (clk),
          .write_enable (fill_write[bank]),
          .write_address(update_row_reg),
          .write_data   (update_entry),
          .read_enable  (fill_read[bank] || drain_read[bank]),
          .read_address (drain_read[bank] ? drain_row : s_row),
          .read_data    (read_data[ENTRY_WIDTH*bank+:ENTRY_WIDTH])
      );
    end
  endgenerate

  // FORWARDING
  // The write of the previous partial lands in the cycle this partial was read, so the RAM
  // returned the entry without it. One register of the last write covers that case.
  reg last_valid_reg;
  reg last_half_reg;
  reg last_high_reg;
  reg [ROW_WIDTH-1:0] last_row_reg;
  reg [ENTRY_WIDTH-1:0] last_entry_reg;

  wire last_match = last_valid_reg && last_half_reg == update_half_reg &&
      last_high_reg == update_high_reg && last_row_reg == update_row_reg;
  wire [ENTRY_WIDTH-1:0] stored_entry =
      read_data[ENTRY_WIDTH*{update_half_reg, update_high_reg}+:ENTRY_WIDTH];
  wire stored_empty = empty[{update_half_reg, update_high_reg, update_row_reg}];
  wire [ENTRY_WIDTH-1:0] old_entry = last_match ? last_entry_reg :
      stored_empty ? {ENTRY_WIDTH{1'b0}} : stored_entry;
  wire [COUNT_WIDTH-1:0] old_count = old_entry[SUM_WIDTH+:COUNT_WIDTH];
  wire [SUM_WIDTH-1:0] old_sum = old_entry[SUM_WIDTH-1:0];

  // ADD
  assign update_full = old_count >= PARTIALS_MAX;
  assign update_entry = {
    old_count + {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1}, old_sum + update_energy_reg
  };
  assign m_drop = update_valid_reg && update_full;

  always @(posedge clk) begin
    if (rst) last_valid_reg <= 1'b0;
    else last_valid_reg <= update_valid_reg && !update_full;
    last_half_reg  <= update_half_reg;
    last_high_reg  <= update_high_reg;
    last_row_reg   <= update_row_reg;
    last_entry_reg <= update_entry;
  end

  // DRAIN DATA
  reg                 drain_half_reg;
  reg [ROW_WIDTH-1:0] drain_row_reg;

  always @(posedge clk) begin
    if (drain_valid) begin
      drain_half_reg <= drain_half;
      drain_row_reg  <= drain_row;
    end
  end

  wire low_empty = empty[{drain_half_reg, 1'b0, drain_row_reg}];
  wire high_empty = empty[{drain_half_reg, 1'b1, drain_row_reg}];
  wire [SUM_WIDTH-1:0] drain_low = low_empty ? {SUM_WIDTH{1'b0}} :
      read_data[ENTRY_WIDTH*{drain_half_reg, 1'b0}+:SUM_WIDTH];
  wire [SUM_WIDTH-1:0] drain_high = high_empty ? {SUM_WIDTH{1'b0}} :
      read_data[ENTRY_WIDTH*{drain_half_reg, 1'b1}+:SUM_WIDTH];

  assign m_drain_sums = {drain_high, drain_low};

endmodule
