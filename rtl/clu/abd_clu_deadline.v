// Release deadline of the releasing event, from an emulation of acc's group hand-off.
`include "abd_ctp_defs.vh"

module abd_clu_deadline (
    input  wire        clk,
    input  wire        rst,
    input  wire [ 1:0] slot_done,      // level of the slot's event at LEVEL_DONE
    input  wire [15:0] slot_count,     // seeds of the slot's event so far, slot 1 above
    input  wire        send_slot,      // slot of the oldest event not yet ended
    input  wire        ending,         // that event ends on this cycle
    input  wire        word_valid,     // a word released two cycles ago
    input  wire        word_slot,
    input  wire [ 7:0] word_closed,    // seeds of its event below its floor minus 3
    output wire        block_current,  // the send slot's event is past its deadline
    output wire        block_next      // the other slot's event is past it at its first release
);

  localparam SLOTS = 2;
  localparam DONE_WIDTH = 6;
  localparam GROUP_WIDTH = 6;
  localparam DUE_WIDTH = 7;
  localparam [DONE_WIDTH-1:0] DONE_MAX = {DONE_WIDTH{1'b1}};
  localparam [DUE_WIDTH-1:0] DEADLINE = `ABD_CLU_DEADLINE;

  // CYCLES SINCE DONE AND GROUPS
  // The count can still grow on the first cycle at LEVEL_DONE, and j + G takes it two cycles late.
  // Both are final long before the test can fail, because j + G stays within K while j is below
  // K - 31.
  reg [ DONE_WIDTH-1:0] done_cycles_reg [0:SLOTS-1];  // j, saturating
  reg [ DONE_WIDTH-1:0] done_cycles_next[0:SLOTS-1];
  reg [GROUP_WIDTH-1:0] groups_reg      [0:SLOTS-1];  // G
  reg [GROUP_WIDTH-1:0] groups_next     [0:SLOTS-1];
  reg [  DUE_WIDTH-1:0] due_reg         [0:SLOTS-1];  // j + G
  reg [  DUE_WIDTH-1:0] due_next        [0:SLOTS-1];
  reg [            7:0] count;

  always @* begin : slot_due
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      done_cycles_next[slot] = {DONE_WIDTH{1'b0}};
      if (slot_done[slot] && done_cycles_reg[slot] != DONE_MAX) begin
        done_cycles_next[slot] = done_cycles_reg[slot] + 1'b1;
      end else if (slot_done[slot]) begin
        done_cycles_next[slot] = DONE_MAX;
      end
      count = slot_count[slot*8+:8];
      groups_next[slot] = count[GROUP_WIDTH+1:2] + {{(GROUP_WIDTH - 1) {1'b0}}, count[1:0] != 2'd0};
      due_next[slot] = {1'b0, done_cycles_next[slot]} + {1'b0, groups_reg[slot]};
    end
  end

  // HAND-OFF OF THE SEND SLOT'S EVENT
  // handed_reg is H of the cycle before. Words released two cycles ago are known here, so
  // closed_reg and the word give the closed IDs of every word released before that cycle.
  reg [GROUP_WIDTH-1:0] handed_reg;
  reg [GROUP_WIDTH-1:0] handed_next;
  reg [7:0] closed_reg;
  reg [7:0] closed_next;

  wire current_final = slot_done[send_slot] && done_cycles_reg[send_slot] != {DONE_WIDTH{1'b0}};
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
  // j + G - H <= K, with H one more when a group is handed off before this cycle
  wire [DUE_WIDTH-1:0] current_due = due_reg[send_slot];
  wire [DUE_WIDTH-1:0] allowed = DEADLINE + {1'b0, handed_reg};
  wire current_in_time = current_due <= allowed || (hand_off && current_due == allowed + 1'b1);

  assign block_current = slot_done[send_slot] && !current_in_time;
  assign block_next = slot_done[!send_slot] && due_reg[!send_slot] > DEADLINE;

  // REGISTERS
  always @(posedge clk) begin : deadline_register
    integer slot;

    if (rst) begin
      handed_reg <= {GROUP_WIDTH{1'b0}};
      closed_reg <= 8'd0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        done_cycles_reg[slot] <= {DONE_WIDTH{1'b0}};
        groups_reg[slot] <= {GROUP_WIDTH{1'b0}};
        due_reg[slot] <= {DUE_WIDTH{1'b0}};
      end
    end else begin
      handed_reg <= handed_next;
      closed_reg <= closed_next;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        done_cycles_reg[slot] <= done_cycles_next[slot];
        groups_reg[slot] <= groups_next[slot];
        due_reg[slot] <= due_next[slot];
      end
    end
  end

endmodule
