// Per-cell moments and segmented merge of one word's cells sorted by bank.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_merge #(
    parameter ENTRIES = 32,
    parameter KEY_WIDTH = `ABD_ACC_BANK_WIDTH,
    parameter SLOT_WIDTH = `ABD_ACC_SLOT_WIDTH
) (
    input wire clk,
    input wire rst,
    input wire [ENTRIES-1:0] s_valid,
    input wire [ENTRIES*KEY_WIDTH-1:0] s_key,
    input wire [ENTRIES*(`ABD_ACC_CELL_SLOT_LOW+SLOT_WIDTH)-1:0] s_cell,
    output wire [ENTRIES-1:0] m_valid,  // run ends, one per cluster
    output wire [ENTRIES*SLOT_WIDTH-1:0] m_slot,
    output wire [ENTRIES*KEY_WIDTH-1:0] m_compact_shift,
    output wire [ENTRIES*KEY_WIDTH-1:0] m_expand_shift,
    output wire [ENTRIES*`ABD_ACC_INC_WIDTH-1:0] m_increment
);

  localparam LEVELS = $clog2(ENTRIES);
  localparam CELL_WIDTH = `ABD_ACC_CELL_SLOT_LOW + SLOT_WIDTH;
  localparam INC_WIDTH = `ABD_ACC_INC_WIDTH;
  localparam CSA_WIDTH = `ABD_ACC_CSA_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;

  genvar entry;
  genvar level;

  // STAGE A: JOIN FLAGS AND RUN ENDS
  wire [LEVELS*ENTRIES-1:0] join_a;
  wire [ENTRIES-1:0] run_end_a;

  reg [ENTRIES-1:0] valid_a_reg;
  reg [ENTRIES-1:0] run_end_a_reg;
  reg [LEVELS*ENTRIES-1:0] join_a_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] key_a_reg;
  reg [ENTRIES*SLOT_WIDTH-1:0] slot_a_reg;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_join
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        if (entry >= (1 << level)) begin : g_compare
          assign join_a[level*ENTRIES+entry] = s_valid[entry] && s_valid[entry-(1<<level)] &&
              s_key[entry*KEY_WIDTH+:KEY_WIDTH] == s_key[(entry-(1<<level))*KEY_WIDTH+:KEY_WIDTH];
        end else begin : g_none
          assign join_a[level*ENTRIES+entry] = 1'b0;
        end
      end
    end

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_run_end
      if (entry < ENTRIES - 1) begin : g_inner
        assign run_end_a[entry] = s_valid[entry] && !join_a[entry+1];
      end else begin : g_last
        assign run_end_a[entry] = s_valid[entry];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) valid_a_reg <= {ENTRIES{1'b0}};
    else valid_a_reg <= s_valid;
  end

  always @(posedge clk) begin
    run_end_a_reg <= run_end_a;
    join_a_reg <= join_a;
    key_a_reg <= s_key;
  end

  // STAGES A AND B: MOMENTS
  wire [  ENTRIES*CSA_WIDTH-1:0] moment;
  wire [ENTRIES*LAYER_WIDTH-1:0] moment_layer;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_moments
      wire [CELL_WIDTH-1:0] record = s_cell[entry*CELL_WIDTH+:CELL_WIDTH];

      always @(posedge clk) begin
        slot_a_reg[entry*SLOT_WIDTH+:SLOT_WIDTH] <= record[CELL_WIDTH-1:`ABD_ACC_CELL_SLOT_LOW];
      end

      abd_acc_moments u_moments (
          .clk(clk),
          .row(record[`ABD_ACC_CELL_ROW]),
          .phi(record[`ABD_ACC_CELL_PHI]),
          .energy(record[`ABD_ACC_CELL_ENERGY]),
          .layer(record[`ABD_ACC_CELL_LAYER]),
          .region(record[`ABD_ACC_CELL_REGION]),
          .toa(record[`ABD_ACC_CELL_TOA]),
          .shared(record[`ABD_ACC_CELL_SHARED]),
          .moment(moment[entry*CSA_WIDTH+:CSA_WIDTH]),
          .moment_layer(moment_layer[entry*LAYER_WIDTH+:LAYER_WIDTH])
      );
    end
  endgenerate

  // STAGE B: ROUTE SHIFTS
  // Run ends before each entry, as a log-depth prefix count that never exceeds ENTRIES - 1
  wire [(LEVELS+1)*ENTRIES*KEY_WIDTH-1:0] ends_chain;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_ends_input
      if (entry == 0) begin : g_first
        assign ends_chain[KEY_WIDTH-1:0] = {KEY_WIDTH{1'b0}};
      end else begin : g_other
        assign ends_chain[entry*KEY_WIDTH+:KEY_WIDTH] = {
          {(KEY_WIDTH - 1) {1'b0}}, run_end_a_reg[entry-1]
        };
      end
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_ends_level
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        if (entry >= (1 << level)) begin : g_add
          assign ends_chain[((level+1)*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH] =
              ends_chain[(level*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH] +
              ends_chain[(level*ENTRIES+entry-(1<<level))*KEY_WIDTH+:KEY_WIDTH];
        end else begin : g_pass
          assign ends_chain[((level+1)*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH] =
              ends_chain[(level*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH];
        end
      end
    end
  endgenerate

  reg [ENTRIES-1:0] valid_b_reg;
  reg [ENTRIES-1:0] run_end_b_reg;
  reg [LEVELS*ENTRIES-1:0] join_b_reg;
  reg [ENTRIES*SLOT_WIDTH-1:0] slot_b_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] compact_shift_b_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] expand_shift_b_reg;

  always @(posedge clk) begin
    if (rst) valid_b_reg <= {ENTRIES{1'b0}};
    else valid_b_reg <= valid_a_reg;
  end

  always @(posedge clk) begin
    run_end_b_reg <= run_end_a_reg;
    join_b_reg <= join_a_reg;
    slot_b_reg <= slot_a_reg;
  end

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_shift
      localparam [KEY_WIDTH-1:0] POSITION = entry;

      wire [KEY_WIDTH-1:0] ends_before = ends_chain[(LEVELS*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH];

      always @(posedge clk) begin
        compact_shift_b_reg[entry*KEY_WIDTH+:KEY_WIDTH] <= POSITION - ends_before;
        expand_shift_b_reg[entry*KEY_WIDTH+:KEY_WIDTH] <=
            key_a_reg[entry*KEY_WIDTH+:KEY_WIDTH] - ends_before;
      end
    end
  endgenerate

  // STAGES C AND D: SEGMENTED MERGE
  // The segment sums register their carry-save pair at the end of stage C and add it in stage D
  wire [ENTRIES*LAYER_WIDTH-1:0] first_layer;
  wire [ENTRIES*LAYER_WIDTH-1:0] last_layer;
  wire [  ENTRIES*INC_WIDTH-1:0] increment;

  abd_acc_segment_extreme #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LAYER_WIDTH),
      .MAXIMUM(0)
  ) u_first (
      .value(moment_layer),
      .join_left(join_b_reg),
      .extreme(first_layer)
  );

  abd_acc_segment_extreme #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LAYER_WIDTH),
      .MAXIMUM(1)
  ) u_last (
      .value(moment_layer),
      .join_left(join_b_reg),
      .extreme(last_layer)
  );

  abd_acc_segment_sum #(
      .ENTRIES(ENTRIES)
  ) u_sum (
      .clk(clk),
      .value(moment),
      .join_left(join_b_reg),
      .first_layer(first_layer),
      .last_layer(last_layer),
      .increment(increment)
  );

  // STAGE C REGISTERS
  reg [ENTRIES-1:0] valid_c_reg;
  reg [ENTRIES*SLOT_WIDTH-1:0] slot_c_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] compact_shift_c_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] expand_shift_c_reg;

  always @(posedge clk) begin
    if (rst) valid_c_reg <= {ENTRIES{1'b0}};
    else valid_c_reg <= valid_b_reg & run_end_b_reg;
  end

  always @(posedge clk) begin
    slot_c_reg <= slot_b_reg;
    compact_shift_c_reg <= compact_shift_b_reg;
    expand_shift_c_reg <= expand_shift_b_reg;
  end

  // OUTPUT REGISTERS
  reg [ENTRIES-1:0] valid_d_reg;
  reg [ENTRIES*SLOT_WIDTH-1:0] slot_d_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] compact_shift_d_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] expand_shift_d_reg;
  reg [ENTRIES*INC_WIDTH-1:0] increment_d_reg;

  always @(posedge clk) begin
    if (rst) valid_d_reg <= {ENTRIES{1'b0}};
    else valid_d_reg <= valid_c_reg;
  end

  always @(posedge clk) begin
    slot_d_reg <= slot_c_reg;
    compact_shift_d_reg <= compact_shift_c_reg;
    expand_shift_d_reg <= expand_shift_c_reg;
  end

  always @(posedge clk) begin
    increment_d_reg <= increment;
  end

  assign m_valid = valid_d_reg;
  assign m_slot = slot_d_reg;
  assign m_compact_shift = compact_shift_d_reg;
  assign m_expand_shift = expand_shift_d_reg;
  assign m_increment = increment_d_reg;

endmodule
