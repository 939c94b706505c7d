// One bank of the cluster store: the open cluster in a register, written back to the bank RAM.
`include "abd_ctp_defs.vh"
`include "acc/abd_acc_defs.vh"

module abd_acc_bank #(
    parameter SLOT_WIDTH = `ABD_ACC_SLOT_WIDTH
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          s_valid,
    input  wire [`ABD_ACC_TAG_WIDTH-1:0] s_tag,          // seq bits of the word's event
    input  wire [        SLOT_WIDTH-1:0] s_slot,         // cluster ID above the bank key
    input  wire [`ABD_ACC_INC_WIDTH-1:0] s_increment,
    input  wire                          send_valid,
    input  wire [`ABD_ACC_TAG_WIDTH-1:0] send_tag,
    input  wire [        SLOT_WIDTH-1:0] send_slot,
    output wire [`ABD_ACC_RAW_WIDTH-1:0] send_held_raw,  // zero unless sent
    output wire [`ABD_ACC_RAW_WIDTH-1:0] send_store_raw  // one cycle after send_valid
);

  localparam TAG_WIDTH = `ABD_ACC_TAG_WIDTH;
  localparam RAW_WIDTH = `ABD_ACC_RAW_WIDTH;
  localparam LAYER_WIDTH = `ABD_LAYER_WIDTH;
  localparam ADDRESS_WIDTH = TAG_WIDTH + SLOT_WIDTH;
  localparam WORDS = 1 << ADDRESS_WIDTH;

  // HELD CLUSTER
  // A cluster gets no more cells once the next cluster of its bank has some, because the seed cap
  // allows no more seeds in 8 rows than there are banks. The held register therefore stands in
  // for the read of the read-modify-write, and the RAM read port belongs to the hand-off alone.
  reg held_valid_reg;
  reg [TAG_WIDTH-1:0] held_tag_reg;
  reg [SLOT_WIDTH-1:0] held_slot_reg;
  reg [RAW_WIDTH-1:0] held_raw_reg;
  reg [WORDS-1:0] stored_reg;  // per tag and slot: the RAM word belongs to an unsent cluster
  reg read_stored_reg;

  wire hit = s_valid && held_valid_reg && held_tag_reg == s_tag && held_slot_reg == s_slot;
  wire install = s_valid && !hit;
  wire take = send_valid && held_valid_reg && held_tag_reg == send_tag && held_slot_reg == send_slot;

  // A held cluster that is sent on the cycle it is replaced needs no write-back
  wire write_back = install && held_valid_reg && !take;
  wire [ADDRESS_WIDTH-1:0] write_address = {held_tag_reg, held_slot_reg};
  wire [ADDRESS_WIDTH-1:0] read_address = {send_tag, send_slot};

  // ACCUMULATION
  wire [RAW_WIDTH-1:0] updated;

  abd_acc_field #(
      .WIDTH(`ABD_SUM_E_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 5)
  ) u_e (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_E]),
      .increment(s_increment[`ABD_ACC_INC_E]),
      .updated(updated[`ABD_ACC_RAW_E])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EX_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + `ABD_ROW_WIDTH + 5)
  ) u_ex (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EX]),
      .increment(s_increment[`ABD_ACC_INC_EX]),
      .updated(updated[`ABD_ACC_RAW_EX])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EX2_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 2 * `ABD_ROW_WIDTH + 5)
  ) u_ex2 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EX2]),
      .increment(s_increment[`ABD_ACC_INC_EX2]),
      .updated(updated[`ABD_ACC_RAW_EX2])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EY_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + `ABD_PHI_WIDTH + 5)
  ) u_ey (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EY]),
      .increment(s_increment[`ABD_ACC_INC_EY]),
      .updated(updated[`ABD_ACC_RAW_EY])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EY2_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 2 * `ABD_PHI_WIDTH + 5)
  ) u_ey2 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EY2]),
      .increment(s_increment[`ABD_ACC_INC_EY2]),
      .updated(updated[`ABD_ACC_RAW_EY2])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EL_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + `ABD_LAYER_WIDTH + 5)
  ) u_el (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EL]),
      .increment(s_increment[`ABD_ACC_INC_EL]),
      .updated(updated[`ABD_ACC_RAW_EL])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_EL2_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 2 * `ABD_LAYER_WIDTH + 5)
  ) u_el2 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_EL2]),
      .increment(s_increment[`ABD_ACC_INC_EL2]),
      .updated(updated[`ABD_ACC_RAW_EL2])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_E_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 5)
  ) u_er0 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_ER0]),
      .increment(s_increment[`ABD_ACC_INC_ER0]),
      .updated(updated[`ABD_ACC_RAW_ER0])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_E_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 5)
  ) u_er1 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_ER1]),
      .increment(s_increment[`ABD_ACC_INC_ER1]),
      .updated(updated[`ABD_ACC_RAW_ER1])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_E_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 5)
  ) u_er2 (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_ER2]),
      .increment(s_increment[`ABD_ACC_INC_ER2]),
      .updated(updated[`ABD_ACC_RAW_ER2])
  );

  abd_acc_field #(
      .WIDTH(`ABD_CELL_COUNT_WIDTH),
      .INCREMENT_WIDTH(6)
  ) u_count (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_COUNT]),
      .increment(s_increment[`ABD_ACC_INC_COUNT]),
      .updated(updated[`ABD_ACC_RAW_COUNT])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_ET_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + 5)
  ) u_et (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_ET]),
      .increment(s_increment[`ABD_ACC_INC_ET]),
      .updated(updated[`ABD_ACC_RAW_ET])
  );

  abd_acc_field #(
      .WIDTH(`ABD_SUM_ETT_WIDTH),
      .INCREMENT_WIDTH(`ABD_ENERGY_WIDTH + `ABD_TOA_WIDTH + 5)
  ) u_ett (
      .install(install),
      .held(held_raw_reg[`ABD_ACC_RAW_ETT]),
      .increment(s_increment[`ABD_ACC_INC_ETT]),
      .updated(updated[`ABD_ACC_RAW_ETT])
  );

  // SHARED CELLS
  // The count saturates, so it has no held carry. An increment holds at most one part per cell of
  // a word, 32 at most, so the 8-bit sum never wraps.
  localparam SHARED_WIDTH = `ABD_SHARED_WIDTH;
  localparam [SHARED_WIDTH:0] SHARED_MAX = `ABD_SHARED_MAX;

  wire [SHARED_WIDTH-1:0] increment_shared = {1'b0, s_increment[`ABD_ACC_INC_SHARED]};
  wire [SHARED_WIDTH:0] shared_total = install ? {1'b0, increment_shared} :
      {1'b0, held_raw_reg[`ABD_ACC_RAW_SHARED]} + {1'b0, increment_shared};

  assign updated[`ABD_ACC_RAW_SHARED] =
      shared_total > SHARED_MAX ? SHARED_MAX[SHARED_WIDTH-1:0] : shared_total[SHARED_WIDTH-1:0];

  // FIRST AND LAST LAYER
  wire [LAYER_WIDTH-1:0] held_first = held_raw_reg[`ABD_ACC_RAW_FIRST];
  wire [LAYER_WIDTH-1:0] held_last = held_raw_reg[`ABD_ACC_RAW_LAST];
  wire [LAYER_WIDTH-1:0] increment_first = s_increment[`ABD_ACC_INC_FIRST];
  wire [LAYER_WIDTH-1:0] increment_last = s_increment[`ABD_ACC_INC_LAST];

  assign updated[`ABD_ACC_RAW_FIRST] =
      install || increment_first < held_first ? increment_first : held_first;
  assign updated[`ABD_ACC_RAW_LAST] = install || increment_last > held_last ? increment_last : held_last;

  // HELD REGISTER
  reg held_valid_next;
  reg [WORDS-1:0] stored_next;

  always @(*) begin
    held_valid_next = held_valid_reg;
    if (take) held_valid_next = 1'b0;
    if (install) held_valid_next = 1'b1;

    stored_next = stored_reg;
    if (send_valid) stored_next[read_address] = 1'b0;
    if (write_back) stored_next[write_address] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      held_valid_reg <= 1'b0;
      stored_reg <= {WORDS{1'b0}};
      read_stored_reg <= 1'b0;
    end else begin
      held_valid_reg <= held_valid_next;
      stored_reg <= stored_next;
      read_stored_reg <= send_valid && !take && stored_reg[read_address];
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      held_tag_reg  <= s_tag;
      held_slot_reg <= s_slot;
      held_raw_reg  <= updated;
    end
  end

  // BANK RAM
  // Two tag bits address the RAM, so four events fit. At 32 banks the macro behind it is 32 words
  // deep, so this costs no area, and a write-back never meets the read of the word it replaces.
  wire [RAW_WIDTH-1:0] read_raw;

  abd_ram_1r1w #(
      .WIDTH(RAW_WIDTH),
      .DEPTH(WORDS),
      .ADDR_WIDTH(ADDRESS_WIDTH)
  ) u_store (
      .clk(clk),
      .write_enable(write_back),
      .write_address(write_address),
      .write_data(held_raw_reg),
      .read_enable(send_valid),
      .read_address(read_address),
      .read_data(read_raw)
  );

  // HAND-OFF
  // Zero unless selected, so the hand-off combines its eight candidate banks with an OR
  assign send_held_raw  = {RAW_WIDTH{take}} & held_raw_reg;
  assign send_store_raw = {RAW_WIDTH{read_stored_reg}} & read_raw;

endmodule
