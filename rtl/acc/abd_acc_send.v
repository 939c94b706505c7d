// Cluster close tracking and the in-order hand-off of four clusters per cycle.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_send #(
    parameter BANKS = `ABD_ACC_BANKS,
    parameter LANES = `ABD_ACC_SEND_LANES,
    parameter SLOT_WIDTH = `ABD_ACC_SLOT_WIDTH
) (
    input  wire                                    clk,
    input  wire                                    rst,
    // Word and event end at the bank update
    input  wire                                    word_valid,
    input  wire [              `ABD_SEQ_WIDTH-1:0] word_seq,
    input  wire [                             6:0] word_floor,
    input  wire [           `ABD_ENERGY_WIDTH+4:0] word_unclustered,
    input  wire                                    end_valid,
    input  wire [              `ABD_SEQ_WIDTH-1:0] end_seq,
    input  wire [          `ABD_EVENT_E_WIDTH-1:0] end_dropped_energy,
    input  wire                                    end_q_cap,
    // Seed state
    input  wire [               `ABD_ACC_TAGS-1:0] seed_live,
    input  wire [`ABD_ACC_TAGS*`ABD_SEQ_WIDTH-1:0] seed_seq,
    input  wire [             `ABD_ACC_TAGS*8-1:0] seed_known_count,
    input  wire [               `ABD_ACC_TAGS-1:0] seed_count_final,
    input  wire [             `ABD_ACC_TAGS*8-1:0] seed_count,
    input  wire [               `ABD_ACC_TAGS-1:0] seed_cap,
    input  wire [               `ABD_ACC_TAGS-1:0] seed_window_cap,
    output wire [               `ABD_ACC_TAGS-1:0] seed_release,
    output wire [        2*`ABD_ACC_TAG_WIDTH-3:0] seed_read_tag_high,
    output wire                                    seed_read_half,
    output wire [          `ABD_SEED_ID_WIDTH-1:0] seed_read_id,
    input  wire [              `ABD_ROW_WIDTH-1:0] seed_read_row,
    // Bank read
    output wire [                       BANKS-1:0] bank_send_valid,
    output wire [    BANKS*`ABD_ACC_TAG_WIDTH-1:0] bank_send_tag,        // one copy per bank
    output wire [            BANKS*SLOT_WIDTH-1:0] bank_send_slot,       // one copy per bank
    input  wire [    BANKS*`ABD_ACC_RAW_WIDTH-1:0] bank_held_raw,
    input  wire [    BANKS*`ABD_ACC_RAW_WIDTH-1:0] bank_store_raw,
    // Hand-off
    output wire                                    m_acc_valid,
    output wire [              `ABD_SEQ_WIDTH-1:0] m_acc_seq,
    output wire [          `ABD_SEED_ID_WIDTH-1:0] m_acc_base_id,
    output wire [                       LANES-1:0] m_acc_lane_valid,
    output wire [       LANES*`ABD_CSUM_WIDTH-1:0] m_acc_csum,
    output wire                                    m_acc_event_end,
    output wire [              `ABD_SEQ_WIDTH-1:0] m_acc_event_seq,
    output wire [                             7:0] m_acc_cluster_count,
    output wire [          `ABD_EVENT_E_WIDTH-1:0] m_acc_unclustered,
    output wire [             `ABD_FLAG_WIDTH-1:0] m_acc_event_flags
);

  localparam SEQ_WIDTH = `ABD_SEQ_WIDTH;
  localparam E_WIDTH = `ABD_EVENT_E_WIDTH;
  localparam RAW_WIDTH = `ABD_ACC_RAW_WIDTH;
  localparam CSUM_WIDTH = `ABD_CSUM_WIDTH;
  localparam TAG_WIDTH = `ABD_ACC_TAG_WIDTH;
  localparam TAGS = `ABD_ACC_TAGS;
  localparam ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam LANE_BITS = $clog2(LANES);
  localparam COLUMNS = BANKS / LANES;  // banks read by one lane
  localparam COLUMN_BITS = $clog2(COLUMNS);
  localparam GROUP_WIDTH = ID_WIDTH + 1 - LANE_BITS;  // counts up to the group after the last
  localparam [7:0] LANES_COUNT = 8'd1 << LANE_BITS;
  localparam [GROUP_WIDTH-1:0] GROUP_ONE = 1;
  localparam [TAG_WIDTH-1:0] TAG_ONE = 1;

  // CLOSE STATE
  // The word side of a half follows the clu stream. At the event end its totals are copied into
  // the end side of the event's tag, which the hand-off reads, so the next event of the half can
  // start at once. The end side holds one event per tag, because an event's hand-off can outlast
  // the end of the event two later.
  reg [1:0] word_live_reg;
  reg [SEQ_WIDTH-1:0] word_seq_reg[0:1];
  reg [6:0] floor_reg[0:1];
  reg [E_WIDTH-1:0] unclustered_reg[0:1];
  reg [TAGS-1:0] ended_reg;
  reg [SEQ_WIDTH-1:0] ended_seq_reg[0:TAGS-1];
  reg [7:0] ended_count_reg[0:TAGS-1];
  reg [TAGS-1:0] ended_seed_cap_reg;
  reg [TAGS-1:0] ended_window_cap_reg;
  reg [TAGS-1:0] ended_q_cap_reg;
  reg [E_WIDTH-1:0] ended_unclustered_reg[0:TAGS-1];
  reg [E_WIDTH-1:0] ended_dropped_reg[0:TAGS-1];

  wire word_half = word_seq[0];
  wire end_half = end_seq[0];
  wire [TAG_WIDTH-1:0] end_tag = end_seq[TAG_WIDTH-1:0];
  wire word_start = word_valid && (!word_live_reg[word_half] || word_seq_reg[word_half] != word_seq);
  wire [E_WIDTH-1:0] word_base = word_start ? {E_WIDTH{1'b0}} : unclustered_reg[word_half];
  wire [E_WIDTH-1:0] word_total = word_base + {{(E_WIDTH - `ABD_ENERGY_WIDTH - 5) {1'b0}}, word_unclustered};
  wire end_with_word = word_valid && word_seq == end_seq;
  wire end_had_words = word_live_reg[end_half] && word_seq_reg[end_half] == end_seq;
  wire [E_WIDTH-1:0] end_unclustered =
      end_with_word ? word_total : end_had_words ? unclustered_reg[end_half] : {E_WIDTH{1'b0}};

  // SEED STATE PER HALF
  // Each half reads the seed state of its word-side event. The tag is picked by registers, ahead
  // of the late select by the hand-off half.
  wire [TAG_WIDTH-1:0] half_tag[0:1];
  wire [7:0] half_known[0:1];
  wire [1:0] half_final;
  wire [1:0] half_same_event;  // the word-side event has live seeds

  genvar side;

  generate
    for (side = 0; side < 2; side = side + 1) begin : g_half_seeds
      localparam [0:0] SIDE = side;

      assign half_tag[side] = {word_seq_reg[side][TAG_WIDTH-1:1], SIDE};
      assign half_known[side] = seed_known_count[half_tag[side]*8+:8];
      assign half_final[side] = seed_count_final[half_tag[side]];
      assign half_same_event[side] = word_live_reg[side] && seed_live[half_tag[side]] &&
          seed_seq[half_tag[side]*SEQ_WIDTH+:SEQ_WIDTH] == word_seq_reg[side];
      assign seed_read_tag_high[side*(TAG_WIDTH-1)+:TAG_WIDTH-1] = half_tag[side][TAG_WIDTH-1:1];
    end
  endgenerate

  // HAND-OFF STATE
  // Events are handed off in seq order, so the hand-off steps through the tags one by one
  reg armed_reg;
  reg [TAG_WIDTH-1:0] tag_reg;
  reg [GROUP_WIDTH-1:0] group_reg;

  wire half = tag_reg[0];
  wire ended = ended_reg[tag_reg];
  wire [7:0] base = {group_reg, {LANE_BITS{1'b0}}};
  wire [7:0] known = half_known[half];
  wire final_count = half_final[half];
  wire [SEQ_WIDTH-1:0] live_seq = word_seq_reg[half];
  wire [7:0] ended_count = ended_count_reg[tag_reg];

  wire [7:0] remaining = (ended ? ended_count : known) - base;
  wire tail = final_count && remaining < LANES_COUNT;
  reg closed_reg;  // the current group is closed by the floor

  wire send_ended = armed_reg && ended && base < ended_count;
  wire send_open = armed_reg && !ended && closed_reg;
  wire send_group = send_ended || send_open;
  wire send_end = armed_reg && ended && !(base < ended_count);
  reg [LANES-1:0] lane_valid;

  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_valid[lane] = !(ended || tail) || remaining > lane[7:0];
    end
  end

  wire [SEQ_WIDTH-1:0] send_seq = ended ? ended_seq_reg[tag_reg] : live_seq;

  // STATE UPDATE
  reg [1:0] word_live_next;
  reg [TAGS-1:0] ended_next;
  reg armed_next;
  reg [TAG_WIDTH-1:0] tag_next;
  reg [GROUP_WIDTH-1:0] group_next;
  reg [SEQ_WIDTH-1:0] word_seq_next[0:1];
  reg [SEQ_WIDTH-1:0] ended_seq_next[0:TAGS-1];

  always @(*) begin : state_next
    integer tag_index;

    word_live_next = word_live_reg;
    ended_next = ended_reg;
    armed_next = armed_reg;
    tag_next = tag_reg;
    group_next = group_reg;
    word_seq_next[0] = word_seq_reg[0];
    word_seq_next[1] = word_seq_reg[1];
    for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
      ended_seq_next[tag_index] = ended_seq_reg[tag_index];
    end

    if (send_group) group_next = group_reg + GROUP_ONE;
    if (send_end) begin
      ended_next[tag_reg] = 1'b0;
      tag_next = tag_reg + TAG_ONE;
      group_next = {GROUP_WIDTH{1'b0}};
    end

    if (word_valid) begin
      word_live_next[word_half] = 1'b1;
      word_seq_next[word_half]  = word_seq;
    end
    if (end_valid) begin
      word_live_next[end_half] = 1'b0;
      ended_next[end_tag] = 1'b1;
      ended_seq_next[end_tag] = end_seq;
    end

    // The first event after reset decides which tag is sent first
    if (!armed_reg && (word_valid || end_valid)) begin
      armed_next = 1'b1;
      tag_next   = word_valid ? word_seq[TAG_WIDTH-1:0] : end_tag;
    end
  end

  // FLOOR CLOSE
  // Groups close in ID order, so only the highest existing ID of a group is compared. The test is
  // made for the group of the next cycle and registered, to keep the row table off the bank read
  // path. Its inputs are then one cycle old, which can only delay a close.
  wire half_next = tag_next[0];
  wire [7:0] next_base = {group_next, {LANE_BITS{1'b0}}};
  wire [7:0] next_known = half_known[half_next];
  wire next_final = half_final[half_next];
  wire [7:0] next_remaining = next_known - next_base;
  wire next_tail = next_final && next_remaining < LANES_COUNT;
  wire [6:0] next_last_id = next_tail ? next_known[6:0] - 7'd1 : next_base[6:0] + LANES_COUNT[6:0] - 7'd1;
  wire next_same_event = half_same_event[half_next];
  wire next_enough = next_final ? next_base < next_known :
      {1'b0, next_base} + {1'b0, LANES_COUNT} <= {1'b0, next_known};
  wire next_floor_passed = floor_reg[half_next] > {1'b0, seed_read_row} + 7'd3;

  assign seed_read_half = half_next;
  assign seed_read_id   = next_last_id;

  always @(posedge clk) begin
    if (rst) begin
      word_live_reg <= 2'b00;
      ended_reg <= {TAGS{1'b0}};
      armed_reg <= 1'b0;
      tag_reg <= {TAG_WIDTH{1'b0}};
      group_reg <= {GROUP_WIDTH{1'b0}};
      closed_reg <= 1'b0;
    end else begin
      word_live_reg <= word_live_next;
      ended_reg <= ended_next;
      armed_reg <= armed_next;
      tag_reg <= tag_next;
      group_reg <= group_next;
      closed_reg <= next_same_event && next_enough && next_floor_passed;
    end
  end

  always @(posedge clk) begin : end_side_register
    integer tag_index;

    word_seq_reg[0] <= word_seq_next[0];
    word_seq_reg[1] <= word_seq_next[1];
    for (tag_index = 0; tag_index < TAGS; tag_index = tag_index + 1) begin
      ended_seq_reg[tag_index] <= ended_seq_next[tag_index];
    end
    if (word_valid) begin
      floor_reg[word_half] <= word_floor;
      unclustered_reg[word_half] <= word_total;
    end
    if (end_valid) begin
      ended_count_reg[end_tag] <= seed_count[end_tag*8+:8];
      ended_seed_cap_reg[end_tag] <= seed_cap[end_tag];
      ended_window_cap_reg[end_tag] <= seed_window_cap[end_tag];
      ended_q_cap_reg[end_tag] <= end_q_cap;
      ended_unclustered_reg[end_tag] <= end_unclustered;
      ended_dropped_reg[end_tag] <= end_dropped_energy;
    end
  end

  assign seed_release = {{(TAGS - 1) {1'b0}}, end_valid} << end_tag;

  // BANK READ
  // Lane i of group g is cluster LANES*g+i, in bank LANES*(g mod COLUMNS)+i and slot g/COLUMNS
  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank_select
      localparam integer COLUMN = bank / LANES;

      if (COLUMNS > 1) begin : g_columns
        assign bank_send_valid[bank] = send_group &&
            group_reg[COLUMN_BITS-1:0] == COLUMN[COLUMN_BITS-1:0] && lane_valid[bank%LANES];
      end else begin : g_one_column
        assign bank_send_valid[bank] = send_group && lane_valid[bank];
      end
    end
  endgenerate

  // Every bank gets its own register copy of the tag and slot, because one driver cannot reach
  // the 32 banks of the full size in a cycle and no buffer tree can be built across the kept bank boundaries. The
  // copies load the values that send_seq and group_reg will have, so they add no latency. The
  // copies share their input, so Yosys merges them unless their always block is marked keep (keep
  // on the registers alone does not stop it). Reset is applied here and not in tag_next and
  // group_next, because those also drive the seed read port.
  wire [TAG_WIDTH-1:0] tag_after = rst ? {TAG_WIDTH{1'b0}} : tag_next;
  wire [TAGS-1:0] ended_after = rst ? {TAGS{1'b0}} : ended_next;
  wire [SEQ_WIDTH-1:0] send_seq_next =
      ended_after[tag_after] ? ended_seq_next[tag_after] : word_seq_next[tag_after[0]];
  wire [SLOT_WIDTH-1:0] slot_after = rst ? {SLOT_WIDTH{1'b0}} : group_next[COLUMN_BITS+:SLOT_WIDTH];

  (* keep *) reg [BANKS*TAG_WIDTH-1:0] tag_copy_reg;
  (* keep *) reg [BANKS*SLOT_WIDTH-1:0] slot_copy_reg;

  (* keep *)
  always @(posedge clk) begin
    tag_copy_reg  <= {BANKS{send_seq_next[TAG_WIDTH-1:0]}};
    slot_copy_reg <= {BANKS{slot_after}};
  end

  assign bank_send_tag  = tag_copy_reg;
  assign bank_send_slot = slot_copy_reg;

  // READ STAGE
  // Only the selected bank of each lane drives its raw sums, so each lane is an OR of its banks
  wire [LANES*RAW_WIDTH-1:0] lane_held_raw;
  wire [LANES*RAW_WIDTH-1:0] lane_store_raw;

  genvar lane_index;
  genvar column;

  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane_or
      wire [COLUMNS*RAW_WIDTH-1:0] held_chain;
      wire [COLUMNS*RAW_WIDTH-1:0] store_chain;

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam BANK = column * LANES + lane_index;

        if (column == 0) begin : g_first
          assign held_chain[0+:RAW_WIDTH]  = bank_held_raw[BANK*RAW_WIDTH+:RAW_WIDTH];
          assign store_chain[0+:RAW_WIDTH] = bank_store_raw[BANK*RAW_WIDTH+:RAW_WIDTH];
        end else begin : g_next
          assign held_chain[column*RAW_WIDTH+:RAW_WIDTH] =
              held_chain[(column-1)*RAW_WIDTH+:RAW_WIDTH] | bank_held_raw[BANK*RAW_WIDTH+:RAW_WIDTH];
          assign store_chain[column*RAW_WIDTH+:RAW_WIDTH] =
              store_chain[(column-1)*RAW_WIDTH+:RAW_WIDTH] | bank_store_raw[BANK*RAW_WIDTH+:RAW_WIDTH];
        end
      end

      assign lane_held_raw[lane_index*RAW_WIDTH+:RAW_WIDTH] =
          held_chain[(COLUMNS-1)*RAW_WIDTH+:RAW_WIDTH];
      assign lane_store_raw[lane_index*RAW_WIDTH+:RAW_WIDTH] =
          store_chain[(COLUMNS-1)*RAW_WIDTH+:RAW_WIDTH];
    end
  endgenerate

  reg request_valid_reg;
  reg request_end_reg;
  reg [SEQ_WIDTH-1:0] request_seq_reg;
  reg [6:0] request_base_reg;
  reg [LANES-1:0] request_lane_valid_reg;
  reg [LANES*RAW_WIDTH-1:0] request_held_raw_reg;
  reg [7:0] request_count_reg;
  reg [`ABD_FLAG_WIDTH-1:0] request_flags_reg;
  reg [E_WIDTH-1:0] request_unclustered_reg;
  reg [E_WIDTH-1:0] request_dropped_reg;

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
      request_end_reg   <= 1'b0;
    end else begin
      request_valid_reg <= send_group;
      request_end_reg   <= send_end;
    end
  end

  reg [`ABD_FLAG_WIDTH-1:0] end_flags;

  always @(*) begin
    end_flags = {`ABD_FLAG_WIDTH{1'b0}};
    end_flags[`ABD_FLAG_SEED_CAP] = ended_seed_cap_reg[tag_reg];
    end_flags[`ABD_FLAG_WINDOW_CAP] = ended_window_cap_reg[tag_reg];
    end_flags[`ABD_FLAG_Q_CAP] = ended_q_cap_reg[tag_reg];
  end

  always @(posedge clk) begin
    request_seq_reg <= send_end ? ended_seq_reg[tag_reg] : send_seq;
    request_base_reg <= base[6:0];
    request_lane_valid_reg <= lane_valid;
    request_count_reg <= ended_count;
    request_flags_reg <= end_flags;
    request_unclustered_reg <= ended_unclustered_reg[tag_reg];
    request_dropped_reg <= ended_dropped_reg[tag_reg];
    request_held_raw_reg <= lane_held_raw;
  end

  // SELECT AND RESOLVE
  // A lane that is not valid reads no bank, so both of its sources are zero
  wire [LANES*CSUM_WIDTH-1:0] lane_csum;

  generate
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin : g_lane
      wire [RAW_WIDTH-1:0] raw = request_held_raw_reg[lane_index*RAW_WIDTH+:RAW_WIDTH] |
          lane_store_raw[lane_index*RAW_WIDTH+:RAW_WIDTH];

      abd_acc_resolve u_resolve (
          .raw (raw),
          .csum(lane_csum[lane_index*CSUM_WIDTH+:CSUM_WIDTH])
      );
    end
  endgenerate

  // OUTPUT REGISTERS
  reg out_valid_reg;
  reg out_end_reg;
  reg [SEQ_WIDTH-1:0] out_seq_reg;
  reg [6:0] out_base_reg;
  reg [LANES-1:0] out_lane_valid_reg;
  reg [LANES*CSUM_WIDTH-1:0] out_csum_reg;
  reg [7:0] out_count_reg;
  reg [E_WIDTH-1:0] out_unclustered_reg;
  reg [`ABD_FLAG_WIDTH-1:0] out_flags_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_end_reg   <= 1'b0;
    end else begin
      out_valid_reg <= request_valid_reg;
      out_end_reg   <= request_end_reg;
    end
  end

  always @(posedge clk) begin
    out_seq_reg <= request_seq_reg;
    out_base_reg <= request_base_reg;
    out_lane_valid_reg <= request_valid_reg ? request_lane_valid_reg : {LANES{1'b0}};
    out_csum_reg <= lane_csum;
    out_count_reg <= request_count_reg;
    out_unclustered_reg <= request_unclustered_reg + request_dropped_reg;
    out_flags_reg <= request_flags_reg;
  end

  assign m_acc_valid = out_valid_reg;
  assign m_acc_seq = out_seq_reg;
  assign m_acc_base_id = out_base_reg;
  assign m_acc_lane_valid = out_lane_valid_reg;
  assign m_acc_csum = out_csum_reg;
  assign m_acc_event_end = out_end_reg;
  assign m_acc_event_seq = out_seq_reg;
  assign m_acc_cluster_count = out_count_reg;
  assign m_acc_unclustered = out_unclustered_reg;
  assign m_acc_event_flags = out_flags_reg;

endmodule
