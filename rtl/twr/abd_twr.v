// Tower sums: partials into ping-pong banks, drained to the readout a row per cycle.
`include "abd_ctp_defs.vh"

module abd_twr #(
    parameter SLOTS = `ABD_RECORDS_PER_CYCLE,  // partial slots, two banks each
    parameter ROWS  = `ABD_TOWER_ROWS
) (
    input                                         clk,
    input                                         rst,
    // unpacked words and tower slots
    input                                         s_unp_valid,
    input                                         s_unp_first,
    input                                         s_unp_last,
    input      [              `ABD_SEQ_WIDTH-1:0] s_unp_seq,
    input      [                       SLOTS-1:0] s_unp_tower_valid,
    input      [  SLOTS*$clog2(2*SLOTS*ROWS)-1:0] s_unp_tower_index,
    input      [  SLOTS*`ABD_TOWER_OUT_WIDTH-1:0] s_unp_tower_energy,
    // statistics
    input                                         cfg_valid,
    input                                         cfg_write,
    input      [         `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input                                         stat_clear,
    output reg [         `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                    cfg_hit,
    // tower rows
    output reg                                    m_twr_valid,
    output reg [              `ABD_SEQ_WIDTH-1:0] m_twr_seq,
    output reg [                $clog2(ROWS)-1:0] m_twr_row,
    output reg [2*SLOTS*`ABD_TOWER_OUT_WIDTH-1:0] m_twr_sums,
    output reg [    `ABD_TOWER_NONZERO_WIDTH-1:0] m_twr_nonzero,
    output reg                                    m_twr_saturated,
    // event flag
    output reg                                    m_twr_event_valid,
    output reg [              `ABD_SEQ_WIDTH-1:0] m_twr_event_seq,
    output reg [             `ABD_FLAG_WIDTH-1:0] m_twr_event_flags
);

  localparam BANKS = 2 * SLOTS;
  localparam SLOT_WIDTH = $clog2(SLOTS);
  localparam ROW_WIDTH = $clog2(ROWS);
  localparam [ROW_WIDTH-1:0] LAST_ROW = {ROW_WIDTH{1'b1}};
  localparam SUM_WIDTH = `ABD_TOWER_SUM_WIDTH;
  localparam OUT_WIDTH = `ABD_TOWER_OUT_WIDTH;
  localparam INDEX_WIDTH = $clog2(BANKS * ROWS);
  localparam NONZERO_WIDTH = `ABD_TOWER_NONZERO_WIDTH;
  localparam ROW_COUNT_WIDTH = $clog2(BANKS + 1);
  localparam GROUPS = BANKS / 8;
  localparam COPIES = SLOTS / 8;  // slot controls, one copy per 8 slots
  localparam [31:0] STAT_MAX = 32'hFFFF_FFFF;

  // SIZE CHECK
  // A size the banking cannot take names a missing module, which stops elaboration.
  generate
    if (SLOTS < 8 || (SLOTS & (SLOTS - 1)) != 0 || ROWS < 2 || (ROWS & (ROWS - 1)) != 0 ||
        BANKS * ROWS >= (1 << NONZERO_WIDTH)) begin : g_size_check
      abd_twr_size_not_supported u_size_check ();
    end
  endgenerate

  // EVENT FILL
  reg                       open_reg;
  reg  [`ABD_SEQ_WIDTH-1:0] open_seq_reg;
  reg                       overflow_reg;
  wire [         SLOTS-1:0] slot_drop;

  wire                      event_start = s_unp_valid && s_unp_first;
  wire                      event_close = s_unp_valid && s_unp_last && open_reg;
  wire                      overflow_now = overflow_reg || |slot_drop;

  always @(posedge clk) begin
    if (rst) begin
      open_reg     <= 1'b0;
      overflow_reg <= 1'b0;
    end else begin
      if (event_start) open_reg <= 1'b1;
      else if (s_unp_valid && s_unp_last) open_reg <= 1'b0;
      overflow_reg <= event_close ? 1'b0 : overflow_now;
    end
    if (event_start) open_seq_reg <= s_unp_seq;
  end

  // EVENT FLAG
  reg [`ABD_FLAG_WIDTH-1:0] close_flags;

  always @* begin
    close_flags = {`ABD_FLAG_WIDTH{1'b0}};
    close_flags[`ABD_FLAG_TOWER] = overflow_now;
  end

  always @(posedge clk) begin
    if (rst) begin
      m_twr_event_valid <= 1'b0;
      m_twr_event_seq   <= {`ABD_SEQ_WIDTH{1'b0}};
      m_twr_event_flags <= {`ABD_FLAG_WIDTH{1'b0}};
    end else begin
      m_twr_event_valid <= event_close;
      m_twr_event_seq   <= event_close ? open_seq_reg : {`ABD_SEQ_WIDTH{1'b0}};
      m_twr_event_flags <= event_close ? close_flags : {`ABD_FLAG_WIDTH{1'b0}};
    end
  end

  // DRAIN
  // The last partial is written in the cycle of the last word, so reading starts one cycle later.
  reg                       drain_reg;
  reg                       drain_half_reg;
  reg  [`ABD_SEQ_WIDTH-1:0] drain_seq_reg;
  reg  [     ROW_WIDTH-1:0] drain_row_reg;
  wire [     ROW_WIDTH-1:0] drain_row_next;

  assign drain_row_next = event_close ? {ROW_WIDTH{1'b0}} :
      drain_reg ? drain_row_reg + {{(ROW_WIDTH - 1) {1'b0}}, 1'b1} : drain_row_reg;

  always @(posedge clk) begin
    if (rst) begin
      drain_reg     <= 1'b0;
      drain_row_reg <= {ROW_WIDTH{1'b0}};
    end else begin
      if (event_close) drain_reg <= 1'b1;
      else if (drain_reg) drain_reg <= drain_row_reg != LAST_ROW;
      drain_row_reg <= drain_row_next;
    end
    if (event_close) begin
      drain_half_reg <= open_seq_reg[0];
      drain_seq_reg  <= open_seq_reg;
    end
  end

  // Read data arrive one cycle after the read, and the row is emptied then
  reg                      read_valid_reg;
  reg [`ABD_SEQ_WIDTH-1:0] read_seq_reg;
  reg [     ROW_WIDTH-1:0] read_row_reg;

  always @(posedge clk) begin
    if (rst) read_valid_reg <= 1'b0;
    else read_valid_reg <= drain_reg;
    read_seq_reg <= drain_seq_reg;
    read_row_reg <= drain_row_reg;
  end

  // SLOT COPIES
  // Each group of 8 slots has its own copy of the fill, drain and clear controls, because no buffer
  // tree is built across the kept slot boundaries. The copies load the next values of the registers
  // they copy, so no latency is added. Their always block is marked keep so that Yosys does not
  // merge them, and every group has registers of its own because Yosys narrows a vector whose bits
  // all take the same value to one bit despite keep.
  wire [          COPIES-1:0] fill_half_copies;
  wire [          COPIES-1:0] drain_half_copies;
  wire [COPIES*ROW_WIDTH-1:0] drain_row_copies;
  wire [        2*COPIES-1:0] clear_valid_copies;
  wire [COPIES*ROW_WIDTH-1:0] clear_row_copies;

  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *) reg fill_half_copy_reg;
      (* keep *) reg drain_half_copy_reg;
      (* keep *) reg [ROW_WIDTH-1:0] drain_row_copy_reg;
      (* keep *) reg [1:0] clear_valid_copy_reg;
      (* keep *) reg [ROW_WIDTH-1:0] clear_row_copy_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          drain_row_copy_reg   <= {ROW_WIDTH{1'b0}};
          clear_valid_copy_reg <= 2'b00;
        end else begin
          drain_row_copy_reg   <= drain_row_next;
          clear_valid_copy_reg <= {drain_reg && drain_half_reg, drain_reg && !drain_half_reg};
        end
        if (event_start) fill_half_copy_reg <= s_unp_seq[0];
        if (event_close) drain_half_copy_reg <= open_seq_reg[0];
        clear_row_copy_reg <= drain_row_reg;
      end

      assign fill_half_copies[copy] = fill_half_copy_reg;
      assign drain_half_copies[copy] = drain_half_copy_reg;
      assign drain_row_copies[ROW_WIDTH*copy+:ROW_WIDTH] = drain_row_copy_reg;
      assign clear_valid_copies[2*copy+:2] = clear_valid_copy_reg;
      assign clear_row_copies[ROW_WIDTH*copy+:ROW_WIDTH] = clear_row_copy_reg;
    end
  endgenerate

  // SLOTS
  // Slot k carries the towers t with t mod SLOTS = SLOTS / 2 * (k % 2) + k / 2, so its two banks
  // are t mod BANKS = that and that plus SLOTS.
  wire [BANKS*SUM_WIDTH-1:0] drain_sums;

  genvar k;
  generate
    for (k = 0; k < SLOTS; k = k + 1) begin : g_slot
      localparam LOW_BANK = SLOTS / 2 * (k % 2) + k / 2;
      localparam COPY = k / 8;

      wire [2*SUM_WIDTH-1:0] slot_sums;
      wire [INDEX_WIDTH-1:0] tower_index = s_unp_tower_index[INDEX_WIDTH*k+:INDEX_WIDTH];
      // The low bits repeat the slot number, which unp has already checked
      wire unused_index_bits = &{1'b0, tower_index[SLOT_WIDTH-1:0]};

      abd_twr_slot #(
          .ROWS(ROWS)
      ) u_slot (
          .clk         (clk),
          .rst         (rst),
          .s_valid     (s_unp_valid && s_unp_tower_valid[k] && open_reg && !s_unp_first),
          .s_half      (fill_half_copies[COPY]),
          .s_high      (tower_index[SLOT_WIDTH]),
          .s_row       (tower_index[INDEX_WIDTH-1:SLOT_WIDTH+1]),
          .s_energy    (s_unp_tower_energy[OUT_WIDTH*k+:OUT_WIDTH]),
          .drain_valid (drain_reg),
          .drain_half  (drain_half_copies[COPY]),
          .drain_row   (drain_row_copies[ROW_WIDTH*COPY+:ROW_WIDTH]),
          .clear_valid (clear_valid_copies[2*COPY+:2]),
          .clear_row   (clear_row_copies[ROW_WIDTH*COPY+:ROW_WIDTH]),
          .m_drop      (slot_drop[k]),
          .m_drain_sums(slot_sums)
      );

      assign drain_sums[SUM_WIDTH*LOW_BANK+:SUM_WIDTH] = slot_sums[0+:SUM_WIDTH];
      assign drain_sums[SUM_WIDTH*(LOW_BANK+SLOTS)+:SUM_WIDTH] = slot_sums[SUM_WIDTH+:SUM_WIDTH];
    end
  endgenerate

  // ROW SATURATION AND COUNTS
  reg     [BANKS*OUT_WIDTH-1:0] row_sums;
  reg     [       GROUPS*4-1:0] group_counts;
  reg                           row_over;
  reg     [      SUM_WIDTH-1:0] tower_sum;
  integer                       tower;

  always @* begin
    row_sums     = {BANKS * OUT_WIDTH{1'b0}};
    group_counts = {GROUPS * 4{1'b0}};
    row_over     = 1'b0;
    for (tower = 0; tower < BANKS; tower = tower + 1) begin
      tower_sum = drain_sums[SUM_WIDTH*tower+:SUM_WIDTH];
      row_sums[OUT_WIDTH*tower+:OUT_WIDTH] = |tower_sum[SUM_WIDTH-1:OUT_WIDTH] ?
          {OUT_WIDTH{1'b1}} : tower_sum[OUT_WIDTH-1:0];
      row_over = row_over || |tower_sum[SUM_WIDTH-1:OUT_WIDTH];
      group_counts[4*(tower/8)+:4] = group_counts[4*(tower/8)+:4] + {3'd0, |tower_sum};
    end
  end

  reg                       count_valid_reg;
  reg [ `ABD_SEQ_WIDTH-1:0] count_seq_reg;
  reg [      ROW_WIDTH-1:0] count_row_reg;
  reg [BANKS*OUT_WIDTH-1:0] count_sums_reg;
  reg [       GROUPS*4-1:0] count_groups_reg;
  reg                       count_over_reg;

  always @(posedge clk) begin
    if (rst) count_valid_reg <= 1'b0;
    else count_valid_reg <= read_valid_reg;
    count_seq_reg    <= read_seq_reg;
    count_row_reg    <= read_row_reg;
    count_sums_reg   <= row_sums;
    count_groups_reg <= group_counts;
    count_over_reg   <= row_over;
  end

  // EVENT TOTALS
  reg     [  NONZERO_WIDTH-1:0] nonzero_reg;
  reg                           saturated_reg;
  reg     [  NONZERO_WIDTH-1:0] nonzero_next;
  reg     [ROW_COUNT_WIDTH-1:0] row_count;
  integer                       group;

  always @* begin
    row_count = {ROW_COUNT_WIDTH{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1)
    row_count = row_count + {{(ROW_COUNT_WIDTH - 4) {1'b0}}, count_groups_reg[4*group+:4]};
    nonzero_next = (count_row_reg == {ROW_WIDTH{1'b0}} ? {NONZERO_WIDTH{1'b0}} : nonzero_reg) +
        {{(NONZERO_WIDTH - ROW_COUNT_WIDTH) {1'b0}}, row_count};
  end

  wire saturated_next = (count_row_reg != {ROW_WIDTH{1'b0}} && saturated_reg) || count_over_reg;
  wire count_last = count_row_reg == LAST_ROW;

  always @(posedge clk) begin
    if (rst) begin
      nonzero_reg   <= {NONZERO_WIDTH{1'b0}};
      saturated_reg <= 1'b0;
    end else if (count_valid_reg) begin
      nonzero_reg   <= nonzero_next;
      saturated_reg <= saturated_next;
    end
  end

  // OUTPUT ROW
  always @(posedge clk) begin
    if (rst) begin
      m_twr_valid     <= 1'b0;
      m_twr_seq       <= {`ABD_SEQ_WIDTH{1'b0}};
      m_twr_row       <= {ROW_WIDTH{1'b0}};
      m_twr_nonzero   <= {NONZERO_WIDTH{1'b0}};
      m_twr_saturated <= 1'b0;
    end else begin
      m_twr_valid     <= count_valid_reg;
      m_twr_seq       <= count_valid_reg ? count_seq_reg : {`ABD_SEQ_WIDTH{1'b0}};
      m_twr_row       <= count_valid_reg ? count_row_reg : {ROW_WIDTH{1'b0}};
      m_twr_nonzero   <= count_valid_reg && count_last ? nonzero_next : {NONZERO_WIDTH{1'b0}};
      m_twr_saturated <= count_valid_reg && count_last && saturated_next;
    end
    m_twr_sums <= count_valid_reg ? count_sums_reg : {BANKS * OUT_WIDTH{1'b0}};
  end

  // STATISTICS
  reg [31:0] overflow_events_reg;

  always @(posedge clk) begin
    if (rst || stat_clear) overflow_events_reg <= 32'd0;
    else if (m_twr_event_valid && m_twr_event_flags[`ABD_FLAG_TOWER] &&
             overflow_events_reg != STAT_MAX)
      overflow_events_reg <= overflow_events_reg + 32'd1;
  end

  wire [`ABD_CFG_ADDR_WIDTH-1:0] overflow_address = `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_TOWER;

  always @(posedge clk) begin
    if (rst) begin
      cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= 1'b0;
    end else begin
      cfg_hit <= cfg_valid && cfg_addr == overflow_address;
      cfg_rdata <= cfg_valid && !cfg_write && cfg_addr == overflow_address ?
          overflow_events_reg : {`ABD_CFG_DATA_WIDTH{1'b0}};
    end
  end

endmodule
