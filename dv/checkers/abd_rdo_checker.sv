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
    input logic [`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    input logic [2:0] regs_state,
    input logic [31:0] op_wdata,
    input logic [`ABD_CFG_UNITS-1:0] unit_cfg_valid,
    input logic [`ABD_CFG_UNITS-1:0] unit_cfg_write,
    input logic [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] unit_cfg_addr,
    input logic [`ABD_CFG_WDATA_COPY_WIDTH-1:0] unit_cfg_wdata,
    input logic [`ABD_CFG_BANK_UNITS-1:0] unit_cfg_bank,
    input logic [`ABD_CFG_BANK_UNITS-1:0] unit_cfg_copy,
    input logic [`ABD_CFG_CLEAR_UNITS-1:0] unit_stat_clear,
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
    input logic tower_overflow,
    input logic [3:0] throttle_depth,
    input logic [`ABD_L1A_LATENCY_WIDTH-1:0] l1a_latency,
    input logic locked,
    input logic l1a_pending,
    input logic throttle_next,
    input logic overflow,
    input logic full,
    input logic copy_end,
    input logic [`ABD_RDO_TIME_WIDTH-1:0] time_now,
    input logic [`ABD_RDO_TIME_WIDTH-1:0] target_time,
    input logic [5:0] frame_queue_counts,  // bank 1, bank 0
    input logic [5:0] tower_queue_counts,
    input logic frame_write_valid,
    input logic frame_write_bank,
    input logic frame_read_valid,
    input logic frame_read_bank,
    input logic tower_write_valid,
    input logic tower_write_bank,
    input logic tower_read_valid,
    input logic tower_read_bank
);

  localparam int DERAND_WORDS = `ABD_RDO_DERAND_WORDS;
  localparam int PACKET_MAX = `ABD_RDO_PACKET_MAX;
  localparam int QUEUE_DEPTH = `ABD_RDO_QUEUE_DEPTH;
  localparam int BACKLOG_MAX = `ABD_RDO_QUEUE_DEPTH * `ABD_RDO_COPY_MAX;
  localparam int COPY_MAX = `ABD_RDO_COPY_MAX;
  localparam int RETENTION = `ABD_RDO_RETENTION;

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
  // PREADY within READY_PCLK pclk periods plus READY_CLK clk periods of the end of the setup phase,
  // which is READY_PCLK + floor(READY_CLK * Tclk / Tpclk) wait cycles. Both periods are measured.
  localparam int READY_PCLK = 5;
  localparam int READY_CLK = 10;
  realtime clk_edge;  // reals start at 0.0
  realtime clk_period;
  realtime pclk_edge;
  realtime pclk_period;
  int ready_wait_max;
  logic [5:0] ready_wait;

  always @(posedge clk) begin
    if (clk_edge > 0.0) clk_period <= $realtime - clk_edge;
    clk_edge <= $realtime;
  end

  always @(posedge pclk) begin
    if (pclk_edge > 0.0) pclk_period <= $realtime - pclk_edge;
    pclk_edge <= $realtime;
  end

  always_comb begin
    if (clk_period > 0.0 && pclk_period > 0.0)
      ready_wait_max = READY_PCLK + int'($floor(READY_CLK * clk_period / pclk_period));
    else ready_wait_max = READY_PCLK + READY_CLK;
  end

  always @(posedge pclk) begin
    if (!presetn || !(s_apb_psel && s_apb_penable) || s_apb_pready) ready_wait <= '0;
    else if (ready_wait != '1) ready_wait <= ready_wait + 1'b1;
  end

  ready_within_bound :
  assert property (@(posedge pclk) disable iff (!presetn) int'(ready_wait) <= ready_wait_max);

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

  // UNIT COPIES
  // Every copy equals the registers that rdo keeps for itself, and every written data field equals
  // its bits of the word taken at the access decode. The access fields have no reset, so they are
  // compared from the first access decode after a reset.
  localparam int UNITS = `ABD_CFG_UNITS;
  localparam int BANK_UNITS = `ABD_CFG_BANK_UNITS;
  localparam int CLEAR_UNITS = `ABD_CFG_CLEAR_UNITS;
  localparam int ADDR_WIDTH = `ABD_CFG_ADDR_WIDTH;
  localparam logic [2:0] REGS_DECODE = 3'd1;
  logic fields_loaded;
  logic [31:0] decode_wdata;

  always @(posedge clk) begin
    if (rst) fields_loaded <= 1'b0;
    else if (regs_state == REGS_DECODE) fields_loaded <= 1'b1;
    if (regs_state == REGS_DECODE) decode_wdata <= op_wdata;
  end

  generate
    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit_copy
      unit_valid_matches_port :
      assert property (@(posedge clk) disable iff (rst) unit_cfg_valid[unit] == cfg_valid);
      unit_fields_match_port :
      assert property (@(posedge clk) disable iff (rst) fields_loaded |->
          unit_cfg_write[unit] == cfg_write &&
          unit_cfg_addr[unit*ADDR_WIDTH+:ADDR_WIDTH] == cfg_addr);
    end

    for (genvar unit = 0; unit < BANK_UNITS; unit++) begin : g_bank_copy
      unit_bank_matches_port :
      assert property (@(posedge clk) disable iff (rst)
          unit_cfg_bank[unit] == cfg_bank && unit_cfg_copy[unit] == cfg_copy);
    end

    for (genvar unit = 0; unit < CLEAR_UNITS; unit++) begin : g_clear_copy
      unit_clear_matches_port :
      assert property (@(posedge clk) disable iff (rst) unit_stat_clear[unit] == stat_clear);
    end
  endgenerate

  unit_wdata_matches_decode :
  assert property (@(posedge clk) disable iff (rst) fields_loaded |->
      unit_cfg_wdata[`ABD_CFG_WDATA_COPY_UNP] == decode_wdata[`ABD_CFG_WDATA_UNP] &&
      unit_cfg_wdata[`ABD_CFG_WDATA_COPY_HST] == decode_wdata[`ABD_CFG_WDATA_HST] &&
      unit_cfg_wdata[`ABD_CFG_WDATA_COPY_CLU] == decode_wdata[`ABD_CFG_WDATA_CLU] &&
      unit_cfg_wdata[`ABD_CFG_WDATA_COPY_BDT] == decode_wdata[`ABD_CFG_WDATA_BDT]);

  // The written word's bits above every unit's fields have no copy
  wire unused_wdata = &{1'b0, decode_wdata};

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

  // THROTTLE RESERVE
  // The sender is taken to obey throttle THROTTLE_DEPTH crossings late until it first sends an
  // L1A that this rule forbids. Up to then, credit counts the L1As it may still send on throttle
  // already shown, and the buffers keep room for that many maximum records. The same invariants
  // carry the throttle proof in dv/formal. A new depth restarts the throttle history, and the
  // check ends there unless the readout is empty, because the reserve was kept for the old depth.
  logic [15:0] seen;  // throttle of the crossings before this one, latest in bit 0
  logic [3:0] obeyed_depth;
  logic sender_obeys;
  logic l1a_allowed;
  int credit;

  assign l1a_allowed = throttle_depth == 4'd0 ? !m_throttle : !seen[throttle_depth-4'd1];

  always @(posedge clk) begin
    if (rst) begin
      seen <= '1;
      sender_obeys <= 1'b1;
      obeyed_depth <= throttle_depth;
    end else begin
      if (step == 4'd2) begin
        seen <= {seen[14:0], m_throttle};
        if (s_l1a_valid && !l1a_allowed) sender_obeys <= 1'b0;
      end
      if (throttle_depth != obeyed_depth) begin
        obeyed_depth <= throttle_depth;
        seen <= '1;
        if (credit != 0 || queued != '0 || occupancy != '0) sender_obeys <= 1'b0;
      end
    end
  end

  always_comb begin
    credit = int'(l1a_pending);
    for (int crossing = 0; crossing < 16; crossing++) begin
      if (crossing < int'(throttle_depth)) credit += int'(!seen[crossing]);
    end
    if (step == 4'd8) credit += int'(locked && !throttle_next);
    else if (step <= 4'd2) credit += int'(!m_throttle);
  end

  no_refusal_within_depth :
  assert property (@(posedge clk) disable iff (rst) sender_obeys |-> !refused);
  no_overflow_within_depth :
  assert property (@(posedge clk) disable iff (rst) sender_obeys |-> !(push && overflow));
  occupancy_reserve :
  assert property (@(posedge clk) disable iff (rst)
      sender_obeys |-> int'(occupancy) + PACKET_MAX * credit <= DERAND_WORDS);
  queue_reserve :
  assert property (@(posedge clk) disable iff (rst)
      sender_obeys |-> int'(queued) + credit <= QUEUE_DEPTH);
  backlog_reserve :
  assert property (@(posedge clk) disable iff (rst)
      sender_obeys && credit != 0 |->
      int'(backlog) + COPY_MAX * credit <= RETENTION - 9 * int'(l1a_latency));

  // RETENTION
  // Every full record's copy ends while its event is still intact in the rings
  logic [`ABD_RDO_TIME_WIDTH-1:0] lookup_time;
  logic [`ABD_RDO_TIME_WIDTH:0] entries[$];  // full flag and frame header time per queued record
  logic [`ABD_RDO_TIME_WIDTH:0] copying;
  logic [`ABD_RDO_TIME_WIDTH-1:0] copy_age;

  always @(posedge clk) begin
    if (step == 4'd4) lookup_time <= target_time;
    if (rst) begin
      entries.delete();
    end else begin
      if (push) entries.push_back({full, lookup_time});
      if (copy_start && entries.size() != 0) begin
        copying <= entries[0];
        entries.pop_front();
      end
    end
  end

  assign copy_age = copy_start && entries.size() != 0 ? time_now - entries[0][`ABD_RDO_TIME_WIDTH-1:0] :
      time_now - copying[`ABD_RDO_TIME_WIDTH-1:0];

  copy_within_retention :
  assert property (@(posedge clk) disable iff (rst)
      copy_end && (copy_start && entries.size() != 0 ? entries[0][`ABD_RDO_TIME_WIDTH] :
      copying[`ABD_RDO_TIME_WIDTH]) |-> int'(copy_age) <= RETENTION);

  // RINGS
  // A write that meets a read on its bank waits in the ring's queue. Neither the writers nor the
  // copy engine touch one bank on two cycles in a row, so a queue never holds more than one row,
  // as the ring proof in dv/formal shows under these two rules.
  ring_queue_frame :
  assert property (@(posedge clk) disable iff (rst) !frame_overflow);
  ring_queue_tower :
  assert property (@(posedge clk) disable iff (rst) !tower_overflow);
  ring_queue_frame_bound :
  assert property (@(posedge clk) disable iff (rst)
      frame_queue_counts[2:0] <= 3'd1 && frame_queue_counts[5:3] <= 3'd1);
  ring_queue_tower_bound :
  assert property (@(posedge clk) disable iff (rst)
      tower_queue_counts[2:0] <= 3'd1 && tower_queue_counts[5:3] <= 3'd1);
  frame_writes_alternate :
  assert property (@(posedge clk) disable iff (rst)
      frame_write_valid ##1 frame_write_valid |-> frame_write_bank != $past(frame_write_bank));
  frame_reads_alternate :
  assert property (@(posedge clk) disable iff (rst)
      frame_read_valid ##1 frame_read_valid |-> frame_read_bank != $past(frame_read_bank));
  tower_writes_alternate :
  assert property (@(posedge clk) disable iff (rst)
      tower_write_valid ##1 tower_write_valid |-> tower_write_bank != $past(tower_write_bank));
  tower_reads_alternate :
  assert property (@(posedge clk) disable iff (rst)
      tower_read_valid ##1 tower_read_valid |-> tower_read_bank != $past(tower_read_bank));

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
    .cfg_valid(u_regs.cfg_valid),
    .cfg_write(u_regs.cfg_write),
    .cfg_bank(u_regs.cfg_bank),
    .cfg_copy(u_regs.cfg_copy),
    .stat_clear(u_regs.stat_clear),
    .cfg_addr(u_regs.cfg_addr),
    .regs_state(u_regs.state_reg),
    .op_wdata(u_regs.op_wdata_reg),
    .unit_cfg_valid(cfg_valid),
    .unit_cfg_write(cfg_write),
    .unit_cfg_addr(cfg_addr),
    .unit_cfg_wdata(cfg_wdata),
    .unit_cfg_bank(cfg_bank),
    .unit_cfg_copy(cfg_copy),
    .unit_stat_clear(stat_clear),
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
    .tower_overflow(|u_tower_ring.overflow),
    .throttle_depth(throttle_depth),
    .l1a_latency(l1a_latency),
    .locked(u_accept.locked),
    .l1a_pending(u_accept.l1a_reg),
    .throttle_next(u_accept.throttle_next_reg),
    .overflow(u_accept.overflow),
    .full(u_accept.full),
    .copy_end(u_accept.copy_end),
    .time_now(u_accept.time_now),
    .target_time(u_accept.s_target_time),
    .frame_queue_counts({u_frame_ring.g_bank[1].count_reg, u_frame_ring.g_bank[0].count_reg}),
    .tower_queue_counts({u_tower_ring.g_bank[1].count_reg, u_tower_ring.g_bank[0].count_reg}),
    .frame_write_valid(frame_write_valid),
    .frame_write_bank(frame_write_addr[0]),
    .frame_read_valid(frame_read_valid),
    .frame_read_bank(frame_read_addr[0]),
    .tower_write_valid(tower_write_valid),
    .tower_write_bank(tower_write_addr[0]),
    .tower_read_valid(tower_read_valid),
    .tower_read_bank(tower_read_addr[0])
);

// Reset for the RAM wrapper checkers
bind abd_rdo_pointer abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
bind abd_rdo_ring abd_ram_driver_reset u_ram_driver_reset (.rst(rst));
