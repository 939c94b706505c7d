`include "abd_ctp_defs.vh"

module abd_rdo_checker (
    input logic pclk,
    input logic presetn,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [15:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic core_reset,
    input logic m_req,
    input logic [`ABD_CFG_ADDR_WIDTH-1:0] m_addr,
    input logic [31:0] m_wdata,
    input logic m_write,
    input logic ack,
    input logic ack_idle,
    input logic clk,
    input logic rst,
    input logic apb_reset,
    input logic req,
    input logic m_ack,
    input logic [31:0] m_rdata,
    input logic m_error,
    input logic cfg_valid,
    input logic cfg_write,
    input logic cfg_bank,
    input logic cfg_copy,
    input logic stat_clear,
    input logic commit_req,
    input logic active_epoch,
    input logic m_throttle,
    input logic m_rdo_valid
);

  // APB protocol seen from the slave
  setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  access_held :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(s_apb_paddr) && $stable(s_apb_pwrite) &&
      $stable(s_apb_pwdata));
  ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_pready |-> s_apb_psel && s_apb_penable);
  error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) s_apb_pslverr |-> s_apb_pready);
  ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) s_apb_pready |=> !s_apb_pready);
  error_at_once :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && !s_apb_penable && core_reset |=> s_apb_pready && s_apb_pslverr);
  error_in_core_reset :
  assert property (@(posedge pclk) disable iff (!presetn)
      s_apb_pready && $past(core_reset) |-> s_apb_pslverr);

  // Four-phase request: raised only on an idle acknowledge, dropped only on the acknowledge or a
  // core reset, with the access fields held while it is high
  request_on_idle :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(m_req) |-> $past(ack_idle) && $past(presetn));
  request_drop :
  assert property (@(posedge pclk) disable iff (!presetn)
      $fell(m_req) |-> $past(ack) || $past(core_reset) || $past(!presetn));
  request_fields :
  assert property (@(posedge pclk) disable iff (!presetn)
      m_req && $past(m_req) |-> $stable(m_addr) && $stable(m_wdata) && $stable(m_write));
  request_until_done :
  assert property (@(posedge pclk) disable iff (!presetn)
      m_req |-> s_apb_psel && s_apb_penable);

  // Acknowledge: raised for a live request only, dropped after the request has been seen low
  ack_rise :
  assert property (@(posedge clk) disable iff (rst) $rose(m_ack) |-> !$past(apb_reset));
  ack_fall :
  assert property (@(posedge clk) disable iff (rst)
      $fell(m_ack) |-> $past(!req) && $past(!req, 2) || $past(apb_reset));
  ack_data_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_ack && $past(m_ack) |-> $stable(m_rdata) && $stable(m_error));

  // Nothing leaves the register file while the core is in reset
  quiet_in_reset :
  assert property (@(posedge clk)
      rst |=> !cfg_valid && !cfg_copy && !stat_clear && !commit_req && !m_ack);

  // Configuration port: one request at a time, and writes and copies go to the shadow bank
  copy_alone :
  assert property (@(posedge clk) disable iff (rst) !(cfg_valid && cfg_copy));
  valid_pulse :
  assert property (@(posedge clk) disable iff (rst) cfg_valid |=> !cfg_valid);
  write_to_shadow :
  assert property (@(posedge clk) disable iff (rst)
      cfg_valid && cfg_write |-> cfg_bank == !active_epoch);
  // Readout held idle, throttle raised through a core reset
  readout_idle :
  assert property (@(posedge clk) !m_rdo_valid);
  throttle_in_reset :
  assert property (@(posedge clk) rst |=> m_throttle);
  throttle_after_reset :
  assert property (@(posedge clk) !rst |=> !m_throttle);

  copy_to_shadow :
  assert property (@(posedge clk) disable iff (rst) cfg_copy |-> cfg_bank == !active_epoch);

endmodule

bind abd_rdo abd_rdo_checker u_checker (
    .pclk(pclk),
    .presetn(presetn),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .core_reset(u_apb.core_reset),
    .m_req(u_apb.m_req),
    .m_addr(u_apb.m_addr),
    .m_wdata(u_apb.m_wdata),
    .m_write(u_apb.m_write),
    .ack(u_apb.ack),
    .ack_idle(u_apb.ack_idle),
    .clk(clk),
    .rst(rst),
    .apb_reset(u_regs.apb_reset),
    .req(u_regs.req),
    .m_ack(u_regs.m_ack),
    .m_rdata(u_regs.m_rdata),
    .m_error(u_regs.m_error),
    .cfg_valid(cfg_valid),
    .cfg_write(cfg_write),
    .cfg_bank(cfg_bank),
    .cfg_copy(cfg_copy),
    .stat_clear(stat_clear),
    .commit_req(commit_req),
    .active_epoch(active_epoch),
    .m_throttle(m_throttle),
    .m_rdo_valid(m_rdo_valid)
);
