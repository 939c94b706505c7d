// Readout packetizer: derandomizer words onto the valid/ready port with a CRC word closing each packet.
`include "abd_ctp_defs.vh"

module abd_rdo_packet #(
    parameter ADDR_WIDTH = `ABD_RDO_DERAND_ADDR_WIDTH
) (
    input                     clk,
    input                     rst,
    input      [ADDR_WIDTH:0] stored,
    output                    read_enable,
    input      [        63:0] read_data,
    output reg [        63:0] m_rdo_data,
    output reg                m_rdo_valid,
    output reg                m_rdo_last,
    input                     m_rdo_ready,
    output                    sent_word,
    output                    sent_packet
);

  localparam FETCH_DEPTH = 4;
  localparam COUNT_WIDTH = `ABD_RDO_PAYLOAD_WIDTH + 1;

  // FETCH
  // Reads are issued on registered state only, so the sink's ready reaches no RAM pin. Four
  // entries cover the read latency and keep one word per cycle under continuous ready.
  reg  [64*FETCH_DEPTH-1:0] fetch_data_reg;
  reg  [               1:0] fetch_write_reg;
  reg  [               1:0] fetch_read_reg;
  reg  [               2:0] fetch_count_reg;
  reg                       in_flight_reg;
  wire [              63:0] head = fetch_data_reg[64*fetch_read_reg+:64];
  wire                      fetch_empty = fetch_count_reg == 3'd0;
  wire                      pop;

  assign read_enable = stored != {(ADDR_WIDTH + 1) {1'b0}} &&
      fetch_count_reg + {2'b00, in_flight_reg} < FETCH_DEPTH;

  always @(posedge clk) begin
    if (rst) begin
      fetch_write_reg <= 2'd0;
      fetch_read_reg  <= 2'd0;
      fetch_count_reg <= 3'd0;
      in_flight_reg   <= 1'b0;
    end else begin
      in_flight_reg <= read_enable;
      if (in_flight_reg) fetch_write_reg <= fetch_write_reg + 2'd1;
      if (pop) fetch_read_reg <= fetch_read_reg + 2'd1;
      fetch_count_reg <= fetch_count_reg + {2'b00, in_flight_reg} - {2'b00, pop};
    end
  end

  always @(posedge clk) begin
    if (in_flight_reg) fetch_data_reg[64*fetch_write_reg+:64] <= read_data;
  end

  // PACKET FRAMING
  // remaining_reg counts the words of the packet still to come after the header; zero means the
  // next word is a header.
  reg  [COUNT_WIDTH-1:0] remaining_reg;
  reg                    crc_pending_reg;
  wire                   advance = !m_rdo_valid || m_rdo_ready;
  wire                   send_crc = advance && crc_pending_reg;
  wire                   at_header = remaining_reg == {COUNT_WIDTH{1'b0}};
  wire [           31:0] crc;

  assign pop = advance && !crc_pending_reg && !fetch_empty;

  always @(posedge clk) begin
    if (rst) begin
      remaining_reg   <= {COUNT_WIDTH{1'b0}};
      crc_pending_reg <= 1'b0;
    end else begin
      if (send_crc) crc_pending_reg <= 1'b0;
      if (pop) begin
        if (at_header) begin
          remaining_reg <= {1'b0, head[`ABD_RH_PAYLOAD]} + 1'b1;
        end else begin
          remaining_reg <= remaining_reg - 1'b1;
          if (remaining_reg == {{(COUNT_WIDTH - 1) {1'b0}}, 1'b1}) crc_pending_reg <= 1'b1;
        end
      end
    end
  end

  abd_rdo_crc u_crc (
      .clk   (clk),
      .rst   (rst),
      .enable(pop),
      .first (at_header),
      .data  (head),
      .crc   (crc)
  );

  // PORT
  always @(posedge clk) begin
    if (rst) begin
      m_rdo_valid <= 1'b0;
      m_rdo_last  <= 1'b0;
    end else if (advance) begin
      m_rdo_valid <= send_crc || pop;
      m_rdo_last  <= send_crc;
    end
  end

  always @(posedge clk) begin
    if (send_crc) begin
      m_rdo_data <= {32'd0, crc};
    end else if (pop) begin
      m_rdo_data <= head;
    end
  end

  assign sent_word   = m_rdo_valid && m_rdo_ready && !m_rdo_last;
  assign sent_packet = m_rdo_valid && m_rdo_ready && m_rdo_last;

endmodule
