// Per-cell moments and segmented merge of one word's cells sorted by bank.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_merge (
    input  wire                              clk,
    input  wire                              rst,
    input  wire [                      31:0] s_valid,
    input  wire [32*`ABD_ACC_BANK_WIDTH-1:0] s_key,
    input  wire [32*`ABD_ACC_CELL_WIDTH-1:0] s_cell,
    output wire [                      31:0] m_valid,          // run ends, one per cluster
    output wire [                  32*2-1:0] m_slot,
    output wire [32*`ABD_ACC_BANK_WIDTH-1:0] m_compact_shift,
    output wire [32*`ABD_ACC_BANK_WIDTH-1:0] m_expand_shift,
    output wire [ 32*`ABD_ACC_INC_WIDTH-1:0] m_increment
);

  localparam ENTRIES = 32;
  localparam LEVELS = 5;
  localparam KEY_WIDTH = `ABD_ACC_BANK_WIDTH;
  localparam CELL_WIDTH = `ABD_ACC_CELL_WIDTH;
  localparam INC_WIDTH = `ABD_ACC_INC_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam ROW_WIDTH = `ABD_ROW_WIDTH;
  localparam PHI_WIDTH = `ABD_PHI_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam EX_WIDTH = ENERGY_WIDTH + ROW_WIDTH;
  localparam EX2_WIDTH = ENERGY_WIDTH + 2 * ROW_WIDTH;
  localparam EY_WIDTH = ENERGY_WIDTH + PHI_WIDTH;
  localparam EY2_WIDTH = ENERGY_WIDTH + 2 * PHI_WIDTH;
  localparam EL_WIDTH = ENERGY_WIDTH + LAYER_WIDTH;
  localparam EL2_WIDTH = ENERGY_WIDTH + 2 * LAYER_WIDTH;
  localparam COUNT_WIDTH = 6;

  // Merged totals, with a carry bit on top of those above 32 bits
  localparam EX2_TOTAL_WIDTH = EX2_WIDTH + 6;
  localparam EY2_TOTAL_WIDTH = EY2_WIDTH + 6;
  localparam EL2_TOTAL_WIDTH = EL2_WIDTH + 6;

  genvar entry;
  genvar level;

  // STAGE A: SQUARES, JOIN FLAGS, RUN ENDS
  wire [LEVELS*ENTRIES-1:0] join_a;
  wire [ENTRIES-1:0] run_end_a;

  reg [ENTRIES-1:0] valid_a_reg;
  reg [ENTRIES-1:0] run_end_a_reg;
  reg [LEVELS*ENTRIES-1:0] join_a_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] key_a_reg;
  reg [ENTRIES*CELL_WIDTH-1:0] cell_a_reg;
  reg [ENTRIES*2*ROW_WIDTH-1:0] row_square_a_reg;
  reg [ENTRIES*2*PHI_WIDTH-1:0] phi_square_a_reg;
  reg [ENTRIES*2*LAYER_WIDTH-1:0] layer_square_a_reg;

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
    cell_a_reg <= s_cell;
  end

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_square
      wire [ CELL_WIDTH-1:0] record = s_cell[entry*CELL_WIDTH+:CELL_WIDTH];
      wire [  ROW_WIDTH-1:0] row = record[`ABD_ACC_CELL_ROW];
      wire [  PHI_WIDTH-1:0] phi = record[`ABD_ACC_CELL_PHI];
      wire [LAYER_WIDTH-1:0] layer = record[`ABD_ACC_CELL_LAYER];

      always @(posedge clk) begin
        row_square_a_reg[entry*2*ROW_WIDTH+:2*ROW_WIDTH] <= row * row;
        phi_square_a_reg[entry*2*PHI_WIDTH+:2*PHI_WIDTH] <= phi * phi;
        layer_square_a_reg[entry*2*LAYER_WIDTH+:2*LAYER_WIDTH] <= layer * layer;
      end
    end
  endgenerate

  // STAGE B: PRODUCTS AND ROUTE SHIFTS
  // Run ends before each entry, as a log-depth prefix count that never exceeds 31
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
  reg [ENTRIES*2-1:0] slot_b_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] compact_shift_b_reg;
  reg [ENTRIES*KEY_WIDTH-1:0] expand_shift_b_reg;
  reg [ENTRIES*ENERGY_WIDTH-1:0] energy_b_reg;
  reg [ENTRIES*EX_WIDTH-1:0] ex_b_reg;
  reg [ENTRIES*EX2_WIDTH-1:0] ex2_b_reg;
  reg [ENTRIES*EY_WIDTH-1:0] ey_b_reg;
  reg [ENTRIES*EY2_WIDTH-1:0] ey2_b_reg;
  reg [ENTRIES*EL_WIDTH-1:0] el_b_reg;
  reg [ENTRIES*EL2_WIDTH-1:0] el2_b_reg;
  reg [ENTRIES*3*ENERGY_WIDTH-1:0] region_energy_b_reg;
  reg [ENTRIES*LAYER_WIDTH-1:0] layer_b_reg;

  always @(posedge clk) begin
    if (rst) valid_b_reg <= {ENTRIES{1'b0}};
    else valid_b_reg <= valid_a_reg;
  end

  always @(posedge clk) begin
    run_end_b_reg <= run_end_a_reg;
    join_b_reg <= join_a_reg;
  end

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_product
      localparam [KEY_WIDTH-1:0] POSITION = entry;

      wire [CELL_WIDTH-1:0] record = cell_a_reg[entry*CELL_WIDTH+:CELL_WIDTH];
      wire [ENERGY_WIDTH-1:0] energy = record[`ABD_ACC_CELL_ENERGY];
      wire [1:0] region = record[`ABD_ACC_CELL_REGION];
      wire [KEY_WIDTH-1:0] ends_before = ends_chain[(LEVELS*ENTRIES+entry)*KEY_WIDTH+:KEY_WIDTH];

      always @(posedge clk) begin
        slot_b_reg[entry*2+:2] <= record[`ABD_ACC_CELL_SLOT];
        compact_shift_b_reg[entry*KEY_WIDTH+:KEY_WIDTH] <= POSITION - ends_before;
        expand_shift_b_reg[entry*KEY_WIDTH+:KEY_WIDTH] <=
            key_a_reg[entry*KEY_WIDTH+:KEY_WIDTH] - ends_before;
        energy_b_reg[entry*ENERGY_WIDTH+:ENERGY_WIDTH] <= energy;
        ex_b_reg[entry*EX_WIDTH+:EX_WIDTH] <= energy * record[`ABD_ACC_CELL_ROW];
        ex2_b_reg[entry*EX2_WIDTH+:EX2_WIDTH] <= energy * row_square_a_reg[entry*2*ROW_WIDTH+:2*ROW_WIDTH];
        ey_b_reg[entry*EY_WIDTH+:EY_WIDTH] <= energy * record[`ABD_ACC_CELL_PHI];
        ey2_b_reg[entry*EY2_WIDTH+:EY2_WIDTH] <= energy * phi_square_a_reg[entry*2*PHI_WIDTH+:2*PHI_WIDTH];
        el_b_reg[entry*EL_WIDTH+:EL_WIDTH] <= energy * record[`ABD_ACC_CELL_LAYER];
        el2_b_reg[entry*EL2_WIDTH+:EL2_WIDTH] <=
            energy * layer_square_a_reg[entry*2*LAYER_WIDTH+:2*LAYER_WIDTH];
        region_energy_b_reg[(entry*3+0)*ENERGY_WIDTH+:ENERGY_WIDTH] <=
            region == 2'd0 ? energy : {ENERGY_WIDTH{1'b0}};
        region_energy_b_reg[(entry*3+1)*ENERGY_WIDTH+:ENERGY_WIDTH] <=
            region == 2'd1 ? energy : {ENERGY_WIDTH{1'b0}};
        region_energy_b_reg[(entry*3+2)*ENERGY_WIDTH+:ENERGY_WIDTH] <=
            region == 2'd2 ? energy : {ENERGY_WIDTH{1'b0}};
        layer_b_reg[entry*LAYER_WIDTH+:LAYER_WIDTH] <= record[`ABD_ACC_CELL_LAYER];
      end
    end
  endgenerate

  // STAGES C AND D: SEGMENTED MERGE
  // The segment sums register their carry-save pair at the end of stage C and add it in stage D
  wire [ENTRIES*(ENERGY_WIDTH+5)-1:0] energy_total;
  wire [ENTRIES*(EX_WIDTH+5)-1:0] ex_total;
  wire [ENTRIES*EX2_TOTAL_WIDTH-1:0] ex2_total;
  wire [ENTRIES*(EY_WIDTH+5)-1:0] ey_total;
  wire [ENTRIES*EY2_TOTAL_WIDTH-1:0] ey2_total;
  wire [ENTRIES*(EL_WIDTH+5)-1:0] el_total;
  wire [ENTRIES*EL2_TOTAL_WIDTH-1:0] el2_total;
  wire [3*ENTRIES*(ENERGY_WIDTH+5)-1:0] region_total;
  wire [ENTRIES*COUNT_WIDTH-1:0] count_total;
  wire [ENTRIES*LAYER_WIDTH-1:0] first_layer;
  wire [ENTRIES*LAYER_WIDTH-1:0] last_layer;
  reg [ENTRIES*LAYER_WIDTH-1:0] first_layer_reg;
  reg [ENTRIES*LAYER_WIDTH-1:0] last_layer_reg;

  // Operands widened by the five bits that a run of 32 can add
  wire [ENTRIES*(ENERGY_WIDTH+5)-1:0] energy_wide;
  wire [ENTRIES*(EX_WIDTH+5)-1:0] ex_wide;
  wire [ENTRIES*(EX2_WIDTH+5)-1:0] ex2_wide;
  wire [ENTRIES*(EY_WIDTH+5)-1:0] ey_wide;
  wire [ENTRIES*(EY2_WIDTH+5)-1:0] ey2_wide;
  wire [ENTRIES*(EL_WIDTH+5)-1:0] el_wide;
  wire [ENTRIES*(EL2_WIDTH+5)-1:0] el2_wide;
  wire [3*ENTRIES*(ENERGY_WIDTH+5)-1:0] region_wide;
  wire [ENTRIES*COUNT_WIDTH-1:0] count_one;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_widen
      assign energy_wide[entry*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5] = {
        5'd0, energy_b_reg[entry*ENERGY_WIDTH+:ENERGY_WIDTH]
      };
      assign ex_wide[entry*(EX_WIDTH+5)+:EX_WIDTH+5] = {5'd0, ex_b_reg[entry*EX_WIDTH+:EX_WIDTH]};
      assign ex2_wide[entry*(EX2_WIDTH+5)+:EX2_WIDTH+5] = {
        5'd0, ex2_b_reg[entry*EX2_WIDTH+:EX2_WIDTH]
      };
      assign ey_wide[entry*(EY_WIDTH+5)+:EY_WIDTH+5] = {5'd0, ey_b_reg[entry*EY_WIDTH+:EY_WIDTH]};
      assign ey2_wide[entry*(EY2_WIDTH+5)+:EY2_WIDTH+5] = {
        5'd0, ey2_b_reg[entry*EY2_WIDTH+:EY2_WIDTH]
      };
      assign el_wide[entry*(EL_WIDTH+5)+:EL_WIDTH+5] = {5'd0, el_b_reg[entry*EL_WIDTH+:EL_WIDTH]};
      assign el2_wide[entry*(EL2_WIDTH+5)+:EL2_WIDTH+5] = {
        5'd0, el2_b_reg[entry*EL2_WIDTH+:EL2_WIDTH]
      };
      assign count_one[entry*COUNT_WIDTH+:COUNT_WIDTH] = {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1};

      for (level = 0; level < 3; level = level + 1) begin : g_region
        assign region_wide[(level*ENTRIES+entry)*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5] = {
          5'd0, region_energy_b_reg[(entry*3+level)*ENERGY_WIDTH+:ENERGY_WIDTH]
        };
      end
    end

    for (level = 0; level < 3; level = level + 1) begin : g_region_sum
      abd_acc_segment_sum #(
          .WIDTH(ENERGY_WIDTH + 5)
      ) u_region (
          .clk(clk),
          .value(region_wide[level*ENTRIES*(ENERGY_WIDTH+5)+:ENTRIES*(ENERGY_WIDTH+5)]),
          .join_left(join_b_reg),
          .total(region_total[level*ENTRIES*(ENERGY_WIDTH+5)+:ENTRIES*(ENERGY_WIDTH+5)])
      );
    end
  endgenerate

  abd_acc_segment_sum #(
      .WIDTH(ENERGY_WIDTH + 5)
  ) u_energy (
      .clk(clk),
      .value(energy_wide),
      .join_left(join_b_reg),
      .total(energy_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EX_WIDTH + 5)
  ) u_ex (
      .clk(clk),
      .value(ex_wide),
      .join_left(join_b_reg),
      .total(ex_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EX2_WIDTH + 5)
  ) u_ex2 (
      .clk(clk),
      .value(ex2_wide),
      .join_left(join_b_reg),
      .total(ex2_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EY_WIDTH + 5)
  ) u_ey (
      .clk(clk),
      .value(ey_wide),
      .join_left(join_b_reg),
      .total(ey_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EY2_WIDTH + 5)
  ) u_ey2 (
      .clk(clk),
      .value(ey2_wide),
      .join_left(join_b_reg),
      .total(ey2_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EL_WIDTH + 5)
  ) u_el (
      .clk(clk),
      .value(el_wide),
      .join_left(join_b_reg),
      .total(el_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(EL2_WIDTH + 5)
  ) u_el2 (
      .clk(clk),
      .value(el2_wide),
      .join_left(join_b_reg),
      .total(el2_total)
  );

  abd_acc_segment_sum #(
      .WIDTH(COUNT_WIDTH)
  ) u_count (
      .clk(clk),
      .value(count_one),
      .join_left(join_b_reg),
      .total(count_total)
  );

  abd_acc_segment_extreme #(
      .WIDTH  (LAYER_WIDTH),
      .MAXIMUM(0)
  ) u_first (
      .value(layer_b_reg),
      .join_left(join_b_reg),
      .extreme(first_layer)
  );

  abd_acc_segment_extreme #(
      .WIDTH  (LAYER_WIDTH),
      .MAXIMUM(1)
  ) u_last (
      .value(layer_b_reg),
      .join_left(join_b_reg),
      .extreme(last_layer)
  );

  always @(posedge clk) begin
    first_layer_reg <= first_layer;
    last_layer_reg  <= last_layer;
  end

  // STAGE C REGISTERS
  reg [ENTRIES-1:0] valid_c_reg;
  reg [ENTRIES*2-1:0] slot_c_reg;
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
  reg [ENTRIES*2-1:0] slot_d_reg;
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

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_increment
      wire [INC_WIDTH-1:0] increment;

      assign increment[`ABD_ACC_INC_E] = energy_total[entry*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5];
      assign increment[`ABD_ACC_INC_EX] = ex_total[entry*(EX_WIDTH+5)+:EX_WIDTH+5];
      assign increment[`ABD_ACC_INC_EX2] = ex2_total[entry*EX2_TOTAL_WIDTH+:EX2_TOTAL_WIDTH];
      assign increment[`ABD_ACC_INC_EY] = ey_total[entry*(EY_WIDTH+5)+:EY_WIDTH+5];
      assign increment[`ABD_ACC_INC_EY2] = ey2_total[entry*EY2_TOTAL_WIDTH+:EY2_TOTAL_WIDTH];
      assign increment[`ABD_ACC_INC_EL] = el_total[entry*(EL_WIDTH+5)+:EL_WIDTH+5];
      assign increment[`ABD_ACC_INC_EL2] = el2_total[entry*EL2_TOTAL_WIDTH+:EL2_TOTAL_WIDTH];
      assign increment[`ABD_ACC_INC_ER0] = region_total[(0*ENTRIES+entry)*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5];
      assign increment[`ABD_ACC_INC_ER1] = region_total[(1*ENTRIES+entry)*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5];
      assign increment[`ABD_ACC_INC_ER2] = region_total[(2*ENTRIES+entry)*(ENERGY_WIDTH+5)+:ENERGY_WIDTH+5];
      assign increment[`ABD_ACC_INC_COUNT] = count_total[entry*COUNT_WIDTH+:COUNT_WIDTH];
      assign increment[`ABD_ACC_INC_FIRST] = first_layer_reg[entry*LAYER_WIDTH+:LAYER_WIDTH];
      assign increment[`ABD_ACC_INC_LAST] = last_layer_reg[entry*LAYER_WIDTH+:LAYER_WIDTH];

      always @(posedge clk) begin
        increment_d_reg[entry*INC_WIDTH+:INC_WIDTH] <= increment;
      end
    end
  endgenerate

  assign m_valid = valid_d_reg;
  assign m_slot = slot_d_reg;
  assign m_compact_shift = compact_shift_d_reg;
  assign m_expand_shift = expand_shift_d_reg;
  assign m_increment = increment_d_reg;

endmodule
