// Second header stream of a lane in the tentative hold, read and checked until the pulse or the window end picks it.
`include "abd_ctp_defs.vh"

module abd_lnk_second #(
    parameter DEPTH = `ABD_DESKEW_DEPTH,
    parameter POINTER_WIDTH = $clog2(DEPTH) + 1
) (
    input wire clk,
    input wire rst,

    // Deskew FIFO writes and the held header
    input wire [`ABD_LANE_WIDTH-1:0] write_data,
    input wire                       write_enable,
    input wire [  POINTER_WIDTH-1:0] write_pointer,
    input wire [  POINTER_WIDTH-1:0] held_pointer,   // read pointer of the lane, at the held header
    input wire [          DEPTH-1:0] bc0_entry,
    input wire                       hold_read,      // bunch-0 word 0 read of the held header
    input wire                       window_end,
    input wire                       misaligned,

    // The header each outcome wants
    input wire                     pulse_found,
    input wire [POINTER_WIDTH-1:0] pulse_header,
    input wire                     end_found,
    input wire [POINTER_WIDTH-1:0] end_header,

    // Stage controls of the lane
    input wire                        check_active,
    input wire [`ABD_BUNCH_WIDTH-1:0] check_bunch,
    input wire [                 7:0] check_limit,
    input wire                        usable_first,
    input wire                        usable_active,

    // Pick
    output wire                     live,
    output wire                     by_end,
    output wire                     take,
    output wire                     take_aligned,
    output wire                     take_usable,
    output wire                     take_out,
    output wire [POINTER_WIDTH-1:0] pointer,

    // Check stage
    output wire [`ABD_LANE_WIDTH-1:0] check_data,
    output wire                       check_pass,
    output wire [                8:0] check_packet_words,

    // Usable stage
    output wire                       usable_word,
    output wire [`ABD_LANE_WIDTH-1:0] usable_data,
    output wire [                7:0] usable_tc,
    output wire [                8:0] usable_tower_end,

    // Output stage, word 0 only
    output wire                       out_usable,
    output wire [`ABD_LANE_WIDTH-1:0] out_data,
    output wire [                7:0] out_tc,
    output wire [                8:0] out_tower_end
);

  localparam ADDR_WIDTH = POINTER_WIDTH - 1;

  // Both headers were written in the six cycles from three before the loss, so the second header
  // is at most five entries after the held one, and the stream stays at most five entries behind
  // the write pointer. The copy of the last writes is deeper than that.
  localparam SPAN = 5;
  localparam RECENT_DEPTH = 8;
  localparam RECENT_WIDTH = 3;
  localparam AGES = 3;

  // NEXT HEADER AFTER THE HELD ONE
  wire [POINTER_WIDTH-1:0] search_start = held_pointer + 1'b1;
  wire [POINTER_WIDTH-1:0] search_count = write_pointer - search_start;
  reg found;
  reg [POINTER_WIDTH-1:0] header;
  integer entry;

  always @* begin
    found  = 1'b0;
    header = search_start;
    for (entry = SPAN - 1; entry >= 0; entry = entry - 1) begin
      if (entry < search_count && bc0_entry[search_start[ADDR_WIDTH-1:0]+entry[ADDR_WIDTH-1:0]])
      begin
        found  = 1'b1;
        header = search_start + entry[POINTER_WIDTH-1:0];
      end
    end
  end

  // PICK
  reg [AGES-1:0] age_reg;  // stream read from a bunch-0 word 0 1 to 3 cycles ago
  reg [POINTER_WIDTH-1:0] header_reg;
  reg [POINTER_WIDTH-1:0] pointer_reg;  // next read

  wire [8:0] packet_words;
  wire header_pass;
  wire ready = |age_reg && pointer_reg != write_pointer;
  wire fail = age_reg[0] && check_active && !header_pass;
  wire by_pulse = ready && pulse_found && pulse_header == header_reg;
  wire picked_by_end = ready && window_end && end_found && end_header == header_reg;

  // The pulse arrives late in the cycle and only selects
  wire pick = misaligned ? by_pulse : picked_by_end;

  // READ
  // A pulse on the bunch-0 word 0 read has already steered the lane's own read, so no stream
  // starts beside it
  wire start = hold_read && !window_end && !misaligned && found;
  wire stay = ready && !fail && !misaligned && !window_end;
  wire read = start || stay;
  wire [POINTER_WIDTH-1:0] read_pointer = start ? header : pointer_reg;

  always @(posedge clk) begin
    if (rst) age_reg <= {AGES{1'b0}};
    else age_reg <= {age_reg[AGES-2:0] & {(AGES - 1) {stay}}, start};
  end

  always @(posedge clk) begin
    if (start) header_reg <= header;
    if (read) pointer_reg <= read_pointer + 1'b1;
  end

  abd_ram_1r1w #(
      .WIDTH(`ABD_LANE_WIDTH),
      .DEPTH(RECENT_DEPTH),
      .ADDR_WIDTH(RECENT_WIDTH)
  ) u_recent (
      .clk(clk),
      .write_enable(write_enable),
      .write_address(write_pointer[RECENT_WIDTH-1:0]),
      .write_data(write_data),
      .read_enable(read),
      .read_address(read_pointer[RECENT_WIDTH-1:0]),
      .read_data(check_data)
  );

  // HEADER CHECK
  assign packet_words = {1'b0, check_data[`ABD_HDR_TC_COUNT_RANGE]}
      + {1'b0, check_data[`ABD_HDR_TOWER_COUNT_RANGE]};
  assign header_pass = check_data[`ABD_HDR_MARKER_RANGE] == `ABD_HDR_MARKER &&
      check_data[`ABD_HDR_BC0_BIT] == (check_bunch == {`ABD_BUNCH_WIDTH{1'b0}}) &&
      check_data[`ABD_HDR_TAG_RANGE] == check_bunch && packet_words <= {1'b0, check_limit};

  // USABLE AND OUTPUT STAGES
  reg usable_pass_reg;
  reg [7:0] usable_tc_reg;
  reg [8:0] usable_tower_end_reg;
  reg [`ABD_LANE_WIDTH-1:0] usable_data_reg;
  reg event_reg;
  reg out_usable_reg;
  reg [7:0] out_tc_reg;
  reg [8:0] out_tower_end_reg;
  reg [`ABD_LANE_WIDTH-1:0] out_data_reg;

  wire usable_now = usable_first ? usable_pass_reg && usable_active : event_reg;

  always @(posedge clk) begin
    if (|age_reg) begin
      usable_pass_reg      <= header_pass;
      usable_tc_reg        <= check_data[`ABD_HDR_TC_COUNT_RANGE];
      usable_tower_end_reg <= packet_words;
      usable_data_reg      <= check_data;
    end
    if (age_reg[1]) begin
      out_tc_reg        <= usable_tc_reg;
      out_tower_end_reg <= usable_tower_end_reg;
      out_data_reg      <= usable_data_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      event_reg      <= 1'b0;
      out_usable_reg <= 1'b0;
    end else if (age_reg[1]) begin
      event_reg      <= usable_now;
      out_usable_reg <= usable_now;
    end
  end

  assign live = |age_reg;
  assign by_end = picked_by_end;
  assign take = pick;
  assign take_aligned = pick && !fail;
  assign take_usable = pick && |age_reg[AGES-1:1];
  assign take_out = pick && age_reg[AGES-1];
  assign pointer = pointer_reg;
  assign check_pass = header_pass;
  assign check_packet_words = packet_words;
  assign usable_word = usable_now;
  assign usable_data = usable_data_reg;
  assign usable_tc = usable_tc_reg;
  assign usable_tower_end = usable_tower_end_reg;
  assign out_usable = out_usable_reg;
  assign out_data = out_data_reg;
  assign out_tc = out_tc_reg;
  assign out_tower_end = out_tower_end_reg;

endmodule
