`include "abd_ctp_defs.vh"

module handshake_harness #(
    parameter PCLK_RATIO = 0
) (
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

  // The core clock toggles on every solver step. With PCLK_RATIO at 0, each phase of pclk lasts one
  // to PCLK_PHASE_MAX steps, so pclk runs anywhere from clk down to clk/32 and may drift. Otherwise
  // pclk is clk/PCLK_RATIO, from any starting phase.
  localparam PCLK_PHASE_MAX = 32;

  // PREADY within READY_PCLK pclk periods plus READY_CLK clk periods of the end of the setup phase
  localparam READY_PCLK = 5;
  localparam READY_CLK = 10;
  localparam READY_WAIT_MAX = PCLK_RATIO == 0 ? READY_PCLK + READY_CLK :
                              READY_PCLK + READY_CLK / PCLK_RATIO;

  // CLOCKS
  reg       clk = 1'b0;
  reg       pclk = 1'b0;
  reg [4:0] pclk_steps = 5'd0;
  reg       first_phase = 1'b1;
  wire      pclk_toggle;

  generate
    if (PCLK_RATIO == 0) begin : g_drifting
      assign pclk_toggle = pclk_tick || pclk_steps == PCLK_PHASE_MAX - 1;
    end else begin : g_fixed
      assign pclk_toggle = pclk_steps == PCLK_RATIO - 1 || first_phase && pclk_tick;
    end
  endgenerate

  wire clk_rise = !clk;
  wire pclk_rise = pclk_toggle && !pclk;

  always @($global_clock) begin
    clk <= !clk;
    if (pclk_toggle) begin
      pclk        <= !pclk;
      pclk_steps  <= 5'd0;
      first_phase <= 1'b0;
    end else begin
      pclk_steps <= pclk_steps + 5'd1;
    end
  end

  // Startup ends once both reset synchronizers without a reset of their own have filled
  reg [1:0] startup_pclk = 2'd0;
  reg [2:0] startup_clk = 3'd0;

  always @($global_clock) begin
    if (pclk_rise && startup_pclk != 2'd3) startup_pclk <= startup_pclk + 2'd1;
    if (clk_rise && startup_clk != 3'd7) startup_clk <= startup_clk + 3'd1;
  end

  wire startup = startup_pclk != 2'd3 || startup_clk != 3'd7;

  // RESETS
  // Both resets are held through the startup. Later, a core reset covers at least two pclk rising
  // edges and an APB reset at least eight clk rising edges, as the shortest allowed resets do.
  localparam APB_RESET_CLK = 8;

  reg rst = 1'b1;
  reg presetn = 1'b0;
  reg [1:0] rst_pclk = 2'd0;
  reg [3:0] presetn_clk = 4'd0;

  always @($global_clock) begin
    if (!rst) rst_pclk <= 2'd0;
    else if (pclk_rise && rst_pclk != 2'd2) rst_pclk <= rst_pclk + 2'd1;
    if (presetn) presetn_clk <= 4'd0;
    else if (clk_rise && presetn_clk != APB_RESET_CLK) presetn_clk <= presetn_clk + 4'd1;
  end

  always @(posedge clk) begin
    if (startup) rst <= 1'b1;
    else if (rst && rst_pclk != 2'd2) rst <= 1'b1;
    else rst <= rst_pick;
  end

  always @(posedge pclk) begin
    if (startup) presetn <= 1'b0;
    else if (!presetn && presetn_clk != APB_RESET_CLK) presetn <= 1'b0;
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
    if (!startup) assert (waited <= READY_WAIT_MAX);
  end

  // HANDSHAKE STEPS
  // With a drifting pclk, each step is bounded in rising edges of the clock that takes it, which
  // gives the bound in time for any ratio: the core drops the acknowledge, the APB side raises a
  // waiting request, the core acknowledges it, and the APB side raises PREADY. A request that has
  // met a reset of either domain is not counted, because it ends with PSLVERR or is cut.
  localparam ACK_DROP_CLK = 4;
  localparam REQUEST_PCLK = 3;
  localparam ACK_RAISE_CLK = 6;
  localparam READY_AFTER_ACK_PCLK = 3;

  // In the access phase, the APB side waits for an idle acknowledge while the request is low and
  // for the acknowledge while it is high
  wire access_open = psel && penable && !pready;
  wire waiting_idle = access_open && !req;
  wire waiting_ack = access_open && req;

  generate
    if (PCLK_RATIO == 0) begin : g_steps
      reg [2:0] req_low_clk = 3'd0;
      reg [2:0] req_high_clk = 3'd0;
      reg       req_spoiled = 1'b0;
      reg [1:0] ack_low_pclk = 2'd0;
      reg [1:0] ack_high_pclk = 2'd0;
      reg [1:0] presetn_pclk = 2'd0;

      always @($global_clock) begin
        if (req) req_low_clk <= 3'd0;
        else if (clk_rise && req_low_clk != ACK_DROP_CLK) req_low_clk <= req_low_clk + 3'd1;

        if (!req) req_spoiled <= 1'b0;
        else if (rst || !presetn) req_spoiled <= 1'b1;

        if (!req || rst || !presetn || req_spoiled) req_high_clk <= 3'd0;
        else if (clk_rise && req_high_clk != ACK_RAISE_CLK) req_high_clk <= req_high_clk + 3'd1;

        if (ack) ack_low_pclk <= 2'd0;
        else if (pclk_rise && ack_low_pclk != REQUEST_PCLK) ack_low_pclk <= ack_low_pclk + 2'd1;

        if (!ack) ack_high_pclk <= 2'd0;
        else if (pclk_rise && ack_high_pclk != READY_AFTER_ACK_PCLK)
          ack_high_pclk <= ack_high_pclk + 2'd1;

        if (!presetn) presetn_pclk <= 2'd0;
        else if (pclk_rise && presetn_pclk != REQUEST_PCLK) presetn_pclk <= presetn_pclk + 2'd1;
      end

      always @* begin
        if (!startup) begin
          if (req_low_clk == ACK_DROP_CLK) assert (!ack);
          if (ack_low_pclk == REQUEST_PCLK && presetn_pclk == REQUEST_PCLK) assert (!waiting_idle);
          if (req_high_clk == ACK_RAISE_CLK) assert (ack);
          if (ack_high_pclk == READY_AFTER_ACK_PCLK) assert (!waiting_ack);
        end
      end
    end
  endgenerate

  // COVERS
  reg [1:0] completed = 2'd0;

  always @(posedge pclk) begin
    if (psel && penable && pready && !pslverr && completed != 2'd3) completed <= completed + 2'd1;
  end

  always @* begin
    cover (completed == 2'd2);
    cover (!startup && waited == READY_WAIT_MAX);
    cover (psel && penable && pready && pslverr && rst);
  end

endmodule
