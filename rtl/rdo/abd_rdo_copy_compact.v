// Sparse tower compaction of one group of 16 towers behind an optional carried entry.
module abd_rdo_copy_compact (
    input  [255:0] sums,             // tower i of the group in bits 16i + 15:16i
    input  [ 15:0] nonzero,
    input  [  6:0] group,
    input          last_group,
    input  [  1:0] half,             // write cycle within the group
    input          carry,
    input  [ 31:0] carry_entry,
    output [255:0] words,
    output [  2:0] count,
    output         done,
    output         carry_next,
    output [ 31:0] carry_entry_next
);

  localparam ENTRIES = 17;
  localparam SLOTS = 32;

  // ENTRIES
  // Entry 0 is the carried entry, entries 1 to 16 the towers in ascending index.
  wire [32*ENTRIES-1:0] entry;
  wire [   ENTRIES-1:0] entry_valid = {nonzero, carry};

  assign entry[31:0] = carry_entry;

  genvar tower;
  generate
    for (tower = 0; tower < 16; tower = tower + 1) begin : g_entry
      localparam [3:0] TOWER_INDEX = tower;
      assign entry[32*(tower+1)+:32] = {5'd0, group, TOWER_INDEX, sums[16*tower+:16]};
    end
  endgenerate

  // RANKS
  reg     [5*ENTRIES-1:0] rank;
  reg     [          4:0] total;
  integer                 index;

  always @(*) begin
    total = 5'd0;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      rank[5*index+:5] = total;
      total = total + {4'd0, entry_valid[index]};
    end
  end

  // SLOTS
  reg [32*SLOTS-1:0] slot;
  integer slot_index;
  integer source;

  always @(*) begin
    slot = {32 * SLOTS{1'b0}};
    for (slot_index = 0; slot_index < ENTRIES; slot_index = slot_index + 1) begin
      for (source = slot_index; source < ENTRIES; source = source + 1) begin
        if (entry_valid[source] && rank[5*source+:5] == slot_index[4:0]) begin
          slot[32*slot_index+:32] = slot[32*slot_index+:32] | entry[32*source+:32];
        end
      end
    end
  end

  // WORD COUNTS
  // Only group 127 can write nine words, when it carries an entry in and all its towers are
  // non-zero, so it then takes a third cycle.
  wire [3:0] word_total = last_group ? total[4:1] + {3'd0, total[0]} : total[4:1];
  wire [1:0] cycles = word_total > 4'd8 ? 2'd3 : word_total > 4'd4 ? 2'd2 : 2'd1;
  wire [3:0] word_left = word_total - {half, 2'b00};

  assign count = word_left > 4'd4 ? 3'd4 : word_left[2:0];
  assign done = half == cycles - 2'd1;
  assign words = slot[256*half+:256];

  // CARRY
  assign carry_next = !last_group && total[0];
  assign carry_entry_next = slot[64*total[4:1]+:32];

endmodule
