// Cluster accumulator: per-cluster sums of the released words, handed off four clusters per cycle.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc #(
    parameter CELLS = `ABD_RECORDS_PER_CYCLE,
    parameter BANKS = `ABD_ACC_BANKS,
    parameter SEED_LANES = `ABD_SEED_WINDOW,
    parameter SEND_LANES = `ABD_ACC_SEND_LANES
) (
    input  wire                                      clk,
    input  wire                                      rst,
    // Released words
    input  wire                                      s_clu_valid,
    input  wire [                `ABD_SEQ_WIDTH-1:0] s_clu_seq,
    input  wire [                         CELLS-1:0] s_clu_cell_valid,
    input  wire [         CELLS*`ABD_CELL_WIDTH-1:0] s_clu_cell,
    input  wire [          CELLS*`ABD_TOA_WIDTH-1:0] s_clu_cell_toa,
    input  wire [                         CELLS-1:0] s_clu_cell_clustered,
    input  wire [      CELLS*`ABD_SEED_ID_WIDTH-1:0] s_clu_cell_id,
    input  wire [                         CELLS-1:0] s_clu_cell_shared,
    input  wire [      CELLS*`ABD_SEED_ID_WIDTH-1:0] s_clu_cell_second_id,
    input  wire [       CELLS*`ABD_ENERGY_WIDTH-1:0] s_clu_cell_second_energy,
    input  wire [                               6:0] s_clu_floor,
    input  wire                                      s_clu_event_end,
    input  wire [                `ABD_SEQ_WIDTH-1:0] s_clu_event_seq,
    input  wire [            `ABD_EVENT_E_WIDTH-1:0] s_clu_dropped_energy,
    input  wire                                      s_clu_q_cap,
    // Seeds
    input  wire                                      s_sed_valid,
    input  wire [                `ABD_SEQ_WIDTH-1:0] s_sed_seq,
    input  wire [                    SEED_LANES-1:0] s_sed_seed_valid,
    input  wire [SEED_LANES*`ABD_SEED_POS_WIDTH-1:0] s_sed_seed_pos,
    input  wire [                               7:0] s_sed_first_id,
    input  wire [                               6:0] s_sed_rows_done,
    input  wire                                      s_sed_event_end,
    input  wire [                               7:0] s_sed_seed_count,
    input  wire                                      s_sed_seed_cap,
    input  wire                                      s_sed_window_cap,
    // Clusters
    output wire                                      m_acc_valid,
    output wire [                `ABD_SEQ_WIDTH-1:0] m_acc_seq,
    output wire [            `ABD_SEED_ID_WIDTH-1:0] m_acc_base_id,
    output wire [                    SEND_LANES-1:0] m_acc_lane_valid,
    output wire [    SEND_LANES*`ABD_CSUM_WIDTH-1:0] m_acc_csum,
    output wire                                      m_acc_event_end,
    output wire [                `ABD_SEQ_WIDTH-1:0] m_acc_event_seq,
    output wire [                               7:0] m_acc_cluster_count,
    output wire [            `ABD_EVENT_E_WIDTH-1:0] m_acc_unclustered,
    output wire [               `ABD_FLAG_WIDTH-1:0] m_acc_event_flags
);

  localparam KEY_WIDTH = $clog2(BANKS);
  localparam SEED_ORDER = $clog2(SEED_LANES);
  localparam SEND_ORDER = $clog2(SEND_LANES);
  localparam ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam SLOT_WIDTH = ID_WIDTH - KEY_WIDTH;
  localparam CELL_WIDTH = `ABD_ACC_CELL_SLOT_LOW + SLOT_WIDTH;
  localparam INC_WIDTH = `ABD_ACC_INC_WIDTH;
  localparam RAW_WIDTH = `ABD_ACC_RAW_WIDTH;
  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam E_WIDTH = `ABD_EVENT_E_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam ROUTE_WIDTH = SLOT_WIDTH + INC_WIDTH;  // slot and increment

  // A 5-bit key lets five compare-exchange levels share one cycle
  localparam SORT_LEVELS_PER_STAGE = 5;
  localparam TREE_LEVELS = $clog2(CELLS);
  localparam SORT_LEVELS = TREE_LEVELS * (TREE_LEVELS + 1) / 2;
  localparam SORT_LATENCY = (SORT_LEVELS + SORT_LEVELS_PER_STAGE - 1) / SORT_LEVELS_PER_STAGE;
  localparam MERGE_LATENCY = 4;
  localparam ROUTE_LATENCY = 1;
  localparam PAIR_LATENCY = 1;
  localparam UPDATE_DELAY = SORT_LATENCY + MERGE_LATENCY + ROUTE_LATENCY + PAIR_LATENCY;

  genvar position;
  genvar bank;

  // SIZE CHECK
  // A size the RTL cannot take instantiates a module that does not exist, which stops elaboration
  // in every tool. The route network maps the cells of a word one to one onto the banks, and a
  // hand-off group reads one bank per lane.
  generate
    if (BANKS < 2 || BANKS > 32 || BANKS != 1 << KEY_WIDTH) begin : g_bank_check
      abd_acc_banks_not_a_power_of_two_from_2_to_32 u_stop ();
    end
    if (CELLS != BANKS) begin : g_cell_check
      abd_acc_cells_differ_from_banks u_stop ();
    end
    if (SEED_LANES < 2 || SEED_LANES > 32 || SEED_LANES != 1 << SEED_ORDER) begin : g_seed_check
      abd_acc_seed_lanes_not_a_power_of_two_from_2_to_32 u_stop ();
    end
    if (SEND_LANES < 2 || SEND_LANES > BANKS || SEND_LANES != 1 << SEND_ORDER) begin : g_send_check
      abd_acc_send_lanes_not_a_power_of_two_from_2_to_banks u_stop ();
    end
  endgenerate

  // SORT BY BANK
  // The clu window holds at most BANKS consecutive IDs, so the bank key alone tells clusters apart.
  // The primary and the secondary parts are sorted and merged in two networks side by side. Both
  // parts of a cell carry its row, phi, layer, region and ToA.
  wire [CELLS-1:0] sort_valid;
  wire [CELLS-1:0] second_sort_valid;
  wire [CELLS*KEY_WIDTH-1:0] sort_key;
  wire [CELLS*CELL_WIDTH-1:0] sort_cell;
  wire [CELLS*KEY_WIDTH-1:0] second_sort_key;
  wire [CELLS*CELL_WIDTH-1:0] second_sort_cell;
  wire [CELLS-1:0] sorted_valid;
  wire [CELLS*KEY_WIDTH-1:0] sorted_key;
  wire [CELLS*CELL_WIDTH-1:0] sorted_cell;
  wire [CELLS-1:0] second_sorted_valid;
  wire [CELLS*KEY_WIDTH-1:0] second_sorted_key;
  wire [CELLS*CELL_WIDTH-1:0] second_sorted_cell;

  generate
    for (position = 0; position < CELLS; position = position + 1) begin : g_sort_input
      wire [`ABD_CELL_WIDTH-1:0] record = s_clu_cell[position*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      wire [ID_WIDTH-1:0] id = s_clu_cell_id[position*ID_WIDTH+:ID_WIDTH];
      wire [ID_WIDTH-1:0] second_id = s_clu_cell_second_id[position*ID_WIDTH+:ID_WIDTH];
      wire [ENERGY_WIDTH-1:0] second_energy =
          s_clu_cell_second_energy[position*ENERGY_WIDTH+:ENERGY_WIDTH];
      wire [`ABD_TOA_WIDTH-1:0] toa = s_clu_cell_toa[position*`ABD_TOA_WIDTH+:`ABD_TOA_WIDTH];
      wire [CELL_WIDTH-1:0] packed_cell;
      wire [CELL_WIDTH-1:0] second_packed_cell;

      assign packed_cell[`ABD_ACC_CELL_ROW] = record[`ABD_CELL_ROW];
      assign packed_cell[`ABD_ACC_CELL_PHI] = record[`ABD_CELL_PHI];
      assign packed_cell[`ABD_ACC_CELL_ENERGY] = record[`ABD_CELL_ENERGY];
      assign packed_cell[`ABD_ACC_CELL_LAYER] = record[`ABD_CELL_LAYER];
      assign packed_cell[`ABD_ACC_CELL_REGION] = record[`ABD_CELL_REGION];
      assign packed_cell[`ABD_ACC_CELL_TOA] = toa;
      assign packed_cell[`ABD_ACC_CELL_SHARED] = s_clu_cell_shared[position];
      assign packed_cell[CELL_WIDTH-1:`ABD_ACC_CELL_SLOT_LOW] = id[ID_WIDTH-1:KEY_WIDTH];
      assign sort_key[position*KEY_WIDTH+:KEY_WIDTH] = id[KEY_WIDTH-1:0];
      assign sort_cell[position*CELL_WIDTH+:CELL_WIDTH] = packed_cell;

      assign second_packed_cell[`ABD_ACC_CELL_ROW] = record[`ABD_CELL_ROW];
      assign second_packed_cell[`ABD_ACC_CELL_PHI] = record[`ABD_CELL_PHI];
      assign second_packed_cell[`ABD_ACC_CELL_ENERGY] = second_energy;
      assign second_packed_cell[`ABD_ACC_CELL_LAYER] = record[`ABD_CELL_LAYER];
      assign second_packed_cell[`ABD_ACC_CELL_REGION] = record[`ABD_CELL_REGION];
      assign second_packed_cell[`ABD_ACC_CELL_TOA] = toa;
      assign second_packed_cell[`ABD_ACC_CELL_SHARED] = 1'b1;
      assign second_packed_cell[CELL_WIDTH-1:`ABD_ACC_CELL_SLOT_LOW] = second_id[ID_WIDTH-1:KEY_WIDTH];
      assign second_sort_key[position*KEY_WIDTH+:KEY_WIDTH] = second_id[KEY_WIDTH-1:0];
      assign second_sort_cell[position*CELL_WIDTH+:CELL_WIDTH] = second_packed_cell;
    end
  endgenerate

  abd_sort_network #(
      .ENTRIES(CELLS),
      .KEY_WIDTH(KEY_WIDTH),
      .DATA_WIDTH(CELL_WIDTH),
      .LEVELS_PER_STAGE(SORT_LEVELS_PER_STAGE)
  ) u_sort (
      .clk(clk),
      .rst(rst),
      .s_valid(sort_valid),
      .s_key(sort_key),
      .s_data(sort_cell),
      .m_valid(sorted_valid),
      .m_key(sorted_key),
      .m_data(sorted_cell)
  );

  abd_sort_network #(
      .ENTRIES(CELLS),
      .KEY_WIDTH(KEY_WIDTH),
      .DATA_WIDTH(CELL_WIDTH),
      .LEVELS_PER_STAGE(SORT_LEVELS_PER_STAGE)
  ) u_second_sort (
      .clk(clk),
      .rst(rst),
      .s_valid(second_sort_valid),
      .s_key(second_sort_key),
      .s_data(second_sort_cell),
      .m_valid(second_sorted_valid),
      .m_key(second_sorted_key),
      .m_data(second_sorted_cell)
  );

  // MOMENTS AND MERGE
  wire [BANKS-1:0] merged_valid;
  wire [BANKS*SLOT_WIDTH-1:0] merged_slot;
  wire [BANKS*KEY_WIDTH-1:0] merged_compact_shift;
  wire [BANKS*KEY_WIDTH-1:0] merged_expand_shift;
  wire [BANKS*INC_WIDTH-1:0] merged_increment;

  abd_acc_merge #(
      .ENTRIES(CELLS),
      .KEY_WIDTH(KEY_WIDTH),
      .SLOT_WIDTH(SLOT_WIDTH)
  ) u_merge (
      .clk(clk),
      .rst(rst),
      .s_valid(sorted_valid),
      .s_key(sorted_key),
      .s_cell(sorted_cell),
      .m_valid(merged_valid),
      .m_slot(merged_slot),
      .m_compact_shift(merged_compact_shift),
      .m_expand_shift(merged_expand_shift),
      .m_increment(merged_increment)
  );

  wire [BANKS-1:0] second_merged_valid;
  wire [BANKS*SLOT_WIDTH-1:0] second_merged_slot;
  wire [BANKS*KEY_WIDTH-1:0] second_merged_compact_shift;
  wire [BANKS*KEY_WIDTH-1:0] second_merged_expand_shift;
  wire [BANKS*INC_WIDTH-1:0] second_merged_increment;

  abd_acc_merge #(
      .ENTRIES(CELLS),
      .KEY_WIDTH(KEY_WIDTH),
      .SLOT_WIDTH(SLOT_WIDTH)
  ) u_second_merge (
      .clk(clk),
      .rst(rst),
      .s_valid(second_sorted_valid),
      .s_key(second_sorted_key),
      .s_cell(second_sorted_cell),
      .m_valid(second_merged_valid),
      .m_slot(second_merged_slot),
      .m_compact_shift(second_merged_compact_shift),
      .m_expand_shift(second_merged_expand_shift),
      .m_increment(second_merged_increment)
  );

  // ROUTE TO BANKS
  wire [BANKS*ROUTE_WIDTH-1:0] route_data;
  wire [BANKS-1:0] update_valid;
  wire [BANKS*ROUTE_WIDTH-1:0] update_data;
  wire [BANKS*ROUTE_WIDTH-1:0] second_route_data;
  wire [BANKS-1:0] second_update_valid;
  wire [BANKS*ROUTE_WIDTH-1:0] second_update_data;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_route_input
      assign route_data[bank*ROUTE_WIDTH+:ROUTE_WIDTH] = {
        merged_slot[bank*SLOT_WIDTH+:SLOT_WIDTH], merged_increment[bank*INC_WIDTH+:INC_WIDTH]
      };
      assign second_route_data[bank*ROUTE_WIDTH+:ROUTE_WIDTH] = {
        second_merged_slot[bank*SLOT_WIDTH+:SLOT_WIDTH],
        second_merged_increment[bank*INC_WIDTH+:INC_WIDTH]
      };
    end
  endgenerate

  abd_acc_route #(
      .ENTRIES(BANKS),
      .DATA_WIDTH(ROUTE_WIDTH)
  ) u_route (
      .clk(clk),
      .rst(rst),
      .s_valid(merged_valid),
      .s_compact_shift(merged_compact_shift),
      .s_expand_shift(merged_expand_shift),
      .s_data(route_data),
      .m_valid(update_valid),
      .m_data(update_data)
  );

  abd_acc_route #(
      .ENTRIES(BANKS),
      .DATA_WIDTH(ROUTE_WIDTH)
  ) u_second_route (
      .clk(clk),
      .rst(rst),
      .s_valid(second_merged_valid),
      .s_compact_shift(second_merged_compact_shift),
      .s_expand_shift(second_merged_expand_shift),
      .s_data(second_route_data),
      .m_valid(second_update_valid),
      .m_data(second_update_data)
  );

  // PAIR SUM PER BANK
  // Both merged sets lie in the word's window of BANKS consecutive IDs, so the two entries of a
  // bank belong to one cluster and are added before the bank update.
  wire [BANKS-1:0] bank_valid;
  wire [BANKS*SLOT_WIDTH-1:0] bank_slot;
  wire [BANKS*INC_WIDTH-1:0] bank_increment;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_pair
      abd_acc_pair #(
          .SLOT_WIDTH(SLOT_WIDTH)
      ) u_pair (
          .clk(clk),
          .rst(rst),
          .s_primary_valid(update_valid[bank]),
          .s_primary_slot(update_data[bank*ROUTE_WIDTH+INC_WIDTH+:SLOT_WIDTH]),
          .s_primary_increment(update_data[bank*ROUTE_WIDTH+:INC_WIDTH]),
          .s_second_valid(second_update_valid[bank]),
          .s_second_slot(second_update_data[bank*ROUTE_WIDTH+INC_WIDTH+:SLOT_WIDTH]),
          .s_second_increment(second_update_data[bank*ROUTE_WIDTH+:INC_WIDTH]),
          .m_valid(bank_valid[bank]),
          .m_slot(bank_slot[bank*SLOT_WIDTH+:SLOT_WIDTH]),
          .m_increment(bank_increment[bank*INC_WIDTH+:INC_WIDTH])
      );
    end
  endgenerate

  // WORD SIDE BAND
  // Every eight banks take their own copy of the word's tag
  localparam BANKS_PER_TAG = 8;
  localparam TAG_COPIES = (BANKS + BANKS_PER_TAG - 1) / BANKS_PER_TAG;
  localparam TAG_WIDTH = `ABD_ACC_TAG_WIDTH;

  wire word_valid;
  wire [SEQ_WIDTH-1:0] word_seq;
  wire [6:0] word_floor;
  wire [ENERGY_WIDTH+4:0] word_unclustered;
  wire end_valid;
  wire [SEQ_WIDTH-1:0] end_seq;
  wire [E_WIDTH-1:0] end_dropped_energy;
  wire end_q_cap;
  wire [TAG_COPIES*TAG_WIDTH-1:0] bank_tag;

  abd_acc_word #(
      .CELLS(CELLS),
      .UPDATE_DELAY(UPDATE_DELAY),
      .TAG_COPIES(TAG_COPIES)
  ) u_word (
      .clk(clk),
      .rst(rst),
      .s_clu_valid(s_clu_valid),
      .s_clu_seq(s_clu_seq),
      .s_clu_cell_valid(s_clu_cell_valid),
      .s_clu_cell(s_clu_cell),
      .s_clu_cell_clustered(s_clu_cell_clustered),
      .s_clu_cell_shared(s_clu_cell_shared),
      .s_clu_floor(s_clu_floor),
      .s_clu_event_end(s_clu_event_end),
      .s_clu_event_seq(s_clu_event_seq),
      .s_clu_dropped_energy(s_clu_dropped_energy),
      .s_clu_q_cap(s_clu_q_cap),
      .sort_valid(sort_valid),
      .second_sort_valid(second_sort_valid),
      .word_valid(word_valid),
      .word_seq(word_seq),
      .word_floor(word_floor),
      .word_unclustered(word_unclustered),
      .end_valid(end_valid),
      .end_seq(end_seq),
      .end_dropped_energy(end_dropped_energy),
      .end_q_cap(end_q_cap),
      .bank_tag(bank_tag)
  );

  // SEEDS
  localparam TAGS = `ABD_ACC_TAGS;

  wire [TAGS-1:0] seed_live;
  wire [TAGS*SEQ_WIDTH-1:0] seed_seq;
  wire [TAGS*8-1:0] seed_known_count;
  wire [TAGS-1:0] seed_count_final;
  wire [TAGS*8-1:0] seed_count;
  wire [TAGS-1:0] seed_cap;
  wire [TAGS-1:0] seed_window_cap;
  wire [TAGS-1:0] seed_release;
  wire [2*TAG_WIDTH-3:0] seed_read_tag_high;
  wire seed_read_half;
  wire [ID_WIDTH-1:0] seed_read_id;
  wire [`ABD_ROW_WIDTH-1:0] seed_read_row;

  abd_acc_seeds #(
      .LANES(SEED_LANES)
  ) u_seeds (
      .clk(clk),
      .rst(rst),
      .s_sed_valid(s_sed_valid),
      .s_sed_seq(s_sed_seq),
      .s_sed_seed_valid(s_sed_seed_valid),
      .s_sed_seed_pos(s_sed_seed_pos),
      .s_sed_first_id(s_sed_first_id),
      .s_sed_event_end(s_sed_event_end),
      .s_sed_seed_count(s_sed_seed_count),
      .s_sed_seed_cap(s_sed_seed_cap),
      .s_sed_window_cap(s_sed_window_cap),
      .release_tag(seed_release),
      .live(seed_live),
      .seq(seed_seq),
      .known_count(seed_known_count),
      .count_final(seed_count_final),
      .count(seed_count),
      .seed_cap(seed_cap),
      .window_cap(seed_window_cap),
      .read_tag_high(seed_read_tag_high),
      .read_half(seed_read_half),
      .read_id(seed_read_id),
      .read_row(seed_read_row)
  );

  // CLUSTER STORE
  wire [BANKS-1:0] bank_send_valid;
  wire [BANKS*`ABD_ACC_TAG_WIDTH-1:0] bank_send_tag;
  wire [BANKS*SLOT_WIDTH-1:0] bank_send_slot;
  wire [BANKS*RAW_WIDTH-1:0] bank_held_raw;
  wire [BANKS*RAW_WIDTH-1:0] bank_store_raw;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      abd_acc_bank #(
          .SLOT_WIDTH(SLOT_WIDTH)
      ) u_bank (
          .clk(clk),
          .rst(rst),
          .s_valid(bank_valid[bank]),
          .s_tag(bank_tag[(bank/BANKS_PER_TAG)*TAG_WIDTH+:TAG_WIDTH]),
          .s_slot(bank_slot[bank*SLOT_WIDTH+:SLOT_WIDTH]),
          .s_increment(bank_increment[bank*INC_WIDTH+:INC_WIDTH]),
          .send_valid(bank_send_valid[bank]),
          .send_tag(bank_send_tag[bank*`ABD_ACC_TAG_WIDTH+:`ABD_ACC_TAG_WIDTH]),
          .send_slot(bank_send_slot[bank*SLOT_WIDTH+:SLOT_WIDTH]),
          .send_held_raw(bank_held_raw[bank*RAW_WIDTH+:RAW_WIDTH]),
          .send_store_raw(bank_store_raw[bank*RAW_WIDTH+:RAW_WIDTH])
      );
    end
  endgenerate

  // CLOSE AND HAND-OFF
  abd_acc_send #(
      .BANKS(BANKS),
      .LANES(SEND_LANES),
      .SLOT_WIDTH(SLOT_WIDTH)
  ) u_send (
      .clk(clk),
      .rst(rst),
      .word_valid(word_valid),
      .word_seq(word_seq),
      .word_floor(word_floor),
      .word_unclustered(word_unclustered),
      .end_valid(end_valid),
      .end_seq(end_seq),
      .end_dropped_energy(end_dropped_energy),
      .end_q_cap(end_q_cap),
      .seed_live(seed_live),
      .seed_seq(seed_seq),
      .seed_known_count(seed_known_count),
      .seed_count_final(seed_count_final),
      .seed_count(seed_count),
      .seed_cap(seed_cap),
      .seed_window_cap(seed_window_cap),
      .seed_release(seed_release),
      .seed_read_tag_high(seed_read_tag_high),
      .seed_read_half(seed_read_half),
      .seed_read_id(seed_read_id),
      .seed_read_row(seed_read_row),
      .bank_send_valid(bank_send_valid),
      .bank_send_tag(bank_send_tag),
      .bank_send_slot(bank_send_slot),
      .bank_held_raw(bank_held_raw),
      .bank_store_raw(bank_store_raw),
      .m_acc_valid(m_acc_valid),
      .m_acc_seq(m_acc_seq),
      .m_acc_base_id(m_acc_base_id),
      .m_acc_lane_valid(m_acc_lane_valid),
      .m_acc_csum(m_acc_csum),
      .m_acc_event_end(m_acc_event_end),
      .m_acc_event_seq(m_acc_event_seq),
      .m_acc_cluster_count(m_acc_cluster_count),
      .m_acc_unclustered(m_acc_unclustered),
      .m_acc_event_flags(m_acc_event_flags)
  );

endmodule
