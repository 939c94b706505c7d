// Readout copy engine: writes each record's header, tag, frame rows and towers into the derandomizer.
`include "abd_ctp_defs.vh"

module abd_rdo_copy #(
    parameter TOWER_ROWS = `ABD_RDO_TOWER_ROWS
) (
    input                                      clk,
    input                                      rst,
    input                                      s_rec_valid,
    input      [            `ABD_RD_WIDTH-1:0] s_rec_record,
    output                                     s_rec_take,
    output                                     m_frame_read_valid,
    output     [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_frame_read_addr,
    input      [                        255:0] s_frame_read_data,
    output                                     m_tower_read_valid,
    output     [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] m_tower_read_addr,
    input      [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] s_tower_read_data,
    output reg                                 m_write_valid,
    output reg [                          2:0] m_write_count,
    output reg [                        255:0] m_write_data
);

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_FRAME = 2'd1;
  localparam [1:0] PHASE_TOWER = 2'd2;

  localparam TIME_WIDTH = `ABD_RDO_COPY_TIME_WIDTH;
  localparam SENT_WIDTH = 8;
  localparam ROW_WIDTH = 5;
  localparam SLOT_WIDTH = `ABD_RDO_TOWER_ADDR_WIDTH - ROW_WIDTH;
  localparam TOWERS_PER_ROW = 64;
  localparam LAST_ROW_INDEX = TOWER_ROWS - 1;
  localparam [ROW_WIDTH-1:0] LAST_ROW = LAST_ROW_INDEX[ROW_WIDTH-1:0];

  // RECORD FIELDS
  wire [                         63:0] record_header = s_rec_record[`ABD_RD_HEADER];
  wire [                         63:0] record_tag = s_rec_record[`ABD_RD_TAG];
  wire [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] record_frame_start = s_rec_record[`ABD_RD_FRAME_START];
  wire [               SENT_WIDTH-1:0] record_sent = s_rec_record[`ABD_RD_SENT];
  wire [               SLOT_WIDTH-1:0] record_slot = s_rec_record[`ABD_RD_TOWER_SLOT];
  wire [               TIME_WIDTH-1:0] record_copy_time = s_rec_record[`ABD_RD_COPY_TIME];
  wire                                 record_full = record_header[`ABD_RH_FULL];

  // COPY TIME
  // The record's own copy time paces the engine, so the next take lands exactly where the
  // acceptance side placed it. The data steps below run one cycle behind, so they must end on
  // the take of the next record.
  reg  [               TIME_WIDTH-1:0] left_reg;  // copy cycles after the current one
  wire                                 take = s_rec_valid && left_reg == {TIME_WIDTH{1'b0}};

  assign s_rec_take = take;

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= {TIME_WIDTH{1'b0}};
    end else if (take) begin
      left_reg <= record_copy_time - 1'b1;
    end else if (left_reg != {TIME_WIDTH{1'b0}}) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  // RING REQUESTS
  // Ring data arrive two cycles after the request. The frame rows and tower row 0 are requested
  // from the take on, as if the reads took one cycle, and their data are used one cycle late.
  reg [SENT_WIDTH-1:0] request_left_reg;  // frame rows still to request
  reg [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] request_address_reg;
  wire frame_request_next = request_left_reg != 8'd0;
  wire tower_request_first = take ? record_full && record_sent == 8'd0 : request_left_reg == 8'd1;
  wire tower_request_next;
  reg [SLOT_WIDTH-1:0] slot_reg;

  always @(posedge clk) begin
    if (rst) begin
      request_left_reg <= 8'd0;
    end else if (take) begin
      request_left_reg <= record_full ? record_sent : 8'd0;
    end else if (frame_request_next) begin
      request_left_reg <= request_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      request_address_reg <= record_frame_start + 1'b1;
    end else if (frame_request_next) begin
      request_address_reg <= request_address_reg + 1'b1;
    end
  end

  assign m_frame_read_valid = take ? record_full : frame_request_next;
  assign m_frame_read_addr  = take ? record_frame_start : request_address_reg;

  // RECORD HELD FOR THE DATA STEPS
  reg                   start_reg;
  reg  [          63:0] header_reg;
  reg  [          63:0] tag_reg;
  reg  [SENT_WIDTH-1:0] sent_reg;
  wire                  start_full = header_reg[`ABD_RH_FULL];

  always @(posedge clk) begin
    if (rst) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      header_reg <= record_header;
      tag_reg    <= record_tag;
      sent_reg   <= record_sent;
    end
  end

  // DATA STEPS
  reg [1:0] phase_reg;
  reg [SENT_WIDTH-1:0] frame_left_reg;  // frame rows still to write
  reg sparse_reg;
  reg [ROW_WIDTH-1:0] row_reg;
  reg [1:0] group_reg;
  reg [1:0] half_reg;
  reg carry_reg;
  reg [31:0] carry_entry_reg;

  wire in_frame = phase_reg == PHASE_FRAME;
  wire in_tower = phase_reg == PHASE_TOWER;
  wire last_frame_row = in_frame && frame_left_reg == 8'd1;
  wire last_group = row_reg == LAST_ROW && group_reg == 2'd3;
  wire group_done;
  wire [255:0] sparse_words;
  wire [2:0] sparse_count;
  wire sparse_done;
  wire carry_next;
  wire [31:0] carry_entry_next;
  wire row_done = in_tower && group_done && group_reg == 2'd3;

  // Tower row 0 is read with the last frame row, and every later row on the first cycle of the
  // row before it. A sparse row may last only four cycles, which still covers the two-cycle read.
  assign tower_request_next = in_tower && group_reg == 2'd0 && half_reg == 2'd0 &&
      row_reg != LAST_ROW;

  assign m_tower_read_valid = tower_request_first || tower_request_next;
  assign m_tower_read_addr = take ? {record_slot, {ROW_WIDTH{1'b0}}} :
      tower_request_first ? {slot_reg, {ROW_WIDTH{1'b0}}} : {slot_reg, row_reg + 1'b1};

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_IDLE;
    end else if (start_reg) begin
      phase_reg <= start_full ? PHASE_FRAME : PHASE_IDLE;
    end else if (last_frame_row) begin
      phase_reg <= PHASE_TOWER;
    end else if (row_done && row_reg == LAST_ROW) begin
      phase_reg <= PHASE_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      frame_left_reg <= 8'd0;
      row_reg        <= {ROW_WIDTH{1'b0}};
      group_reg      <= 2'd0;
      half_reg       <= 2'd0;
      carry_reg      <= 1'b0;
    end else if (start_reg) begin
      frame_left_reg <= sent_reg + 1'b1;
      row_reg        <= {ROW_WIDTH{1'b0}};
      group_reg      <= 2'd0;
      half_reg       <= 2'd0;
      carry_reg      <= 1'b0;
    end else begin
      if (in_frame) frame_left_reg <= frame_left_reg - 1'b1;
      if (in_tower) begin
        if (group_done) begin
          half_reg  <= 2'd0;
          group_reg <= group_reg + 2'd1;
          carry_reg <= sparse_reg && carry_next;
          if (group_reg == 2'd3) row_reg <= row_reg + 1'b1;
        end else begin
          half_reg <= half_reg + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      slot_reg   <= record_slot;
      sparse_reg <= record_header[`ABD_RH_SPARSE];
    end
  end

  // TOWER ROWS
  // The current row and its non-zero mask feed the scan; the next row waits beside it.
  reg  [`ABD_RDO_TOWER_ROW_WIDTH-1:0] current_row_reg;
  reg  [          TOWERS_PER_ROW-1:0] current_nonzero_reg;
  reg  [`ABD_RDO_TOWER_ROW_WIDTH-1:0] next_row_reg;
  reg  [          TOWERS_PER_ROW-1:0] next_nonzero_reg;
  reg                                 next_request_reg;
  reg                                 next_capture_reg;
  wire [          TOWERS_PER_ROW-1:0] read_nonzero;

  genvar tower;
  generate
    for (tower = 0; tower < TOWERS_PER_ROW; tower = tower + 1) begin : g_nonzero
      assign read_nonzero[tower] = |s_tower_read_data[16*tower+:16];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      next_request_reg <= 1'b0;
      next_capture_reg <= 1'b0;
    end else begin
      next_request_reg <= tower_request_next;
      next_capture_reg <= next_request_reg;
    end
  end

  always @(posedge clk) begin
    if (next_capture_reg) begin
      next_row_reg     <= s_tower_read_data;
      next_nonzero_reg <= read_nonzero;
    end

    if (last_frame_row) begin
      current_row_reg     <= s_tower_read_data;
      current_nonzero_reg <= read_nonzero;
    end else if (row_done) begin
      current_row_reg     <= next_row_reg;
      current_nonzero_reg <= next_nonzero_reg;
    end
  end

  // COMPACTION
  wire [255:0] group_sums = current_row_reg[256*group_reg+:256];

  abd_rdo_copy_compact u_compact (
      .sums            (group_sums),
      .nonzero         (current_nonzero_reg[16*group_reg+:16]),
      .group           ({row_reg, group_reg}),
      .last_group      (last_group),
      .half            (half_reg),
      .carry           (carry_reg),
      .carry_entry     (carry_entry_reg),
      .words           (sparse_words),
      .count           (sparse_count),
      .done            (sparse_done),
      .carry_next      (carry_next),
      .carry_entry_next(carry_entry_next)
  );

  assign group_done = !sparse_reg || sparse_done;

  always @(posedge clk) begin
    if (in_tower && group_done) carry_entry_reg <= carry_entry_next;
  end

  // DERANDOMIZER WRITE
  always @(posedge clk) begin
    if (rst) begin
      m_write_valid <= 1'b0;
    end else begin
      m_write_valid <= start_reg || in_frame || (in_tower && (!sparse_reg || sparse_count != 3'd0));
    end
  end

  always @(posedge clk) begin
    if (start_reg) begin
      m_write_count <= 3'd2;
      m_write_data  <= {128'd0, tag_reg, header_reg};
    end else if (in_frame) begin
      m_write_count <= 3'd4;
      m_write_data  <= s_frame_read_data;
    end else if (sparse_reg) begin
      m_write_count <= sparse_count;
      m_write_data  <= sparse_words;
    end else begin
      m_write_count <= 3'd4;
      m_write_data  <= group_sums;
    end
  end

endmodule
