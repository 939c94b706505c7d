// Core-side register file: banked scalars, status and commit, and the configuration port master.
`include "abd_ctp_defs.vh"

module abd_rdo_regs (
    input                                               clk,
    input                                               rst,
    input                                               presetn,
    input                                               s_core_reset_seen,
    input                                               s_busy,
    input                                               s_req,
    input      [               `ABD_CFG_ADDR_WIDTH-1:0] s_addr,
    input      [               `ABD_CFG_DATA_WIDTH-1:0] s_wdata,
    input                                               s_write,
    output reg                                          m_ack,
    output reg [               `ABD_CFG_DATA_WIDTH-1:0] m_rdata,
    output reg                                          m_error,
    output reg                                          cfg_valid,
    output reg                                          cfg_write,
    output reg [               `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output reg                                          stat_clear,
    output     [                    `ABD_CFG_UNITS-1:0] unit_cfg_valid,
    output     [                    `ABD_CFG_UNITS-1:0] unit_cfg_write,
    output     [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] unit_cfg_addr,
    output     [         `ABD_CFG_WDATA_COPY_WIDTH-1:0] unit_cfg_wdata,
    output     [               `ABD_CFG_BANK_UNITS-1:0] unit_cfg_bank,
    output     [               `ABD_CFG_BANK_UNITS-1:0] unit_cfg_copy,
    output     [              `ABD_CFG_CLEAR_UNITS-1:0] unit_stat_clear,
    input      [               `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    input                                               cfg_hit,
    output reg [                     `ABD_CS_WIDTH-1:0] cfg_scalars0,
    output reg [                     `ABD_CS_WIDTH-1:0] cfg_scalars1,
    output reg                                          commit_req,
    input                                               commit_pending,
    input                                               commit_busy,
    input                                               commit_done,
    input                                               active_epoch,
    input                                               sched_locked
);

  localparam ADDR_WIDTH = `ABD_CFG_ADDR_WIDTH;
  localparam DATA_WIDTH = `ABD_CFG_DATA_WIDTH;
  localparam CS_WIDTH = `ABD_CS_WIDTH;
  localparam UNITS = `ABD_CFG_UNITS;
  localparam BANK_UNITS = `ABD_CFG_BANK_UNITS;
  localparam CLEAR_UNITS = `ABD_CFG_CLEAR_UNITS;
  localparam WDATA_COPY_WIDTH = `ABD_CFG_WDATA_COPY_WIDTH;

  localparam [6:0] LATENCY_MIN = `ABD_LATENCY_MIN;

  // Word addresses of the blocks that are not listed in the shared definitions
  localparam [ADDR_WIDTH-1:0] SCALARS = 13;
  localparam [ADDR_WIDTH-1:0] LANE_STAT_WORDS = 14'h0080;
  localparam [ADDR_WIDTH-1:0] CHIP_STAT_WORDS = 14'h0080;
  localparam [ADDR_WIDTH-1:0] TREE_WORDS = 14'h0400;
  localparam [ADDR_WIDTH-1:0] LAYER_WORDS = `ABD_LAYERS;
  localparam [ADDR_WIDTH-1:0] ROW_WORDS = `ABD_ROWS;

  // Scalar register index
  localparam [3:0] SCALAR_P = 4'd0;
  localparam [3:0] SCALAR_LATENCY = 4'd1;
  localparam [3:0] SCALAR_OUT_COUNT = 4'd2;
  localparam [3:0] SCALAR_LANE_MASK = 4'd3;
  localparam [3:0] SCALAR_ORBIT_LENGTH = 4'd4;
  localparam [3:0] SCALAR_L1A_LATENCY = 4'd5;
  localparam [3:0] SCALAR_THROTTLE_DEPTH = 4'd6;
  localparam [3:0] SCALAR_GEOMETRY = 4'd7;
  localparam [3:0] SCALAR_SEED_THRESHOLD = 4'd8;
  localparam [3:0] SCALAR_OUT_THRESHOLD = 4'd9;
  localparam [3:0] SCALAR_TREE_COUNT = 4'd10;
  localparam [3:0] SCALAR_TIME_MODE = 4'd11;
  localparam [3:0] SCALAR_SPLIT_MODE = 4'd12;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_DECODE = 3'd1;  // local access, or configuration port request
  localparam [2:0] STATE_ISSUE = 3'd2;  // cfg_valid high
  localparam [2:0] STATE_ANSWER = 3'd3;  // cfg_rdata and cfg_hit valid
  localparam [2:0] STATE_RESPOND = 3'd4;  // acknowledge high

  // SYNCHRONIZERS
  wire apb_reset;
  wire req;
  wire reset_echo;

  abd_reset_sync u_apb_reset_sync (
      .clk  (clk),
      .s_rst(!presetn),
      .m_rst(apb_reset)
  );

  abd_sync_bits #(
      .WIDTH(1)
  ) u_req_sync (
      .clk   (clk),
      .rst   (rst),
      .s_bits(s_req),
      .m_bits(req)
  );

  // The APB side reports its own view of the core reset back. A request is taken only once that
  // view has risen and fallen, because a request raised while the APB side still believed the core
  // in reset is completed there with PSLVERR and must not be performed.
  abd_sync_bits #(
      .WIDTH(1)
  ) u_reset_echo_sync (
      .clk   (clk),
      .rst   (rst),
      .s_bits(s_core_reset_seen),
      .m_bits(reset_echo)
  );

  // An APB transfer in progress, so that a cut is recorded even when its request never arrived
  wire apb_busy;

  abd_sync_bits #(
      .WIDTH(1)
  ) u_busy_sync (
      .clk   (clk),
      .rst   (rst),
      .s_bits(s_busy),
      .m_bits(apb_busy)
  );

  // CUT TRACKING
  reg                   busy_recent_reg;
  reg                   echo_seen_reg;
  reg                   armed_reg;
  reg                   cut_window_reg;
  reg                   cut_noted_reg;
  reg                   op_cut_reg;
  reg                   req_low_reg;
  reg                   cut_seen_reg;
  reg                   cut_applied_reg;

  // ACCESS REGISTERS
  reg  [           2:0] state_reg;
  reg  [           2:0] state_next;
  reg  [ADDR_WIDTH-1:0] op_addr_reg;
  reg  [DATA_WIDTH-1:0] op_wdata_reg;
  reg                   op_write_reg;
  reg                   cfg_bank;
  reg                   cfg_copy;

  // Multi-bit access fields are stable while the request is high, so they are sampled directly
  wire                  accept = (state_reg == STATE_IDLE) && req && armed_reg && !apb_reset;

  always @(posedge clk) begin
    if (accept) begin
      op_addr_reg  <= s_addr;
      op_wdata_reg <= s_wdata;
      op_write_reg <= s_write;
    end
  end

  // ADDRESS DECODE
  wire [ADDR_WIDTH-1:0] scalar_offset = op_addr_reg - `ABD_ADDR_SCALAR_BASE;
  wire [ADDR_WIDTH-1:0] layer_offset = op_addr_reg - `ABD_ADDR_LAYER_BASE;
  wire [ADDR_WIDTH-1:0] row_offset = op_addr_reg - `ABD_ADDR_ROW_BASE;
  wire [ADDR_WIDTH-1:0] lane_stat_offset = op_addr_reg - `ABD_ADDR_LANE_STAT_BASE;
  wire [ADDR_WIDTH-1:0] chip_stat_offset = op_addr_reg - `ABD_ADDR_CHIP_STAT_BASE;
  wire [ADDR_WIDTH-1:0] tree_offset = op_addr_reg - `ABD_ADDR_TREE_BASE;
  wire [3:0] scalar_index = scalar_offset[3:0];
  wire is_id = op_addr_reg == `ABD_ADDR_ID;
  wire is_status = op_addr_reg == `ABD_ADDR_STATUS;
  wire is_commit = op_addr_reg == `ABD_ADDR_COMMIT;
  wire is_stat_clear = op_addr_reg == `ABD_ADDR_STAT_CLEAR;
  wire is_scalar = scalar_offset < SCALARS;
  wire is_layer = layer_offset < LAYER_WORDS;
  wire is_row = row_offset < ROW_WORDS;
  wire is_tree_node = (tree_offset < TREE_WORDS) && (tree_offset[4:0] < 5'd15);
  wire is_local = is_id || is_status || is_commit || is_stat_clear || is_scalar;
  wire                  read_only = is_id || is_status || op_addr_reg == `ABD_ADDR_EVENT_COUNT ||
                                    op_addr_reg == `ABD_ADDR_ORBIT_COUNT ||
                                    lane_stat_offset < LANE_STAT_WORDS ||
                                    chip_stat_offset < CHIP_STAT_WORDS;

  // FIELD RANGES
  reg scalar_in_range;
  wire [DATA_WIDTH-1:0] wdata = op_wdata_reg;

  always @* begin
    case (scalar_index)
      SCALAR_P: scalar_in_range = wdata[4:0] >= `ABD_P_MIN && wdata[4:0] <= `ABD_P_MAX;
      SCALAR_LATENCY: scalar_in_range = wdata[6:0] >= LATENCY_MIN && wdata[6:0] <= `ABD_LATENCY_MAX;
      SCALAR_OUT_COUNT: scalar_in_range = wdata[7:0] <= `ABD_OUT_SLOTS_MAX;
      SCALAR_ORBIT_LENGTH: scalar_in_range = wdata[11:0] >= `ABD_ORBIT_LENGTH_MIN;
      SCALAR_L1A_LATENCY: scalar_in_range = wdata[9:0] >= 10'd1 && wdata[9:0] <= 10'd1000;
      SCALAR_GEOMETRY:
      scalar_in_range = wdata[6:0] >= 7'd1 && wdata[6:0] <= `ABD_ROWS &&
                        wdata[15:8] >= 8'd1 && wdata[15:8] <= `ABD_PHI_BINS;
      SCALAR_TREE_COUNT: scalar_in_range = wdata[5:0] <= 6'd32;
      default: scalar_in_range = 1'b1;
    endcase
  end

  wire field_in_range = is_scalar ? scalar_in_range :
                        is_layer ? wdata[`ABD_LAYER_R2] <= 5'd18 :
                        is_row ? wdata[`ABD_ROWREG_HALF_WIDTH] <= 3'd6 :
                        is_tree_node ? wdata[19:16] <= 4'd11 : 1'b1;

  // COMMIT STATE
  // A commit refuses writes from its request until the shadow has been refilled after commit_done.
  // The request flag covers the cycles before the scheduler raises commit_pending.
  reg request_reg;
  wire copying = commit_done || cfg_copy;
  wire status_pending = commit_pending || request_reg;
  wire status_busy = commit_busy || copying;
  wire write_blocked = status_pending || status_busy;

  // CUT DETECTION
  wire cut_applied_now = apb_reset && (state_reg != STATE_IDLE) && !cut_noted_reg;
  wire cut_lost_now = (state_reg == STATE_IDLE) && !cut_noted_reg &&
                      (req && cut_window_reg || apb_reset && (apb_busy || busy_recent_reg));
  wire op_cut = op_cut_reg || apb_reset;

  // ACCESS
  wire [CS_WIDTH-1:0] shadow = active_epoch ? cfg_scalars0 : cfg_scalars1;
  reg [CS_WIDTH-1:0] shadow_written;
  reg [DATA_WIDTH-1:0] local_rdata;
  reg refused;
  reg forward;
  reg status_read;
  reg scalar_write;
  reg commit_write;
  reg clear_write;

  always @* begin
    local_rdata = {DATA_WIDTH{1'b0}};
    case (scalar_index)
      SCALAR_P: local_rdata[4:0] = shadow[`ABD_CS_P];
      SCALAR_LATENCY: local_rdata[6:0] = shadow[`ABD_CS_LATENCY];
      SCALAR_OUT_COUNT: local_rdata[7:0] = shadow[`ABD_CS_OUT_COUNT];
      SCALAR_LANE_MASK: local_rdata[15:0] = shadow[`ABD_CS_LANE_MASK];
      SCALAR_ORBIT_LENGTH: local_rdata[11:0] = shadow[`ABD_CS_ORBIT_LENGTH];
      SCALAR_L1A_LATENCY: local_rdata[9:0] = shadow[`ABD_CS_L1A_LATENCY];
      SCALAR_THROTTLE_DEPTH: local_rdata[3:0] = shadow[`ABD_CS_THROTTLE_DEPTH];
      SCALAR_GEOMETRY: begin
        local_rdata[6:0]  = shadow[`ABD_CS_ROWS];
        local_rdata[15:8] = shadow[`ABD_CS_PHI_BINS];
      end
      SCALAR_SEED_THRESHOLD: local_rdata[21:0] = shadow[`ABD_CS_SEED_THRESHOLD];
      SCALAR_OUT_THRESHOLD: local_rdata[28:0] = shadow[`ABD_CS_OUT_THRESHOLD];
      SCALAR_TREE_COUNT: local_rdata[5:0] = shadow[`ABD_CS_TREE_COUNT];
      SCALAR_TIME_MODE: local_rdata[0] = shadow[`ABD_CS_TIME_MODE];
      SCALAR_SPLIT_MODE: local_rdata[0] = shadow[`ABD_CS_SPLIT_MODE];
      default: local_rdata = {DATA_WIDTH{1'b0}};
    endcase
    if (!is_scalar) local_rdata = {DATA_WIDTH{1'b0}};
    if (is_id) local_rdata = `ABD_ID_VALUE;
    if (is_status)
      local_rdata[5:0] = {
        cut_applied_reg, cut_seen_reg, sched_locked, active_epoch, status_busy, status_pending
      };

    shadow_written = shadow;
    case (scalar_index)
      SCALAR_P: shadow_written[`ABD_CS_P] = wdata[4:0];
      SCALAR_LATENCY: shadow_written[`ABD_CS_LATENCY] = wdata[6:0];
      SCALAR_OUT_COUNT: shadow_written[`ABD_CS_OUT_COUNT] = wdata[7:0];
      SCALAR_LANE_MASK: shadow_written[`ABD_CS_LANE_MASK] = wdata[15:0];
      SCALAR_ORBIT_LENGTH: shadow_written[`ABD_CS_ORBIT_LENGTH] = wdata[11:0];
      SCALAR_L1A_LATENCY: shadow_written[`ABD_CS_L1A_LATENCY] = wdata[9:0];
      SCALAR_THROTTLE_DEPTH: shadow_written[`ABD_CS_THROTTLE_DEPTH] = wdata[3:0];
      SCALAR_GEOMETRY: begin
        shadow_written[`ABD_CS_ROWS] = wdata[6:0];
        shadow_written[`ABD_CS_PHI_BINS] = wdata[15:8];
      end
      SCALAR_SEED_THRESHOLD: shadow_written[`ABD_CS_SEED_THRESHOLD] = wdata[21:0];
      SCALAR_OUT_THRESHOLD: shadow_written[`ABD_CS_OUT_THRESHOLD] = wdata[28:0];
      SCALAR_TREE_COUNT: shadow_written[`ABD_CS_TREE_COUNT] = wdata[5:0];
      SCALAR_TIME_MODE: shadow_written[`ABD_CS_TIME_MODE] = wdata[0];
      SCALAR_SPLIT_MODE: shadow_written[`ABD_CS_SPLIT_MODE] = wdata[0];
      default: shadow_written = shadow;
    endcase

    // STAT_CLEAR is the only write allowed while a commit is open
    refused = op_write_reg && (read_only || !field_in_range || write_blocked && !is_stat_clear);
    forward = !is_local && !refused;
    status_read = (state_reg == STATE_DECODE) && !op_write_reg && is_status;
    scalar_write = (state_reg == STATE_DECODE) && op_write_reg && is_scalar && !refused;
    commit_write = (state_reg == STATE_DECODE) && op_write_reg && is_commit && !refused && wdata[0];
    clear_write = (state_reg == STATE_DECODE) && op_write_reg && is_stat_clear && wdata[0];
  end

  // SEQUENCE
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: if (accept) state_next = STATE_DECODE;
      STATE_DECODE: state_next = forward ? STATE_ISSUE : STATE_RESPOND;
      STATE_ISSUE: state_next = STATE_ANSWER;
      STATE_ANSWER: state_next = STATE_RESPOND;
      STATE_RESPOND: if (op_cut || req_low_reg && !req) state_next = STATE_IDLE;
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= STATE_IDLE;
      m_ack           <= 1'b0;
      echo_seen_reg   <= 1'b0;
      busy_recent_reg <= 1'b0;
      armed_reg       <= 1'b0;
      cut_window_reg  <= 1'b0;
      cut_noted_reg   <= 1'b0;
      op_cut_reg      <= 1'b0;
      req_low_reg     <= 1'b0;
      cut_seen_reg    <= 1'b0;
      cut_applied_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      req_low_reg <= !req;

      // A cut access is completed but never acknowledged, because its requester is gone
      if (state_next == STATE_RESPOND && state_reg != STATE_RESPOND) m_ack <= !op_cut;
      else if (state_next == STATE_IDLE) m_ack <= 1'b0;

      if (state_next == STATE_IDLE) op_cut_reg <= 1'b0;
      else if (apb_reset) op_cut_reg <= 1'b1;

      if (reset_echo) echo_seen_reg <= 1'b1;

      // The transfer flag falls with the APB reset and may arrive a cycle before the reset itself
      busy_recent_reg <= apb_busy;

      if (apb_reset || reset_echo) armed_reg <= 1'b0;
      else if (state_reg == STATE_IDLE && !req && echo_seen_reg) armed_reg <= 1'b1;

      if (apb_reset) cut_window_reg <= 1'b1;
      else if (state_reg == STATE_IDLE && !req) cut_window_reg <= 1'b0;

      if (cut_applied_now || cut_lost_now) cut_noted_reg <= 1'b1;
      else if (!apb_reset && state_reg == STATE_IDLE && !req) cut_noted_reg <= 1'b0;

      if (cut_applied_now || cut_lost_now) begin
        cut_seen_reg    <= 1'b1;
        cut_applied_reg <= cut_applied_now;
      end else if (status_read) begin
        cut_seen_reg    <= 1'b0;
        cut_applied_reg <= 1'b0;
      end
    end
  end

  // Results have no reset, so a core reset cannot change them under a pending acknowledge
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE && !forward) begin
      m_rdata <= op_write_reg ? {DATA_WIDTH{1'b0}} : local_rdata;
      m_error <= refused;
    end else if (state_reg == STATE_ANSWER) begin
      m_rdata <= op_write_reg ? {DATA_WIDTH{1'b0}} : cfg_rdata;
      m_error <= !cfg_hit;
    end
  end

  // CONFIGURATION PORT
  always @(posedge clk) begin
    if (rst) begin
      cfg_valid  <= 1'b0;
      cfg_copy   <= 1'b0;
      stat_clear <= 1'b0;
      commit_req <= 1'b0;
      cfg_bank   <= 1'b1;
    end else begin
      cfg_valid  <= state_reg == STATE_DECODE && forward;
      cfg_copy   <= commit_done;
      stat_clear <= clear_write;
      commit_req <= commit_write;
      cfg_bank   <= !active_epoch;
    end
  end

  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      cfg_write <= op_write_reg;
      cfg_addr  <= op_addr_reg;
    end
  end

  // UNIT COPIES
  // Every unit gets its own copy of the port fields that it reads, because the port reaches kept
  // modules in every unit and one driver cannot be buffered across them before placement. The
  // copies load from the same next state as the registers above, so Yosys would merge them if
  // their always blocks were not marked keep.
  (* keep *) reg [UNITS-1:0] unit_cfg_valid_reg;
  (* keep *) reg [UNITS-1:0] unit_cfg_write_reg;
  (* keep *) reg [UNITS*ADDR_WIDTH-1:0] unit_cfg_addr_reg;
  (* keep *) reg [WDATA_COPY_WIDTH-1:0] unit_cfg_wdata_reg;
  (* keep *) reg [BANK_UNITS-1:0] unit_cfg_bank_reg;
  (* keep *) reg [BANK_UNITS-1:0] unit_cfg_copy_reg;
  (* keep *) reg [CLEAR_UNITS-1:0] unit_stat_clear_reg;

  genvar unit;

  // One always block per unit, because Yosys's wreduce drops the replicated bits of a single
  // register loaded from one bit as if they were a sign extension, whatever their keep
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      (* keep *)
      always @(posedge clk) begin
        if (rst) unit_cfg_valid_reg[unit] <= 1'b0;
        else unit_cfg_valid_reg[unit] <= state_reg == STATE_DECODE && forward;
      end

      (* keep *)
      always @(posedge clk) begin
        if (state_reg == STATE_DECODE) begin
          unit_cfg_write_reg[unit] <= op_write_reg;
          unit_cfg_addr_reg[unit*ADDR_WIDTH+:ADDR_WIDTH] <= op_addr_reg;
        end
      end
    end

    for (unit = 0; unit < BANK_UNITS; unit = unit + 1) begin : g_bank_unit
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          unit_cfg_copy_reg[unit] <= 1'b0;
          unit_cfg_bank_reg[unit] <= 1'b1;
        end else begin
          unit_cfg_copy_reg[unit] <= commit_done;
          unit_cfg_bank_reg[unit] <= !active_epoch;
        end
      end
    end

    for (unit = 0; unit < CLEAR_UNITS; unit = unit + 1) begin : g_clear_unit
      (* keep *)
      always @(posedge clk) begin
        if (rst) unit_stat_clear_reg[unit] <= 1'b0;
        else unit_stat_clear_reg[unit] <= clear_write;
      end
    end
  endgenerate

  // Written data fields of the units with tables
  (* keep *)
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      unit_cfg_wdata_reg[`ABD_CFG_WDATA_COPY_UNP] <= op_wdata_reg[`ABD_CFG_WDATA_UNP];
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      unit_cfg_wdata_reg[`ABD_CFG_WDATA_COPY_HST] <= op_wdata_reg[`ABD_CFG_WDATA_HST];
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      unit_cfg_wdata_reg[`ABD_CFG_WDATA_COPY_CLU] <= op_wdata_reg[`ABD_CFG_WDATA_CLU];
    end
  end

  (* keep *)
  always @(posedge clk) begin
    if (state_reg == STATE_DECODE) begin
      unit_cfg_wdata_reg[`ABD_CFG_WDATA_COPY_BDT] <= op_wdata_reg[`ABD_CFG_WDATA_BDT];
    end
  end

  assign unit_cfg_valid  = unit_cfg_valid_reg;
  assign unit_cfg_write  = unit_cfg_write_reg;
  assign unit_cfg_addr   = unit_cfg_addr_reg;
  assign unit_cfg_wdata  = unit_cfg_wdata_reg;
  assign unit_cfg_bank   = unit_cfg_bank_reg;
  assign unit_cfg_copy   = unit_cfg_copy_reg;
  assign unit_stat_clear = unit_stat_clear_reg;

  always @(posedge clk) begin
    if (rst) request_reg <= 1'b0;
    else if (commit_req) request_reg <= 1'b1;
    else if (commit_pending || commit_busy || commit_done) request_reg <= 1'b0;
  end

  // SCALAR BANKS
  // The copy after a commit refills the shadow from the bank now active.
  wire [CS_WIDTH-1:0] scalars_reset;

  assign scalars_reset[`ABD_CS_P] = 5'd6;
  assign scalars_reset[`ABD_CS_LATENCY] = 7'd126;
  assign scalars_reset[`ABD_CS_OUT_COUNT] = 8'd16;
  assign scalars_reset[`ABD_CS_LANE_MASK] = 16'hFFFF;
  assign scalars_reset[`ABD_CS_ORBIT_LENGTH] = `ABD_ORBIT_LENGTH_DEFAULT;
  assign scalars_reset[`ABD_CS_L1A_LATENCY] = 10'd500;
  assign scalars_reset[`ABD_CS_THROTTLE_DEPTH] = 4'd2;
  assign scalars_reset[`ABD_CS_ROWS] = 7'd64;
  assign scalars_reset[`ABD_CS_PHI_BINS] = 8'd192;
  assign scalars_reset[`ABD_CS_SEED_THRESHOLD] = 22'd64;
  assign scalars_reset[`ABD_CS_OUT_THRESHOLD] = 29'd0;
  assign scalars_reset[`ABD_CS_TREE_COUNT] = 6'd0;
  assign scalars_reset[`ABD_CS_TIME_MODE] = 1'b0;
  assign scalars_reset[`ABD_CS_SPLIT_MODE] = 1'b0;

  always @(posedge clk) begin
    if (rst) begin
      cfg_scalars0 <= scalars_reset;
      cfg_scalars1 <= scalars_reset;
    end else if (cfg_copy) begin
      if (cfg_bank) cfg_scalars1 <= cfg_scalars0;
      else cfg_scalars0 <= cfg_scalars1;
    end else if (scalar_write) begin
      if (active_epoch) cfg_scalars0 <= shadow_written;
      else cfg_scalars1 <= shadow_written;
    end
  end

endmodule
