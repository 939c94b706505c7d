`include "abd_ctp_defs.vh"

module handshake_harness (
    input        pclk_tick,
    input        rst_pick,
    input        presetn_pick,
    input        start,
    input        write_pick,
    input [ 2:0] addr_pick,
    input [31:0] wdata_pick,
    input [31:0] cfg_rdata,
    input        cfg_hit,
    input        commit_pending,
    input        commit_busy,
    input        commit_done,
    input        active_epoch,
    input        sched_locked
);

  // The core clock toggles on every solver step. Each phase of pclk lasts three to six steps,
  // so an APB cycle spans three to six core cycles (3.6 in the chip testbench).
  localparam PCLK_PHASE_MIN = 3;
  localparam PCLK_PHASE_MAX = 6;
  localparam STARTUP_STEPS = 36;
  localparam RST_CYCLES_MIN = 8;
  localparam READY_BOUND = 16;

  // CLOCKS
  reg       clk = 1'b0;
  reg       pclk = 1'b0;
  reg [2:0] pclk_steps = 3'd0;
  reg [5:0] startup_steps = 6'd0;

  always @($global_clock) begin
    clk <= !clk;
    if (pclk_steps >= PCLK_PHASE_MIN - 1 && (pclk_tick || pclk_steps == PCLK_PHASE_MAX - 1)) begin
      pclk       <= !pclk;
      pclk_steps <= 3'd0;
    end else begin
      pclk_steps <= pclk_steps + 3'd1;
    end
    if (startup_steps != STARTUP_STEPS) startup_steps <= startup_steps + 6'd1;
  end

  wire startup = startup_steps != STARTUP_STEPS;

  // RESETS
  // Both resets are held through the startup, so that the synchronizers without reset fill.
  // A later core reset lasts long enough for the APB side to see it.
  reg rst = 1'b1;
  reg presetn = 1'b0;
  reg [3:0] rst_cycles = 4'd0;

  always @(posedge clk) begin
    if (startup) rst <= 1'b1;
    else if (rst && rst_cycles < RST_CYCLES_MIN) rst <= 1'b1;
    else rst <= rst_pick;
    if (!rst) rst_cycles <= 4'd0;
    else if (rst_cycles != 4'd15) rst_cycles <= rst_cycles + 4'd1;
  end

  always @(posedge pclk) begin
    if (startup) presetn <= 1'b0;
    else presetn <= presetn_pick;
  end

  // APB MASTER
  reg         psel = 1'b0;
  reg         penable = 1'b0;
  reg         pwrite = 1'b0;
  reg  [15:0] paddr = 16'd0;
  reg  [31:0] pwdata = 32'd0;
  reg  [15:0] pick_addr;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;

  always @* begin
    case (addr_pick)
      3'd0: pick_addr = 16'h0000;  // ID
      3'd1: pick_addr = 16'h0004;  // STATUS
      3'd2: pick_addr = 16'h0008;  // COMMIT
      3'd3: pick_addr = 16'h000C;  // STAT_CLEAR
      3'd4: pick_addr = 16'h0014;  // ORBIT_COUNT, forwarded
      3'd5: pick_addr = 16'h0100;  // scalar P
      3'd6: pick_addr = 16'h2000;  // tree node, forwarded
      default: pick_addr = 16'h0800;  // lane statistic, read-only
    endcase
  end

  always @(posedge pclk) begin
    if (!presetn) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end else if (psel && !penable) begin
      penable <= 1'b1;
    end else if (!psel || pready) begin
      psel    <= start;
      penable <= 1'b0;
      if (start) begin
        pwrite <= write_pick;
        paddr  <= pick_addr;
        pwdata <= wdata_pick;
      end
    end
  end

  // DESIGN
  wire                            core_reset_seen;
  wire                            busy;
  wire                            req;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] req_addr;
  wire [`ABD_CFG_DATA_WIDTH-1:0] req_wdata;
  wire                            req_write;
  wire                            ack;
  wire [`ABD_CFG_DATA_WIDTH-1:0] ack_rdata;
  wire                            ack_error;
  wire                            cfg_valid;
  wire                            cfg_write;
  wire [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  wire                            stat_clear;
  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars0;
  wire [      `ABD_CS_WIDTH-1:0] cfg_scalars1;
  wire                            commit_req;

  abd_rdo_apb u_apb (
      .pclk             (pclk),
      .presetn          (presetn),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_prdata     (prdata),
      .s_apb_pready     (pready),
      .s_apb_pslverr    (pslverr),
      .rst              (rst),
      .m_core_reset_seen(core_reset_seen),
      .m_busy           (busy),
      .m_req            (req),
      .m_addr           (req_addr),
      .m_wdata          (req_wdata),
      .m_write          (req_write),
      .s_ack            (ack),
      .s_rdata          (ack_rdata),
      .s_error          (ack_error)
  );

  abd_rdo_regs u_regs (
      .clk              (clk),
      .rst              (rst),
      .presetn          (presetn),
      .s_core_reset_seen(core_reset_seen),
      .s_busy           (busy),
      .s_req            (req),
      .s_addr           (req_addr),
      .s_wdata          (req_wdata),
      .s_write          (req_write),
      .m_ack            (ack),
      .m_rdata          (ack_rdata),
      .m_error          (ack_error),
      .cfg_valid        (cfg_valid),
      .cfg_write        (cfg_write),
      .cfg_addr         (cfg_addr),
      .stat_clear       (stat_clear),
      .cfg_rdata        (cfg_rdata),
      .cfg_hit          (cfg_hit),
      .cfg_scalars0     (cfg_scalars0),
      .cfg_scalars1     (cfg_scalars1),
      .commit_req       (commit_req),
      .commit_pending   (commit_pending),
      .commit_busy      (commit_busy),
      .commit_done      (commit_done),
      .active_epoch     (active_epoch),
      .sched_locked     (sched_locked)
  );

  // PREADY BOUND
  // APB cycles of the current access phase without PREADY
  reg [5:0] waited = 6'd0;

  always @(posedge pclk) begin
    if (!presetn || !(psel && penable) || pready) waited <= 6'd0;
    else if (waited != 6'd63) waited <= waited + 6'd1;
  end

  always @* begin
    if (!startup) assert (waited < READY_BOUND);
  end

  // COVERS
  reg [1:0] completed = 2'd0;

  always @(posedge pclk) begin
    if (psel && penable && pready && !pslverr && completed != 2'd3) completed <= completed + 2'd1;
  end

  always @* begin
    cover (completed == 2'd2);
    cover (psel && penable && pready && pslverr && rst);
  end

endmodule
