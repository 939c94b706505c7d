// One input lane: BC0 hunting, deskew FIFO, header and CRC checks, and its statistics.
`include "abd_ctp_defs.vh"

module abd_lnk_lane #(
    parameter DEPTH = `ABD_DESKEW_DEPTH
) (
    input wire                       clk,
    input wire                       rst,
    input wire [`ABD_LANE_WIDTH-1:0] s_data,
    input wire                       s_valid,
    input wire                       misaligned,
    input wire                       stat_clear,

    // Read stage
    input wire read_valid,
    input wire read_bc0_slot,  // word 0 of a slot at bunch 0
    input wire read_active,

    // Check stage, one cycle after the read
    input wire                        check_valid,
    input wire                        check_first,
    input wire                        check_last,
    input wire [`ABD_BUNCH_WIDTH-1:0] check_bunch,
    input wire [                 7:0] check_limit,  // 9P - 2
    input wire                        check_active,

    // Usable stage, two cycles after the read
    input wire usable_valid,
    input wire usable_first,
    input wire usable_active,

    // Output stage, three cycles after the read
    input  wire                             out_valid,
    input  wire                             out_first,
    input  wire                             out_last,
    input  wire                             out_active,
    input  wire [`ABD_WORD_INDEX_WIDTH-1:0] out_word,
    output wire [      `ABD_LANE_WIDTH-1:0] out_data,
    output wire                             out_usable,
    output wire                             out_tc,
    output wire                             out_tower,
    output wire                             out_header_error,
    output wire                             out_crc_error,
    output wire                             out_align_error,
    output wire [                      7:0] out_tc_count,      // T when usable at word 0, else 0
    output wire                             vote_loss,         // withdraws the word behind out

    // Statistics
    output wire [31:0] stat_words,
    output wire [31:0] stat_packets,
    output wire [31:0] stat_header_errors,
    output wire [31:0] stat_crc_errors,
    output wire [31:0] stat_align_losses,
    output wire        stat_aligned,
    output wire        stat_usable
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam STAT_WIDTH = 32;

  // SIZE CHECK
  // The pointers wrap at the depth, and the hunt after a vote loss looks up to four entries ahead
  generate
    if (DEPTH < 8 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
      abd_lnk_deskew_depth_must_be_a_power_of_two u_stop ();
    end
  endgenerate

  localparam [1:0] STATE_HUNT = 2'd0;
  localparam [1:0] STATE_WAIT = 2'd1;
  localparam [1:0] STATE_ALIGNED = 2'd2;

  // INPUT DELAY
  // A word is decided on three cycles after it arrives, just after the read of its own cycle and
  // before the next read, and is readable one cycle later. A word is therefore read only if it
  // arrived at least two cycles before its read cycle, and a loss at a read drops exactly the
  // words that arrived before that read.
  localparam INPUT_STAGES = 3;

  reg [INPUT_STAGES-1:0] in_valid_reg;
  reg [`ABD_LANE_WIDTH-1:0] in_data_reg[0:INPUT_STAGES-1];

  always @(posedge clk) begin
    if (rst) in_valid_reg <= {INPUT_STAGES{1'b0}};
    else in_valid_reg <= {in_valid_reg[INPUT_STAGES-2:0], s_valid};
  end

  integer stage;
  always @(posedge clk) begin
    in_data_reg[0] <= s_data;
    for (stage = 1; stage < INPUT_STAGES; stage = stage + 1) begin
      in_data_reg[stage] <= in_data_reg[stage-1];
    end
  end

  wire word_valid = in_valid_reg[INPUT_STAGES-1];
  wire [`ABD_LANE_WIDTH-1:0] word = in_data_reg[INPUT_STAGES-1];
  wire header_seen = word[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER && word[`ABD_HDR_BC0_BIT];

  // FIFO POINTERS AND ALIGNMENT STATE
  // An aligned lane pops one word on every cycle, packet word or gap word, so its occupancy stays
  // equal to its skew. The pointers carry one extra bit to tell full from empty. Every word is
  // written, and a hunting lane moves its read pointer past the words it drops, so that a pulse can
  // still hunt the words behind a header that the lane dropped while the vote was pending.
  reg [1:0] state_reg;
  reg [ADDR_WIDTH:0] write_pointer_reg;
  reg [ADDR_WIDTH:0] read_pointer_reg;

  wire [ADDR_WIDTH:0] occupancy = write_pointer_reg - read_pointer_reg;
  wire empty = occupancy == 0;
  wire full = occupancy[ADDR_WIDTH];
  wire aligned = state_reg == STATE_ALIGNED;
  wire waiting = state_reg == STATE_WAIT;
  wire hunting = state_reg == STATE_HUNT;

  // VOTE LOSS
  // The vote pulse comes five cycles after the read of the word it judged (the word leaves lnk
  // four cycles after its read, and unp registers its verdict). The lane is then put where it
  // would be had it started hunting right after that read: the words written since then are
  // hunted from the FIFO, whose entries a pop does not erase, and a lane that meanwhile read a
  // bunch-0 word 0 at the first such header is aligned exactly as that hunt would have left it.
  localparam HISTORY = 4;
  localparam POINTER_WIDTH = ADDR_WIDTH + 1;

  reg [DEPTH-1:0] bc0_entry_reg;  // entry holds a BC0 header
  reg [HISTORY*POINTER_WIDTH-1:0] write_history_reg;  // write pointer 1 to 4 cycles ago
  reg [(HISTORY-1)*POINTER_WIDTH-1:0] read_history_reg;  // read pointer 1 to 3 cycles ago
  reg [HISTORY-2:0] bc0_read_history_reg;  // pop of a bunch-0 word 0, 1 to 3 ago
  reg [HISTORY-1:0] loss_history_reg;  // lost alignment without a pulse, 1 to 4 cycles ago
  wire header_fail;
  wire lost_since = |loss_history_reg;
  wire bc0_slot_read = read_valid && read_bc0_slot;
  wire bc0_read = bc0_slot_read && (aligned || waiting) && !empty;

  // First BC0 header among up to span entries written from start on, found flag on top
  function automatic [POINTER_WIDTH:0] first_header;
    input [DEPTH-1:0] entries;
    input [POINTER_WIDTH-1:0] start;
    input [POINTER_WIDTH-1:0] write_pointer;
    input integer span;
    integer offset;
    reg [POINTER_WIDTH-1:0] count;
    begin
      count = write_pointer - start;
      first_header = {1'b0, start};
      for (offset = span - 1; offset >= 0; offset = offset - 1) begin
        if (offset < count && entries[start[ADDR_WIDTH-1:0]+offset[ADDR_WIDTH-1:0]])
          first_header = {1'b1, start + offset[POINTER_WIDTH-1:0]};
      end
    end
  endfunction

  // First header written since the judged read, at most four entries
  wire [POINTER_WIDTH-1:0] hunt_start = write_history_reg[(HISTORY-1)*POINTER_WIDTH+:POINTER_WIDTH];
  wire hunt_found;
  wire [POINTER_WIDTH-1:0] hunt_header;

  assign {hunt_found, hunt_header} = first_header(
      bc0_entry_reg, hunt_start, write_pointer_reg, HISTORY
  );

  // First header written in the last three cycles. A lane that loses alignment alone holds it in
  // case a pulse follows, and falls back to it when none does.
  wire [POINTER_WIDTH-1:0] recent_start = write_history_reg[2*POINTER_WIDTH+:POINTER_WIDTH];
  wire recent_found;
  wire [POINTER_WIDTH-1:0] recent_header;

  assign {recent_found, recent_header} = first_header(
      bc0_entry_reg, recent_start, write_pointer_reg, HISTORY - 1
  );

  // Realignment at a bunch-0 word 0 read 1 to 3 cycles ago at that header, the header having
  // been written before the read. Cycle 4 ago is the judged read's successor, written after.
  // A pulse on the bunch-0 word 0 read itself realigns whatever the lane was about to read,
  // because that read is steered to the header.
  reg [HISTORY-1:0] realign_at;
  reg [HISTORY-1:0] realign_bc0;
  reg [POINTER_WIDTH*HISTORY-1:0] realign_read;
  reg [POINTER_WIDTH*HISTORY-1:0] realign_write;
  integer age;

  always @* begin
    realign_bc0   = {bc0_read_history_reg[HISTORY-2:0], bc0_slot_read};
    realign_read  = {read_history_reg[0+:(HISTORY-1)*POINTER_WIDTH], read_pointer_reg};
    realign_write = {write_history_reg[0+:(HISTORY-1)*POINTER_WIDTH], write_pointer_reg};
    for (age = 0; age < HISTORY; age = age + 1) begin
      realign_at[age] = realign_bc0[age] && hunt_found &&
          (age == 0 || realign_read[age*POINTER_WIDTH+:POINTER_WIDTH] == hunt_header) &&
          hunt_header - hunt_start <
          realign_write[age*POINTER_WIDTH+:POINTER_WIDTH] - hunt_start;
    end
  end

  // A lane one word ahead took that header on the read before the bunch-0 word 0, 1 or 2 cycles
  // ago. The lane and its pipeline then hold for one cycle, which moves the header onto word 0
  // and every later word onto its own read. A lane that lost alignment since the judged read
  // has read no header early.
  localparam BEHIND_AGES = 2;

  wire [POINTER_WIDTH-1:0] hunt_next = hunt_header + 1'b1;
  reg [BEHIND_AGES-1:0] behind_at;  // header read 1 and 2 cycles ago
  integer behind_age;

  always @* begin
    for (behind_age = 1; behind_age <= BEHIND_AGES; behind_age = behind_age + 1) begin
      behind_at[behind_age-1] = !lost_since && realign_bc0[behind_age] && hunt_found &&
          realign_read[behind_age*POINTER_WIDTH+:POINTER_WIDTH] == hunt_next &&
          hunt_header - hunt_start <
          realign_write[(behind_age+1)*POINTER_WIDTH+:POINTER_WIDTH] - hunt_start;
    end
  end

  // A lane two words ahead read the header two cycles before the bunch-0 word 0 read of one
  // cycle ago, so the header is in the out stage. It is brought back into the usable stage and
  // the next word is read again, since no hold can move a word backwards.
  wire two_ahead = !lost_since && realign_bc0[1] && hunt_found &&
      realign_read[POINTER_WIDTH+:POINTER_WIDTH] == hunt_next + 1'b1;

  // A loss older than any realignment in the window is the loss of the judged alignment
  reg old_loss;
  integer loss_age;

  always @* begin
    old_loss = 1'b0;
    for (loss_age = 1; loss_age <= HISTORY; loss_age = loss_age + 1) begin
      if (loss_history_reg[loss_age-1] && (realign_at >> loss_age) == {HISTORY{1'b0}})
        old_loss = 1'b1;
    end
  end

  // DEFERRED HEADER ERROR
  // A word 0 read two cycles before the pulse has failed its check on the word after the header.
  // The flush is therefore put off by one cycle when the read before word 0 took a BC0 header,
  // which an aligned lane never does unless it slipped. The loss is counted and shown in the
  // status at once, like any other header error.
  wire [POINTER_WIDTH-1:0] write_last = write_history_reg[0+:POINTER_WIDTH];
  reg popped_bc0_reg;  // last aligned read took a BC0 header
  reg check_suspect_reg;  // bunch-0 word 0 read right after such a read
  reg deferred_reg;
  reg behind_pass_reg;

  wire recover = aligned && misaligned && behind_at[1];
  wire deferred_fail = deferred_reg && aligned && !recover;
  wire deferred_keep = deferred_fail && write_pointer_reg != write_last &&
      bc0_entry_reg[write_last[ADDR_WIDTH-1:0]];

  // TENTATIVE HOLD
  // A lane that loses alignment alone on an empty read or an overflow may still hear the pulse of
  // a word it read up to four cycles before. It holds the first header written from three cycles
  // before the loss on, and reads it at a bunch-0 word 0, but that alignment stands only if the
  // pulse comes. Without one the lane falls back to the hunt that starts after the loss.
  reg [HISTORY-1:0] tentative_reg;  // holding since a loss 1 to 4 cycles ago
  reg tentative_lost_reg;  // the tentative alignment was lost again
  wire tentative = |tentative_reg;
  wire window_end = tentative_reg[HISTORY-1];

  // SECOND HEADER
  // The held header is right only for a pulse that judges a read before it. When the next BC0
  // header was written before the bunch-0 word 0 read, its stream is read and checked as well,
  // until the pulse or the window end picks one of the two.
  wire second_live;
  wire second_by_end;
  wire take_second;
  wire take_aligned;  // a failed second header flushes as any other
  wire take_usable;  // its word 0 has left the check stage
  wire take_out;  // its word 0 is in the out stage
  wire [POINTER_WIDTH-1:0] second_pointer;
  wire [`ABD_LANE_WIDTH-1:0] second_check_data;
  wire second_check_pass;
  wire [8:0] second_check_packet_words;
  wire second_usable_word;
  wire [`ABD_LANE_WIDTH-1:0] second_usable_data;
  wire [7:0] second_usable_tc;
  wire [8:0] second_usable_tower_end;
  wire second_out_usable;
  wire [`ABD_LANE_WIDTH-1:0] second_out_data;
  wire [7:0] second_out_tc;
  wire [8:0] second_out_tower_end;

  // A pulse judges an aligned lane, also one whose deferred header error takes effect on the
  // pulse cycle, since that error came after the judged read. A lane that lost alignment since the
  // judged read takes the pulse as well: one that realigned on the header and lost it again counts
  // it, and any other moves its hunt back to that read.
  wire pulse_takes = aligned || lost_since;
  wire vote_kill = misaligned && pulse_takes;
  wire relost = vote_kill && !aligned && |realign_at[HISTORY-1:2];
  wire vote = vote_kill && !relost;
  wire undo = window_end && !misaligned && !second_by_end;
  wire realigned = take_second ||
      (aligned ? |realign_at || |behind_at || two_ahead : realign_at[0]);
  wire vote_drop = vote && !realigned;

  // Holds of a lane that read its header one or two words early
  wire hold = vote && |behind_at;
  wire hold_usable = vote && behind_at[0];  // the header is in the usable stage
  wire hold_out = vote && behind_at[1];  // the header is in the out stage
  wire advance_two = vote && two_ahead;

  // Read steered to the header, or to the word after it for a lane two ahead
  wire redirect = vote && realign_at[0] || advance_two;
  wire [POINTER_WIDTH-1:0] redirect_pointer = two_ahead ? hunt_next : hunt_header;
  wire [ADDR_WIDTH-1:0] read_address = take_second ? second_pointer[ADDR_WIDTH-1:0] :
      redirect ? redirect_pointer[ADDR_WIDTH-1:0] : read_pointer_reg[ADDR_WIDTH-1:0];

  wire read_moved = hold || redirect || take_second;  // read not at the read pointer
  wire pop_aligned = aligned && !empty;
  wire pop_bc0_header = pop_aligned && !read_moved &&
      bc0_entry_reg[read_pointer_reg[ADDR_WIDTH-1:0]];

  always @(posedge clk) begin
    if (rst) begin
      popped_bc0_reg    <= 1'b0;
      check_suspect_reg <= 1'b0;
    end else begin
      popped_bc0_reg    <= pop_bc0_header;
      check_suspect_reg <= bc0_read && popped_bc0_reg && !hold && !redirect;
    end
  end

  // Stages holding words of the old event are cleared; a realigned lane keeps the new event's
  // words, which were read from the realigning read on. A fallback clears the words read on the
  // tentative alignment. The pulse only selects between the two, because it arrives late in the
  // cycle and its path runs on through the usable flags to T_max.
  wire kill_check = misaligned ? pulse_takes && !(|realign_at[HISTORY-1:1]) : window_end;
  wire kill_usable = misaligned ? pulse_takes && !(|realign_at[HISTORY-1:2]) : window_end;
  wire kill_out = misaligned ? pulse_takes && !realign_at[HISTORY-1] : window_end;

  always @(posedge clk) begin
    if (rst) begin
      write_history_reg    <= {HISTORY * POINTER_WIDTH{1'b0}};
      read_history_reg     <= {(HISTORY - 1) * POINTER_WIDTH{1'b0}};
      bc0_read_history_reg <= {(HISTORY - 1) {1'b0}};
    end else begin
      write_history_reg <= {write_history_reg[0+:(HISTORY-1)*POINTER_WIDTH], write_pointer_reg};
      read_history_reg <= {read_history_reg[0+:(HISTORY-2)*POINTER_WIDTH], read_pointer_reg};
      bc0_read_history_reg <= {bc0_read_history_reg[HISTORY-3:0], bc0_read};
    end
  end

  // The word on hand arrived before the read of this cycle, so the read does not make room for
  // it. A header error belongs to the read before that word and has already emptied the FIFO.
  wire write_enable = word_valid;

  // Rewinds to a header already written
  wire rewind_vote = vote_drop && hunt_found;  // first since the judged read
  wire rewind_undo = undo && recent_found;  // first since a loss that saw no pulse
  wire rewind_held = rewind_vote || deferred_keep || rewind_undo;

  // Hunts from the word on hand
  wire hunt_vote = vote_drop && !hunt_found;  // no header since the judged read
  wire hunt_undo = undo && !recent_found;  // no header since a loss that saw no pulse

  wire overflow = word_valid && full && !header_fail && !rewind_held && !take_second;
  wire pop_align = waiting && bc0_slot_read && !empty;
  wire pop = pop_aligned || pop_align;
  wire pop_read = pop && !hold || redirect || take_second;
  wire empty_read = aligned && empty && !read_moved;
  wire hunt_on_hand = header_fail || hunt_vote || hunt_undo;
  wire flush = overflow || empty_read || hunt_on_hand;

  // The hold is not taken next to a bunch-0 word 0 read, because a pulse for the alignment that
  // read belongs to a later word and never reaches back to the loss
  wire bc0_recent = bc0_slot_read || |bc0_read_history_reg;
  wire tentative_header = recent_found || word_valid && header_seen;
  wire tentative_start = aligned && !tentative && !misaligned && !deferred_reg && !header_fail &&
      (empty_read || word_valid && full) && !bc0_recent && tentative_header;
  wire rewind = rewind_held || tentative_start;  // or to the header held for a pulse
  wire [POINTER_WIDTH-1:0] rewind_pointer = vote_drop ? hunt_header : deferred_keep ? write_last :
      recent_found ? recent_header : write_pointer_reg;

  // After a header error or a vote loss the word on hand is hunted, after a rewind it joins the
  // held header, and after any other loss it is dropped
  wire keep_on_hand = word_valid && header_seen && (hunt_on_hand || hunting && !flush);
  wire skip_on_hand = word_valid && !keep_on_hand;
  wire read_ok = read_valid && (take_aligned || pop_read && !flush && !rewind);

  // Aligned at this read. An overflow or a vote pulse that flushes the lane here was decided
  // before the read, and the model counts the lane as hunting from that point.
  wire read_aligned = take_aligned || (aligned || pop_align || redirect) && !overflow && !vote_drop;

  // A loss without a pulse opens the window in which a pulse may still judge the old alignment
  wire aligned_lost = aligned && (flush || rewind);
  wire lost_alone = aligned_lost && !tentative && !vote;
  wire tentative_resolve = misaligned && tentative;
  wire [HISTORY-1:0] tentative_next = {tentative_reg[HISTORY-2:0], tentative_start};

  always @(posedge clk) begin
    if (write_enable) bc0_entry_reg[write_pointer_reg[ADDR_WIDTH-1:0]] <= header_seen;
  end

  always @(posedge clk) begin
    if (rst) begin
      loss_history_reg   <= {HISTORY{1'b0}};
      tentative_reg      <= {HISTORY{1'b0}};
      tentative_lost_reg <= 1'b0;
    end else begin
      loss_history_reg <= {loss_history_reg[HISTORY-2:0], lost_alone};
      tentative_reg <= tentative_resolve ? {HISTORY{1'b0}} : tentative_next;
      tentative_lost_reg <= !tentative_resolve && |tentative_next &&
          (tentative_lost_reg || aligned_lost && tentative);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg         <= STATE_HUNT;
      write_pointer_reg <= {(ADDR_WIDTH + 1) {1'b0}};
      read_pointer_reg  <= {(ADDR_WIDTH + 1) {1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_reg + {{ADDR_WIDTH{1'b0}}, write_enable};
      if (take_aligned) read_pointer_reg <= second_pointer + 1'b1;
      else if (rewind) read_pointer_reg <= rewind_pointer;
      else if (flush || hunting && !redirect)
        read_pointer_reg <= write_pointer_reg + {{ADDR_WIDTH{1'b0}}, skip_on_hand};
      else if (redirect) read_pointer_reg <= redirect_pointer + 1'b1;
      else read_pointer_reg <= read_pointer_reg + {{ADDR_WIDTH{1'b0}}, pop_read};

      if (take_aligned) begin
        state_reg <= STATE_ALIGNED;
      end else if (rewind) begin
        state_reg <= STATE_WAIT;
      end else if (flush) begin
        state_reg <= keep_on_hand ? STATE_WAIT : STATE_HUNT;
      end else if (redirect) begin
        state_reg <= STATE_ALIGNED;
      end else begin
        case (state_reg)
          STATE_HUNT: if (keep_on_hand) state_reg <= STATE_WAIT;
          STATE_WAIT: if (pop_align) state_reg <= STATE_ALIGNED;
          default: state_reg <= STATE_ALIGNED;
        endcase
      end
    end
  end

  // DESKEW FIFO
  wire [`ABD_LANE_WIDTH-1:0] read_data;

  abd_ram_1r1w #(
      .WIDTH(`ABD_LANE_WIDTH),
      .DEPTH(DEPTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_fifo (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_pointer_reg[ADDR_WIDTH-1:0]),
      .write_data(word),
      .read_enable(pop_read),
      .read_address(read_address),
      .read_data(read_data)
  );

  // SECOND STREAM
  abd_lnk_second #(
      .DEPTH(DEPTH),
      .POINTER_WIDTH(POINTER_WIDTH)
  ) u_second (
      .clk(clk),
      .rst(rst),
      .write_data(word),
      .write_enable(write_enable),
      .write_pointer(write_pointer_reg),
      .held_pointer(read_pointer_reg),
      .bc0_entry(bc0_entry_reg),
      .hold_read(pop_align && tentative),
      .window_end(window_end),
      .misaligned(misaligned),
      .pulse_found(hunt_found),
      .pulse_header(hunt_header),
      .end_found(recent_found),
      .end_header(recent_header),
      .check_active(check_active),
      .check_bunch(check_bunch),
      .check_limit(check_limit),
      .usable_first(usable_first),
      .usable_active(usable_active),
      .live(second_live),
      .by_end(second_by_end),
      .take(take_second),
      .take_aligned(take_aligned),
      .take_usable(take_usable),
      .take_out(take_out),
      .pointer(second_pointer),
      .check_data(second_check_data),
      .check_pass(second_check_pass),
      .check_packet_words(second_check_packet_words),
      .usable_word(second_usable_word),
      .usable_data(second_usable_data),
      .usable_tc(second_usable_tc),
      .usable_tower_end(second_usable_tower_end),
      .out_usable(second_out_usable),
      .out_data(second_out_data),
      .out_tc(second_out_tc),
      .out_tower_end(second_out_tower_end)
  );

  // HEADER CHECK
  reg                       check_read_ok_reg;
  reg                       check_aligned_reg;

  reg                       usable_read_ok_reg;
  reg                       usable_pass_reg;
  reg                       usable_header_error_reg;
  reg                       usable_mismatch_reg;
  reg [                7:0] usable_tc_reg;
  reg [                8:0] usable_tower_end_reg;
  reg [`ABD_LANE_WIDTH-1:0] usable_data_reg;
  reg                       usable_event_reg;
  reg                       usable_aligned_reg;
  reg                       out_read_ok_reg;
  reg [`ABD_LANE_WIDTH-1:0] out_data_reg;

  always @(posedge clk) begin
    if (rst) check_read_ok_reg <= 1'b0;
    else if (!hold) check_read_ok_reg <= read_ok;
  end

  always @(posedge clk) begin
    if (!hold) check_aligned_reg <= read_aligned;
  end

  wire [8:0] packet_words = {1'b0, read_data[`ABD_HDR_TC_COUNT_RANGE]}
      + {1'b0, read_data[`ABD_HDR_TOWER_COUNT_RANGE]};
  wire check_bc0 = check_bunch == {`ABD_BUNCH_WIDTH{1'b0}};
  wire header_pass = read_data[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER &&
      read_data[`ABD_HDR_BC0_BIT] == check_bc0 && read_data[`ABD_HDR_TAG_RANGE] == check_bunch &&
      packet_words <= {1'b0, check_limit};

  // Header held back into word 0, checked one stage late, or two for a lane two ahead. Both
  // checks run in parallel so that the hunt for the header only picks a result.
  wire [8:0] out_packet_words = {1'b0, out_data_reg[`ABD_HDR_TC_COUNT_RANGE]}
      + {1'b0, out_data_reg[`ABD_HDR_TOWER_COUNT_RANGE]};
  wire usable_header_pass = usable_data_reg[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER &&
      usable_data_reg[`ABD_HDR_BC0_BIT] == check_bc0 &&
      usable_data_reg[`ABD_HDR_TAG_RANGE] == check_bunch &&
      usable_tower_end_reg <= {1'b0, check_limit};
  wire out_header_pass = out_data_reg[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER &&
      out_data_reg[`ABD_HDR_BC0_BIT] == check_bc0 &&
      out_data_reg[`ABD_HDR_TAG_RANGE] == check_bunch &&
      out_packet_words <= {1'b0, check_limit};
  wire behind_pass = two_ahead ? out_header_pass : usable_header_pass;

  // The second stream has the behind CRC to itself, because no lane in the tentative hold is
  // held back
  wire [`ABD_LANE_WIDTH-1:0] behind_data = second_live ? second_check_data :
      two_ahead ? out_data_reg : usable_data_reg;

  wire header_error = check_first && (take_second ? !second_check_pass :
      check_read_ok_reg && !header_pass && !kill_check ||
      (hold_usable && usable_read_ok_reg || advance_two && out_read_ok_reg) && !behind_pass);

  // Header errors of inactive lanes are not events, so they cost no alignment
  wire header_fail_now = header_error && aligned && check_active;
  wire defer = header_fail_now && check_suspect_reg && !hold;
  wire late_fail = hold_out && usable_active && !behind_pass_reg;
  assign header_fail = header_fail_now && !defer || deferred_fail && !deferred_keep || late_fail;

  always @(posedge clk) begin
    if (rst) deferred_reg <= 1'b0;
    else deferred_reg <= defer;
  end

  always @(posedge clk) begin
    behind_pass_reg <= behind_pass;
  end

  // CRC
  // A second CRC runs one word behind, over the usable stage data, for a lane held back a word.
  // For a lane two ahead it takes the header from the out stage.
  reg  [31:0] crc_reg;
  reg  [31:0] crc_behind_reg;
  wire [31:0] crc_next;
  wire [31:0] crc_behind_next;

  abd_lnk_crc u_crc (
      .state(check_first ? 32'hFFFF_FFFF : crc_reg),
      .data(read_data),
      .state_next(crc_next)
  );

  abd_lnk_crc u_crc_behind (
      .state(check_first ? 32'hFFFF_FFFF : crc_behind_reg),
      .data(behind_data),
      .state_next(crc_behind_next)
  );

  always @(posedge clk) begin
    if (check_valid) begin
      crc_reg        <= hold || advance_two || take_second ? crc_behind_next : crc_next;
      crc_behind_reg <= crc_behind_next;
    end
  end

  wire crc_mismatch = ~crc_reg != read_data[31:0];

  // USABLE STAGE
  // A vote pulse clears the lane in every stage at once, so no later word of the lane is used.
  // A lane held back with its header here keeps the header and takes the late check. A lane two
  // ahead takes its header back from the out stage.
  always @(posedge clk) begin
    if (rst) begin
      usable_read_ok_reg <= 1'b0;
      out_read_ok_reg    <= 1'b0;
    end else begin
      if (take_second) usable_read_ok_reg <= 1'b1;
      else if (advance_two) usable_read_ok_reg <= out_read_ok_reg;
      else if (!hold_usable && !hold_out) usable_read_ok_reg <= check_read_ok_reg && !kill_check;
      if (take_usable) out_read_ok_reg <= 1'b1;
      else if (!hold_out) out_read_ok_reg <= usable_read_ok_reg;
    end
  end

  always @(posedge clk) begin
    usable_header_error_reg <= header_error && !hold_out;
    if (take_second) begin
      usable_pass_reg      <= second_check_pass;
      usable_mismatch_reg  <= 1'b0;
      usable_tc_reg        <= second_check_data[`ABD_HDR_TC_COUNT_RANGE];
      usable_tower_end_reg <= second_check_packet_words;
      usable_data_reg      <= second_check_data;
      usable_aligned_reg   <= 1'b1;
    end else if (hold_usable || hold_out) begin
      usable_pass_reg     <= behind_pass;
      usable_mismatch_reg <= 1'b0;
    end else if (advance_two) begin
      usable_pass_reg      <= behind_pass;
      usable_mismatch_reg  <= 1'b0;
      usable_tc_reg        <= out_data_reg[`ABD_HDR_TC_COUNT_RANGE];
      usable_tower_end_reg <= out_packet_words;
      usable_data_reg      <= out_data_reg;
      usable_aligned_reg   <= 1'b1;
    end else begin
      usable_pass_reg      <= header_pass;
      usable_mismatch_reg  <= check_last && crc_mismatch;
      usable_tc_reg        <= read_data[`ABD_HDR_TC_COUNT_RANGE];
      usable_tower_end_reg <= packet_words;
      usable_data_reg      <= read_data;
      usable_aligned_reg   <= check_aligned_reg && !kill_check;
    end
  end

  wire usable_word = usable_read_ok_reg && !kill_usable
      && (usable_first ? usable_pass_reg && usable_active : usable_event_reg);

  always @(posedge clk) begin
    if (rst) usable_event_reg <= 1'b0;
    else if (take_usable) usable_event_reg <= second_usable_word;
    else if (hold_out) usable_event_reg <= behind_pass_reg && usable_active;
    else if (usable_valid) usable_event_reg <= usable_word;
  end

  // OUTPUT STAGE
  reg       out_usable_reg;
  reg       out_header_error_reg;
  reg       out_mismatch_reg;
  reg [7:0] event_tc_reg;
  reg [8:0] event_tower_end_reg;
  reg       event_aligned_reg;  // aligned at word 0

  always @(posedge clk) begin
    if (rst) out_usable_reg <= 1'b0;
    else if (take_usable) out_usable_reg <= second_usable_word;
    else if (hold_out) out_usable_reg <= behind_pass_reg && usable_active;
    else out_usable_reg <= usable_valid && usable_word;
  end

  // A lane hunting at word 0 is not aligned there, so a vote loss that clears word 0 clears it
  always @(posedge clk) begin
    if (rst) event_aligned_reg <= 1'b0;
    else if (take_out || take_usable && usable_first) event_aligned_reg <= 1'b1;
    else if (usable_valid && usable_first)
      event_aligned_reg <= usable_aligned_reg && (!kill_usable || hold_out);
    else if (out_valid && out_first && kill_out) event_aligned_reg <= 1'b0;
  end

  // A lane held back with its header here takes word 0 from the header it still holds
  always @(posedge clk) begin
    out_mismatch_reg <= usable_mismatch_reg && !take_usable;
    if (take_usable) begin
      out_header_error_reg <= 1'b0;
      out_data_reg         <= second_usable_data;
      if (usable_first) begin
        event_tc_reg        <= second_usable_tc;
        event_tower_end_reg <= second_usable_tower_end;
      end else if (take_out) begin
        event_tc_reg        <= second_out_tc;
        event_tower_end_reg <= second_out_tower_end;
      end
    end else if (hold_out) begin
      out_header_error_reg <= !behind_pass_reg;
      event_tc_reg         <= out_data_reg[`ABD_HDR_TC_COUNT_RANGE];
      event_tower_end_reg  <= out_packet_words;
    end else begin
      out_header_error_reg <= usable_header_error_reg && !kill_usable;
      out_data_reg         <= usable_data_reg;
      if (usable_valid && usable_first) begin
        event_tc_reg        <= usable_tc_reg;
        event_tower_end_reg <= usable_tower_end_reg;
      end
    end
  end

  // The second stream's word 0 leaves from its own out stage when the pick comes that late
  wire usable_now = take_out ? second_out_usable : out_usable_reg && !kill_out;
  wire [7:0] event_tc = take_out ? second_out_tc : event_tc_reg;
  wire [8:0] event_tower_end = take_out ? second_out_tower_end : event_tower_end_reg;

  assign out_data = take_out ? second_out_data : out_data_reg;
  assign out_usable = usable_now;
  assign out_tc = usable_now && out_word != 0 && out_word <= event_tc;
  assign out_tower = usable_now && out_word > event_tc && {1'b0, out_word} <= event_tower_end;
  assign out_header_error = out_valid && out_first && out_active && out_header_error_reg && !kill_out;
  assign out_crc_error = out_valid && out_last && usable_now && out_mismatch_reg;
  assign out_align_error = out_valid && out_last && out_active && event_aligned_reg && !usable_now;
  assign out_tc_count = out_valid && out_first && usable_now ? event_tc : 8'd0;

  // The word behind the out stage was read after the judged one and has left the unit, so a vote
  // loss withdraws its CRC error and its word count
  assign vote_loss = vote_kill;

  // STATISTICS
  reg [STAT_WIDTH-1:0] words_reg;
  reg [STAT_WIDTH-1:0] packets_reg;
  reg [STAT_WIDTH-1:0] header_errors_reg;
  reg [STAT_WIDTH-1:0] crc_errors_reg;
  reg [STAT_WIDTH-1:0] align_losses_reg;

  reg word_pending_reg;
  reg crc_pending_reg;
  wire count_word = word_pending_reg && !vote_kill;
  wire count_crc = crc_pending_reg && !vote_kill;
  wire count_packet = out_valid && out_first && usable_now;

  // Alignment losses
  // A header error counts when its check fails, also when its loss waits a cycle for a pulse
  // that may realign the lane, and that count then stands for the vote. A realigned lane that
  // fails again on the pulse cycle counts both losses. A loss alone since the judged read also
  // stands for the vote, and the losses of a tentative alignment count only if the pulse keeps it.
  wire tentative_void = tentative && !take_second && !(vote && realigned);
  wire vote_count = read_active && misaligned && !old_loss && (aligned && !deferred_reg || relost);
  wire tentative_count = read_active && relost && tentative_lost_reg;
  wire header_count = (header_fail_now || late_fail) && !tentative_void;
  wire other_count = aligned && read_active && (overflow || empty_read) && !tentative_void;
  wire count_loss = vote_count || tentative_count || header_count || other_count;
  wire count_second = vote_count && realigned && (header_count || other_count);
  wire [STAT_WIDTH-1:0] losses_two = align_losses_reg + {{(STAT_WIDTH - 2) {1'b0}}, 2'd2};

  always @(posedge clk) begin
    if (rst) begin
      word_pending_reg <= 1'b0;
      crc_pending_reg  <= 1'b0;
    end else begin
      word_pending_reg <= out_valid && out_active && (usable_now || out_header_error);
      crc_pending_reg  <= out_crc_error;
    end
  end

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      words_reg         <= {STAT_WIDTH{1'b0}};
      packets_reg       <= {STAT_WIDTH{1'b0}};
      header_errors_reg <= {STAT_WIDTH{1'b0}};
      crc_errors_reg    <= {STAT_WIDTH{1'b0}};
      align_losses_reg  <= {STAT_WIDTH{1'b0}};
    end else begin
      if (count_word && ~&words_reg) words_reg <= words_reg + 1'b1;
      if (count_packet && ~&packets_reg) packets_reg <= packets_reg + 1'b1;
      if (out_header_error && ~&header_errors_reg) header_errors_reg <= header_errors_reg + 1'b1;
      if (count_crc && ~&crc_errors_reg) crc_errors_reg <= crc_errors_reg + 1'b1;
      if (count_loss && ~&align_losses_reg) align_losses_reg <= align_losses_reg + 1'b1;
      if (count_second && ~&align_losses_reg[STAT_WIDTH-1:1]) align_losses_reg <= losses_two;
    end
  end

  // A lane waiting for a pulse after a failed header already shows the loss, and a tentative
  // alignment shows once the pulse has kept it
  wire status_aligned = aligned && !deferred_reg && !tentative;

  assign stat_words = words_reg;
  assign stat_packets = packets_reg;
  assign stat_header_errors = header_errors_reg;
  assign stat_crc_errors = crc_errors_reg;
  assign stat_align_losses = align_losses_reg;
  assign stat_aligned = status_aligned;
  assign stat_usable = usable_event_reg && status_aligned;

endmodule
