// Readout path from the L1A record queue to the readout port: copy engine, derandomizer and packetizer.
`include "abd_ctp_defs.vh"

module abd_rdo_readout #(
    parameter DERAND_WORDS = `ABD_RDO_DERAND_WORDS
) (
    input                                  clk,
    input                                  rst,
    input                                  s_rec_valid,
    input  [            `ABD_RD_WIDTH-1:0] s_rec_record,
    output                                 s_rec_take,
    output                                 m_frame_read_valid,
    output [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] m_frame_read_addr,
    input  [                        255:0] s_frame_read_data,
    output                                 m_tower_read_valid,
    output [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] m_tower_read_addr,
    input  [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] s_tower_read_data,
    output [                         63:0] m_rdo_data,
    output                                 m_rdo_valid,
    output                                 m_rdo_last,
    input                                  m_rdo_ready,
    output                                 sent_word,
    output                                 sent_packet
);

  localparam ADDR_WIDTH = $clog2(DERAND_WORDS);

  wire                write_valid;
  wire [         2:0] write_count;
  wire [       255:0] write_data;
  wire                read_enable;
  wire [        63:0] read_data;
  wire [ADDR_WIDTH:0] stored;

  abd_rdo_copy u_copy (
      .clk               (clk),
      .rst               (rst),
      .s_rec_valid       (s_rec_valid),
      .s_rec_record      (s_rec_record),
      .s_rec_take        (s_rec_take),
      .m_frame_read_valid(m_frame_read_valid),
      .m_frame_read_addr (m_frame_read_addr),
      .s_frame_read_data (s_frame_read_data),
      .m_tower_read_valid(m_tower_read_valid),
      .m_tower_read_addr (m_tower_read_addr),
      .s_tower_read_data (s_tower_read_data),
      .m_write_valid     (write_valid),
      .m_write_count     (write_count),
      .m_write_data      (write_data)
  );

  abd_rdo_derand #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_derand (
      .clk          (clk),
      .rst          (rst),
      .s_write_valid(write_valid),
      .s_write_count(write_count),
      .s_write_data (write_data),
      .read_enable  (read_enable),
      .read_data    (read_data),
      .stored       (stored)
  );

  abd_rdo_packet #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_packet (
      .clk        (clk),
      .rst        (rst),
      .stored     (stored),
      .read_enable(read_enable),
      .read_data  (read_data),
      .m_rdo_data (m_rdo_data),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last (m_rdo_last),
      .m_rdo_ready(m_rdo_ready),
      .sent_word  (sent_word),
      .sent_packet(sent_packet)
  );

endmodule
