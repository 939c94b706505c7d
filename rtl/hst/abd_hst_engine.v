// Row engine, histogram store and configuration of hst, around its merge and bin slices.
`include "abd_ctp_defs.vh"

module abd_hst_engine #(
    parameter PHI_BINS          = `ABD_PHI_BINS,
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter CONTROL_COPIES    = (PHI_BINS + 7) / 8       // one per eight scatter slices
) (
    input                                                 clk,
    input                                                 rst,
    // unpacker
    input                                                 s_unp_valid,
    input      [                      `ABD_SEQ_WIDTH-1:0] s_unp_seq,
    input                                                 s_unp_epoch,
    input                                                 s_unp_tc,
    input                                                 s_unp_tc_end,
    input      [                                     6:0] s_unp_open_next,
    input      [                      `ABD_ROW_WIDTH-1:0] s_unp_pair,
    input      [                   RECORDS_PER_CYCLE-1:0] s_unp_cell_valid,
    input      [   RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] s_unp_cell,
    // configuration
    input                                                 cfg_valid,
    input                                                 cfg_write,
    input      [                 `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input      [                      `ABD_CFG_WDATA_HST] cfg_wdata,
    input                                                 cfg_bank,
    input                                                 cfg_copy,
    output reg [                 `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output reg                                            cfg_hit,
    input      [                       `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input      [                       `ABD_CS_WIDTH-1:0] cfg_scalars1,
    // entries to the merge
    output     [                   RECORDS_PER_CYCLE-1:0] m_merge_valid,
    output     [RECORDS_PER_CYCLE*(1+`ABD_PHI_WIDTH)-1:0] m_merge_key,
    output     [ RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] m_merge_energy,
    // merged entries
    input      [                   RECORDS_PER_CYCLE-1:0] s_merged_end,
    input      [RECORDS_PER_CYCLE*(1+`ABD_PHI_WIDTH)-1:0] s_merged_key,
    // scatter slices
    output     [        2*PHI_BINS*RECORDS_PER_CYCLE-1:0] m_bin_match,
    output     [                      CONTROL_COPIES-1:0] m_accumulate_copy,
    output     [                    CONTROL_COPIES*2-1:0] m_low_slot_copy,
    output     [                    CONTROL_COPIES*2-1:0] m_high_slot_copy,
    output     [                    CONTROL_COPIES*3-1:0] m_slot_taken_copy,
    input      [          3*PHI_BINS*`ABD_HIST_WIDTH-1:0] s_accumulator_rows,
    // stored rows to the smoothing
    output                                                m_data_valid,
    output                                                m_data_first,
    output                                                m_data_end,
    output     [                                     1:0] m_data_count,
    output     [                                     6:0] m_data_row,
    output     [                      `ABD_SEQ_WIDTH-1:0] m_data_seq,
    output                                                m_data_epoch,
    output     [          2*PHI_BINS*`ABD_HIST_WIDTH-1:0] m_data_hist,
    output     [                                     6:0] m_next_row,
    output     [             2*`ABD_HALF_WIDTH_WIDTH-1:0] m_next_half_width,
    output     [                                     6:0] m_next_rows,
    output     [                      `ABD_PHI_WIDTH-1:0] m_next_phi_bins
);

  localparam ENTRIES = RECORDS_PER_CYCLE;
  localparam BINS = PHI_BINS;
  localparam HIST_WIDTH = `ABD_HIST_WIDTH;
  localparam KEY_WIDTH = 1 + `ABD_PHI_WIDTH;  // {upper row of the pair, phi}
  localparam ROW_BUS = BINS * HIST_WIDTH;
  localparam SLOTS = 3;
  localparam HALF_WIDTHS = `ABD_ROWS * `ABD_HALF_WIDTH_WIDTH;
  localparam ALL_ROWS = 7'd64;

  // The merge takes unsorted records, so they reach the row accumulators three cycles after
  // they enter. A closed row is written into the store and read back one cycle later.
  localparam MERGE_LATENCY = 3;
  localparam STORE_DEPTH = `ABD_ROWS;  // two events of one row parity

  // ROW MODULO 3
  function [1:0] modulo3;
    input [6:0] value;
    reg [3:0] folded;
    begin
      // Bit weights modulo 3 alternate 1, 2, 1, 2 ...
      folded = value[0] + 2 * value[1] + value[2] + 2 * value[3] + value[4] + 2 * value[5] +
          value[6];
      case (folded)
        4'd0, 4'd3, 4'd6, 4'd9: modulo3 = 2'd0;
        4'd1, 4'd4, 4'd7, 4'd10: modulo3 = 2'd1;
        default: modulo3 = 2'd2;
      endcase
    end
  endfunction

  function [1:0] next_slot;
    input [1:0] slot;
    begin
      next_slot = slot == 2'd2 ? 2'd0 : slot + 2'd1;
    end
  endfunction

  // HALF-WIDTH TABLE
  reg [HALF_WIDTHS-1:0] half_width_reg[0:1];

  localparam [`ABD_CFG_ADDR_WIDTH-1:0] ROW_BASE = `ABD_ADDR_ROW_BASE;

  wire cfg_row_page = cfg_addr[`ABD_CFG_ADDR_WIDTH-1:6] == ROW_BASE[`ABD_CFG_ADDR_WIDTH-1:6];
  wire cfg_row_access = cfg_valid && cfg_row_page;
  wire [5:0] cfg_row = cfg_addr[5:0];

  integer bank;

  always @(posedge clk) begin
    if (rst) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        half_width_reg[bank] <= {`ABD_ROWS{3'd1}};
      end
    end else begin
      if (cfg_copy) half_width_reg[cfg_bank] <= half_width_reg[!cfg_bank];
      if (cfg_row_access && cfg_write) begin
        half_width_reg[cfg_bank][cfg_row*`ABD_HALF_WIDTH_WIDTH+:`ABD_HALF_WIDTH_WIDTH] <=
            cfg_wdata[`ABD_ROWREG_HALF_WIDTH];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= 1'b0;
    end else begin
      cfg_rdata <= {`ABD_CFG_DATA_WIDTH{1'b0}};
      cfg_hit   <= cfg_row_access;
      if (cfg_row_access && !cfg_write) begin
        cfg_rdata[`ABD_ROWREG_HALF_WIDTH] <=
            half_width_reg[cfg_bank][cfg_row*`ABD_HALF_WIDTH_WIDTH+:`ABD_HALF_WIDTH_WIDTH];
      end
    end
  end

  // BIN KEYS
  wire input_cycle = s_unp_valid && (s_unp_tc || s_unp_tc_end);

  assign m_merge_valid = s_unp_valid && s_unp_tc ? s_unp_cell_valid : {ENTRIES{1'b0}};

  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_key
      wire [`ABD_CELL_WIDTH-1:0] record = s_unp_cell[entry*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      wire [`ABD_ROW_WIDTH-1:0] row = record[`ABD_CELL_ROW];
      wire unused_fields = &{
        1'b0,
        row[`ABD_ROW_WIDTH-1:1],
        record[`ABD_CELL_LAYER],
        record[`ABD_CELL_ENERGY],
        record[`ABD_CELL_REGION]
      };

      // Cells lie in {c, c+1}, so the row parity against c tells the two rows apart
      assign m_merge_key[entry*KEY_WIDTH+:KEY_WIDTH] = {
        row[0] ^ s_unp_pair[0], record[`ABD_CELL_PHI]
      };
      assign m_merge_energy[entry*`ABD_ENERGY_WIDTH+:`ABD_ENERGY_WIDTH] = record[`ABD_CELL_HIST];
    end
  endgenerate

  // CYCLE CONTROL, DELAYED WITH THE MERGE
  localparam CONTROL_DELAY = MERGE_LATENCY;
  localparam CONTROL_WIDTH = 1 + 7 + `ABD_ROW_WIDTH + `ABD_SEQ_WIDTH + 1;

  reg [CONTROL_DELAY-1:0] control_valid_reg;
  reg [CONTROL_DELAY*CONTROL_WIDTH-1:0] control_reg;

  always @(posedge clk) begin
    if (rst) control_valid_reg <= {CONTROL_DELAY{1'b0}};
    else control_valid_reg <= {control_valid_reg[CONTROL_DELAY-2:0], input_cycle};
  end

  always @(posedge clk) begin
    control_reg <= {
      control_reg[(CONTROL_DELAY-1)*CONTROL_WIDTH-1:0],
      s_unp_tc_end,
      s_unp_open_next,
      s_unp_pair,
      s_unp_seq,
      s_unp_epoch
    };
  end

  wire message_valid = control_valid_reg[CONTROL_DELAY-1];
  wire message_tc_end;
  wire [6:0] message_open_next;
  wire [`ABD_ROW_WIDTH-1:0] message_pair;
  wire [`ABD_SEQ_WIDTH-1:0] message_seq;
  wire message_epoch;

  assign {message_tc_end, message_open_next, message_pair, message_seq, message_epoch} =
      control_reg[(CONTROL_DELAY-1)*CONTROL_WIDTH+:CONTROL_WIDTH];

  // BIN MATCHES
  // Bit (2 b + u) ENTRIES + e is set when entry e ends phi bin b of the pair's lower (u = 0) or
  // upper (u = 1) row.
  reg [1:0] rows_touched;

  integer index;

  genvar pair_lane;
  genvar pair_bin;

  generate
    for (pair_bin = 0; pair_bin < BINS; pair_bin = pair_bin + 1) begin : g_match_bin
      for (pair_lane = 0; pair_lane < 2; pair_lane = pair_lane + 1) begin : g_match_lane
        localparam [KEY_WIDTH-1:0] KEY = (pair_lane << `ABD_PHI_WIDTH) + pair_bin;

        reg [ENTRIES-1:0] match;
        integer entry_index;

        always @(*) begin
          for (entry_index = 0; entry_index < ENTRIES; entry_index = entry_index + 1) begin
            match[entry_index] = s_merged_end[entry_index] &&
                s_merged_key[entry_index*KEY_WIDTH+:KEY_WIDTH] == KEY;
          end
        end

        assign m_bin_match[(pair_bin*2+pair_lane)*ENTRIES+:ENTRIES] = match;
      end
    end
  endgenerate

  always @(*) begin
    rows_touched = 2'b00;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (s_merged_end[index]) rows_touched[s_merged_key[index*KEY_WIDTH+KEY_WIDTH-1]] = 1'b1;
    end
  end

  // EVENT STATE
  // The take of an event ends at most three cycles after its TC end message, once its three open
  // rows and the two empty rows above them are taken. The next event's first TC message comes
  // three cycles after that TC end at the earliest, but an event with T_max = 0 sends its TC end
  // alone at word 0, two cycles after. Such an event touches no row, so its start is held here
  // until the engine ends.
  reg input_open_reg;  // between the first message of an event and its TC end
  reg engine_active_reg;
  reg [6:0] closed_reg;  // rows below are closed
  reg [6:0] next_row_reg;  // next row to take from the accumulators
  reg [1:0] next_slot_reg;  // next_row mod 3
  reg [6:0] touched_end_reg;  // one past the highest row with a cell
  reg [`ABD_SEQ_WIDTH-1:0] event_seq_reg;
  reg event_epoch_reg;
  reg store_half_reg;  // store half of the event being taken
  reg start_held_reg;  // an event without rows waits for the engine
  reg [`ABD_SEQ_WIDTH-1:0] held_seq_reg;
  reg held_epoch_reg;

  wire message_start = message_valid && !input_open_reg;
  wire event_message = message_valid && (input_open_reg || message_start);

  // While the input is closed every row is closed and the engine takes two rows a cycle, so it
  // ends exactly when its next row reaches the touched end. That compare of registers stands for
  // engine_end here to keep it off the take path.
  wire engine_draining = engine_active_reg && next_row_reg < touched_end_reg;
  wire start_request = message_start || start_held_reg;
  wire event_start = start_request && !engine_draining;
  wire start_held_next = start_request && engine_draining;

  wire [6:0] pair_row = {1'b0, message_pair};
  wire [6:0] message_touched_end =
      rows_touched[1] ? pair_row + 7'd2 : rows_touched[0] ? pair_row + 7'd1 : 7'd0;

  // ROW TAKE
  // Rows are taken in order, up to two per cycle, in the cycle after they close, and written into
  // the store. Once every row is closed, the rows past the last touched one are zero, and the take
  // stops two rows past the touched rows: the smoothed row just above them never exceeds the row
  // below it, so it can hold no seed. Rows past 63 are taken but never written.
  function [1:0] take_of;
    input active;
    input [6:0] closed;
    input [6:0] row;
    reg [6:0] pending;
    begin
      pending = closed - row;
      take_of = !active ? 2'd0 : closed == ALL_ROWS || pending >= 7'd2 ? 2'd2 : pending[1:0];
    end
  endfunction

  wire all_closed = closed_reg == ALL_ROWS;
  wire [1:0] take_count = take_of(engine_active_reg, closed_reg, next_row_reg);
  wire [6:0] taken_end = next_row_reg + {5'd0, take_count};
  wire engine_end = engine_active_reg && all_closed && taken_end >= touched_end_reg + 7'd2;
  wire engine_first = next_row_reg == 7'd0;
  wire [1:0] second_slot = next_slot(next_slot_reg);
  wire [1:0] third_slot = next_slot(second_slot);

  reg [1:0] slot_after_take;

  always @(*) begin
    case (take_count)
      2'd1: slot_after_take = second_slot;
      2'd2: slot_after_take = third_slot;
      default: slot_after_take = next_slot_reg;
    endcase
  end

  reg [SLOTS-1:0] slot_taken;

  always @(*) begin
    slot_taken = {SLOTS{1'b0}};
    if (take_count != 2'd0) slot_taken[next_slot_reg] = 1'b1;
    if (take_count == 2'd2) slot_taken[second_slot] = 1'b1;
  end

  // The slot control copies of the scatter slices load this next state
  wire input_open_next = message_valid ? !message_tc_end : input_open_reg;
  wire engine_active_next = event_start || (engine_active_reg && !engine_end);
  wire [6:0] closed_next = !event_message ? closed_reg :
      message_tc_end ? ALL_ROWS : message_open_next;
  wire [6:0] next_row_next = event_start ? 7'd0 : taken_end;
  wire [1:0] next_slot_next = event_start ? 2'd0 : slot_after_take;
  wire store_half_next = event_start ? !store_half_reg : store_half_reg;

  always @(posedge clk) begin
    if (rst) begin
      input_open_reg <= 1'b0;
      start_held_reg <= 1'b0;
      engine_active_reg <= 1'b0;
      closed_reg <= 7'd0;
      next_row_reg <= 7'd0;
      next_slot_reg <= 2'd0;
      touched_end_reg <= 7'd0;
      store_half_reg <= 1'b0;
    end else begin
      input_open_reg <= input_open_next;
      start_held_reg <= start_held_next;
      engine_active_reg <= engine_active_next;
      closed_reg <= closed_next;
      next_row_reg <= next_row_next;
      next_slot_reg <= next_slot_next;
      store_half_reg <= store_half_next;

      if (event_start) begin
        touched_end_reg <= message_touched_end;
      end else if (event_message && message_touched_end > touched_end_reg) begin
        touched_end_reg <= message_touched_end;
      end
    end
  end

  always @(posedge clk) begin
    if (message_start) begin
      held_seq_reg   <= message_seq;
      held_epoch_reg <= message_epoch;
    end
    if (event_start) begin
      event_seq_reg   <= start_held_reg ? held_seq_reg : message_seq;
      event_epoch_reg <= start_held_reg ? held_epoch_reg : message_epoch;
    end
  end

  // ROW ACCUMULATOR CONTROLS
  // Three accumulators by row mod 3: a pair {o+1, o+2} can arrive while row o is still open, so
  // three rows can be open at once. The scatter slices hold them, one phi bin each, and return
  // slot s at bits s*ROW_BUS of s_accumulator_rows.
  wire [1:0] low_slot = modulo3(pair_row);
  wire [1:0] high_slot = next_slot(low_slot);
  wire accumulate = message_start || (event_message && engine_active_reg);

  // SLOT CONTROL COPIES
  // Every group of scatter slices gets its own register copy of the slot controls, because one
  // driver cannot reach every slice across the kept slice boundaries in a cycle. The copies are
  // loaded with the controls formed from the row engine's next state, so they hold the controls
  // of the current cycle, and reset is applied to that next state. The copies share their input,
  // so Yosys merges them unless each is its own register with its always block marked keep (bits
  // of one register with the same input are merged even then).
  wire [`ABD_ROW_WIDTH-1:0] upcoming_pair =
      control_reg[(CONTROL_DELAY-2)*CONTROL_WIDTH+1+`ABD_SEQ_WIDTH+:`ABD_ROW_WIDTH];
  wire upcoming_valid = !rst && control_valid_reg[CONTROL_DELAY-2];
  wire upcoming_open = !rst && input_open_next;
  wire upcoming_active = !rst && engine_active_next;
  wire [6:0] upcoming_closed = rst ? 7'd0 : closed_next;
  wire [6:0] upcoming_row = rst ? 7'd0 : next_row_next;
  wire [1:0] upcoming_slot = rst ? 2'd0 : next_slot_next;
  wire upcoming_start = upcoming_valid && !upcoming_open;
  wire upcoming_accumulate = upcoming_start || (upcoming_valid && upcoming_active);
  wire [1:0] upcoming_take = take_of(upcoming_active, upcoming_closed, upcoming_row);
  wire [1:0] upcoming_low_slot = modulo3({1'b0, upcoming_pair});
  wire [1:0] upcoming_high_slot = next_slot(upcoming_low_slot);

  wire [1:0] upcoming_second_slot = next_slot(upcoming_slot);

  reg [SLOTS-1:0] upcoming_taken;

  always @(*) begin
    upcoming_taken = {SLOTS{1'b0}};
    if (upcoming_take != 2'd0) upcoming_taken[upcoming_slot] = 1'b1;
    if (upcoming_take == 2'd2) upcoming_taken[upcoming_second_slot] = 1'b1;
  end

  genvar control_copy;

  generate
    for (
        control_copy = 0; control_copy < CONTROL_COPIES; control_copy = control_copy + 1
    ) begin : g_control_copy
      (* keep *) reg accumulate_reg;
      (* keep *) reg [1:0] low_slot_reg;
      (* keep *) reg [1:0] high_slot_reg;
      (* keep *) reg [SLOTS-1:0] slot_taken_reg;

      (* keep *)
      always @(posedge clk) begin
        accumulate_reg <= upcoming_accumulate;
        low_slot_reg   <= upcoming_low_slot;
        high_slot_reg  <= upcoming_high_slot;
        slot_taken_reg <= upcoming_taken;
      end

      assign m_accumulate_copy[control_copy] = accumulate_reg;
      assign m_low_slot_copy[control_copy*2+:2] = low_slot_reg;
      assign m_high_slot_copy[control_copy*2+:2] = high_slot_reg;
      assign m_slot_taken_copy[control_copy*SLOTS+:SLOTS] = slot_taken_reg;
    end
  endgenerate

  // The controls of the current cycle are kept for the bound checker
  wire unused_current_controls = &{1'b0, slot_taken, accumulate, high_slot};

  // HISTOGRAM STORE WRITE
  // Two banks by row parity, each holding both event halves, so the two rows taken in a cycle
  // always go to different banks.
  wire [6:0] second_row = next_row_reg + 7'd1;
  wire [1:0] write_lane_valid = {
    take_count == 2'd2 && !second_row[6], take_count != 2'd0 && !next_row_reg[6]
  };
  wire [2*ROW_BUS-1:0] write_lane_row = {
    s_accumulator_rows[second_slot*ROW_BUS+:ROW_BUS],
    s_accumulator_rows[next_slot_reg*ROW_BUS+:ROW_BUS]
  };
  wire [2*`ABD_ROW_WIDTH-1:0] write_lane_address = {second_row[5:0], next_row_reg[5:0]};

  wire [1:0] write_enable;
  wire [11:0] write_address;
  wire [2*ROW_BUS-1:0] write_data;

  // READ CONTROL
  // The read of a row follows its write by one cycle and the data by one more.
  reg read_valid_reg;
  reg read_first_reg;
  reg read_end_reg;
  reg [1:0] read_count_reg;
  reg [1:0] read_lane_valid_reg;
  reg [6:0] read_row_reg;
  reg [`ABD_SEQ_WIDTH-1:0] read_seq_reg;
  reg read_epoch_reg;

  reg data_valid_reg;
  reg data_first_reg;
  reg data_end_reg;
  reg [1:0] data_count_reg;
  reg [1:0] data_lane_valid_reg;
  reg [6:0] data_row_reg;
  reg [`ABD_SEQ_WIDTH-1:0] data_seq_reg;
  reg data_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      read_first_reg <= 1'b0;
      read_end_reg <= 1'b0;
      read_count_reg <= 2'd0;
      read_lane_valid_reg <= 2'b00;
      data_valid_reg <= 1'b0;
      data_first_reg <= 1'b0;
      data_end_reg <= 1'b0;
      data_count_reg <= 2'd0;
      data_lane_valid_reg <= 2'b00;
    end else begin
      read_valid_reg <= take_count != 2'd0 || engine_end;
      read_first_reg <= engine_first;
      read_end_reg <= engine_end;
      read_count_reg <= take_count;
      read_lane_valid_reg <= write_lane_valid;
      data_valid_reg <= read_valid_reg;
      data_first_reg <= read_first_reg;
      data_end_reg <= read_end_reg;
      data_count_reg <= read_count_reg;
      data_lane_valid_reg <= read_lane_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_row_reg   <= next_row_reg;
    read_seq_reg   <= event_seq_reg;
    read_epoch_reg <= event_epoch_reg;
    data_row_reg   <= read_row_reg;
    data_seq_reg   <= read_seq_reg;
    data_epoch_reg <= read_epoch_reg;
  end

  wire [5:0] read_second_row = read_row_reg[5:0] + 6'd1;

  wire [1:0] read_enable;
  wire [11:0] read_address;
  wire [2*ROW_BUS-1:0] read_data;

  wire [1:0] store_half_copy;  // bank b at bit b

  // BANKS
  genvar parity;

  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_bank
      // Lane 0 holds the lower row of the two, so the bank's lane follows from that row's parity
      wire write_lane = next_row_reg[0] != parity[0];
      wire read_lane = read_row_reg[0] != parity[0];
      wire [`ABD_ROW_WIDTH-1:0] write_row =
          write_lane_address[write_lane*`ABD_ROW_WIDTH+:`ABD_ROW_WIDTH];
      wire unused_row_bit = write_row[0];

      // STORE ADDRESS COPIES
      // Each bank gets its own register copy of the event half, because one driver cannot reach
      // the macros of both banks in a cycle. The copies load the next state of store_half_reg and
      // are reset with it. They share their input, so Yosys merges them unless their always block
      // is marked keep. The bank's read address is registered from its write address for the
      // same reason.
      (* keep *) reg half_copy_reg;
      reg [5:0] read_address_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) half_copy_reg <= 1'b0;
        else half_copy_reg <= store_half_next;
      end

      always @(posedge clk) begin
        read_address_reg <= write_address[parity*6+:6];
      end

      assign store_half_copy[parity] = half_copy_reg;
      assign write_enable[parity] = write_lane_valid[write_lane];
      assign write_address[parity*6+:6] = {store_half_copy[parity], write_row[5:1]};
      assign write_data[parity*ROW_BUS+:ROW_BUS] = write_lane_row[write_lane*ROW_BUS+:ROW_BUS];
      assign read_enable[parity] = read_lane_valid_reg[read_lane];
      assign read_address[parity*6+:6] = read_address_reg;

      abd_ram_1r1w #(
          .WIDTH(ROW_BUS),
          .DEPTH(STORE_DEPTH),
          .ADDR_WIDTH(6)
      ) u_store (
          .clk(clk),
          .write_enable(write_enable[parity]),
          .write_address(write_address[parity*6+:6]),
          .write_data(write_data[parity*ROW_BUS+:ROW_BUS]),
          .read_enable(read_enable[parity]),
          .read_address(read_address[parity*6+:6]),
          .read_data(read_data[parity*ROW_BUS+:ROW_BUS])
      );
    end
  endgenerate

  // READ DATA
  // A lane without a row read (rows past 63, or no second row) is zero.
  wire data_swap = data_row_reg[0];
  wire [ROW_BUS-1:0] data_lower = data_swap ? read_data[ROW_BUS+:ROW_BUS] : read_data[0+:ROW_BUS];
  wire [ROW_BUS-1:0] data_upper = data_swap ? read_data[0+:ROW_BUS] : read_data[ROW_BUS+:ROW_BUS];
  wire [2*ROW_BUS-1:0] data_hist = {
    data_lane_valid_reg[1] ? data_upper : {ROW_BUS{1'b0}},
    data_lane_valid_reg[0] ? data_lower : {ROW_BUS{1'b0}}
  };

  // SMOOTHING CONTROL LOOKUP
  // The row controls are looked up in the read cycle, one cycle ahead of the data, and every bin
  // slice registers its own copy to avoid one net driving more than a thousand loads. An event's
  // configuration bank never changes while the event is in flight, so the early lookup is exact.
  wire [`ABD_CS_WIDTH-1:0] scalars = read_epoch_reg ? cfg_scalars1 : cfg_scalars0;
  wire [6:0] geometry_rows = scalars[`ABD_CS_ROWS];
  wire [`ABD_PHI_WIDTH-1:0] geometry_phi_bins = scalars[`ABD_CS_PHI_BINS];
  wire [HALF_WIDTHS-1:0] half_widths = half_width_reg[read_epoch_reg];
  wire [2*`ABD_HALF_WIDTH_WIDTH-1:0] read_half_width = {
    half_widths[read_second_row*`ABD_HALF_WIDTH_WIDTH+:`ABD_HALF_WIDTH_WIDTH],
    half_widths[read_row_reg[5:0]*`ABD_HALF_WIDTH_WIDTH+:`ABD_HALF_WIDTH_WIDTH]
  };

  // STORED ROWS
  assign m_data_valid = data_valid_reg;
  assign m_data_first = data_first_reg;
  assign m_data_end = data_end_reg;
  assign m_data_count = data_count_reg;
  assign m_data_row = data_row_reg;
  assign m_data_seq = data_seq_reg;
  assign m_data_epoch = data_epoch_reg;
  assign m_data_hist = data_hist;
  assign m_next_row = read_row_reg;
  assign m_next_half_width = read_half_width;
  assign m_next_rows = geometry_rows;
  assign m_next_phi_bins = geometry_phi_bins;

  // Fields of the shared buses that the histogram does not read
  wire unused_inputs = &{1'b0, scalars};

endmodule
