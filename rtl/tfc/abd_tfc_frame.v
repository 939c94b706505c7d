// Frame start queue and per-epoch frame tracking for the commit handshake.
`include "abd_ctp_defs.vh"

module abd_tfc_frame (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      push,
    input  wire [`ABD_SEQ_WIDTH-1:0] push_seq,
    input  wire                      push_epoch,
    input  wire [               9:0] push_offset,     // cycles from the push to the frame start
    input  wire [               7:0] frame_length0,   // 9P of each bank
    input  wire [               7:0] frame_length1,
    output wire                      frm_start,
    output wire [`ABD_SEQ_WIDTH-1:0] frm_seq,
    output wire [               1:0] epoch_in_flight
);

  // A slot is queued from its start until its frame start strobe, at most 9P + L - 7 cycles, and
  // slots start at least 54 cycles apart, so at most four entries are ever held.
  localparam QUEUE_DEPTH = 4;
  localparam POINTER_WIDTH = 2;
  localparam TIME_WIDTH = 10;

  // CYCLE COUNT
  reg [TIME_WIDTH-1:0] time_reg;

  always @(posedge clk) begin
    if (rst) time_reg <= {TIME_WIDTH{1'b0}};
    else time_reg <= time_reg + 1'b1;
  end

  // QUEUE
  reg [QUEUE_DEPTH-1:0] entry_valid_reg;
  reg [QUEUE_DEPTH-1:0] entry_epoch_reg;
  reg [`ABD_SEQ_WIDTH-1:0] entry_seq_reg[0:QUEUE_DEPTH-1];
  reg [TIME_WIDTH-1:0] entry_due_reg[0:QUEUE_DEPTH-1];
  reg [POINTER_WIDTH-1:0] head_reg;
  reg [POINTER_WIDTH-1:0] tail_reg;

  wire pop = entry_valid_reg[head_reg] && entry_due_reg[head_reg] == time_reg;
  wire pop_epoch = entry_epoch_reg[head_reg];

  always @(posedge clk) begin
    if (rst) begin
      entry_valid_reg <= {QUEUE_DEPTH{1'b0}};
      head_reg        <= {POINTER_WIDTH{1'b0}};
      tail_reg        <= {POINTER_WIDTH{1'b0}};
    end else begin
      if (pop) begin
        entry_valid_reg[head_reg] <= 1'b0;
        head_reg                  <= head_reg + 1'b1;
      end
      if (push) begin
        entry_valid_reg[tail_reg] <= 1'b1;
        tail_reg                  <= tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_epoch_reg[tail_reg] <= push_epoch;
      entry_seq_reg[tail_reg]   <= push_seq;
      entry_due_reg[tail_reg]   <= time_reg + push_offset;
    end
  end

  // FRAME START STROBE
  reg                      frm_start_reg;
  reg [`ABD_SEQ_WIDTH-1:0] frm_seq_reg;

  always @(posedge clk) begin
    if (rst) frm_start_reg <= 1'b0;
    else frm_start_reg <= pop;
  end

  always @(posedge clk) begin
    if (pop) frm_seq_reg <= entry_seq_reg[head_reg];
  end

  assign frm_start = frm_start_reg;
  assign frm_seq   = frm_seq_reg;

  // FRAME END PER EPOCH
  // The due time is the last cycle of the frame at the output port: the strobe follows the pop by
  // one cycle and the header follows the strobe by the frame lead.
  reg [1:0] end_pending_reg;
  reg [TIME_WIDTH-1:0] end_due_reg[0:1];
  wire [1:0] end_match;
  wire [1:0] queued;
  wire [TIME_WIDTH-1:0] end_length = {2'b00, pop_epoch ? frame_length1 : frame_length0}
      + `ABD_FRAME_LEAD;

  genvar epoch;
  generate
    for (epoch = 0; epoch < 2; epoch = epoch + 1) begin : g_epoch
      localparam [0:0] EPOCH = epoch;

      assign end_match[epoch] = end_pending_reg[epoch] && end_due_reg[epoch] == time_reg;
      assign queued[epoch] = |(entry_valid_reg & (EPOCH ? entry_epoch_reg : ~entry_epoch_reg));
      assign epoch_in_flight[epoch] = queued[epoch] || (end_pending_reg[epoch] && !end_match[epoch]);

      always @(posedge clk) begin
        if (rst) begin
          end_pending_reg[epoch] <= 1'b0;
        end else if (pop && pop_epoch == EPOCH) begin
          end_pending_reg[epoch] <= 1'b1;
        end else if (end_match[epoch]) begin
          end_pending_reg[epoch] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (pop && pop_epoch == EPOCH) end_due_reg[epoch] <= time_reg + end_length;
      end
    end
  endgenerate

endmodule
