// Cell release, nearest-seed assignment and the split of shared cells, 32 cells per cycle.
`include "abd_ctp_defs.vh"

module abd_clu #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter SEED_WINDOW = `ABD_SEED_WINDOW,  // window cap of the seed finder
    parameter SEEDS_MAX = `ABD_SEEDS_MAX,  // seed cap of the seed finder
    parameter ROWS = `ABD_ROWS  // every cell and seed lies in a lower row
) (
    input  wire                                            clk,
    input  wire                                            rst,
    input  wire                                            s_unp_valid,
    input  wire [                      `ABD_SEQ_WIDTH-1:0] s_unp_seq,
    input  wire                                            s_unp_epoch,
    input  wire                                            s_unp_tc,
    input  wire                                            s_unp_tc_end,
    input  wire [                                     6:0] s_unp_open_row,
    input  wire [                                     6:0] s_unp_open_next,
    input  wire [                      `ABD_ROW_WIDTH-1:0] s_unp_pair,
    input  wire [                   RECORDS_PER_CYCLE-1:0] s_unp_cell_valid,
    input  wire [   RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] s_unp_cell,
    input  wire [    RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] s_unp_cell_toa,
    input  wire                                            s_sed_valid,
    input  wire [                      `ABD_SEQ_WIDTH-1:0] s_sed_seq,
    input  wire [                         SEED_WINDOW-1:0] s_sed_seed_valid,
    input  wire [     SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] s_sed_seed_pos,
    input  wire [  SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] s_sed_seed_weight,
    input  wire [                                     7:0] s_sed_first_id,
    input  wire [                                     6:0] s_sed_rows_done,
    input  wire                                            s_sed_event_end,
    input  wire [                                     7:0] s_sed_seed_count,
    input  wire                                            s_sed_seed_cap,
    input  wire                                            s_sed_window_cap,
    input  wire                                            cfg_valid,
    input  wire                                            cfg_write,
    input  wire [                 `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input  wire [                      `ABD_CFG_WDATA_CLU] cfg_wdata,
    input  wire                                            cfg_bank,
    input  wire                                            cfg_copy,
    input  wire                                            stat_clear,
    output wire [                 `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output wire                                            cfg_hit,
    input  wire [                       `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [                       `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output wire                                            m_clu_valid,
    output wire [                      `ABD_SEQ_WIDTH-1:0] m_clu_seq,
    output wire [                   RECORDS_PER_CYCLE-1:0] m_clu_cell_valid,
    output wire [   RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] m_clu_cell,
    output wire [    RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] m_clu_cell_toa,
    output wire [                   RECORDS_PER_CYCLE-1:0] m_clu_cell_clustered,
    output wire [RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_id,
    output wire [                   RECORDS_PER_CYCLE-1:0] m_clu_cell_shared,
    output wire [RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_second_id,
    output wire [ RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] m_clu_cell_second_energy,
    output wire [                                     6:0] m_clu_floor,
    output wire                                            m_clu_event_end,
    output wire [                      `ABD_SEQ_WIDTH-1:0] m_clu_event_seq,
    output wire [                  `ABD_EVENT_E_WIDTH-1:0] m_clu_dropped_energy,
    output wire                                            m_clu_q_cap
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam POSITION_WIDTH = `ABD_ROW_WIDTH + `ABD_PHI_WIDTH + `ABD_LAYER_WIDTH;
  localparam PAYLOAD_WIDTH = `ABD_CELL_WIDTH - POSITION_WIDTH;
  localparam INDEX_WIDTH = $clog2(SEED_WINDOW);
  localparam ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam ADDR_WIDTH = 7;
  localparam FLOOR_WIDTH = 7;
  localparam WORD_WIDTH = CELLS * POSITION_WIDTH + CELLS + `ABD_ROW_WIDTH + FLOOR_WIDTH;
  localparam PAYLOAD_WORD_WIDTH = CELLS * PAYLOAD_WIDTH;
  localparam TOA_WIDTH = `ABD_TOA_WIDTH;
  localparam TIMED_CELLS = CELLS - CELLS / 4;  // cells of the record lanes in time mode
  localparam SPARE_WIDTH = (CELLS - TIMED_CELLS) * PAYLOAD_WIDTH;
  localparam TOA_WORD_WIDTH = TIMED_CELLS * TOA_WIDTH;
  localparam LAYERS = `ABD_LAYERS;
  localparam [`ABD_LAYER_WIDTH-1:0] LAYER_MAX = `ABD_LAYER_MAX;
  localparam WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam ATTEN_WIDTH = `ABD_SPLIT_ATTEN_WIDTH;
  localparam ATTEN_ENTRIES = `ABD_SPLIT_ATTEN_ENTRIES;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam REST_WIDTH = PAYLOAD_WIDTH - ENERGY_WIDTH;  // payload above the energy field

  // SIZE CHECK
  // A size the unit cannot take instantiates a module that does not exist, so elaboration stops.
  // The nearest-seed search needs four levels at least, the seed table holds at least two window
  // blocks and its IDs fit the ID field, the dropped-energy sum has room for 32 cells, and the
  // row tables cover the eight rows of a window. The spare payload of a time-mode word holds the
  // ToA of every record lane cell.
  localparam SEED_LIMIT = 1 << `ABD_SEED_ID_WIDTH;
  localparam ROW_LIMIT = 1 << `ABD_ROW_WIDTH;

  generate
    if (RECORDS_PER_CYCLE < 2 || RECORDS_PER_CYCLE > 32 || SEED_WINDOW < 16 ||
        (SEED_WINDOW & (SEED_WINDOW - 1)) != 0 || SEEDS_MAX < 2 * SEED_WINDOW ||
        SEEDS_MAX > SEED_LIMIT || (SEEDS_MAX & (SEEDS_MAX - 1)) != 0 || ROWS < 8 ||
        ROWS > ROW_LIMIT || (ROWS & (ROWS - 1)) != 0 || SPARE_WIDTH < TOA_WORD_WIDTH)
    begin : g_size_check
      abd_clu_size_not_supported u_stop ();
    end
  endgenerate

  // ADMISSION AND RELEASE
  wire                          store_valid;
  wire [        ADDR_WIDTH-1:0] store_address;
  wire                          send_valid;
  wire [        ADDR_WIDTH-1:0] send_address;
  wire                          send_slot;
  wire [    `ABD_SEQ_WIDTH-1:0] send_seq;
  wire                          send_epoch;
  wire                          closed_valid;
  wire                          closed_slot;
  wire [                   7:0] closed_count;
  wire [                  15:0] seed_count;
  wire                          energy_write_valid;
  wire [        ADDR_WIDTH-1:0] energy_write_address;
  wire [      ENERGY_WIDTH+4:0] energy_write_data;
  wire [      ENERGY_WIDTH+4:0] energy_read;
  wire                          end_valid;
  wire [    `ABD_SEQ_WIDTH-1:0] end_seq;
  wire [`ABD_EVENT_E_WIDTH-1:0] end_dropped_energy;
  wire [      ENERGY_WIDTH+4:0] end_release_energy;
  wire                          end_q_cap;

  wire [`ABD_P_WIDTH-1:0] arrival_period = s_unp_epoch ? cfg_scalars1[`ABD_CS_P] :
      cfg_scalars0[`ABD_CS_P];

  abd_clu_control #(
      .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
      .ROWS(ROWS)
  ) u_control (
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
      .store_valid(store_valid),
      .store_address(store_address),
      .send_valid(send_valid),
      .send_address(send_address),
      .send_slot(send_slot),
      .send_seq(send_seq),
      .send_epoch(send_epoch),
      .closed_valid(closed_valid),
      .closed_slot(closed_slot),
      .closed_count(closed_count),
      .seed_count(seed_count),
      .arrival_period(arrival_period),
      .energy_write_valid(energy_write_valid),
      .energy_write_address(energy_write_address),
      .energy_write_data(energy_write_data),
      .energy_read(energy_read),
      .end_valid(end_valid),
      .end_seq(end_seq),
      .end_dropped_energy(end_dropped_energy),
      .end_release_energy(end_release_energy),
      .end_q_cap(end_q_cap)
  );

  // WORD RAMS
  // The read ports stay idle in reset, before the pointers and stage valids are known.
  // Row, phi and layer are the low bits of a cell record. They go in one RAM and the rest of each
  // cell in another, read five cycles later, so the wide payload is not carried through the search.
  // In a time-mode word the cells of the time lanes never hold a record, and their payload holds
  // the ToA of the record lane cells instead. The epoch of the word selects the layout on both
  // sides, and its bank keeps its time mode until the last word of the epoch has left.
  reg [CELLS*POSITION_WIDTH-1:0] store_position;
  reg [PAYLOAD_WORD_WIDTH-1:0] store_payload;
  wire [WORD_WIDTH-1:0] word_read;
  wire [PAYLOAD_WORD_WIDTH-1:0] payload_read;

  wire store_time = s_unp_epoch ? cfg_scalars1[`ABD_CS_TIME_MODE] : cfg_scalars0[`ABD_CS_TIME_MODE];

  always @* begin : word_split
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      store_position[c*POSITION_WIDTH+:POSITION_WIDTH] =
          s_unp_cell[c*`ABD_CELL_WIDTH+:POSITION_WIDTH];
      store_payload[c*PAYLOAD_WIDTH+:PAYLOAD_WIDTH] =
          s_unp_cell[c*`ABD_CELL_WIDTH+POSITION_WIDTH+:PAYLOAD_WIDTH];
    end
    if (store_time) begin
      store_payload[TIMED_CELLS*PAYLOAD_WIDTH+:SPARE_WIDTH] = {
        {(SPARE_WIDTH - TOA_WORD_WIDTH) {1'b0}}, s_unp_cell_toa[TOA_WORD_WIDTH-1:0]
      };
    end
  end

  // WRITE REGISTER
  // Stored words reach the RAMs one cycle late, so the admission decision drives no macro pin. The
  // releasable count is taken from the registered row counters and registered again, so a word is
  // read two cycles after its store at the earliest and never while it waits here.
  reg                          write_valid_reg;
  reg [        ADDR_WIDTH-1:0] write_address_reg;
  reg [        WORD_WIDTH-1:0] write_word_reg;
  reg [PAYLOAD_WORD_WIDTH-1:0] write_payload_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= store_valid;
    end
  end

  always @(posedge clk) begin
    write_address_reg <= store_address;
    write_word_reg <= {s_unp_open_row, s_unp_pair, s_unp_cell_valid, store_position};
    write_payload_reg <= store_payload;
  end

  abd_ram_1r1w #(
      .WIDTH(WORD_WIDTH),
      .DEPTH(`ABD_CLU_FIFO_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_word_ram (
      .clk(clk),
      .write_enable(write_valid_reg),
      .write_address(write_address_reg),
      .write_data(write_word_reg),
      .read_enable(send_valid && !rst),
      .read_address(send_address),
      .read_data(word_read)
  );

  // The word sums are written three cycles after the store, at least ten before the release
  abd_ram_1r1w #(
      .WIDTH(ENERGY_WIDTH + 5),
      .DEPTH(`ABD_CLU_FIFO_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_energy_ram (
      .clk(clk),
      .write_enable(energy_write_valid),
      .write_address(energy_write_address),
      .write_data(energy_write_data),
      .read_enable(send_valid && !rst),
      .read_address(send_address),
      .read_data(energy_read)
  );

  // STAGE 1: WINDOW BASE AND RADII
  // Stage n holds a word n cycles after its release decision, and m_clu shows it after ten.
  reg                          s1_valid_reg;
  reg                          s1_slot_reg;
  reg [    `ABD_SEQ_WIDTH-1:0] s1_seq_reg;
  reg                          s1_epoch_reg;
  reg [        ADDR_WIDTH-1:0] s1_address_reg;
  reg                          s1_end_reg;
  reg [    `ABD_SEQ_WIDTH-1:0] s1_end_seq_reg;
  reg [`ABD_EVENT_E_WIDTH-1:0] s1_end_energy_reg;
  reg [      ENERGY_WIDTH+4:0] s1_end_release_reg;
  reg                          s1_end_q_cap_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_end_reg   <= 1'b0;
    end else begin
      s1_valid_reg <= send_valid;
      s1_end_reg   <= end_valid;
    end
  end

  always @(posedge clk) begin
    s1_slot_reg <= send_slot;
    s1_seq_reg <= send_seq;
    s1_epoch_reg <= send_epoch;
    s1_address_reg <= send_address;
    s1_end_seq_reg <= end_seq;
    s1_end_energy_reg <= end_dropped_energy;
    s1_end_release_reg <= end_release_energy;
    s1_end_q_cap_reg <= end_q_cap;
  end

  // A discard takes off the energy of the word released on the cycle before it
  wire [`ABD_EVENT_E_WIDTH-1:0] s1_end_dropped = s1_end_energy_reg -
      {{(`ABD_EVENT_E_WIDTH - ENERGY_WIDTH - 5) {1'b0}}, s1_end_release_reg};

  wire [CELLS*POSITION_WIDTH-1:0] s1_position = word_read[CELLS*POSITION_WIDTH-1:0];
  wire [CELLS-1:0] s1_cell_valid = word_read[CELLS*POSITION_WIDTH+:CELLS];
  wire [`ABD_ROW_WIDTH-1:0] s1_pair = word_read[CELLS*POSITION_WIDTH+CELLS+:`ABD_ROW_WIDTH];
  wire [FLOOR_WIDTH-1:0] s1_floor = word_read[WORD_WIDTH-1-:FLOOR_WIDTH];
  wire s1_time = s1_epoch_reg ? cfg_scalars1[`ABD_CS_TIME_MODE] : cfg_scalars0[`ABD_CS_TIME_MODE];
  wire s1_split = s1_epoch_reg ? cfg_scalars1[`ABD_CS_SPLIT_MODE] :
      cfg_scalars0[`ABD_CS_SPLIT_MODE];

  // R2 TABLE
  wire [LAYERS*`ABD_R2_WIDTH-1:0] r2_bank0;
  wire [LAYERS*`ABD_R2_WIDTH-1:0] r2_bank1;
  reg [`ABD_R2_WIDTH-1:0] s1_r2[0:CELLS-1];
  reg [POSITION_WIDTH-1:0] s1_cell;

  always @* begin : radius_lookup
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      s1_cell  = s1_position[c*POSITION_WIDTH+:POSITION_WIDTH];
      s1_r2[c] = {`ABD_R2_WIDTH{1'b0}};
      if (s1_cell[`ABD_CELL_LAYER] <= LAYER_MAX) begin
        s1_r2[c] = s1_epoch_reg ? r2_bank1[s1_cell[`ABD_CELL_LAYER]*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] :
            r2_bank0[s1_cell[`ABD_CELL_LAYER]*`ABD_R2_WIDTH+:`ABD_R2_WIDTH];
      end
    end
  end

  // SEED WINDOW
  wire [                       ID_WIDTH-1:0] window_base;
  wire [                    SEED_WINDOW-1:0] window_seed_valid;
  wire [SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] window_seed_pos;
  wire [       SEED_WINDOW*WEIGHT_WIDTH-1:0] window_seed_weight;

  abd_clu_seeds #(
      .SEED_WINDOW(SEED_WINDOW),
      .SEEDS_MAX(SEEDS_MAX),
      .ROWS(ROWS)
  ) u_seeds (
      .clk(clk),
      .rst(rst),
      .s_sed_valid(s_sed_valid),
      .s_sed_seq(s_sed_seq),
      .s_sed_seed_valid(s_sed_seed_valid),
      .s_sed_seed_pos(s_sed_seed_pos),
      .s_sed_seed_weight(s_sed_seed_weight),
      .s_sed_first_id(s_sed_first_id),
      .lookup_slot(s1_slot_reg),
      .lookup_seq(s1_seq_reg),
      .lookup_pair(s1_pair),
      .lookup_floor(s1_floor),
      .closed_count_reg(closed_count),
      .slot_count(seed_count),
      .window_base_reg(window_base),
      .window_seed_valid_reg(window_seed_valid),
      .window_seed_pos_reg(window_seed_pos),
      .window_seed_weight_reg(window_seed_weight)
  );

  // STAGES 2 AND 3: WINDOW READ
  reg                            s2_valid_reg;
  reg                            s3_valid_reg;
  reg                            s2_slot_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s2_seq_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s3_seq_reg;
  reg [               CELLS-1:0] s2_cell_valid_reg;
  reg [               CELLS-1:0] s3_cell_valid_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s2_position_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s3_position_reg;
  reg [ CELLS*`ABD_R2_WIDTH-1:0] s2_r2_reg;
  reg [ CELLS*`ABD_R2_WIDTH-1:0] s3_r2_reg;
  reg [         FLOOR_WIDTH-1:0] s2_floor_reg;
  reg [         FLOOR_WIDTH-1:0] s3_floor_reg;
  reg [          ADDR_WIDTH-1:0] s2_address_reg;
  reg [          ADDR_WIDTH-1:0] s3_address_reg;
  reg                            s2_time_reg;
  reg                            s3_time_reg;
  reg                            s2_split_reg;
  reg                            s3_split_reg;
  reg                            s2_epoch_reg;
  reg                            s3_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  // The deadline takes the closed seeds of a released word with the window base
  assign closed_valid = s2_valid_reg;
  assign closed_slot  = s2_slot_reg;

  always @(posedge clk) begin : window_stage_register
    integer c;

    s2_seq_reg <= s1_seq_reg;
    s2_slot_reg <= s1_slot_reg;
    s2_cell_valid_reg <= s1_cell_valid;
    s2_position_reg <= s1_position;
    for (c = 0; c < CELLS; c = c + 1) s2_r2_reg[c*`ABD_R2_WIDTH+:`ABD_R2_WIDTH] <= s1_r2[c];
    s2_floor_reg <= s1_floor;
    s2_address_reg <= s1_address_reg;
    s2_time_reg <= s1_time;
    s2_split_reg <= s1_split;
    s2_epoch_reg <= s1_epoch_reg;
    s3_seq_reg <= s2_seq_reg;
    s3_cell_valid_reg <= s2_cell_valid_reg;
    s3_position_reg <= s2_position_reg;
    s3_r2_reg <= s2_r2_reg;
    s3_floor_reg <= s2_floor_reg;
    s3_address_reg <= s2_address_reg;
    s3_time_reg <= s2_time_reg;
    s3_split_reg <= s2_split_reg;
    s3_epoch_reg <= s2_epoch_reg;
  end

  // STAGES 3 TO 5: TWO NEAREST SEEDS
  reg [SEED_WINDOW*WEIGHT_WIDTH-1:0] s4_weight_reg;
  reg [SEED_WINDOW*WEIGHT_WIDTH-1:0] s5_weight_reg;
  wire [ATTEN_ENTRIES*ATTEN_WIDTH-1:0] atten_bank0;
  wire [ATTEN_ENTRIES*ATTEN_WIDTH-1:0] atten_bank1;
  reg [ATTEN_ENTRIES*ATTEN_WIDTH-1:0] s5_atten_reg;
  wire [CELLS-1:0] first_found;
  wire [CELLS*INDEX_WIDTH-1:0] first_index;
  wire [CELLS*WEIGHT_WIDTH-1:0] first_weight;
  wire [CELLS*ATTEN_WIDTH-1:0] first_atten;
  wire [CELLS-1:0] second_found;
  wire [CELLS*INDEX_WIDTH-1:0] second_index;
  wire [CELLS*WEIGHT_WIDTH-1:0] second_weight;
  wire [CELLS*ATTEN_WIDTH-1:0] second_atten;

  abd_clu_assign #(
      .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
      .SEED_WINDOW(SEED_WINDOW),
      .POSITION_WIDTH(POSITION_WIDTH),
      .INDEX_WIDTH(INDEX_WIDTH)
  ) u_assign (
      .clk(clk),
      .cell_position(s3_position_reg),
      .cell_r2(s3_r2_reg),
      .seed_valid(window_seed_valid),
      .seed_pos(window_seed_pos),
      .seed_weight(s5_weight_reg),
      .atten_table(s5_atten_reg),
      .first_found_reg(first_found),
      .first_index_reg(first_index),
      .first_weight_reg(first_weight),
      .first_atten_reg(first_atten),
      .second_found_reg(second_found),
      .second_index_reg(second_index),
      .second_weight_reg(second_weight),
      .second_atten_reg(second_atten)
  );

  reg                            s4_valid_reg;
  reg                            s5_valid_reg;
  reg                            s6_valid_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s4_seq_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s5_seq_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s6_seq_reg;
  reg [               CELLS-1:0] s4_cell_valid_reg;
  reg [               CELLS-1:0] s5_cell_valid_reg;
  reg [               CELLS-1:0] s6_cell_valid_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s4_position_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s5_position_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s6_position_reg;
  reg [         FLOOR_WIDTH-1:0] s4_floor_reg;
  reg [         FLOOR_WIDTH-1:0] s5_floor_reg;
  reg [         FLOOR_WIDTH-1:0] s6_floor_reg;
  reg [            ID_WIDTH-1:0] s4_base_reg;
  reg [            ID_WIDTH-1:0] s5_base_reg;
  reg [            ID_WIDTH-1:0] s6_base_reg;
  reg [          ADDR_WIDTH-1:0] s4_address_reg;
  reg [          ADDR_WIDTH-1:0] s5_address_reg;
  reg                            s4_time_reg;
  reg                            s5_time_reg;
  reg                            s6_time_reg;
  reg                            s4_split_reg;
  reg                            s5_split_reg;
  reg                            s6_split_reg;
  reg                            s4_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
      s6_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
      s5_valid_reg <= s4_valid_reg;
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_seq_reg <= s3_seq_reg;
    s4_cell_valid_reg <= s3_cell_valid_reg;
    s4_position_reg <= s3_position_reg;
    s4_floor_reg <= s3_floor_reg;
    s4_base_reg <= window_base;
    s4_address_reg <= s3_address_reg;
    s4_time_reg <= s3_time_reg;
    s4_split_reg <= s3_split_reg;
    s4_epoch_reg <= s3_epoch_reg;
    s4_weight_reg <= window_seed_weight;
    s5_seq_reg <= s4_seq_reg;
    s5_cell_valid_reg <= s4_cell_valid_reg;
    s5_position_reg <= s4_position_reg;
    s5_floor_reg <= s4_floor_reg;
    s5_base_reg <= s4_base_reg;
    s5_address_reg <= s4_address_reg;
    s5_time_reg <= s4_time_reg;
    s5_split_reg <= s4_split_reg;
    s5_weight_reg <= s4_weight_reg;
    s6_seq_reg <= s5_seq_reg;
    s6_cell_valid_reg <= s5_cell_valid_reg;
    s6_position_reg <= s5_position_reg;
    s6_floor_reg <= s5_floor_reg;
    s6_base_reg <= s5_base_reg;
    s6_time_reg <= s5_time_reg;
    s6_split_reg <= s5_split_reg;
  end

  // The attenuation table of the word's bank meets the last level of the search
  always @(posedge clk) begin : atten_select_register
    integer entry;

    for (entry = 0; entry < ATTEN_ENTRIES; entry = entry + 1) begin
      s5_atten_reg[entry*ATTEN_WIDTH+:ATTEN_WIDTH] <= s4_epoch_reg ?
          atten_bank1[entry*ATTEN_WIDTH+:ATTEN_WIDTH] : atten_bank0[entry*ATTEN_WIDTH+:ATTEN_WIDTH];
    end
  end

  abd_ram_1r1w #(
      .WIDTH(PAYLOAD_WORD_WIDTH),
      .DEPTH(`ABD_CLU_FIFO_DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_payload_ram (
      .clk(clk),
      .write_enable(write_valid_reg),
      .write_address(write_address_reg),
      .write_data(write_payload_reg),
      .read_enable(s5_valid_reg && !rst),
      .read_address(s5_address_reg),
      .read_data(payload_read)
  );

  // STAGE 6: SPLIT INPUTS
  // The spare payload of a time-mode word is not shown as cell data
  reg [CELLS*ENERGY_WIDTH-1:0] s6_energy;
  reg [CELLS-1:0] s6_share;
  reg [CELLS*REST_WIDTH-1:0] s6_rest;
  reg [CELLS*TOA_WIDTH-1:0] s6_toa;
  reg [PAYLOAD_WIDTH-1:0] s6_payload;

  always @* begin : split_input
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      s6_share[c] = s6_valid_reg && s6_split_reg && s6_cell_valid_reg[c] && second_found[c];
      s6_payload  = payload_read[c*PAYLOAD_WIDTH+:PAYLOAD_WIDTH];
      if (c >= TIMED_CELLS && s6_time_reg) s6_payload = {PAYLOAD_WIDTH{1'b0}};
      s6_energy[c*ENERGY_WIDTH+:ENERGY_WIDTH] = s6_payload[ENERGY_WIDTH-1:0];
      s6_rest[c*REST_WIDTH+:REST_WIDTH] = s6_payload[PAYLOAD_WIDTH-1:ENERGY_WIDTH];
    end

    s6_toa = {CELLS * TOA_WIDTH{1'b0}};
    for (c = 0; c < TIMED_CELLS; c = c + 1) begin
      if (s6_valid_reg && s6_time_reg && s6_cell_valid_reg[c]) begin
        s6_toa[c*TOA_WIDTH+:TOA_WIDTH] =
            payload_read[TIMED_CELLS*PAYLOAD_WIDTH+c*TOA_WIDTH+:TOA_WIDTH];
      end
    end
  end

  // STAGES 6 TO 9: SPLIT ARITHMETIC
  wire [CELLS*ENERGY_WIDTH-1:0] part_first;
  wire [CELLS*ENERGY_WIDTH-1:0] part_second;

  abd_clu_split #(
      .CELLS(CELLS)
  ) u_split (
      .clk(clk),
      .weight_first(first_weight),
      .weight_second(second_weight),
      .atten_first(first_atten),
      .atten_second(second_atten),
      .energy(s6_energy),
      .share(s6_share),
      .part_first(part_first),
      .part_second(part_second)
  );

  // STAGES 7 TO 10: OUTPUT
  wire q_cap_event;

  abd_clu_output #(
      .RECORDS_PER_CYCLE(RECORDS_PER_CYCLE),
      .POSITION_WIDTH(POSITION_WIDTH),
      .INDEX_WIDTH(INDEX_WIDTH)
  ) u_output (
      .clk(clk),
      .rst(rst),
      .word_valid(s6_valid_reg),
      .word_seq(s6_seq_reg),
      .word_cell_valid(s6_cell_valid_reg),
      .word_position(s6_position_reg),
      .word_floor(s6_floor_reg),
      .word_base(s6_base_reg),
      .word_rest(s6_rest),
      .word_toa(s6_toa),
      .word_share(s6_share),
      .first_found(first_found),
      .first_index(first_index),
      .second_index(second_index),
      .part_first(part_first),
      .part_second(part_second),
      .event_end(s1_end_reg),
      .event_seq(s1_end_seq_reg),
      .event_dropped_energy(s1_end_dropped),
      .event_q_cap(s1_end_q_cap_reg),
      .q_cap_event(q_cap_event),
      .m_clu_valid(m_clu_valid),
      .m_clu_seq(m_clu_seq),
      .m_clu_cell_valid(m_clu_cell_valid),
      .m_clu_cell(m_clu_cell),
      .m_clu_cell_toa(m_clu_cell_toa),
      .m_clu_cell_clustered(m_clu_cell_clustered),
      .m_clu_cell_id(m_clu_cell_id),
      .m_clu_cell_shared(m_clu_cell_shared),
      .m_clu_cell_second_id(m_clu_cell_second_id),
      .m_clu_cell_second_energy(m_clu_cell_second_energy),
      .m_clu_floor(m_clu_floor),
      .m_clu_event_end(m_clu_event_end),
      .m_clu_event_seq(m_clu_event_seq),
      .m_clu_dropped_energy(m_clu_dropped_energy),
      .m_clu_q_cap(m_clu_q_cap)
  );

  // CONFIGURATION
  abd_clu_tables u_tables (
      .clk(clk),
      .rst(rst),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .stat_clear(stat_clear),
      .q_cap_event(q_cap_event),
      .cfg_rdata(cfg_rdata),
      .cfg_hit(cfg_hit),
      .r2_bank0(r2_bank0),
      .r2_bank1(r2_bank1),
      .atten_bank0(atten_bank0),
      .atten_bank1(atten_bank1)
  );

  // clu reads only P, the time and split modes of the scalars, and time lane cells carry no ToA
  wire unused_inputs = ^{cfg_scalars0, cfg_scalars1, s_unp_cell_toa[CELLS*TOA_WIDTH-1:TOA_WORD_WIDTH]};

endmodule
