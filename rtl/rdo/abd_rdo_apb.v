// APB slave on pclk, passing each access to the core through a four-phase request and acknowledge.
`include "abd_ctp_defs.vh"

module abd_rdo_apb (
    input                                pclk,
    input                                presetn,
    input                                s_apb_psel,
    input                                s_apb_penable,
    input                                s_apb_pwrite,
    input      [                   15:0] s_apb_paddr,
    input      [                   31:0] s_apb_pwdata,
    output reg [                   31:0] s_apb_prdata,
    output reg                           s_apb_pready,
    output reg                           s_apb_pslverr,
    input                                rst,
    output                               m_core_reset_seen,
    output reg                           m_busy,
    output reg                           m_req,
    output reg [`ABD_CFG_ADDR_WIDTH-1:0] m_addr,
    output reg [`ABD_CFG_DATA_WIDTH-1:0] m_wdata,
    output reg                           m_write,
    input                                s_ack,
    input      [`ABD_CFG_DATA_WIDTH-1:0] s_rdata,
    input                                s_error
);

  localparam [1:0] STATE_IDLE = 2'd0;  // no access, or the access cycle of a completed one
  localparam [1:0] STATE_WAIT_IDLE = 2'd1;  // access held until the acknowledge is idle
  localparam [1:0] STATE_WAIT_ACK = 2'd2;  // request raised
  localparam [1:0] STATE_DONE = 2'd3;  // PREADY high, request dropped with the transfer
  localparam [1:0] SETTLED = 2'd2;

  wire apb_reset = !presetn;

  // SYNCHRONIZERS
  wire core_reset;
  wire ack;

  abd_reset_sync u_core_reset_sync (
      .clk  (pclk),
      .s_rst(rst),
      .m_rst(core_reset)
  );

  // The core takes requests only after it has seen this view of its reset rise and fall
  assign m_core_reset_seen = core_reset;

  abd_sync_bits #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk   (pclk),
      .rst   (apb_reset),
      .s_bits(s_ack),
      .m_bits(ack)
  );

  // After an APB reset the acknowledge synchronizer reads zero until it has refilled, so the
  // acknowledge counts as idle only once two cycles have passed.
  reg [1:0] settle_reg;

  always @(posedge pclk) begin
    if (apb_reset) settle_reg <= 2'd0;
    else if (settle_reg != SETTLED) settle_reg <= settle_reg + 2'd1;
  end

  wire        ack_idle = (settle_reg == SETTLED) && !ack;

  // ACCESS CONTROL
  reg  [ 1:0] state_reg;
  reg  [ 1:0] state_next;
  reg         req_next;
  reg         pready_next;
  reg         pslverr_next;
  reg  [31:0] prdata_next;
  wire        setup = s_apb_psel && !s_apb_penable;

  always @* begin
    state_next   = state_reg;
    req_next     = m_req;
    pready_next  = 1'b0;
    pslverr_next = 1'b0;
    prdata_next  = 32'd0;

    case (state_reg)
      STATE_IDLE: begin
        if (setup) begin
          if (core_reset) begin
            pready_next  = 1'b1;
            pslverr_next = 1'b1;
          end else if (ack_idle) begin
            req_next   = 1'b1;
            state_next = STATE_WAIT_ACK;
          end else begin
            state_next = STATE_WAIT_IDLE;
          end
        end
      end
      STATE_WAIT_IDLE: begin
        if (core_reset) begin
          pready_next  = 1'b1;
          pslverr_next = 1'b1;
          state_next   = STATE_IDLE;
        end else if (ack_idle) begin
          req_next   = 1'b1;
          state_next = STATE_WAIT_ACK;
        end
      end
      STATE_WAIT_ACK: begin
        if (core_reset) begin
          req_next     = 1'b0;
          pready_next  = 1'b1;
          pslverr_next = 1'b1;
          state_next   = STATE_IDLE;
        end else if (ack) begin
          pready_next  = 1'b1;
          pslverr_next = s_error;
          prdata_next  = s_rdata;
          state_next   = STATE_DONE;
        end
      end
      // The request stays high until the transfer completes, so that an APB reset in the last
      // cycle still reaches the core as a cut
      STATE_DONE: begin
        req_next   = 1'b0;
        state_next = STATE_IDLE;
      end
    endcase
  end

  always @(posedge pclk) begin
    if (apb_reset) begin
      state_reg     <= STATE_IDLE;
      m_busy        <= 1'b0;
      m_req         <= 1'b0;
      s_apb_pready  <= 1'b0;
      s_apb_pslverr <= 1'b0;
      s_apb_prdata  <= 32'd0;
    end else begin
      state_reg     <= state_next;
      m_busy        <= state_next != STATE_IDLE;
      m_req         <= req_next;
      s_apb_pready  <= pready_next;
      s_apb_pslverr <= pslverr_next;
      s_apb_prdata  <= prdata_next;
    end
  end

  // Held for the core while the request is high, loaded only in the setup phase of a new access
  always @(posedge pclk) begin
    if (state_reg == STATE_IDLE && setup) begin
      m_addr  <= s_apb_paddr[15:2];
      m_wdata <= s_apb_pwdata;
      m_write <= s_apb_pwrite;
    end
  end

endmodule
