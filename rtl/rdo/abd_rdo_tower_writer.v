// Tower writer: stores the tower rows of each event and times their sparse scan.
`include "abd_ctp_defs.vh"

module abd_rdo_tower_writer (
    input                                      clk,
    input                                      rst,
    input                                      s_twr_valid,
    input      [           `ABD_SEQ_WIDTH-1:0] s_twr_seq,
    input      [     `ABD_TOWER_ROW_WIDTH-1:0] s_twr_row,
    input      [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] s_twr_sums,
    input      [ `ABD_TOWER_NONZERO_WIDTH-1:0] s_twr_nonzero,
    input                                      s_twr_saturated,
    output reg                                 m_ring_valid,
    output     [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] m_ring_addr,
    output     [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] m_ring_data,
    output reg                                 m_event_valid,
    output reg [                          2:0] m_event_stage,
    output reg [ `ABD_TOWER_NONZERO_WIDTH-1:0] m_event_nonzero,
    output reg                                 m_event_saturated,
    output reg [ `ABD_RDO_COPY_TIME_WIDTH-1:0] m_event_scan
);

  localparam ROW_WIDTH = `ABD_TOWER_ROW_WIDTH;
  localparam SUM_WIDTH = `ABD_TOWER_OUT_WIDTH;
  localparam TOWERS = `ABD_TOWER_ROW_TOWERS;
  localparam GROUP = 16;  // towers the copy engine scans per cycle
  localparam GROUPS = TOWERS / GROUP;
  localparam SCAN_WIDTH = `ABD_RDO_COPY_TIME_WIDTH;
  localparam NONZERO_WIDTH = `ABD_TOWER_NONZERO_WIDTH;
  localparam [ROW_WIDTH-1:0] LAST_ROW = {ROW_WIDTH{1'b1}};

  // INPUT REGISTER AND RING WRITE
  reg [                         7:0] slot_reg;
  reg [               ROW_WIDTH-1:0] row_reg;
  reg [`ABD_RDO_TOWER_ROW_WIDTH-1:0] sums_reg;
  reg [           NONZERO_WIDTH-1:0] nonzero_reg;
  reg                                saturated_reg;

  always @(posedge clk) begin
    if (rst) m_ring_valid <= 1'b0;
    else m_ring_valid <= s_twr_valid;
  end

  always @(posedge clk) begin
    if (s_twr_valid) begin
      slot_reg      <= s_twr_seq[7:0];
      row_reg       <= s_twr_row;
      sums_reg      <= s_twr_sums;
      nonzero_reg   <= s_twr_nonzero;
      saturated_reg <= s_twr_saturated;
    end
  end

  assign m_ring_addr = {slot_reg, row_reg};
  assign m_ring_data = sums_reg;

  // GROUP COUNTS
  reg [4:0] group_count[0:GROUPS-1];
  integer count_group;
  integer tower;

  always @* begin
    for (count_group = 0; count_group < GROUPS; count_group = count_group + 1) begin
      group_count[count_group] = 5'd0;
      for (tower = 0; tower < GROUP; tower = tower + 1) begin
        group_count[count_group] = group_count[count_group] +
            {4'd0, |sums_reg[(count_group*GROUP+tower)*SUM_WIDTH+:SUM_WIDTH]};
      end
    end
  end

  reg                     count_valid_reg;
  reg [              4:0] count_reg           [0:GROUPS-1];
  reg                     count_first_reg;
  reg                     count_last_reg;
  reg [              2:0] count_stage_reg;
  reg [NONZERO_WIDTH-1:0] count_nonzero_reg;
  reg                     count_saturated_reg;

  always @(posedge clk) begin
    if (rst) count_valid_reg <= 1'b0;
    else count_valid_reg <= m_ring_valid;
  end

  integer store_group;

  always @(posedge clk) begin
    if (m_ring_valid) begin
      for (store_group = 0; store_group < GROUPS; store_group = store_group + 1)
      count_reg[store_group] <= group_count[store_group];
      count_first_reg     <= row_reg == {ROW_WIDTH{1'b0}};
      count_last_reg      <= row_reg == LAST_ROW;
      count_stage_reg     <= slot_reg[2:0];
      count_nonzero_reg   <= nonzero_reg;
      count_saturated_reg <= saturated_reg;
    end
  end

  // SCAN TIME
  // Each group writes its pairs of entries and passes an odd entry on to the next group. The last
  // group of the event also writes its odd entry. A group takes a cycle per four words, at least
  // one, so only the last group can take three (a carried entry and 16 non-zero towers).
  reg                      carry_reg;
  reg     [SCAN_WIDTH-1:0] scan_reg;
  reg                      carry;
  reg     [           5:0] entries;
  reg     [           4:0] words;
  reg     [           3:0] row_cycles;
  integer                  scan_group;

  always @* begin
    carry      = count_first_reg ? 1'b0 : carry_reg;
    row_cycles = 4'd0;
    for (scan_group = 0; scan_group < GROUPS; scan_group = scan_group + 1) begin
      entries = {1'b0, count_reg[scan_group]} + {5'd0, carry};
      if (count_last_reg && scan_group == GROUPS - 1) begin
        words = entries[5:1] + {4'd0, entries[0]};
        carry = 1'b0;
      end else begin
        words = entries[5:1];
        carry = entries[0];
      end
      row_cycles = row_cycles + (words > 5'd8 ? 4'd3 : words > 5'd4 ? 4'd2 : 4'd1);
    end
  end

  wire [SCAN_WIDTH-1:0] scan_total = (count_first_reg ? {SCAN_WIDTH{1'b0}} : scan_reg) +
      {{(SCAN_WIDTH - 4) {1'b0}}, row_cycles};

  always @(posedge clk) begin
    if (rst) begin
      carry_reg     <= 1'b0;
      scan_reg      <= {SCAN_WIDTH{1'b0}};
      m_event_valid <= 1'b0;
    end else begin
      if (count_valid_reg) begin
        carry_reg <= carry;
        scan_reg  <= scan_total;
      end
      m_event_valid <= count_valid_reg && count_last_reg;
    end
  end

  always @(posedge clk) begin
    if (count_valid_reg && count_last_reg) begin
      m_event_stage     <= count_stage_reg;
      m_event_nonzero   <= count_nonzero_reg;
      m_event_saturated <= count_saturated_reg;
      m_event_scan      <= scan_total;
    end
  end

endmodule
