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
    input logic phase0,
    input logic s_l1a_valid,
    input logic [3:0] step,
    input logic counting,
    input logic push,
    input logic refused,
    input logic [`ABD_RD_WIDTH-1:0] record,
    input logic rec_valid,
    input logic [`ABD_RD_WIDTH-1:0] rec_record,
    input logic rec_take,
    input logic copy_start,
    input logic sent_word,
    input logic [13:0] occupancy,
    input logic [4:0] queued,
    input logic [13:0] backlog,
    input logic [4:0] write_pointer,
    input logic [4:0] read_pointer,
    input logic frame_overflow,
    input logic tower_overflow
);

  localparam int DERAND_WORDS = `ABD_RDO_DERAND_WORDS;
  localparam int PACKET_MAX = `ABD_RDO_PACKET_MAX;
  localparam int QUEUE_DEPTH = `ABD_RDO_QUEUE_DEPTH;
  localparam int BACKLOG_MAX = `ABD_RDO_QUEUE_DEPTH * `ABD_RDO_COPY_MAX;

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
  enable_with_select :
  assert property (@(posedge pclk) disable iff (!presetn) s_apb_penable |-> s_apb_psel);

  // PREADY BOUND
  // Access cycles without PREADY, the same count as the handshake proof, which holds for an APB
  // cycle of three or more core cycles
  localparam int READY_BOUND = 16;
  logic [4:0] ready_wait;

  always @(posedge pclk) begin
    if (!presetn || !(s_apb_psel && s_apb_penable) || s_apb_pready) ready_wait <= '0;
    else if (ready_wait != '1) ready_wait <= ready_wait + 1'b1;
  end

  ready_within_bound :
  assert property (@(posedge pclk) disable iff (!presetn) int'(ready_wait) < READY_BOUND);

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
  // Throttle raised through a core reset, and moved only on the last cycle of a crossing
  throttle_in_reset :
  assert property (@(posedge clk) rst |=> m_throttle);
  throttle_on_phase0 :
  assert property (@(posedge clk) disable iff (rst)
      $changed(m_throttle) && !$past(rst) |-> $past(step) == 4'd8);

  // L1A SLOTS
  phase0_step :
  assert property (@(posedge clk) disable iff (rst) phase0 && counting |-> step == 4'd2);
  l1a_step :
  assert property (@(posedge clk) disable iff (rst) s_l1a_valid && counting |-> step == 4'd2);
  l1a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) s_l1a_valid |-> ##3 push ^ refused);
  outcome_needs_l1a :
  assert property (@(posedge clk) disable iff (rst) push || refused |-> $past(s_l1a_valid, 3));

  // RECORD ORDER
  // Every record pushed leaves the queue exactly once and in order, and nothing else does
  logic [`ABD_RD_WIDTH-1:0] expected[$];

  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (rec_take && rec_valid) begin
        record_known :
        assert (expected.size() != 0);
        if (expected.size() != 0) begin
          record_in_order :
          assert (rec_record == expected[0]);
          void'(expected.pop_front());
        end
      end
      if (push) expected.push_back(record);
    end
  end

  take_only_valid :
  assert property (@(posedge clk) disable iff (rst) rec_take |-> rec_valid);
  take_on_schedule :
  assert property (@(posedge clk) disable iff (rst) rec_take |-> copy_start);
  queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
      5'(write_pointer - read_pointer) <= 5'(QUEUE_DEPTH));

  // BUFFER STATE BOUNDS
  occupancy_bound :
  assert property (@(posedge clk) disable iff (rst) int'(occupancy) <= DERAND_WORDS);
  occupancy_no_underflow :
  assert property (@(posedge clk) disable iff (rst) sent_word |-> occupancy != 14'd0 || push);
  queue_bound :
  assert property (@(posedge clk) disable iff (rst) int'(queued) <= QUEUE_DEPTH);
  backlog_bound :
  assert property (@(posedge clk) disable iff (rst) int'(backlog) <= BACKLOG_MAX);

  // A crossing with throttle low always has room for one more maximum packet and queue entry
  throttle_before_full :
  assert property (@(posedge clk) disable iff (rst)
      step == 4'd5 && !m_throttle |-> DERAND_WORDS - int'(occupancy) >= PACKET_MAX &&
      int'(queued) < QUEUE_DEPTH);

  // RINGS
  // A write that meets a read on its bank waits in the ring's queue, which must never overflow
  ring_queue_frame :
  assert property (@(posedge clk) disable iff (rst) !frame_overflow);
  ring_queue_tower :
  assert property (@(posedge clk) disable iff (rst) !tower_overflow);

  copy_to_shadow :
  assert property (@(posedge clk) disable iff (rst) cfg_copy |-> cfg_bank == !active_epoch);

  // COVER POINTS
  // L1A outcomes
  cover_queue_full :
  cover property (@(posedge clk) disable iff (rst) int'(queued) == QUEUE_DEPTH);

  cover_refused :
  cover property (@(posedge clk) disable iff (rst) refused);

  cover_lost_flag :
  cover property (@(posedge clk) disable iff (rst) push && record[`ABD_RH_LOST]);

  cover_short_overflow :
  cover property (@(posedge clk) disable iff (rst) push && record[`ABD_RH_OVERFLOW]);

  cover_not_held :
  cover property (@(posedge clk) disable iff (rst) push && record[`ABD_RH_NOT_HELD]);

  cover_full_dense :
  cover property (@(posedge clk) disable iff (rst)
      push && record[`ABD_RH_FULL] && !record[`ABD_RH_SPARSE]);

  cover_full_sparse :
  cover property (@(posedge clk) disable iff (rst)
      push && record[`ABD_RH_FULL] && record[`ABD_RH_SPARSE]);

  // Throttle and buffer state
  cover_throttle_rise :
  cover property (@(posedge clk) disable iff (rst) $rose(m_throttle) && !$past(rst));

  cover_l1a_throttled :
  cover property (@(posedge clk) disable iff (rst) s_l1a_valid && m_throttle);

  cover_derand_nearly_full :
  cover property (@(posedge clk) disable iff (rst) DERAND_WORDS - int'(occupancy) < PACKET_MAX);

  cover_copy_backlog :
  cover property (@(posedge clk) disable iff (rst) int'(backlog) > `ABD_RDO_COPY_MAX);

  // APB accesses and resets
  cover_apb_in_core_reset :
  cover property (@(posedge pclk) disable iff (!presetn)
      s_apb_psel && !s_apb_penable && core_reset);

  cover_apb_cut :
  cover property (@(posedge pclk) s_apb_psel && s_apb_penable && !s_apb_pready ##1 !presetn);

  cover_access_after_apb_reset :
  cover property (@(posedge pclk) !presetn ##1 presetn && s_apb_psel && !s_apb_penable);

  cover_access_after_core_reset :
  cover property (@(posedge pclk) disable iff (!presetn)
      core_reset ##1 !core_reset && s_apb_psel && !s_apb_penable);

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
    .phase0(phase0),
    .s_l1a_valid(s_l1a_valid),
    .step(u_accept.step),
    .counting(u_pointer.counting_reg),
    .push(u_accept.push),
    .refused(u_accept.refused),
    .record(u_accept.record),
    .rec_valid(u_accept.m_rec_valid),
    .rec_record(u_accept.m_rec_record),
    .rec_take(u_accept.s_rec_take),
    .copy_start(u_accept.copy_start),
    .sent_word(u_accept.sent_word),
    .occupancy(u_accept.occupancy_reg),
    .queued(u_accept.queued),
    .backlog(u_accept.backlog_reg),
    .write_pointer(u_accept.write_pointer_reg),
    .read_pointer(u_accept.read_pointer_reg),
    .frame_overflow(|u_frame_ring.overflow),
    .tower_overflow(|u_tower_ring.overflow)
);
