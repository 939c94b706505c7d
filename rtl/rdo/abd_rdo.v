// Readout unit: APB slave, register file, configuration master and the L1A readout.
`include "abd_ctp_defs.vh"

module abd_rdo #(
    parameter FRAME_ROWS   = `ABD_RDO_FRAME_ROWS,
    parameter TOWER_EVENTS = `ABD_RDO_TOWER_EVENTS,
    parameter DERAND_WORDS = `ABD_RDO_DERAND_WORDS,
    parameter RETENTION    = `ABD_RDO_RETENTION,
    parameter RING_QUEUE   = 4                       // rows of each ring bank's write queue
) (
    input                                           pclk,
    input                                           presetn,
    input                                           s_apb_psel,
    input                                           s_apb_penable,
    input                                           s_apb_pwrite,
    input  [                                  15:0] s_apb_paddr,
    input  [                                  31:0] s_apb_pwdata,
    output [                                  31:0] s_apb_prdata,
    output                                          s_apb_pready,
    output                                          s_apb_pslverr,
    input                                           clk,
    input                                           rst,
    output [                    `ABD_CFG_UNITS-1:0] cfg_valid,
    output [                    `ABD_CFG_UNITS-1:0] cfg_write,
    output [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output [         `ABD_CFG_WDATA_COPY_WIDTH-1:0] cfg_wdata,
    output [               `ABD_CFG_BANK_UNITS-1:0] cfg_bank,
    output [               `ABD_CFG_BANK_UNITS-1:0] cfg_copy,
    output [              `ABD_CFG_CLEAR_UNITS-1:0] stat_clear,
    input  [               `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input                                           cfg_hit,
    output [                     `ABD_CS_WIDTH-1:0] cfg_scalars0,
    output [                     `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output                                          commit_req,
    input                                           commit_pending,
    input                                           commit_busy,
    input                                           commit_done,
    input                                           active_epoch,
    input                                           sched_locked,
    input                                           phase0,
    input                                           s_l1a_valid,
    input  [                  `ABD_BUNCH_WIDTH-1:0] s_l1a_bunch,
    input  [                  `ABD_ORBIT_WIDTH-1:0] s_l1a_orbit,
    input  [            `ABD_EVENT_COUNT_WIDTH-1:0] s_l1a_event,
    input                                           s_sch_valid,
    input                                           s_sch_first,
    input  [                    `ABD_SEQ_WIDTH-1:0] s_sch_seq,
    input  [                    `ABD_OUT_WIDTH-1:0] s_out_data,
    input                                           s_out_valid,
    input                                           s_out_sof,
    input                                           s_twr_valid,
    input  [                    `ABD_SEQ_WIDTH-1:0] s_twr_seq,
    input  [              `ABD_TOWER_ROW_WIDTH-1:0] s_twr_row,
    input  [          `ABD_RDO_TOWER_ROW_WIDTH-1:0] s_twr_sums,
    input  [          `ABD_TOWER_NONZERO_WIDTH-1:0] s_twr_nonzero,
    input                                           s_twr_saturated,
    output [                                  63:0] m_rdo_data,
    output                                          m_rdo_valid,
    output                                          m_rdo_last,
    input                                           m_rdo_ready,
    output                                          m_throttle
);

  // SIZE CHECK
  // Smaller rings, derandomizer and ring queues are for layout. The retention keeps the margin
  // that the full rings leave to the first overwrite, and the derandomizer must hold the largest
  // packet. Two queue rows per bank are still safe, because ring:prove shows that one is enough.
  localparam FULL_FRAME_ROWS = `ABD_RDO_FRAME_ROWS;
  localparam FULL_TOWER_EVENTS = `ABD_RDO_TOWER_EVENTS;
  localparam FULL_RETENTION = `ABD_RDO_RETENTION;

  generate
    if (FRAME_ROWS > FULL_FRAME_ROWS || TOWER_EVENTS > FULL_TOWER_EVENTS ||
        DERAND_WORDS > `ABD_RDO_DERAND_WORDS || DERAND_WORDS < `ABD_RDO_PACKET_MAX ||
        (DERAND_WORDS & (DERAND_WORDS - 1)) != 0 ||
        RETENTION * FULL_FRAME_ROWS > FRAME_ROWS * FULL_RETENTION ||
        RETENTION * FULL_TOWER_EVENTS > TOWER_EVENTS * FULL_RETENTION)
    begin : g_bad_size
      abd_rdo_size_out_of_range u_stop ();
    end
  endgenerate

  // APB SIDE
  wire                           req;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] req_addr;
  wire [`ABD_CFG_DATA_WIDTH-1:0] req_wdata;
  wire                           req_write;
  wire                           ack;
  wire [`ABD_CFG_DATA_WIDTH-1:0] ack_rdata;
  wire                           ack_error;
  wire                           core_reset_seen;
  wire                           apb_busy;

  abd_rdo_apb u_apb (
      .pclk             (pclk),
      .presetn          (presetn),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .rst              (rst),
      .m_core_reset_seen(core_reset_seen),
      .m_busy           (apb_busy),
      .m_req            (req),
      .m_addr           (req_addr),
      .m_wdata          (req_wdata),
      .m_write          (req_write),
      .s_ack            (ack),
      .s_rdata          (ack_rdata),
      .s_error          (ack_error)
  );

  // CORE SIDE
  wire                           own_cfg_valid;
  wire                           own_cfg_write;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] own_cfg_addr;
  wire                           own_stat_clear;
  wire [`ABD_CFG_DATA_WIDTH-1:0] port_cfg_rdata;
  wire                           port_cfg_hit;

  abd_rdo_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .presetn          (presetn),
      .s_core_reset_seen(core_reset_seen),
      .s_busy           (apb_busy),
      .s_req            (req),
      .s_addr           (req_addr),
      .s_wdata          (req_wdata),
      .s_write          (req_write),
      .m_ack            (ack),
      .m_rdata          (ack_rdata),
      .m_error          (ack_error),
      .cfg_valid        (own_cfg_valid),
      .cfg_write        (own_cfg_write),
      .cfg_addr         (own_cfg_addr),
      .stat_clear       (own_stat_clear),
      .unit_cfg_valid   (cfg_valid),
      .unit_cfg_write   (cfg_write),
      .unit_cfg_addr    (cfg_addr),
      .unit_cfg_wdata   (cfg_wdata),
      .unit_cfg_bank    (cfg_bank),
      .unit_cfg_copy    (cfg_copy),
      .unit_stat_clear  (stat_clear),
      .cfg_rdata        (port_cfg_rdata),
      .cfg_hit          (port_cfg_hit),
      .cfg_scalars0     (cfg_scalars0),
      .cfg_scalars1     (cfg_scalars1),
      .commit_req       (commit_req),
      .commit_pending   (commit_pending),
      .commit_busy      (commit_busy),
      .commit_done      (commit_done),
      .active_epoch     (active_epoch),
      .sched_locked     (sched_locked)
  );

  // CYCLE COUNT AND ACTIVE SETTINGS
  wire [   `ABD_RDO_TIME_WIDTH-1:0] time_now;
  wire [`ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency;
  wire [                       3:0] throttle_depth;

  abd_rdo_timing u_timing (
      .clk            (clk),
      .rst            (rst),
      .active_epoch   (active_epoch),
      .l1a_latency0   (cfg_scalars0[`ABD_CS_L1A_LATENCY]),
      .l1a_latency1   (cfg_scalars1[`ABD_CS_L1A_LATENCY]),
      .throttle_depth0(cfg_scalars0[`ABD_CS_THROTTLE_DEPTH]),
      .throttle_depth1(cfg_scalars1[`ABD_CS_THROTTLE_DEPTH]),
      .time_now       (time_now),
      .l1a_latency    (l1a_latency),
      .throttle_depth (throttle_depth)
  );

  // FRAME RING
  wire frame_write_valid;
  wire [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] frame_write_addr;
  wire [`ABD_OUT_WIDTH-1:0] frame_write_data;
  wire frame_valid;
  wire [`ABD_SEQ_WIDTH-1:0] frame_seq;
  wire [`ABD_P_WIDTH-1:0] frame_p;
  wire frame_epoch;
  wire [7:0] frame_sent;
  wire [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] frame_start;
  wire [`ABD_RDO_TIME_WIDTH-1:0] frame_time;
  wire frame_read_valid;
  wire [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] frame_read_addr;
  wire [`ABD_OUT_WIDTH-1:0] frame_read_data;

  abd_rdo_frame_writer u_frame_writer (
      .clk          (clk),
      .rst          (rst),
      .time_now     (time_now),
      .s_out_data   (s_out_data),
      .s_out_valid  (s_out_valid),
      .s_out_sof    (s_out_sof),
      .m_ring_valid (frame_write_valid),
      .m_ring_addr  (frame_write_addr),
      .m_ring_data  (frame_write_data),
      .m_event_valid(frame_valid),
      .m_event_seq  (frame_seq),
      .m_event_p    (frame_p),
      .m_event_epoch(frame_epoch),
      .m_event_sent (frame_sent),
      .m_event_start(frame_start),
      .m_event_time (frame_time)
  );

  abd_rdo_ring #(
      .WIDTH      (`ABD_OUT_WIDTH),
      .DEPTH      (FRAME_ROWS),
      .ADDR_WIDTH (`ABD_RDO_FRAME_ADDR_WIDTH),
      .QUEUE_DEPTH(RING_QUEUE)
  ) u_frame_ring (
      .clk          (clk),
      .rst          (rst),
      .s_write_valid(frame_write_valid),
      .s_write_addr (frame_write_addr),
      .s_write_data (frame_write_data),
      .s_read_valid (frame_read_valid),
      .s_read_addr  (frame_read_addr),
      .m_read_data  (frame_read_data)
  );

  // TOWER RING
  wire                                 tower_write_valid;
  wire [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] tower_write_addr;
  wire [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] tower_write_data;
  wire                                 tower_valid;
  wire [                          2:0] tower_stage;
  wire [ `ABD_TOWER_NONZERO_WIDTH-1:0] tower_nonzero;
  wire                                 tower_saturated;
  wire [ `ABD_RDO_COPY_TIME_WIDTH-1:0] tower_scan;
  wire                                 tower_read_valid;
  wire [`ABD_RDO_TOWER_ADDR_WIDTH-1:0] tower_read_addr;
  wire [ `ABD_RDO_TOWER_ROW_WIDTH-1:0] tower_read_data;

  abd_rdo_tower_writer u_tower_writer (
      .clk              (clk),
      .rst              (rst),
      .s_twr_valid      (s_twr_valid),
      .s_twr_seq        (s_twr_seq),
      .s_twr_row        (s_twr_row),
      .s_twr_sums       (s_twr_sums),
      .s_twr_nonzero    (s_twr_nonzero),
      .s_twr_saturated  (s_twr_saturated),
      .m_ring_valid     (tower_write_valid),
      .m_ring_addr      (tower_write_addr),
      .m_ring_data      (tower_write_data),
      .m_event_valid    (tower_valid),
      .m_event_stage    (tower_stage),
      .m_event_nonzero  (tower_nonzero),
      .m_event_saturated(tower_saturated),
      .m_event_scan     (tower_scan)
  );

  abd_rdo_ring #(
      .WIDTH      (`ABD_RDO_TOWER_ROW_WIDTH),
      .DEPTH      (TOWER_EVENTS * `ABD_RDO_TOWER_ROWS),
      .ADDR_WIDTH (`ABD_RDO_TOWER_ADDR_WIDTH),
      .QUEUE_DEPTH(RING_QUEUE)
  ) u_tower_ring (
      .clk          (clk),
      .rst          (rst),
      .s_write_valid(tower_write_valid),
      .s_write_addr (tower_write_addr),
      .s_write_data (tower_write_data),
      .s_read_valid (tower_read_valid),
      .s_read_addr  (tower_read_addr),
      .m_read_data  (tower_read_data)
  );

  // POINTER TABLE
  wire [                          3:0] step;
  wire                                 locked;
  wire                                 target_hit;
  wire [      `ABD_RDO_TIME_WIDTH-1:0] target_time;
  wire [                          7:0] target_nine_p;
  wire [           `ABD_SEQ_WIDTH-1:0] target_seq;
  wire                                 target_epoch;
  wire [`ABD_RDO_FRAME_ADDR_WIDTH-1:0] target_start;
  wire [                          7:0] target_sent;
  wire [ `ABD_TOWER_NONZERO_WIDTH-1:0] target_nonzero;
  wire                                 target_saturated;
  wire                                 target_sparse;
  wire [   `ABD_RDO_PAYLOAD_WIDTH-1:0] target_payload;
  wire [ `ABD_RDO_COPY_TIME_WIDTH-1:0] target_copy_time;

  abd_rdo_pointer u_pointer (
      .clk              (clk),
      .rst              (rst),
      .phase0           (phase0),
      .sched_locked     (sched_locked),
      .l1a_latency      (l1a_latency),
      .s_sch_valid      (s_sch_valid),
      .s_sch_first      (s_sch_first),
      .s_sch_stage      (s_sch_seq[2:0]),
      .s_frame_valid    (frame_valid),
      .s_frame_seq      (frame_seq),
      .s_frame_p        (frame_p),
      .s_frame_epoch    (frame_epoch),
      .s_frame_sent     (frame_sent),
      .s_frame_start    (frame_start),
      .s_frame_time     (frame_time),
      .s_tower_valid    (tower_valid),
      .s_tower_stage    (tower_stage),
      .s_tower_nonzero  (tower_nonzero),
      .s_tower_saturated(tower_saturated),
      .s_tower_scan     (tower_scan),
      .m_step           (step),
      .m_locked         (locked),
      .m_hit            (target_hit),
      .m_time           (target_time),
      .m_nine_p         (target_nine_p),
      .m_seq            (target_seq),
      .m_epoch          (target_epoch),
      .m_start          (target_start),
      .m_sent           (target_sent),
      .m_nonzero        (target_nonzero),
      .m_saturated      (target_saturated),
      .m_sparse         (target_sparse),
      .m_payload        (target_payload),
      .m_copy_time      (target_copy_time)
  );

  // ACCEPTANCE AND THROTTLE
  wire                     rec_valid;
  wire [`ABD_RD_WIDTH-1:0] rec_record;
  wire                     rec_take;
  wire                     sent_word;
  wire                     sent_packet;
  wire                     stat_accepted;
  wire                     stat_throttled;
  wire                     stat_refused;
  wire                     stat_not_held;
  wire                     stat_overflow;

  abd_rdo_accept #(
      .DERAND_DEPTH    (DERAND_WORDS),
      .RETENTION_CYCLES(RETENTION)
  ) u_accept (
      .clk               (clk),
      .rst               (rst),
      .step              (step),
      .locked            (locked),
      .l1a_latency       (l1a_latency),
      .throttle_depth    (throttle_depth),
      .time_now          (time_now),
      .s_l1a_valid       (s_l1a_valid),
      .s_l1a_bunch       (s_l1a_bunch),
      .s_l1a_orbit       (s_l1a_orbit),
      .s_l1a_event       (s_l1a_event),
      .s_target_hit      (target_hit),
      .s_target_time     (target_time),
      .s_target_nine_p   (target_nine_p),
      .s_target_seq      (target_seq),
      .s_target_epoch    (target_epoch),
      .s_target_start    (target_start),
      .s_target_sent     (target_sent),
      .s_target_nonzero  (target_nonzero),
      .s_target_saturated(target_saturated),
      .s_target_sparse   (target_sparse),
      .s_target_payload  (target_payload),
      .s_target_copy_time(target_copy_time),
      .m_rec_valid       (rec_valid),
      .m_rec_record      (rec_record),
      .s_rec_take        (rec_take),
      .sent_word         (sent_word),
      .m_throttle        (m_throttle),
      .m_stat_accepted   (stat_accepted),
      .m_stat_throttled  (stat_throttled),
      .m_stat_refused    (stat_refused),
      .m_stat_not_held   (stat_not_held),
      .m_stat_overflow   (stat_overflow)
  );

  // COPY ENGINE, DERANDOMIZER AND PACKETIZER
  abd_rdo_readout #(
      .DERAND_WORDS(DERAND_WORDS)
  ) u_readout (
      .clk               (clk),
      .rst               (rst),
      .s_rec_valid       (rec_valid),
      .s_rec_record      (rec_record),
      .s_rec_take        (rec_take),
      .m_frame_read_valid(frame_read_valid),
      .m_frame_read_addr (frame_read_addr),
      .s_frame_read_data (frame_read_data),
      .m_tower_read_valid(tower_read_valid),
      .m_tower_read_addr (tower_read_addr),
      .s_tower_read_data (tower_read_data),
      .m_rdo_data        (m_rdo_data),
      .m_rdo_valid       (m_rdo_valid),
      .m_rdo_last        (m_rdo_last),
      .m_rdo_ready       (m_rdo_ready),
      .sent_word         (sent_word),
      .sent_packet       (sent_packet)
  );

  // STATISTICS
  abd_rdo_stats u_stats (
      .clk        (clk),
      .rst        (rst),
      .stat_clear (own_stat_clear),
      .accepted   (stat_accepted),
      .throttled  (stat_throttled),
      .refused    (stat_refused),
      .not_held   (stat_not_held),
      .overflow   (stat_overflow),
      .sent_word  (sent_word),
      .sent_packet(sent_packet),
      .cfg_valid  (own_cfg_valid),
      .cfg_write  (own_cfg_write),
      .cfg_addr   (own_cfg_addr),
      .s_cfg_rdata(cfg_rdata),
      .s_cfg_hit  (cfg_hit),
      .m_cfg_rdata(port_cfg_rdata),
      .m_cfg_hit  (port_cfg_hit)
  );

endmodule
