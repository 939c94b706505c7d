// Seed finder: local maxima, seed caps and seed numbering in raster order.
`include "abd_ctp_defs.vh"

module abd_sed #(
    parameter PHI_BINS = `ABD_PHI_BINS
) (
    input                                                    clk,
    input                                                    rst,
    // smoothed rows
    input                                                    s_hst_valid,
    input                                                    s_hst_first,
    input      [                         `ABD_SEQ_WIDTH-1:0] s_hst_seq,
    input                                                    s_hst_epoch,
    input      [                                        1:0] s_hst_row_valid,
    input      [                                        7:0] s_hst_row,
    input      [           2*PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] s_hst_smooth,
    input                                                    s_hst_event_end,
    // configuration and statistics
    input                                                    cfg_valid,
    input                                                    cfg_write,
    input      [                    `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input                                                    stat_clear,
    output reg [                    `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                               cfg_hit,
    input      [                          `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input      [                          `ABD_CS_WIDTH-1:0] cfg_scalars1,
    // seeds
    output reg                                               m_sed_valid,
    output reg [                         `ABD_SEQ_WIDTH-1:0] m_sed_seq,
    output reg [                       `ABD_SEED_WINDOW-1:0] m_sed_seed_valid,
    output reg [   `ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] m_sed_seed_pos,
    output reg [`ABD_SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] m_sed_seed_weight,
    output reg [                                        7:0] m_sed_first_id,
    output reg [                                        6:0] m_sed_rows_done,
    output reg                                               m_sed_event_end,
    output reg [                                        7:0] m_sed_seed_count,
    output reg                                               m_sed_seed_cap,
    output reg                                               m_sed_window_cap
);

  localparam BINS = PHI_BINS;
  localparam SLOTS = `ABD_SEED_WINDOW;
  localparam POS_WIDTH = `ABD_SEED_POS_WIDTH;
  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam RANK_WIDTH = 6;
  localparam HISTORY = 7;  // rows r-7 to r-1 of the window cap
  localparam [7:0] SEEDS_MAX = `ABD_SEEDS_MAX;
  localparam [5:0] WINDOW_MAX = `ABD_SEED_WINDOW;
  localparam [31:0] STAT_MAX = 32'hFFFF_FFFF;

  // SIZE CHECK
  // A size the unit cannot take instantiates a module that does not exist, so elaboration stops.
  // The ranks count candidates in groups of eight bins, and bins are addressed by the phi field.
  localparam PHI_LIMIT = 1 << `ABD_PHI_WIDTH;

  generate
    if (PHI_BINS < 16 || PHI_BINS > PHI_LIMIT || PHI_BINS % 8 != 0) begin : g_size_check
      abd_sed_size_not_supported u_stop ();
    end
  endgenerate

  // LOCAL MAXIMA
  wire [`ABD_CS_WIDTH-1:0] hst_scalars = s_hst_epoch ? cfg_scalars1 : cfg_scalars0;

  wire peak_valid;
  wire peak_first;
  wire peak_end;
  wire [1:0] peak_row_valid;
  wire [7:0] peak_row;
  wire [`ABD_SEQ_WIDTH-1:0] peak_seq;
  wire [2*BINS-1:0] peak_candidate;
  wire [2*BINS*WEIGHT_WIDTH-1:0] peak_weight;

  abd_sed_peak #(
      .PHI_BINS(PHI_BINS)
  ) u_peak (
      .clk(clk),
      .rst(rst),
      .s_valid(s_hst_valid),
      .s_first(s_hst_first),
      .s_end(s_hst_event_end),
      .s_row_valid(s_hst_row_valid),
      .s_row(s_hst_row),
      .s_seq(s_hst_seq),
      .s_smooth(s_hst_smooth),
      .s_threshold(hst_scalars[`ABD_CS_SEED_THRESHOLD]),
      .m_valid(peak_valid),
      .m_first(peak_first),
      .m_end(peak_end),
      .m_row_valid(peak_row_valid),
      .m_row(peak_row),
      .m_seq(peak_seq),
      .m_candidate(peak_candidate),
      .m_weight(peak_weight)
  );

  // RANKS WITHIN THE ROW
  wire rank_valid;
  wire rank_first;
  wire rank_end;
  wire [1:0] rank_row_valid;
  wire [7:0] rank_row;
  wire [`ABD_SEQ_WIDTH-1:0] rank_seq;
  wire [2*BINS-1:0] rank_candidate;
  wire [2*BINS*RANK_WIDTH-1:0] rank;
  wire [15:0] rank_count;

  abd_sed_rank #(
      .PHI_BINS(PHI_BINS)
  ) u_rank (
      .clk(clk),
      .rst(rst),
      .s_valid(peak_valid),
      .s_first(peak_first),
      .s_end(peak_end),
      .s_row_valid(peak_row_valid),
      .s_row(peak_row),
      .s_seq(peak_seq),
      .s_candidate(peak_candidate),
      .m_valid(rank_valid),
      .m_first(rank_first),
      .m_end(rank_end),
      .m_row_valid(rank_row_valid),
      .m_row(rank_row),
      .m_seq(rank_seq),
      .m_candidate(rank_candidate),
      .m_rank(rank),
      .m_count(rank_count)
  );

  // The weights wait beside the rank stage
  reg [2*BINS*WEIGHT_WIDTH-1:0] rank_weight_reg;

  always @(posedge clk) begin
    rank_weight_reg <= peak_weight;
  end

  // CAP STATE
  reg [7:0] kept_reg;  // seeds kept in the event so far
  reg [HISTORY*6-1:0] history_reg;  // kept in rows r-1 (low) to r-7
  reg [5:0] window_reg;  // sum of history_reg
  reg seed_cap_reg;
  reg window_cap_reg;

  wire [7:0] kept = rank_first ? 8'd0 : kept_reg;
  wire [HISTORY*6-1:0] history = rank_first ? {HISTORY * 6{1'b0}} : history_reg;
  wire [5:0] window = rank_first ? 6'd0 : window_reg;
  wire seed_cap = rank_first ? 1'b0 : seed_cap_reg;
  wire window_cap = rank_first ? 1'b0 : window_cap_reg;

  function [7:0] smallest;
    input [7:0] a;
    input [7:0] b;
    input [7:0] c;
    reg [7:0] ab;
    begin
      ab = a < b ? a : b;
      smallest = ab < c ? ab : c;
    end
  endfunction

  // KEPT SEEDS PER ROW
  // The kept candidates of a row are a prefix of its candidates, limited by the event cap and
  // the window cap; the second row sees the first row's result.
  wire [7:0] count0 = rank_count[7:0];
  wire [7:0] count1 = rank_count[15:8];
  wire [7:0] kept0 = !rank_row_valid[0] ? 8'd0 : smallest(
      count0, SEEDS_MAX - kept, {2'd0, WINDOW_MAX - window}
  );
  wire [7:0] kept_after0 = kept + kept0;
  wire [5:0] window1 = window - history[6*6+:6] + kept0[5:0];
  wire [7:0] kept1 = !rank_row_valid[1] ? 8'd0 : smallest(
      count1, SEEDS_MAX - kept_after0, {2'd0, WINDOW_MAX - window1}
  );
  wire [7:0] kept_after1 = kept_after0 + kept1;
  wire [5:0] window_after1 = window1 - history[5*6+:6] + kept1[5:0];

  wire dropped0 = count0 > kept0;
  wire dropped1 = count1 > kept1;
  wire seed_cap_next = seed_cap || (dropped0 && kept_after0 == SEEDS_MAX) ||
      (dropped1 && kept_after1 == SEEDS_MAX);
  wire window_cap_next = window_cap || (dropped0 && window + kept0[5:0] == WINDOW_MAX) ||
      (dropped1 && window1 + kept1[5:0] == WINDOW_MAX);

  always @(posedge clk) begin
    if (rst) begin
      kept_reg <= 8'd0;
      history_reg <= {HISTORY * 6{1'b0}};
      window_reg <= 6'd0;
      seed_cap_reg <= 1'b0;
      window_cap_reg <= 1'b0;
    end else if (rank_valid) begin
      kept_reg <= kept_after1;
      seed_cap_reg <= seed_cap_next;
      window_cap_reg <= window_cap_next;
      if (rank_row_valid == 2'b01) begin
        history_reg <= {history[0+:(HISTORY-1)*6], kept0[5:0]};
        window_reg  <= window1;
      end else if (rank_row_valid == 2'b11) begin
        history_reg <= {history[0+:(HISTORY-2)*6], kept0[5:0], kept1[5:0]};
        window_reg  <= window_after1;
      end
    end
  end

  // COMPACTION
  // Each lane lists the phi and weight of its first 32 candidates; the second lane's list follows
  // the kept part of the first.
  wire [2*SLOTS*POS_WIDTH-1:0] lane_list;
  wire [2*SLOTS*WEIGHT_WIDTH-1:0] lane_weight_list;

  integer slot;

  genvar list_lane;
  genvar list_slot;

  generate
    for (list_lane = 0; list_lane < 2; list_lane = list_lane + 1) begin : g_list_lane
      for (list_slot = 0; list_slot < SLOTS; list_slot = list_slot + 1) begin : g_list_slot
        localparam [RANK_WIDTH-1:0] RANK = list_slot;

        reg [`ABD_PHI_WIDTH-1:0] phi;
        reg [WEIGHT_WIDTH-1:0] weight;
        integer bin;

        always @(*) begin
          phi = {`ABD_PHI_WIDTH{1'b0}};
          weight = {WEIGHT_WIDTH{1'b0}};
          for (bin = 0; bin < BINS; bin = bin + 1) begin
            if (rank_candidate[list_lane*BINS+bin] &&
                rank[(list_lane*BINS+bin)*RANK_WIDTH+:RANK_WIDTH] == RANK) begin
              phi = phi | bin[`ABD_PHI_WIDTH-1:0];
              weight = weight | rank_weight_reg[(list_lane*BINS+bin)*WEIGHT_WIDTH+:WEIGHT_WIDTH];
            end
          end
        end

        assign lane_list[(list_lane*SLOTS+list_slot)*POS_WIDTH+:POS_WIDTH] = {
          rank_row[5:0] + list_lane[5:0], phi
        };
        assign lane_weight_list[(list_lane*SLOTS+list_slot)*WEIGHT_WIDTH+:WEIGHT_WIDTH] = weight;
      end
    end
  endgenerate

  wire [SLOTS*POS_WIDTH-1:0] second_list = lane_list[SLOTS*POS_WIDTH+:SLOTS*POS_WIDTH];
  wire [SLOTS*POS_WIDTH-1:0] second_shifted = second_list << (kept0 * POS_WIDTH);
  wire [SLOTS*WEIGHT_WIDTH-1:0] second_weights =
      lane_weight_list[SLOTS*WEIGHT_WIDTH+:SLOTS*WEIGHT_WIDTH];
  wire [SLOTS*WEIGHT_WIDTH-1:0] second_weights_shifted = second_weights << (kept0 * WEIGHT_WIDTH);
  reg [SLOTS*POS_WIDTH-1:0] position_next;
  reg [SLOTS*WEIGHT_WIDTH-1:0] weight_next;
  reg [SLOTS-1:0] valid_next;

  wire [7:0] kept_here = kept0 + kept1;

  // A slot past the kept seeds can hold a dropped candidate of the second row, so its weight is
  // cleared and the weight bus reads zero wherever no seed is valid.
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      position_next[slot*POS_WIDTH+:POS_WIDTH] = slot < kept0 ?
          lane_list[slot*POS_WIDTH+:POS_WIDTH] : second_shifted[slot*POS_WIDTH+:POS_WIDTH];
      valid_next[slot] = slot < kept_here;
      weight_next[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH] = !valid_next[slot] ? {WEIGHT_WIDTH{1'b0}} :
          slot < kept0 ? lane_weight_list[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH] :
          second_weights_shifted[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH];
    end
  end

  // ROWS FINISHED
  // The first messages of an event carry rows -2 and -1 and the flush carries rows past 63. The
  // count is clamped to 0 and to 63 so that 64 appears with the event end only.
  wire [7:0] rows_after = rank_row + {6'd0, rank_row_valid[0]} + {6'd0, rank_row_valid[1]};
  wire [6:0] rows_done_next = rank_end ? 7'd64 : rows_after[7] ? 7'd0 :
      rows_after[6] ? 7'd63 : rows_after[6:0];

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (rst) begin
      m_sed_valid <= 1'b0;
      m_sed_event_end <= 1'b0;
      m_sed_seed_valid <= {SLOTS{1'b0}};
      m_sed_seed_weight <= {SLOTS * WEIGHT_WIDTH{1'b0}};
      m_sed_rows_done <= 7'd0;
    end else begin
      m_sed_valid <= rank_valid;
      m_sed_event_end <= rank_valid && rank_end;
      m_sed_seed_valid <= rank_valid ? valid_next : {SLOTS{1'b0}};
      m_sed_seed_weight <= rank_valid ? weight_next : {SLOTS * WEIGHT_WIDTH{1'b0}};
      if (rank_valid) m_sed_rows_done <= rows_done_next;
    end
  end

  always @(posedge clk) begin
    if (rank_valid) begin
      m_sed_seq <= rank_seq;
      m_sed_seed_pos <= position_next;
      m_sed_first_id <= kept;
      m_sed_seed_count <= kept_after1;
      m_sed_seed_cap <= seed_cap_next;
      m_sed_window_cap <= window_cap_next;
    end
  end

  // STATISTICS
  reg [31:0] seed_cap_events_reg;
  reg [31:0] window_cap_events_reg;

  wire event_done = rank_valid && rank_end;

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      seed_cap_events_reg   <= 32'd0;
      window_cap_events_reg <= 32'd0;
    end else if (event_done) begin
      if (seed_cap_next && seed_cap_events_reg != STAT_MAX)
        seed_cap_events_reg <= seed_cap_events_reg + 32'd1;
      if (window_cap_next && window_cap_events_reg != STAT_MAX)
        window_cap_events_reg <= window_cap_events_reg + 32'd1;
    end
  end

  wire [`ABD_CFG_ADDR_WIDTH-1:0] seed_cap_address = `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_SEED_CAP;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] window_cap_address =
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_WINDOW_CAP;

  always @(posedge clk) begin
    if (rst) begin
      cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= 1'b0;
    end else begin
      cfg_hit <= cfg_valid && (cfg_addr == seed_cap_address || cfg_addr == window_cap_address);
      if (cfg_valid && !cfg_write && cfg_addr == seed_cap_address) cfg_rdata <= seed_cap_events_reg;
      else if (cfg_valid && !cfg_write && cfg_addr == window_cap_address)
        cfg_rdata <= window_cap_events_reg;
      else cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
    end
  end

  // Only the seed threshold of the scalar set is read
  wire unused_inputs = &{1'b0, hst_scalars};

endmodule
