// Word admission under the storage cap, release order and event ends of the clustering FIFO.
`include "abd_ctp_defs.vh"

module abd_clu_control #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter ROWS = `ABD_ROWS
) (
    input  wire                                         clk,
    input  wire                                         rst,
    input  wire                                         s_unp_valid,
    input  wire [                   `ABD_SEQ_WIDTH-1:0] s_unp_seq,
    input  wire                                         s_unp_epoch,
    input  wire                                         s_unp_tc,
    input  wire                                         s_unp_tc_end,
    input  wire [                                  6:0] s_unp_open_next,
    input  wire [                   `ABD_ROW_WIDTH-1:0] s_unp_pair,
    input  wire [                RECORDS_PER_CYCLE-1:0] s_unp_cell_valid,
    input  wire [RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] s_unp_cell,
    output wire                                         store_valid,
    output wire [                                  6:0] store_address,
    output wire                                         send_valid,
    output wire [                                  6:0] send_address,
    output wire                                         send_slot,
    output wire [                   `ABD_SEQ_WIDTH-1:0] send_seq,
    output wire                                         send_epoch,
    input  wire                                         closed_valid,
    input  wire                                         closed_slot,
    input  wire [                                  7:0] closed_count,
    input  wire [                                 15:0] seed_count,
    input  wire [                     `ABD_P_WIDTH-1:0] arrival_period,
    output wire                                         energy_write_valid,
    output wire [                                  6:0] energy_write_address,
    output wire [                `ABD_ENERGY_WIDTH+4:0] energy_write_data,
    input  wire [                `ABD_ENERGY_WIDTH+4:0] energy_read,
    output wire                                         end_valid,
    output wire [                   `ABD_SEQ_WIDTH-1:0] end_seq,
    output wire [               `ABD_EVENT_E_WIDTH-1:0] end_dropped_energy,
    output wire [                `ABD_ENERGY_WIDTH+4:0] end_release_energy,
    output wire                                         end_q_cap
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam ROW_INDEX_WIDTH = $clog2(ROWS);
  localparam SLOTS = 2;
  localparam ADDR_WIDTH = 7;
  localparam COUNT_WIDTH = 8;
  localparam LEVEL_WIDTH = 7;
  localparam [LEVEL_WIDTH-1:0] LEVEL_DONE = 7'd127;  // every row closed by the TC end
  localparam [LEVEL_WIDTH-1:0] LEVEL_FIRST = 7'd6;  // g + 5 closed, lowest level releasing g = 0
  localparam [LEVEL_WIDTH-1:0] LEVEL_LAST = LEVEL_FIRST + ROWS[LEVEL_WIDTH-1:0] - 1'b1;  // last g
  localparam [ROW_INDEX_WIDTH-1:0] ROW_LAST = {ROW_INDEX_WIDTH{1'b1}};
  localparam [ADDR_WIDTH-1:0] ADDRESS_LAST = `ABD_CLU_FIFO_DEPTH - 1;
  localparam [COUNT_WIDTH-1:0] Q_CAP = `ABD_Q_CAP;
  localparam QUADS_PER_HALF = (CELLS + 7) / 8;
  localparam QUADS = 2 * QUADS_PER_HALF;
  localparam QUAD_WIDTH = `ABD_ENERGY_WIDTH + 2;
  localparam HALF_WIDTH = `ABD_ENERGY_WIDTH + 4;
  localparam WORD_E_WIDTH = `ABD_ENERGY_WIDTH + 5;

  // The slot level register adds one stage, so the levels seen on cycle t are those of t - S
  localparam LEVEL_DELAY = `ABD_SEED_DELAY - 1;

  // ARRIVAL
  reg arrival_active_reg;
  reg arrival_active_next;
  reg [`ABD_SEQ_WIDTH-1:0] arrival_seq_reg;
  reg [`ABD_SEQ_WIDTH-1:0] arrival_seq_next;
  reg [`ABD_ROW_WIDTH-1:0] release_row_reg;  // g of the arriving event
  reg [`ABD_ROW_WIDTH-1:0] release_row_next;

  reg [`ABD_CELL_WIDTH-1:0] cell_word;
  reg word_high;

  wire arrival_slot = s_unp_seq[0];
  wire new_event = s_unp_valid && (!arrival_active_reg || s_unp_seq != arrival_seq_reg);
  wire word_present = s_unp_valid && s_unp_tc && |s_unp_cell_valid;
  wire [`ABD_ROW_WIDTH-1:0] word_row = s_unp_pair + {{(`ABD_ROW_WIDTH - 1) {1'b0}}, word_high};
  wire [`ABD_ROW_WIDTH-1:0] row_before = new_event ? {`ABD_ROW_WIDTH{1'b0}} : release_row_reg;

  always @* begin : word_high_search
    integer lane;

    word_high = 1'b0;
    for (lane = 0; lane < CELLS; lane = lane + 1) begin
      cell_word = s_unp_cell[lane*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
      if (s_unp_cell_valid[lane] && cell_word[`ABD_CELL_ROW] != s_unp_pair) word_high = 1'b1;
    end
  end

  always @* begin
    arrival_active_next = arrival_active_reg || s_unp_valid;
    arrival_seq_next = s_unp_valid ? s_unp_seq : arrival_seq_reg;
    release_row_next = release_row_reg;
    if (s_unp_valid) begin
      release_row_next = word_present && word_row > row_before ? word_row : row_before;
    end
  end

  // SLOT STATE
  reg                          busy_reg          [     0:SLOTS-1];
  reg                          busy_next         [     0:SLOTS-1];
  reg [    `ABD_SEQ_WIDTH-1:0] seq_reg           [     0:SLOTS-1];
  reg [    `ABD_SEQ_WIDTH-1:0] seq_next          [     0:SLOTS-1];
  reg                          epoch_reg         [     0:SLOTS-1];
  reg                          epoch_next        [     0:SLOTS-1];
  reg [       LEVEL_WIDTH-1:0] level_reg         [     0:SLOTS-1];  // open row as of S cycles ago
  reg [       LEVEL_WIDTH-1:0] level_next        [     0:SLOTS-1];
  reg [       COUNT_WIDTH-1:0] sent_reg          [     0:SLOTS-1];
  reg [       COUNT_WIDTH-1:0] sent_next         [     0:SLOTS-1];
  reg                          q_cap_reg         [     0:SLOTS-1];
  reg                          q_cap_next        [     0:SLOTS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] dropped_reg       [     0:SLOTS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] dropped_next      [     0:SLOTS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] arrived_reg       [     0:SLOTS-1];  // energy of every word
  reg [`ABD_EVENT_E_WIDTH-1:0] arrived_next      [     0:SLOTS-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] released_reg      [     0:SLOTS-1];  // energy of released words
  reg [`ABD_EVENT_E_WIDTH-1:0] released_next     [     0:SLOTS-1];
  reg [        ADDR_WIDTH-1:0] end_pointer_reg   [     0:SLOTS-1];  // after the last stored word
  reg [        ADDR_WIDTH-1:0] end_pointer_next  [     0:SLOTS-1];

  // Stored words of the slot's event with g at most the index
  reg [       COUNT_WIDTH-1:0] stored_by_row_reg [0:SLOTS*ROWS-1];
  reg [       COUNT_WIDTH-1:0] stored_by_row_next[0:SLOTS*ROWS-1];

  // RELEASABLE WORDS
  // The releasable count is registered, taken from the counter of the next level. The word stored
  // on this cycle never counts there: its rows are at or above the open row, so row g + 5 closes
  // at least S cycles later.
  reg [       COUNT_WIDTH-1:0] releasable_reg    [     0:SLOTS-1];
  reg [       COUNT_WIDTH-1:0] releasable_next   [     0:SLOTS-1];
  reg [       COUNT_WIDTH-1:0] stored            [     0:SLOTS-1];
  reg [   ROW_INDEX_WIDTH-1:0] level_row;

  always @* begin : stored_count
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      stored[slot] = stored_by_row_reg[slot*ROWS+ROWS-1];
    end
  end

  // STORAGE CAP
  wire [COUNT_WIDTH-1:0] waiting = stored[arrival_slot] - releasable_reg[arrival_slot];
  wire store = word_present && (new_event || waiting < Q_CAP);
  wire drop = word_present && !store;

  // RELEASE AND EVENT END
  reg send_slot_reg;  // slot of the oldest event not yet ended
  reg send_slot_next;
  reg send_synced_reg;
  reg send_synced_next;

  wire                   ending = busy_reg[send_slot_reg] && level_reg[send_slot_reg] == LEVEL_DONE &&
      sent_reg[send_slot_reg] == stored[send_slot_reg];
  wire current_slot = ending ? !send_slot_reg : send_slot_reg;
  wire releasing = busy_reg[current_slot] && sent_reg[current_slot] < releasable_reg[current_slot];

  // Past the deadline every stored word of the send slot's event not yet released is discarded,
  // whether or not one would be released on this cycle, and the event ends. The other slot's event
  // cannot be past its own E, which comes 9P - K - 1 cycles (at least 11) after the send slot's
  // E + K + 1.
  wire late;
  wire unsent = busy_reg[send_slot_reg] && sent_reg[send_slot_reg] < stored[send_slot_reg];
  wire discard = unsent && late;
  wire send = releasing && !discard;
  wire end_now = ending || discard;

  abd_clu_deadline u_deadline (
      .clk(clk),
      .rst(rst),
      .arrival_start(new_event),
      .arrival_slot(arrival_slot),
      .arrival_period(arrival_period),
      .slot_done({level_reg[1] == LEVEL_DONE, level_reg[0] == LEVEL_DONE}),
      .slot_count(seed_count),
      .send_slot(send_slot_reg),
      .ending(end_now),
      .word_valid(closed_valid),
      .word_slot(closed_slot),
      .word_closed(closed_count),
      .late(late)
  );

  always @* begin
    send_slot_next   = discard ? !send_slot_reg : current_slot;
    send_synced_next = send_synced_reg || new_event;
    if (new_event && !send_synced_reg) send_slot_next = arrival_slot;
  end

  // FIFO POINTERS
  reg [ADDR_WIDTH-1:0] write_pointer_reg;
  reg [ADDR_WIDTH-1:0] write_pointer_next;
  reg [ADDR_WIDTH-1:0] read_pointer_reg;
  reg [ADDR_WIDTH-1:0] read_pointer_next;

  always @* begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    if (store) begin
      write_pointer_next = write_pointer_reg == ADDRESS_LAST ? {ADDR_WIDTH{1'b0}} :
          write_pointer_reg + 1'b1;
    end
    if (send) begin
      read_pointer_next = read_pointer_reg == ADDRESS_LAST ? {ADDR_WIDTH{1'b0}} :
          read_pointer_reg + 1'b1;
    end
    if (discard) read_pointer_next = end_pointer_reg[send_slot_reg];
  end

  // ROW LEVEL DELAY
  reg [LEVEL_DELAY-1:0] level_pipe_valid_reg;
  reg [LEVEL_DELAY-1:0] level_pipe_slot_reg;
  reg [LEVEL_WIDTH-1:0] level_pipe_reg[0:LEVEL_DELAY-1];

  wire level_in_valid = s_unp_valid && (s_unp_tc || s_unp_tc_end);
  wire [LEVEL_WIDTH-1:0] level_in = s_unp_tc_end ? LEVEL_DONE : s_unp_open_next;
  wire level_out_valid = level_pipe_valid_reg[LEVEL_DELAY-1];
  wire level_out_slot = level_pipe_slot_reg[LEVEL_DELAY-1];

  always @(posedge clk) begin
    if (rst) begin
      level_pipe_valid_reg <= {LEVEL_DELAY{1'b0}};
    end else begin
      level_pipe_valid_reg <= {level_pipe_valid_reg[LEVEL_DELAY-2:0], level_in_valid};
    end
  end

  always @(posedge clk) begin : level_shift
    integer stage;

    level_pipe_slot_reg <= {level_pipe_slot_reg[LEVEL_DELAY-2:0], arrival_slot};
    level_pipe_reg[0]   <= level_in;
    for (stage = 1; stage < LEVEL_DELAY; stage = stage + 1) begin
      level_pipe_reg[stage] <= level_pipe_reg[stage-1];
    end
  end

  // WORD ENERGY
  // The word sum takes three stages, and the event end follows the last word by at least S cycles.
  // Stored words keep their sum in the energy RAM, so the energy of the words that the deadline
  // discards is the event's word energy less that of its released words.
  reg [     QUAD_WIDTH-1:0] quad_sum              [0:QUADS-1];
  reg [     QUAD_WIDTH-1:0] quad_reg              [0:QUADS-1];
  reg [     HALF_WIDTH-1:0] half_sum              [      0:1];
  reg [     HALF_WIDTH-1:0] half_reg              [      0:1];
  reg [   WORD_E_WIDTH-1:0] word_energy_reg;
  reg [                2:0] word_pipe_reg;
  reg [                2:0] drop_pipe_reg;
  reg [                2:0] store_pipe_reg;
  reg [                2:0] word_slot_reg;
  reg [     ADDR_WIDTH-1:0] store_address_pipe_reg[      0:2];
  reg [`ABD_CELL_WIDTH-1:0] energy_word;

  always @* begin : energy_sum
    integer lane;
    integer quad;
    integer half;

    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      quad_sum[quad] = {QUAD_WIDTH{1'b0}};
      for (lane = 4 * quad; lane < 4 * quad + 4 && lane < CELLS; lane = lane + 1) begin
        energy_word = s_unp_cell[lane*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH];
        if (s_unp_cell_valid[lane]) begin
          quad_sum[quad] = quad_sum[quad] + {2'b00, energy_word[`ABD_CELL_ENERGY]};
        end
      end
    end
    for (half = 0; half < 2; half = half + 1) begin
      half_sum[half] = {HALF_WIDTH{1'b0}};
      for (quad = half * QUADS_PER_HALF; quad < (half + 1) * QUADS_PER_HALF; quad = quad + 1) begin
        half_sum[half] = half_sum[half] + {2'b00, quad_reg[quad]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      word_pipe_reg  <= 3'b000;
      drop_pipe_reg  <= 3'b000;
      store_pipe_reg <= 3'b000;
    end else begin
      word_pipe_reg  <= {word_pipe_reg[1:0], word_present};
      drop_pipe_reg  <= {drop_pipe_reg[1:0], drop};
      store_pipe_reg <= {store_pipe_reg[1:0], store};
    end
  end

  always @(posedge clk) begin : energy_stage
    integer quad;
    integer half;

    word_slot_reg <= {word_slot_reg[1:0], arrival_slot};
    store_address_pipe_reg[0] <= write_pointer_reg;
    store_address_pipe_reg[1] <= store_address_pipe_reg[0];
    store_address_pipe_reg[2] <= store_address_pipe_reg[1];
    if (word_present) begin
      for (quad = 0; quad < QUADS; quad = quad + 1) quad_reg[quad] <= quad_sum[quad];
    end
    if (word_pipe_reg[0]) begin
      for (half = 0; half < 2; half = half + 1) half_reg[half] <= half_sum[half];
    end
    if (word_pipe_reg[1]) word_energy_reg <= {1'b0, half_reg[0]} + {1'b0, half_reg[1]};
  end

  // RELEASED ENERGY
  // The energy RAM is read with the word RAM and gives the sum one cycle after the release
  reg release_valid_reg;
  reg release_slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      release_valid_reg <= 1'b0;
    end else begin
      release_valid_reg <= send;
    end
  end

  always @(posedge clk) begin
    release_slot_reg <= current_slot;
  end

  // The word released on the cycle before an end is still in the energy RAM's read register. Its
  // energy goes out beside the difference and is taken off one stage later, to keep one subtract
  // in this stage.
  wire [`ABD_EVENT_E_WIDTH-1:0] unreleased_energy = arrived_reg[send_slot_reg] -
      released_reg[send_slot_reg];

  // SLOT UPDATE
  always @* begin : slot_update
    integer slot;
    integer row;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      busy_next[slot] = busy_reg[slot];
      seq_next[slot] = seq_reg[slot];
      epoch_next[slot] = epoch_reg[slot];
      level_next[slot] = level_reg[slot];
      sent_next[slot] = sent_reg[slot];
      q_cap_next[slot] = q_cap_reg[slot];
      dropped_next[slot] = dropped_reg[slot];
      arrived_next[slot] = arrived_reg[slot];
      released_next[slot] = released_reg[slot];
      end_pointer_next[slot] = end_pointer_reg[slot];

      if (end_now && send_slot_reg == slot[0]) busy_next[slot] = 1'b0;
      if (send && current_slot == slot[0]) sent_next[slot] = sent_reg[slot] + 1'b1;
      if (discard && send_slot_reg == slot[0]) begin
        sent_next[slot] = stored[slot];
        q_cap_next[slot] = 1'b1;
      end
      if (store && arrival_slot == slot[0]) end_pointer_next[slot] = write_pointer_next;
      if (level_out_valid && level_out_slot == slot[0]) begin
        level_next[slot] = level_pipe_reg[LEVEL_DELAY-1];
      end
      if (drop && arrival_slot == slot[0]) q_cap_next[slot] = 1'b1;
      if (drop_pipe_reg[2] && word_slot_reg[2] == slot[0]) begin
        dropped_next[slot] = dropped_reg[slot] +
            {{(`ABD_EVENT_E_WIDTH - WORD_E_WIDTH) {1'b0}}, word_energy_reg};
      end
      if (word_pipe_reg[2] && word_slot_reg[2] == slot[0]) begin
        arrived_next[slot] = arrived_reg[slot] +
            {{(`ABD_EVENT_E_WIDTH - WORD_E_WIDTH) {1'b0}}, word_energy_reg};
      end
      if (release_valid_reg && release_slot_reg == slot[0]) begin
        released_next[slot] = released_reg[slot] +
            {{(`ABD_EVENT_E_WIDTH - WORD_E_WIDTH) {1'b0}}, energy_read};
      end

      // A new event takes its slot only after the event two before it has ended
      if (new_event && arrival_slot == slot[0]) begin
        busy_next[slot] = 1'b1;
        seq_next[slot] = s_unp_seq;
        epoch_next[slot] = s_unp_epoch;
        level_next[slot] = {LEVEL_WIDTH{1'b0}};
        sent_next[slot] = {COUNT_WIDTH{1'b0}};
        q_cap_next[slot] = 1'b0;
        dropped_next[slot] = {`ABD_EVENT_E_WIDTH{1'b0}};
        arrived_next[slot] = {`ABD_EVENT_E_WIDTH{1'b0}};
        released_next[slot] = {`ABD_EVENT_E_WIDTH{1'b0}};
      end

      level_row = level_next[slot] > LEVEL_LAST ? ROW_LAST :
          level_next[slot][ROW_INDEX_WIDTH-1:0] - LEVEL_FIRST[ROW_INDEX_WIDTH-1:0];
      releasable_next[slot] = stored_by_row_reg[{slot[0], level_row}];
      if (level_next[slot] < LEVEL_FIRST) releasable_next[slot] = {COUNT_WIDTH{1'b0}};

      for (row = 0; row < ROWS; row = row + 1) begin
        stored_by_row_next[slot*ROWS+row] = stored_by_row_reg[slot*ROWS+row];
        if (new_event && arrival_slot == slot[0]) begin
          stored_by_row_next[slot*ROWS+row] = {COUNT_WIDTH{1'b0}};
        end
        if (store && arrival_slot == slot[0] && row[`ABD_ROW_WIDTH-1:0] >= release_row_next) begin
          stored_by_row_next[slot*ROWS+row] = stored_by_row_next[slot*ROWS+row] + 1'b1;
        end
      end
    end
  end

  // REGISTERS
  always @(posedge clk) begin : slot_register
    integer slot;
    integer row;

    if (rst) begin
      arrival_active_reg <= 1'b0;
      send_slot_reg <= 1'b0;
      send_synced_reg <= 1'b0;
      write_pointer_reg <= {ADDR_WIDTH{1'b0}};
      read_pointer_reg <= {ADDR_WIDTH{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        busy_reg[slot] <= 1'b0;
        level_reg[slot] <= {LEVEL_WIDTH{1'b0}};
        sent_reg[slot] <= {COUNT_WIDTH{1'b0}};
        releasable_reg[slot] <= {COUNT_WIDTH{1'b0}};
        q_cap_reg[slot] <= 1'b0;
        dropped_reg[slot] <= {`ABD_EVENT_E_WIDTH{1'b0}};
        arrived_reg[slot] <= {`ABD_EVENT_E_WIDTH{1'b0}};
        released_reg[slot] <= {`ABD_EVENT_E_WIDTH{1'b0}};
        end_pointer_reg[slot] <= {ADDR_WIDTH{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          stored_by_row_reg[slot*ROWS+row] <= {COUNT_WIDTH{1'b0}};
        end
      end
    end else begin
      arrival_active_reg <= arrival_active_next;
      send_slot_reg <= send_slot_next;
      send_synced_reg <= send_synced_next;
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg <= read_pointer_next;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        busy_reg[slot] <= busy_next[slot];
        level_reg[slot] <= level_next[slot];
        sent_reg[slot] <= sent_next[slot];
        releasable_reg[slot] <= releasable_next[slot];
        q_cap_reg[slot] <= q_cap_next[slot];
        dropped_reg[slot] <= dropped_next[slot];
        arrived_reg[slot] <= arrived_next[slot];
        released_reg[slot] <= released_next[slot];
        end_pointer_reg[slot] <= end_pointer_next[slot];
        for (row = 0; row < ROWS; row = row + 1) begin
          stored_by_row_reg[slot*ROWS+row] <= stored_by_row_next[slot*ROWS+row];
        end
      end
    end
  end

  always @(posedge clk) begin : slot_data_register
    integer slot;

    arrival_seq_reg <= arrival_seq_next;
    release_row_reg <= release_row_next;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      seq_reg[slot]   <= seq_next[slot];
      epoch_reg[slot] <= epoch_next[slot];
    end
  end

  // OUTPUTS
  assign store_valid = store;
  assign store_address = write_pointer_reg;
  assign send_valid = send;
  assign send_address = read_pointer_reg;
  assign send_slot = current_slot;
  assign send_seq = seq_reg[current_slot];
  assign send_epoch = epoch_reg[current_slot];
  assign energy_write_valid = store_pipe_reg[2];
  assign energy_write_address = store_address_pipe_reg[2];
  assign energy_write_data = word_energy_reg;
  assign end_valid = end_now;
  assign end_seq = seq_reg[send_slot_reg];
  assign end_dropped_energy = discard ? unreleased_energy : dropped_reg[send_slot_reg];
  assign end_release_energy = discard && release_valid_reg ? energy_read : {WORD_E_WIDTH{1'b0}};
  assign end_q_cap = q_cap_reg[send_slot_reg] || discard;

endmodule
