// Histogram of the cells of each event with row-by-row phi and r/z smoothing.
`include "abd_ctp_defs.vh"

module abd_hst #(
    parameter PHI_BINS          = `ABD_PHI_BINS,
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE
) (
    input                                          clk,
    input                                          rst,
    // unpacker
    input                                          s_unp_valid,
    input                                          s_unp_first,
    input  [                   `ABD_SEQ_WIDTH-1:0] s_unp_seq,
    input                                          s_unp_epoch,
    input                                          s_unp_tc,
    input                                          s_unp_tc_end,
    input  [                                  6:0] s_unp_open_row,
    input  [                                  6:0] s_unp_open_next,
    input  [                   `ABD_ROW_WIDTH-1:0] s_unp_pair,
    input  [                RECORDS_PER_CYCLE-1:0] s_unp_cell_valid,
    input  [RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] s_unp_cell,
    // configuration
    input                                          cfg_valid,
    input                                          cfg_write,
    input  [              `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  [                   `ABD_CFG_WDATA_HST] cfg_wdata,
    input                                          cfg_bank,
    input                                          cfg_copy,
    output [              `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output                                         cfg_hit,
    input  [                    `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  [                    `ABD_CS_WIDTH-1:0] cfg_scalars1,
    // smoothed rows to the seed finder
    output                                         m_hst_valid,
    output                                         m_hst_first,
    output [                   `ABD_SEQ_WIDTH-1:0] m_hst_seq,
    output                                         m_hst_epoch,
    output [                                  1:0] m_hst_row_valid,
    output [                                  7:0] m_hst_row,
    output [     2*PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] m_hst_smooth,
    output                                         m_hst_event_end
);

  localparam ENTRIES = RECORDS_PER_CYCLE;
  localparam BINS = PHI_BINS;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam KEY_WIDTH = 1 + `ABD_PHI_WIDTH;  // {upper row of the pair, phi}
  localparam TOTAL_WIDTH = `ABD_ENERGY_WIDTH + 5;  // 32 cells of one bin
  localparam ROW_BUS = BINS * HIST_WIDTH;
  localparam SLOTS = 3;

  // SIZE CHECK
  // A size the unit cannot take instantiates a module that does not exist, so elaboration stops.
  // Bins are addressed by the phi field, and the merged totals have room for 32 cells.
  localparam PHI_LIMIT = 1 << `ABD_PHI_WIDTH;
  localparam RECORDS_LIMIT = 32;

  generate
    if (PHI_BINS < 1 || PHI_BINS > PHI_LIMIT || RECORDS_PER_CYCLE < 2 ||
        RECORDS_PER_CYCLE > RECORDS_LIMIT) begin : g_size_check
      abd_hst_size_not_supported u_stop ();
    end
  endgenerate

  // COPY GROUPS
  // Every group of scatter slices reads its own register copy of the merged totals and of the
  // slot controls. A control enters up to five cells of a slice, so a control copy serves half as
  // many slices as a total copy.
  localparam SLICES_PER_COPY = 16;
  localparam TOTAL_COPIES = (BINS + SLICES_PER_COPY - 1) / SLICES_PER_COPY;
  localparam TOTALS_WIDTH = ENTRIES * TOTAL_WIDTH;  // one copy
  localparam SLICES_PER_CONTROL_COPY = 8;
  localparam CONTROL_COPIES = (BINS + SLICES_PER_CONTROL_COPY - 1) / SLICES_PER_CONTROL_COPY;

  wire [ENTRIES-1:0] merge_valid_in;
  wire [ENTRIES*KEY_WIDTH-1:0] merge_key_in;
  wire [ENTRIES*`ABD_ENERGY_WIDTH-1:0] merge_energy_in;
  wire [ENTRIES-1:0] merged_end;
  wire [ENTRIES*KEY_WIDTH-1:0] merged_key;
  wire [TOTAL_COPIES*TOTALS_WIDTH-1:0] merged_total;  // copy c at bits c*TOTALS_WIDTH
  wire [2*BINS*ENTRIES-1:0] bin_match;
  wire [CONTROL_COPIES-1:0] accumulate_copy;
  wire [CONTROL_COPIES*2-1:0] low_slot_copy;
  wire [CONTROL_COPIES*2-1:0] high_slot_copy;
  wire [CONTROL_COPIES*SLOTS-1:0] slot_taken_copy;
  wire [SLOTS*ROW_BUS-1:0] accumulator_rows;  // slot s at bits s*ROW_BUS
  wire data_valid;
  wire data_first;
  wire data_end;
  wire [1:0] data_count;
  wire [6:0] data_row;
  wire [`ABD_SEQ_WIDTH-1:0] data_seq;
  wire data_epoch;
  wire [2*ROW_BUS-1:0] data_hist;
  wire [6:0] next_row;
  wire [2*`ABD_HALF_WIDTH_WIDTH-1:0] next_half_width;
  wire [6:0] next_rows;
  wire [`ABD_PHI_WIDTH-1:0] next_phi_bins;

  // ROW ENGINE, STORE AND CONFIGURATION
  abd_hst_engine #(
      .PHI_BINS(PHI_BINS),
      .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
      .CONTROL_COPIES(CONTROL_COPIES)
  ) u_engine (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(s_unp_valid),
      .s_unp_seq(s_unp_seq),
      .s_unp_epoch(s_unp_epoch),
      .s_unp_tc(s_unp_tc),
      .s_unp_tc_end(s_unp_tc_end),
      .s_unp_open_next(s_unp_open_next),
      .s_unp_pair(s_unp_pair),
      .s_unp_cell_valid(s_unp_cell_valid),
      .s_unp_cell(s_unp_cell),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .cfg_rdata(cfg_rdata),
      .cfg_hit(cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_merge_valid(merge_valid_in),
      .m_merge_key(merge_key_in),
      .m_merge_energy(merge_energy_in),
      .s_merged_end(merged_end),
      .s_merged_key(merged_key),
      .m_bin_match(bin_match),
      .m_accumulate_copy(accumulate_copy),
      .m_low_slot_copy(low_slot_copy),
      .m_high_slot_copy(high_slot_copy),
      .m_slot_taken_copy(slot_taken_copy),
      .s_accumulator_rows(accumulator_rows),
      .m_data_valid(data_valid),
      .m_data_first(data_first),
      .m_data_end(data_end),
      .m_data_count(data_count),
      .m_data_row(data_row),
      .m_data_seq(data_seq),
      .m_data_epoch(data_epoch),
      .m_data_hist(data_hist),
      .m_next_row(next_row),
      .m_next_half_width(next_half_width),
      .m_next_rows(next_rows),
      .m_next_phi_bins(next_phi_bins)
  );

  // MERGE EQUAL BINS
  abd_hst_merge #(
      .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
      .KEY_WIDTH(KEY_WIDTH),
      .TOTAL_WIDTH(TOTAL_WIDTH),
      .COPIES(TOTAL_COPIES)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .s_valid(merge_valid_in),
      .s_key(merge_key_in),
      .s_energy(merge_energy_in),
      .m_end(merged_end),
      .m_key(merged_key),
      .m_total(merged_total)
  );

  // SCATTER SLICES
  genvar phi_bin;
  genvar row_slot;

  generate
    for (phi_bin = 0; phi_bin < BINS; phi_bin = phi_bin + 1) begin : g_bin
      localparam COPY = phi_bin / SLICES_PER_COPY;
      localparam CONTROL_COPY = phi_bin / SLICES_PER_CONTROL_COPY;

      wire [SLOTS*HIST_WIDTH-1:0] bin_accumulator;

      abd_hst_scatter_bin #(
          .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE)
      ) u_scatter (
          .clk(clk),
          .rst(rst),
          .s_lower_match(bin_match[(phi_bin*2)*ENTRIES+:ENTRIES]),
          .s_upper_match(bin_match[(phi_bin*2+1)*ENTRIES+:ENTRIES]),
          .s_total(merged_total[COPY*TOTALS_WIDTH+:TOTALS_WIDTH]),
          .s_accumulate(accumulate_copy[CONTROL_COPY]),
          .s_low_slot(low_slot_copy[CONTROL_COPY*2+:2]),
          .s_high_slot(high_slot_copy[CONTROL_COPY*2+:2]),
          .s_slot_taken(slot_taken_copy[CONTROL_COPY*SLOTS+:SLOTS]),
          .m_accumulator(bin_accumulator)
      );

      for (row_slot = 0; row_slot < SLOTS; row_slot = row_slot + 1) begin : g_slot
        assign accumulator_rows[row_slot*ROW_BUS+phi_bin*HIST_WIDTH+:HIST_WIDTH] =
            bin_accumulator[row_slot*HIST_WIDTH+:HIST_WIDTH];
      end
    end
  endgenerate

  // SMOOTHING
  abd_hst_smooth #(
      .PHI_BINS(PHI_BINS)
  ) u_smooth (
      .clk(clk),
      .rst(rst),
      .s_valid(data_valid),
      .s_first(data_first),
      .s_end(data_end),
      .s_count(data_count),
      .s_row(data_row),
      .s_seq(data_seq),
      .s_epoch(data_epoch),
      .s_hist(data_hist),
      .s_next_row(next_row),
      .s_next_half_width(next_half_width),
      .s_next_rows(next_rows),
      .s_next_phi_bins(next_phi_bins),
      .m_valid(m_hst_valid),
      .m_first(m_hst_first),
      .m_end(m_hst_event_end),
      .m_row_valid(m_hst_row_valid),
      .m_row(m_hst_row),
      .m_seq(m_hst_seq),
      .m_epoch(m_hst_epoch),
      .m_smooth(m_hst_smooth)
  );

  // Fields of the shared buses that the histogram does not read
  wire unused_inputs = &{1'b0, s_unp_first, s_unp_open_row};

endmodule
