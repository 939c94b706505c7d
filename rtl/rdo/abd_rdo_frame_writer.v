// Frame writer: copies each frame header and its sent cluster records into the frame ring.
`include "abd_ctp_defs.vh"

module abd_rdo_frame_writer (
    input                                      clk,
    input                                      rst,
    input      [      `ABD_RDO_TIME_WIDTH-1:0] time_now,
    input      [           `ABD_OUT_WIDTH-1:0] s_out_data,
    input                                      s_out_valid,
    input                                      s_out_sof,
    output reg                                 m_ring_valid,
    output reg [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_ring_addr,
    output reg [           `ABD_OUT_WIDTH-1:0] m_ring_data,
    output reg                                 m_event_valid,
    output reg [           `ABD_SEQ_WIDTH-1:0] m_event_seq,
    output reg [             `ABD_P_WIDTH-1:0] m_event_p,
    output reg                                 m_event_epoch,
    output reg [                          7:0] m_event_sent,
    output reg [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_event_start,
    output reg [      `ABD_RDO_TIME_WIDTH-1:0] m_event_time
);

  localparam ADDR_WIDTH = `ABD_RDO_FRAME_ADDR_WIDTH;

  // HEADER FIELDS
  wire [`ABD_SEQ_WIDTH-1:0] header_seq = s_out_data[`ABD_FH_SEQ];
  wire [  `ABD_P_WIDTH-1:0] header_p = s_out_data[`ABD_FH_P];
  wire                      header_epoch = s_out_data[`ABD_FH_EPOCH];
  wire [               7:0] header_sent = s_out_data[`ABD_FH_SENT];

  // ROW SELECTION
  // The header row is followed by exactly the sent records; empty slots after them are dropped.
  reg  [               7:0] remaining_reg;
  reg  [    ADDR_WIDTH-1:0] pointer_reg;

  wire                      take = s_out_valid && (s_out_sof || remaining_reg != 8'd0);

  always @(posedge clk) begin
    if (rst) begin
      remaining_reg <= 8'd0;
      pointer_reg   <= {ADDR_WIDTH{1'b0}};
      m_ring_valid  <= 1'b0;
      m_event_valid <= 1'b0;
    end else begin
      if (s_out_valid && s_out_sof) remaining_reg <= header_sent;
      else if (take) remaining_reg <= remaining_reg - 8'd1;

      if (take) pointer_reg <= pointer_reg + 1'b1;
      m_ring_valid  <= take;
      m_event_valid <= s_out_valid && s_out_sof;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      m_ring_addr <= pointer_reg;
      m_ring_data <= s_out_data;
    end
  end

  // EVENT FIELDS
  always @(posedge clk) begin
    if (s_out_valid && s_out_sof) begin
      m_event_seq   <= header_seq;
      m_event_p     <= header_p;
      m_event_epoch <= header_epoch;
      m_event_sent  <= header_sent;
      m_event_start <= pointer_reg;
      m_event_time  <= time_now;
    end
  end

endmodule
