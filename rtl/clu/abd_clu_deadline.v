// Release deadline of the send slot's event, from an emulation of acc's group hand-off.
`include "abd_ctp_defs.vh"

module abd_clu_deadline (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    arrival_start,   // first word of an event
    input  wire                    arrival_slot,
    input  wire [`ABD_P_WIDTH-1:0] arrival_period,  // P of its epoch
    input  wire [             1:0] slot_done,       // level of the slot's event at LEVEL_DONE
    input  wire [            15:0] slot_count,      // seeds of each slot's event so far
    input  wire                    send_slot,       // slot of the oldest event not yet ended
    input  wire                    ending,          // that event ends on this cycle
    input  wire                    word_valid,      // a word released two cycles ago
    input  wire                    word_slot,
    input  wire [             7:0] word_closed,     // seeds of its event below its floor minus 3
    output wire                    late             // the send slot's event is past its deadline
);

  localparam SLOTS = 2;
  localparam AGE_WIDTH = 10;
  localparam GROUP_WIDTH = 6;
  localparam DUE_WIDTH = 7;
  localparam [AGE_WIDTH-1:0] AGE_MAX = 10'd63;
  localparam [AGE_WIDTH-1:0] START_OFFSET = `ABD_SEED_DELAY - 3;  // 9P - 2 + S less the first cycle
  localparam [DUE_WIDTH-1:0] DEADLINE = `ABD_CLU_DEADLINE;

  // CYCLES FROM E AND GROUPS
  // The age is t - E, negative before E and saturating at 63, which is past every deadline. It is
  // loaded on the first word with 1 - (9P - 2 + S), P being that of the event's epoch, whose bank
  // holds it until the event has left.
  // The count can still grow up to T_max + S - 1, and the due sum (age plus G) takes it two cycles
  // late. Both are final long before the test can fail, because G is at most 32, so the due sum
  // stays within K while the age is at most K - 32.
  reg [  AGE_WIDTH-1:0] age_reg    [0:SLOTS-1];
  reg [  AGE_WIDTH-1:0] age_next   [0:SLOTS-1];
  reg [GROUP_WIDTH-1:0] groups_reg [0:SLOTS-1];  // G
  reg [GROUP_WIDTH-1:0] groups_next[0:SLOTS-1];
  reg [  DUE_WIDTH-1:0] due_reg    [0:SLOTS-1];  // age + G
  reg [  DUE_WIDTH-1:0] due_next   [0:SLOTS-1];
  reg                   final_reg  [0:SLOTS-1];  // at LEVEL_DONE on the cycle before

  wire [AGE_WIDTH-1:0] period = {{(AGE_WIDTH - `ABD_P_WIDTH) {1'b0}}, arrival_period};
  wire [AGE_WIDTH-1:0] start_age = {AGE_WIDTH{1'b0}} - ({period[AGE_WIDTH-4:0], 3'b000} + period +
      START_OFFSET);

  always @* begin : slot_due
    integer slot;
    reg [7:0] count;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      age_next[slot] = age_reg[slot] == AGE_MAX ? AGE_MAX : age_reg[slot] + 1'b1;
      if (arrival_start && arrival_slot == slot[0]) age_next[slot] = start_age;
      count = slot_count[slot*8+:8];
      groups_next[slot] = count[GROUP_WIDTH+1:2] + {{(GROUP_WIDTH - 1) {1'b0}}, count[1:0] != 2'd0};
      due_next[slot] = {1'b0, age_next[slot][GROUP_WIDTH-1:0]} + {1'b0, groups_reg[slot]};
    end
  end

  // HAND-OFF OF THE SEND SLOT'S EVENT
  // handed_reg is H of the cycle before. Words released two cycles ago are known here, so
  // closed_reg and the word give the closed IDs of every word released before that cycle.
  reg [GROUP_WIDTH-1:0] handed_reg;
  reg [GROUP_WIDTH-1:0] handed_next;
  reg [7:0] closed_reg;
  reg [7:0] closed_next;

  wire current_final = slot_done[send_slot] && final_reg[send_slot];
  wire [7:0] current_count = slot_count[send_slot*8+:8];
  wire [7:0] closed = word_valid && word_slot == send_slot ? word_closed : closed_reg;
  wire [GROUP_WIDTH-1:0] full_groups = closed[GROUP_WIDTH+1:2];
  wire tail_closed = current_final && closed == current_count && current_count[1:0] != 2'd0;
  wire hand_off = handed_reg < full_groups || (tail_closed && handed_reg == full_groups);
  wire [GROUP_WIDTH-1:0] handed = handed_reg + {{(GROUP_WIDTH - 1) {1'b0}}, hand_off};

  always @* begin
    handed_next = handed;
    closed_next = closed;
    if (ending) begin
      handed_next = {GROUP_WIDTH{1'b0}};
      closed_next = 8'd0;
    end
  end

  // DEADLINE TEST
  // age + G - H > K from E, with H one more when a group is handed off before this cycle
  wire current_started = !age_reg[send_slot][AGE_WIDTH-1];
  wire [DUE_WIDTH-1:0] current_due = due_reg[send_slot];
  wire [DUE_WIDTH-1:0] allowed = DEADLINE + {1'b0, handed_reg};
  wire current_in_time = current_due <= allowed || (hand_off && current_due == allowed + 1'b1);

  assign late = current_started && !current_in_time;

  // REGISTERS
  always @(posedge clk) begin : deadline_register
    integer slot;

    if (rst) begin
      handed_reg <= {GROUP_WIDTH{1'b0}};
      closed_reg <= 8'd0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        age_reg[slot] <= AGE_MAX;
        groups_reg[slot] <= {GROUP_WIDTH{1'b0}};
        due_reg[slot] <= {DUE_WIDTH{1'b0}};
        final_reg[slot] <= 1'b0;
      end
    end else begin
      handed_reg <= handed_next;
      closed_reg <= closed_next;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        age_reg[slot] <= age_next[slot];
        groups_reg[slot] <= groups_next[slot];
        due_reg[slot] <= due_next[slot];
        final_reg[slot] <= slot_done[slot];
      end
    end
  end

endmodule
