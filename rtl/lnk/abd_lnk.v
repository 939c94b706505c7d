// Input lanes read in lockstep on the event schedule.
`include "abd_ctp_defs.vh"

module abd_lnk #(
    parameter LANES        = `ABD_LANES,
    parameter DESKEW_DEPTH = `ABD_DESKEW_DEPTH
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire [LANES*`ABD_LANE_WIDTH-1:0] s_lane_data,
    input  wire [                LANES-1:0] s_lane_valid,
    input  wire                             s_sch_valid,
    input  wire [`ABD_WORD_INDEX_WIDTH-1:0] s_sch_word,
    input  wire                             s_sch_first,
    input  wire                             s_sch_last,
    input  wire [       `ABD_SEQ_WIDTH-1:0] s_sch_seq,
    input  wire                             s_sch_epoch,
    input  wire [         `ABD_P_WIDTH-1:0] s_sch_p,
    input  wire [     `ABD_BUNCH_WIDTH-1:0] s_sch_bunch,
    input  wire [     `ABD_ORBIT_WIDTH-1:0] s_sch_orbit,
    input  wire [      `ABD_SCH_COPIES-1:0] s_sch_lane_valid,
    input  wire [      `ABD_SCH_COPIES-1:0] s_sch_lane_bc0,
    input  wire [        `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [        `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input  wire                             cfg_valid,
    input  wire                             cfg_write,
    input  wire [  `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output wire [  `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output wire                             cfg_hit,
    input  wire                             stat_clear,
    input  wire [                LANES-1:0] s_unp_lane_misaligned,
    output wire                             m_lnk_valid,
    output wire [`ABD_WORD_INDEX_WIDTH-1:0] m_lnk_word,
    output wire                             m_lnk_first,
    output wire                             m_lnk_last,
    output wire [       `ABD_SEQ_WIDTH-1:0] m_lnk_seq,
    output wire                             m_lnk_epoch,
    output wire [         `ABD_P_WIDTH-1:0] m_lnk_p,
    output wire [     `ABD_BUNCH_WIDTH-1:0] m_lnk_bunch,
    output wire [     `ABD_ORBIT_WIDTH-1:0] m_lnk_orbit,
    output wire [LANES*`ABD_LANE_WIDTH-1:0] m_lnk_data,
    output wire [                LANES-1:0] m_lnk_lane_usable,
    output wire [                LANES-1:0] m_lnk_lane_tc,
    output wire [                LANES-1:0] m_lnk_lane_tower,
    output wire [`ABD_WORD_INDEX_WIDTH-1:0] m_lnk_tc_max,
    output wire [                LANES-1:0] m_lnk_lane_header_error,
    output wire [                LANES-1:0] m_lnk_lane_crc_error,
    output wire [                LANES-1:0] m_lnk_lane_align_error
);

  localparam WORD_WIDTH = `ABD_WORD_INDEX_WIDTH;
  localparam TAG_WIDTH = `ABD_SEQ_WIDTH + 1 + `ABD_P_WIDTH + `ABD_BUNCH_WIDTH + `ABD_ORBIT_WIDTH;
  localparam MAX_LANES = `ABD_LANES;  // lanes of the lane mask and the statistics map

  // SIZE CHECK
  // A size the logic cannot take names a module that does not exist, which stops elaboration
  generate
    if (LANES < 1 || LANES > MAX_LANES || (LANES & (LANES - 1)) != 0) begin : g_bad_lanes
      abd_lnk_lanes_must_be_a_power_of_two u_stop ();
    end
  endgenerate

  // READ STAGE
  // A word leaves on m_lnk four cycles after its read strobe on s_sch.
  reg [LANES-1:0] mask_hold_reg;

  wire [  MAX_LANES-1:0] mask_all = s_sch_epoch ? cfg_scalars1[`ABD_CS_LANE_MASK]
                                                 : cfg_scalars0[`ABD_CS_LANE_MASK];
  wire [LANES-1:0] read_mask = mask_all[LANES-1:0];
  wire [7:0] nine_p = {s_sch_p, 3'b000} + {3'b000, s_sch_p};
  wire [7:0] check_limit_next = nine_p - 8'd2;
  wire [TAG_WIDTH-1:0] read_tag = {s_sch_seq, s_sch_epoch, s_sch_p, s_sch_bunch, s_sch_orbit};

  always @(posedge clk) begin
    if (rst) mask_hold_reg <= {LANES{1'b0}};
    else if (s_sch_valid) mask_hold_reg <= read_mask;
  end

  // CHECK STAGE
  reg                  check_valid_reg;
  reg                  check_first_reg;
  reg                  check_last_reg;
  reg [WORD_WIDTH-1:0] check_word_reg;
  reg [     LANES-1:0] check_mask_reg;
  reg [ TAG_WIDTH-1:0] check_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      check_valid_reg <= 1'b0;
      check_first_reg <= 1'b0;
      check_last_reg  <= 1'b0;
    end else begin
      check_valid_reg <= s_sch_valid;
      check_first_reg <= s_sch_valid && s_sch_first;
      check_last_reg  <= s_sch_valid && s_sch_last;
    end
  end

  always @(posedge clk) begin
    check_word_reg <= s_sch_word;
    check_mask_reg <= read_mask;
    check_tag_reg  <= read_tag;
  end

  // USABLE STAGE
  reg usable_valid_reg;
  reg usable_first_reg;
  reg usable_last_reg;
  reg [WORD_WIDTH-1:0] usable_word_reg;
  reg [LANES-1:0] usable_mask_reg;
  reg [TAG_WIDTH-1:0] usable_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      usable_valid_reg <= 1'b0;
      usable_first_reg <= 1'b0;
      usable_last_reg  <= 1'b0;
    end else begin
      usable_valid_reg <= check_valid_reg;
      usable_first_reg <= check_first_reg;
      usable_last_reg  <= check_last_reg;
    end
  end

  always @(posedge clk) begin
    usable_word_reg <= check_word_reg;
    usable_mask_reg <= check_mask_reg;
    usable_tag_reg  <= check_tag_reg;
  end

  // OUTPUT STAGE
  reg                  out_valid_reg;
  reg                  out_first_reg;
  reg                  out_last_reg;
  reg [WORD_WIDTH-1:0] out_word_reg;
  reg [     LANES-1:0] out_mask_reg;
  reg [ TAG_WIDTH-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= usable_valid_reg;
      out_first_reg <= usable_first_reg;
      out_last_reg  <= usable_last_reg;
    end
  end

  always @(posedge clk) begin
    out_word_reg <= usable_word_reg;
    out_mask_reg <= usable_mask_reg;
    out_tag_reg  <= usable_tag_reg;
  end

  // LANE STAGE COPIES
  // Each group of four lanes reads its own register copy of the stage signals, because one driver
  // cannot reach every kept lane in a cycle and no buffer tree can be built across the lane
  // boundaries. The copies load the same values as the stage registers. Each copy is a register
  // of its own with a keep always block, because Yosys merges copies that share their input and
  // shrinks a register whose input bits repeat. The read strobe and the bunch 0 slot flag come
  // from tfc as one copy per group, and a unit built with fewer lanes uses the first copies only.
  localparam GROUP_LANES = `ABD_LANE_GROUP;
  localparam COPIES = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  wire [                 COPIES-1:0] read_valid_copy = s_sch_lane_valid[COPIES-1:0];
  wire [                 COPIES-1:0] read_bc0_copy = s_sch_lane_bc0[COPIES-1:0];

  wire [                 COPIES-1:0] check_valid_copy;
  wire [                 COPIES-1:0] check_first_copy;
  wire [                 COPIES-1:0] check_last_copy;
  wire [COPIES*`ABD_BUNCH_WIDTH-1:0] check_bunch_copy;
  wire [               COPIES*8-1:0] check_limit_copy;
  wire [                 COPIES-1:0] usable_valid_copy;
  wire [                 COPIES-1:0] usable_first_copy;
  wire [                 COPIES-1:0] out_valid_copy;
  wire [                 COPIES-1:0] out_first_copy;
  wire [                 COPIES-1:0] out_last_copy;
  wire [      COPIES*WORD_WIDTH-1:0] out_word_copy;

  genvar group;
  generate
    for (group = 0; group < COPIES; group = group + 1) begin : g_group
      (* keep *) reg check_valid_copy_reg;
      (* keep *) reg check_first_copy_reg;
      (* keep *) reg check_last_copy_reg;
      (* keep *) reg usable_valid_copy_reg;
      (* keep *) reg usable_first_copy_reg;
      (* keep *) reg out_valid_copy_reg;
      (* keep *) reg out_first_copy_reg;
      (* keep *) reg out_last_copy_reg;
      (* keep *) reg [`ABD_BUNCH_WIDTH-1:0] check_bunch_copy_reg;
      (* keep *) reg [7:0] check_limit_copy_reg;
      (* keep *) reg [WORD_WIDTH-1:0] out_word_copy_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          check_valid_copy_reg  <= 1'b0;
          check_first_copy_reg  <= 1'b0;
          check_last_copy_reg   <= 1'b0;
          usable_valid_copy_reg <= 1'b0;
          usable_first_copy_reg <= 1'b0;
          out_valid_copy_reg    <= 1'b0;
          out_first_copy_reg    <= 1'b0;
          out_last_copy_reg     <= 1'b0;
        end else begin
          check_valid_copy_reg  <= read_valid_copy[group];
          check_first_copy_reg  <= read_valid_copy[group] && s_sch_first;
          check_last_copy_reg   <= read_valid_copy[group] && s_sch_last;
          usable_valid_copy_reg <= check_valid_reg;
          usable_first_copy_reg <= check_first_reg;
          out_valid_copy_reg    <= usable_valid_reg;
          out_first_copy_reg    <= usable_first_reg;
          out_last_copy_reg     <= usable_last_reg;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        check_bunch_copy_reg <= s_sch_bunch;
        check_limit_copy_reg <= check_limit_next;
        out_word_copy_reg    <= usable_word_reg;
      end

      assign check_valid_copy[group] = check_valid_copy_reg;
      assign check_first_copy[group] = check_first_copy_reg;
      assign check_last_copy[group] = check_last_copy_reg;
      assign check_bunch_copy[group*`ABD_BUNCH_WIDTH+:`ABD_BUNCH_WIDTH] = check_bunch_copy_reg;
      assign check_limit_copy[group*8+:8] = check_limit_copy_reg;
      assign usable_valid_copy[group] = usable_valid_copy_reg;
      assign usable_first_copy[group] = usable_first_copy_reg;
      assign out_valid_copy[group] = out_valid_copy_reg;
      assign out_first_copy[group] = out_first_copy_reg;
      assign out_last_copy[group] = out_last_copy_reg;
      assign out_word_copy[group*WORD_WIDTH+:WORD_WIDTH] = out_word_copy_reg;
    end
  endgenerate

  // LANES
  localparam LANE_STAT_WIDTH = 5 * 32 + 2;  // five counters and two status bits

  wire [              LANES*8-1:0] tc_count;
  wire [                LANES-1:0] lane_vote_loss;
  wire [LANES*`ABD_LANE_WIDTH-1:0] lane_data;
  wire [                LANES-1:0] lane_usable;
  wire [                LANES-1:0] lane_tc;
  wire [                LANES-1:0] lane_tower;
  wire [                LANES-1:0] lane_header_error;
  wire [                LANES-1:0] lane_crc_error;
  wire [                LANES-1:0] lane_align_error;
  wire [LANES*LANE_STAT_WIDTH-1:0] lane_stat;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [31:0] words;
      wire [31:0] packets;
      wire [31:0] header_errors;
      wire [31:0] crc_errors;
      wire [31:0] align_losses;
      wire        aligned;
      wire        usable;
      wire        read_valid = read_valid_copy[lane/GROUP_LANES];
      wire        read_active = read_valid ? read_mask[lane] : mask_hold_reg[lane];

      abd_lnk_lane #(
          .DEPTH(DESKEW_DEPTH)
      ) u_lane (
          .clk(clk),
          .rst(rst),
          .s_data(s_lane_data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH]),
          .s_valid(s_lane_valid[lane]),
          .misaligned(s_unp_lane_misaligned[lane]),
          .stat_clear(stat_clear),
          .read_valid(read_valid),
          .read_bc0_slot(read_bc0_copy[lane/GROUP_LANES]),
          .read_active(read_active),
          .check_valid(check_valid_copy[lane/GROUP_LANES]),
          .check_first(check_first_copy[lane/GROUP_LANES]),
          .check_last(check_last_copy[lane/GROUP_LANES]),
          .check_bunch(check_bunch_copy[lane/GROUP_LANES*`ABD_BUNCH_WIDTH+:`ABD_BUNCH_WIDTH]),
          .check_limit(check_limit_copy[lane/GROUP_LANES*8+:8]),
          .check_active(check_mask_reg[lane]),
          .usable_valid(usable_valid_copy[lane/GROUP_LANES]),
          .usable_first(usable_first_copy[lane/GROUP_LANES]),
          .usable_active(usable_mask_reg[lane]),
          .out_valid(out_valid_copy[lane/GROUP_LANES]),
          .out_first(out_first_copy[lane/GROUP_LANES]),
          .out_last(out_last_copy[lane/GROUP_LANES]),
          .out_active(out_mask_reg[lane]),
          .out_word(out_word_copy[lane/GROUP_LANES*WORD_WIDTH+:WORD_WIDTH]),
          .out_data(lane_data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH]),
          .out_usable(lane_usable[lane]),
          .out_tc(lane_tc[lane]),
          .out_tower(lane_tower[lane]),
          .out_header_error(lane_header_error[lane]),
          .out_crc_error(lane_crc_error[lane]),
          .out_align_error(lane_align_error[lane]),
          .out_tc_count(tc_count[lane*8+:8]),
          .vote_loss(lane_vote_loss[lane]),
          .stat_words(words),
          .stat_packets(packets),
          .stat_header_errors(header_errors),
          .stat_crc_errors(crc_errors),
          .stat_align_losses(align_losses),
          .stat_aligned(aligned),
          .stat_usable(usable)
      );

      assign lane_stat[lane*LANE_STAT_WIDTH+:LANE_STAT_WIDTH] = {
        usable, aligned, align_losses, crc_errors, header_errors, packets, words
      };
    end
  endgenerate

  // LARGEST TC COUNT
  // Taken on the out stage, where a vote loss can still clear a lane's word 0. The counts meet in
  // a balanced tree of pairs, because the vote pulse arrives late in the cycle and a chain of
  // sixteen compares after it does not fit.
  reg     [        7:0] tc_all;
  reg     [        7:0] tc_max_reg;
  reg     [LANES*8-1:0] tc_tree;
  integer               tc_width;
  integer               tc_node;

  always @* begin
    tc_tree = tc_count;
    for (tc_width = LANES / 2; tc_width > 0; tc_width = tc_width >> 1) begin
      for (tc_node = 0; tc_node < tc_width; tc_node = tc_node + 1) begin
        if (tc_tree[(2*tc_node+1)*8+:8] > tc_tree[2*tc_node*8+:8])
          tc_tree[tc_node*8+:8] = tc_tree[(2*tc_node+1)*8+:8];
        else tc_tree[tc_node*8+:8] = tc_tree[2*tc_node*8+:8];
      end
    end
    tc_all = tc_tree[7:0];
  end

  always @(posedge clk) begin
    if (rst) tc_max_reg <= 8'd0;
    else if (out_valid_reg && out_first_reg) tc_max_reg <= tc_all;
  end

  // OUTPUT REGISTERS
  reg                             m_valid_reg;
  reg                             m_first_reg;
  reg                             m_last_reg;
  reg [           WORD_WIDTH-1:0] m_word_reg;
  reg [            TAG_WIDTH-1:0] m_tag_reg;
  reg [LANES*`ABD_LANE_WIDTH-1:0] m_data_reg;
  reg [                LANES-1:0] m_usable_reg;
  reg [                LANES-1:0] m_tc_reg;
  reg [                LANES-1:0] m_tower_reg;
  reg [                LANES-1:0] m_header_error_reg;
  reg [                LANES-1:0] m_crc_error_reg;
  reg [                LANES-1:0] m_align_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg        <= 1'b0;
      m_first_reg        <= 1'b0;
      m_last_reg         <= 1'b0;
      m_usable_reg       <= {LANES{1'b0}};
      m_tc_reg           <= {LANES{1'b0}};
      m_tower_reg        <= {LANES{1'b0}};
      m_header_error_reg <= {LANES{1'b0}};
      m_crc_error_reg    <= {LANES{1'b0}};
      m_align_error_reg  <= {LANES{1'b0}};
    end else begin
      m_valid_reg        <= out_valid_reg;
      m_first_reg        <= out_first_reg;
      m_last_reg         <= out_last_reg;
      m_usable_reg       <= out_valid_reg ? lane_usable : {LANES{1'b0}};
      m_tc_reg           <= out_valid_reg ? lane_tc : {LANES{1'b0}};
      m_tower_reg        <= out_valid_reg ? lane_tower : {LANES{1'b0}};
      m_header_error_reg <= lane_header_error;
      m_crc_error_reg    <= lane_crc_error;
      m_align_error_reg  <= lane_align_error;
    end
  end

  always @(posedge clk) begin
    m_word_reg <= out_word_reg;
    m_tag_reg  <= out_tag_reg;
    m_data_reg <= lane_data;
  end

  assign m_lnk_valid = m_valid_reg;
  assign m_lnk_word = m_word_reg;
  assign m_lnk_first = m_first_reg;
  assign m_lnk_last = m_last_reg;
  assign {m_lnk_seq, m_lnk_epoch, m_lnk_p, m_lnk_bunch, m_lnk_orbit} = m_tag_reg;
  assign m_lnk_data = m_data_reg;
  assign m_lnk_lane_usable = m_usable_reg;
  assign m_lnk_lane_tc = m_tc_reg;
  assign m_lnk_lane_tower = m_tower_reg;
  assign m_lnk_tc_max = tc_max_reg;
  assign m_lnk_lane_header_error = m_header_error_reg;
  assign m_lnk_lane_crc_error = m_crc_error_reg & ~lane_vote_loss;
  assign m_lnk_lane_align_error = m_align_error_reg;

  // CONFIGURATION PORT
  // LANE_STAT[k][i] sits at word address 0x200 + 8k + i. Index 5 belongs to the unpacker. The lane
  // is selected before the index, so that the address drives one multiplexer and not one in
  // every lane.
  localparam [`ABD_CFG_ADDR_WIDTH-1:0] LANE_STAT_BASE = `ABD_ADDR_LANE_STAT_BASE;
  localparam [6:0] LANE_STAT_PAGE = LANE_STAT_BASE[13:7];

  reg cfg_hit_reg;
  reg [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata_reg;

  wire [3:0] cfg_lane = cfg_addr[6:3];
  wire [2:0] cfg_index = cfg_addr[2:0];
  wire cfg_select = cfg_addr[13:7] == LANE_STAT_PAGE && cfg_index != 3'd5 && cfg_index != 3'd7;
  wire [LANE_STAT_WIDTH-1:0] cfg_lane_stat;

  // A unit built with fewer lanes reads zero from the statistics of the lanes it lacks
  generate
    if (LANES == MAX_LANES) begin : g_stat_all
      assign cfg_lane_stat = lane_stat[cfg_lane*LANE_STAT_WIDTH+:LANE_STAT_WIDTH];
    end else begin : g_stat_some
      assign cfg_lane_stat = cfg_lane < LANES[3:0] ? lane_stat[cfg_lane*LANE_STAT_WIDTH+:LANE_STAT_WIDTH]
                                                      : {LANE_STAT_WIDTH{1'b0}};
    end
  endgenerate

  wire [                   31:0] cfg_words;
  wire [                   31:0] cfg_packets;
  wire [                   31:0] cfg_header_errors;
  wire [                   31:0] cfg_crc_errors;
  wire [                   31:0] cfg_align_losses;
  wire                           cfg_aligned;
  wire                           cfg_usable;
  reg  [`ABD_CFG_DATA_WIDTH-1:0] cfg_stat;

  assign {cfg_usable, cfg_aligned, cfg_align_losses, cfg_crc_errors, cfg_header_errors, cfg_packets,
          cfg_words} = cfg_lane_stat;

  always @* begin
    case (cfg_index)
      3'd0: cfg_stat = cfg_words;
      3'd1: cfg_stat = cfg_packets;
      3'd2: cfg_stat = cfg_header_errors;
      3'd3: cfg_stat = cfg_crc_errors;
      3'd4: cfg_stat = cfg_align_losses;
      3'd6: cfg_stat = {30'd0, cfg_usable, cfg_aligned};
      default: cfg_stat = {`ABD_CFG_DATA_WIDTH{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit_reg   <= 1'b0;
      cfg_rdata_reg <= {`ABD_CFG_DATA_WIDTH{1'b0}};
    end else begin
      cfg_hit_reg <= cfg_valid && cfg_select;
      cfg_rdata_reg <= cfg_valid && cfg_select && !cfg_write ? cfg_stat
                                                           : {`ABD_CFG_DATA_WIDTH{1'b0}};
    end
  end

  assign cfg_rdata = cfg_rdata_reg;
  assign cfg_hit   = cfg_hit_reg;

endmodule
