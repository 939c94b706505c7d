`include "abd_ctp_defs.vh"

module tb_tfc;

  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int SCH_OFFSET = 2;  // port cycle of a slot to its word 0 strobe
  localparam int ORBIT = 1024;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                              rst;
  logic                              s_fc_valid;
  logic                              s_fc_bc0;
  logic                              s_fc_l1a;
  logic                              s_fc_resync;
  logic [         `ABD_CS_WIDTH-1:0] cfg_scalars0;
  logic [         `ABD_CS_WIDTH-1:0] cfg_scalars1;
  logic                              cfg_valid;
  logic                              cfg_write;
  logic [   `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  logic [   `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata;
  logic                              cfg_hit;
  logic                              stat_clear;
  logic                              commit_req;
  logic                              commit_pending;
  logic                              commit_busy;
  logic                              commit_done;
  logic                              active_epoch;
  logic                              sched_locked;
  logic                              phase0;
  logic                              m_sch_valid;
  logic [ `ABD_WORD_INDEX_WIDTH-1:0] m_sch_word;
  logic                              m_sch_first;
  logic                              m_sch_last;
  logic [        `ABD_SEQ_WIDTH-1:0] m_sch_seq;
  logic                              m_sch_epoch;
  logic [          `ABD_P_WIDTH-1:0] m_sch_p;
  logic [      `ABD_BUNCH_WIDTH-1:0] m_sch_bunch;
  logic [      `ABD_ORBIT_WIDTH-1:0] m_sch_orbit;
  logic [       `ABD_SCH_COPIES-1:0] m_sch_lane_valid;
  logic [       `ABD_SCH_COPIES-1:0] m_sch_lane_bc0;
  logic                              frm_start;
  logic [                      15:0] frm_seq;
  logic                              m_l1a_valid;
  logic [      `ABD_BUNCH_WIDTH-1:0] m_l1a_bunch;
  logic [      `ABD_ORBIT_WIDTH-1:0] m_l1a_orbit;
  logic [`ABD_EVENT_COUNT_WIDTH-1:0] m_l1a_event;

  abd_tfc dut (.*);

  // CONFIGURATION BANKS (the testbench plays the register file)
  int bank_p[2];
  int bank_latency[2];
  int bank_orbit_length[2];

  function automatic logic [`ABD_CS_WIDTH-1:0] pack_bank(bit index);
    logic [`ABD_CS_WIDTH-1:0] scalars;
    scalars = '0;
    scalars[`ABD_CS_P] = 5'(bank_p[index]);
    scalars[`ABD_CS_LATENCY] = 7'(bank_latency[index]);
    scalars[`ABD_CS_ORBIT_LENGTH] = 12'(bank_orbit_length[index]);
    scalars[`ABD_CS_LANE_MASK] = 16'hFFFF;
    return scalars;
  endfunction

  always_comb begin
    cfg_scalars0 = pack_bank(0);
    cfg_scalars1 = pack_bank(1);
  end

  // EXPECTED OUTPUTS, keyed by cycle
  typedef struct packed {
    logic [7:0]  word;
    logic        first;
    logic        last;
    logic [15:0] seq;
    logic        epoch;
    logic [4:0]  p;
    logic [11:0] bunch;
    logic [31:0] orbit;
  } sch_t;

  typedef struct packed {
    logic [11:0] bunch;
    logic [31:0] orbit;
    logic [23:0] number;
  } l1a_t;

  sch_t                             exp_sch              [int];
  logic   [                   15:0] exp_frm              [int];
  l1a_t                             exp_l1a              [int];
  bit                               exp_phase0           [int];
  bit                               exp_done             [int];
  logic   [                   31:0] exp_cfg              [int];
  bit                               exp_cfg_hit          [int];
  bit                               change_epoch         [int];
  bit                               change_pending       [int];
  bit                               change_busy          [int];
  bit                               change_locked        [int];

  bit                               seen_epoch;
  bit                               seen_pending;
  bit                               seen_busy;
  bit                               seen_locked;

  // MODEL STATE, written from the fast-control and schedule rules
  int                               cycle;
  int                               errors;
  bit                               model_phase_set;
  int                               model_phase;
  bit                               model_locked;
  int                               model_bunch;
  longint                           model_orbit;
  int                               model_event;
  int                               model_seq;
  bit                               model_epoch;
  bit                               model_pending;
  int                               model_next_slot;
  int                               model_bc0_errors;
  int                               model_spacing_errors;
  int                               model_events;
  int                               last_slot_cycle      [2];
  int                               last_slot_p          [2];
  int                               last_slot_bunch      [2];
  int                               shifted_seen;
  bit     [                    8:0] remainders_seen;
  int                               last_slot_latency    [2];
  int                               slots_seen;
  int                               gaps_seen;
  int                               l1a_seen;
  int                               done_seen;

  // SENDER KNOBS
  bit                               send_enable;
  int                               send_phase;
  bit                               want_lock;
  int                               l1a_percent;
  bit                               force_l1a;
  bit                               force_resync;
  bit                               skip_slot;
  bit                               misplace_slot;
  bit                               wrong_bc0;
  bit                               drop_bc0;
  bit                               commit_now;
  bit                               clear_now;
  bit                               read_now;
  bit                               hold_reset;
  logic   [`ABD_CFG_ADDR_WIDTH-1:0] read_address;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  // CHECKS OF ONE CYCLE
  task automatic check_outputs();
    if (change_epoch.exists(cycle)) seen_epoch = change_epoch[cycle];
    if (change_pending.exists(cycle)) seen_pending = change_pending[cycle];
    if (change_busy.exists(cycle)) seen_busy = change_busy[cycle];
    if (change_locked.exists(cycle)) seen_locked = change_locked[cycle];

    if (active_epoch !== seen_epoch) fail($sformatf("active_epoch %0b", active_epoch));
    if (commit_pending !== seen_pending) fail($sformatf("commit_pending %0b", commit_pending));
    if (commit_busy !== seen_busy) fail($sformatf("commit_busy %0b", commit_busy));
    if (sched_locked !== seen_locked) fail($sformatf("sched_locked %0b", sched_locked));

    if (exp_sch.exists(cycle)) begin
      sch_t got;
      got = '{
          m_sch_word,
          m_sch_first,
          m_sch_last,
          m_sch_seq,
          m_sch_epoch,
          m_sch_p,
          m_sch_bunch,
          m_sch_orbit
      };
      if (m_sch_valid !== 1'b1 || got !== exp_sch[cycle]) begin
        fail($sformatf("sch got %0b %p expected %p", m_sch_valid, got, exp_sch[cycle]));
      end
      if (m_sch_lane_valid !== {`ABD_SCH_COPIES{1'b1}} ||
          m_sch_lane_bc0 !== {`ABD_SCH_COPIES{exp_sch[cycle].first && exp_sch[cycle].bunch == 0}}) begin
        fail($sformatf("lane copies valid %b bc0 %b", m_sch_lane_valid, m_sch_lane_bc0));
      end
      if (m_sch_first) slots_seen++;
    end else if (m_sch_valid !== 1'b0 || m_sch_lane_valid !== '0 || m_sch_lane_bc0 !== '0) begin
      fail("unexpected m_sch_valid");
    end

    if (exp_frm.exists(cycle)) begin
      if (frm_start !== 1'b1 || frm_seq !== exp_frm[cycle]) begin
        fail($sformatf("frm_start %0b seq %0d expected %0d", frm_start, frm_seq, exp_frm[cycle]));
      end
    end else if (frm_start !== 1'b0) begin
      fail("unexpected frm_start");
    end

    if (exp_l1a.exists(cycle)) begin
      l1a_t got;
      got = '{m_l1a_bunch, m_l1a_orbit, m_l1a_event};
      if (m_l1a_valid !== 1'b1 || got !== exp_l1a[cycle]) begin
        fail($sformatf("l1a got %0b %p expected %p", m_l1a_valid, got, exp_l1a[cycle]));
      end
      l1a_seen++;
    end else if (m_l1a_valid !== 1'b0) begin
      fail("unexpected m_l1a_valid");
    end

    if (phase0 !== exp_phase0.exists(cycle)) fail($sformatf("phase0 %0b", phase0));

    if (commit_done !== exp_done.exists(cycle)) fail($sformatf("commit_done %0b", commit_done));
    if (exp_done.exists(cycle)) begin
      done_seen++;
      // The register file copies the active bank into the shadow
      bank_p[!model_epoch] = bank_p[model_epoch];
      bank_latency[!model_epoch] = bank_latency[model_epoch];
      bank_orbit_length[!model_epoch] = bank_orbit_length[model_epoch];
    end

    if (exp_cfg.exists(cycle)) begin
      if (cfg_hit !== exp_cfg_hit[cycle] || cfg_rdata !== exp_cfg[cycle]) begin
        fail($sformatf("cfg read %0b %0d expected %0d", cfg_hit, cfg_rdata, exp_cfg[cycle]));
      end
    end else if (cfg_hit !== 1'b0 || cfg_rdata !== '0) begin
      fail("cfg port not idle");
    end
  endtask

  // MODEL OF ONE CROSSING
  function automatic int transition_gap(bit old_bank);
    int e;
    int gap;
    int shortfall;
    bit new_bank;
    new_bank = !old_bank;
    // The bunch at which the last slot of the ending orbit ends. The closed form
    // floor(ORBIT_LENGTH / P) * P holds only for an orbit whose first slot was at bunch 0.
    e = last_slot_bunch[old_bank] + last_slot_p[old_bank];
    if (e != (bank_orbit_length[old_bank] / bank_p[old_bank]) * bank_p[old_bank]) shifted_seen++;
    shortfall = 9 * (bank_p[old_bank] - bank_orbit_length[old_bank] + e - bank_p[new_bank])
        + bank_latency[old_bank] - bank_latency[new_bank];
    if (shortfall > 0) remainders_seen[shortfall%9] = 1'b1;
    gap = 0;
    while (9 * (bank_orbit_length[old_bank] - e + gap + bank_p[new_bank]) + bank_latency[new_bank]
        < 9 * bank_p[old_bank] + bank_latency[old_bank]) begin
      gap++;
    end
    return gap;
  endfunction

  task automatic model_crossing(bit slot, bit bc0, bit l1a, bit resync);
    int t;
    t = cycle;
    exp_phase0[t+SCH_OFFSET] = 1'b1;

    if (model_locked) begin
      if (model_bunch == bank_orbit_length[model_epoch] - 1) begin
        model_bunch = 0;
        model_orbit++;
        if (model_pending) begin
          int gap;
          bit old_bank;
          int done_cycle;
          old_bank = model_epoch;
          gap = transition_gap(old_bank);
          if (gap > 0) gaps_seen++;
          model_epoch = !model_epoch;
          model_pending = 1'b0;
          change_epoch[t+1] = model_epoch;
          change_pending[t+1] = 1'b0;
          change_busy[t+1] = 1'b1;
          done_cycle = last_slot_cycle[old_bank] + 18 * last_slot_p[old_bank]
              + last_slot_latency[old_bank] - 1;
          exp_done[done_cycle] = 1'b1;
          change_busy[done_cycle] = 1'b0;
          model_next_slot = gap;
        end else begin
          model_next_slot = 0;
        end
      end else begin
        model_bunch++;
      end
      if ((slot && bc0) != (model_bunch == 0)) model_bc0_errors++;
    end else if (slot && bc0) begin
      model_locked = 1'b1;
      model_bunch = 0;
      model_orbit = 0;
      model_next_slot = 0;
      change_locked[t+2] = 1'b1;
    end

    if (model_locked) begin
      int p;
      int latency;
      p = bank_p[model_epoch];
      latency = bank_latency[model_epoch];
      if (model_bunch == model_next_slot
          && model_next_slot + p <= bank_orbit_length[model_epoch]) begin
        for (int j = 0; j < 9 * p; j++) begin
          exp_sch[t+SCH_OFFSET+j] = '{
              8'(j),
              j == 0,
              j == 9 * p - 1,
              16'(model_seq),
              model_epoch,
              5'(p),
              12'(model_bunch),
              32'(model_orbit)
          };
        end
        exp_frm[t+9*p-1+latency-`ABD_FRAME_LEAD] = 16'(model_seq);
        last_slot_cycle[model_epoch] = t;
        last_slot_bunch[model_epoch] = model_bunch;
        last_slot_p[model_epoch] = p;
        last_slot_latency[model_epoch] = latency;
        model_seq++;
        model_events++;
        model_next_slot += p;
      end

      if (slot && l1a) begin
        exp_l1a[t+SCH_OFFSET] = '{
            12'(model_bunch),
            32'(model_orbit),
            resync ? 24'd0 : 24'(model_event)
        };
      end
    end

    if (slot && resync) model_event = slot && l1a && model_locked ? 1 : 0;
    else if (slot && l1a && model_locked) model_event = (model_event + 1) % (1 << 24);
  endtask

  task automatic model_cycle(bit valid, bit bc0, bit l1a, bit resync);
    bit crossing;
    if (model_phase_set) begin
      crossing = model_phase == 0;
      if (valid != crossing) model_spacing_errors++;
    end else begin
      crossing = valid;
      if (valid) begin
        model_phase_set = 1'b1;
        model_phase = 0;
      end
    end
    if (crossing) model_crossing(valid, bc0, l1a, resync);
    if (model_phase_set) model_phase = (model_phase + 1) % 9;
  endtask

  task automatic model_reset();
    int keys[$];
    foreach (exp_sch[key]) if (key > cycle) keys.push_back(key);
    foreach (keys[i]) exp_sch.delete(keys[i]);
    keys = {};
    foreach (exp_frm[key]) if (key > cycle) keys.push_back(key);
    foreach (keys[i]) exp_frm.delete(keys[i]);
    keys = {};
    foreach (exp_l1a[key]) if (key > cycle) keys.push_back(key);
    foreach (keys[i]) exp_l1a.delete(keys[i]);
    keys = {};
    foreach (exp_phase0[key]) if (key > cycle) keys.push_back(key);
    foreach (keys[i]) exp_phase0.delete(keys[i]);
    keys = {};
    foreach (exp_done[key]) if (key > cycle) keys.push_back(key);
    foreach (keys[i]) exp_done.delete(keys[i]);
    change_epoch.delete();
    change_pending.delete();
    change_busy.delete();
    change_locked.delete();
    change_epoch[cycle+1] = 1'b0;
    change_pending[cycle+1] = 1'b0;
    change_busy[cycle+1] = 1'b0;
    change_locked[cycle+1] = 1'b0;

    model_phase_set = 1'b0;
    model_phase = 0;
    model_locked = 1'b0;
    model_bunch = 0;
    model_orbit = 0;
    model_event = 0;
    model_seq = 0;
    model_epoch = 1'b0;
    model_pending = 1'b0;
    model_next_slot = 0;
    model_bc0_errors = 0;
    model_spacing_errors = 0;
    model_events = 0;
  endtask

  // ONE CYCLE: check, drive, model
  task automatic step();
    bit valid;
    bit bc0;
    bit l1a;
    bit resync;
    bit crossing_next;
    int bunch_next;

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
    check_outputs();

    // Fast-control sender
    crossing_next = send_enable && send_phase == 0;
    bunch_next = !model_locked ? 0
        : model_bunch == bank_orbit_length[model_epoch] - 1 ? 0 : model_bunch + 1;
    valid = (crossing_next && !skip_slot) || (send_enable && send_phase == 4 && misplace_slot);
    bc0 = valid && (model_locked ? (bunch_next == 0 && !drop_bc0) || wrong_bc0 : want_lock);
    l1a = valid && (force_l1a || $urandom_range(99) < l1a_percent);
    resync = valid && force_resync;
    if (crossing_next) begin
      skip_slot = 1'b0;
      wrong_bc0 = 1'b0;
      force_l1a = 1'b0;
      force_resync = 1'b0;
      if (drop_bc0 && bunch_next == 0) drop_bc0 = 1'b0;
    end
    if (valid && send_phase == 4) misplace_slot = 1'b0;
    if (send_enable) send_phase = (send_phase + 1) % 9;

    s_fc_valid  <= valid;
    s_fc_bc0    <= bc0;
    s_fc_l1a    <= l1a;
    s_fc_resync <= resync;
    rst         <= hold_reset;
    commit_req  <= commit_now;
    stat_clear  <= clear_now;
    cfg_valid   <= read_now;
    cfg_write   <= 1'b0;
    cfg_addr    <= read_address;
    if (read_now) begin
      exp_cfg[cycle+1] = model_register(read_address);
      exp_cfg_hit[cycle+1] = read_address != `ABD_ADDR_CHIP_STAT_BASE + 14'd3;
    end

    if (hold_reset) begin
      model_reset();
    end else begin
      if (clear_now) begin
        model_bc0_errors = 0;
        model_spacing_errors = 0;
        model_events = 0;
      end
      // A commit on the cycle of a bunch-0 crossing applies at that crossing
      if (commit_now && model_locked) begin
        model_pending = 1'b1;
        change_pending[cycle+1] = 1'b1;
      end
      model_cycle(valid, bc0, l1a, resync);
      if (commit_now && !model_locked) begin
        model_epoch = !model_epoch;
        change_epoch[cycle+1] = model_epoch;
        change_busy[cycle+1] = 1'b1;
        change_busy[cycle+2] = 1'b0;
        exp_done[cycle+2] = 1'b1;
      end
    end
    commit_now = 1'b0;
    clear_now  = 1'b0;
    read_now   = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  // Reads at phase 7, where every counter change of the last crossing is visible
  function automatic logic [31:0] model_register(logic [`ABD_CFG_ADDR_WIDTH-1:0] address);
    case (address)
      `ABD_ADDR_EVENT_COUNT: return 32'(model_event);
      `ABD_ADDR_ORBIT_COUNT: return 32'(model_orbit);
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_BC0: return 32'(model_bc0_errors);
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_FC_SPACING: return 32'(model_spacing_errors);
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_EVENTS: return 32'(model_events);
      default: return 32'd0;
    endcase
  endfunction

  task automatic read_register(logic [`ABD_CFG_ADDR_WIDTH-1:0] address);
    while (model_phase != 7) step();
    read_now = 1'b1;
    read_address = address;
    step();
  endtask

  task automatic read_counters();
    read_register(`ABD_ADDR_EVENT_COUNT);
    read_register(`ABD_ADDR_ORBIT_COUNT);
    read_register(`ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_BC0);
    read_register(`ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_FC_SPACING);
    read_register(`ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_EVENTS);
    read_register(`ABD_ADDR_CHIP_STAT_BASE + 14'd3);
  endtask

  task automatic run_to_bunch(int bunch);
    while (!(model_locked && model_bunch == bunch && model_phase == 1)) step();
  endtask

  task automatic write_shadow(int p, int latency, int orbit_length);
    bank_p[!model_epoch] = p;
    bank_latency[!model_epoch] = latency;
    bank_orbit_length[!model_epoch] = orbit_length;
  endtask

  task automatic commit_and_wait(int p, int latency, int orbit_length);
    int done_before;
    write_shadow(p, latency, orbit_length);
    run(20);
    done_before = done_seen;
    commit_now  = 1'b1;
    while (done_seen == done_before) step();
  endtask

  // A commit placed on a given cycle relative to the port cycle of the next bunch 0
  task automatic commit_near_boundary(int p, int latency, int offset);
    int done_before;
    write_shadow(p, latency, ORBIT);
    run_to_bunch(ORBIT - 1);
    run(8 + offset);
    done_before = done_seen;
    commit_now  = 1'b1;
    while (done_seen == done_before) step();
  endtask

  // SEQUENCE
  initial begin
    rst = 1'b1;
    hold_reset = 1'b1;
    s_fc_valid = 1'b0;
    s_fc_bc0 = 1'b0;
    s_fc_l1a = 1'b0;
    s_fc_resync = 1'b0;
    cfg_valid = 1'b0;
    cfg_write = 1'b0;
    cfg_addr = '0;
    stat_clear = 1'b0;
    commit_req = 1'b0;
    for (int bank = 0; bank < 2; bank++) begin
      bank_p[bank] = 6;
      bank_latency[bank] = 126;
      bank_orbit_length[bank] = ORBIT;
    end
    cycle  = 0;
    errors = 0;
    model_reset();

    // Reset, then a read on the first cycle after it
    run(6);
    hold_reset = 1'b0;
    read_now = 1'b1;
    read_address = `ABD_ADDR_EVENT_COUNT;
    run(10);

    // Phase set by the first slot, unlocked, with a misplaced slot and L1As that are ignored
    send_enable = 1'b1;
    send_phase  = 0;
    l1a_percent = 20;
    run(9 * 20 + 3);
    misplace_slot = 1'b1;
    run(9 * 10);
    read_counters();

    // Lock
    want_lock = 1'b1;
    while (!model_locked) step();
    want_lock = 1'b0;

    // Spacing and BC0 errors
    run_to_bunch(300);
    skip_slot = 1'b1;
    run(9 * 5);
    misplace_slot = 1'b1;
    run(9 * 5);
    run_to_bunch(500);
    wrong_bc0 = 1'b1;
    run(9 * 3);
    read_counters();

    // L1A on the last bunch of the orbit and on the first of the next
    run_to_bunch(ORBIT - 2);
    force_l1a = 1'b1;
    run(9);
    force_l1a = 1'b1;
    run(9);
    force_l1a = 1'b1;
    run(9 * 4);

    // Missing BC0 at the next bunch 0
    drop_bc0 = 1'b1;
    run_to_bunch(20);
    read_counters();
    clear_now = 1'b1;
    run(3);
    read_counters();

    // RESYNC with an L1A in the same slot, then alone
    run_to_bunch(100);
    force_l1a = 1'b1;
    force_resync = 1'b1;
    run(9 * 4);
    read_counters();
    run_to_bunch(140);
    force_resync = 1'b1;
    run(9 * 4);
    read_counters();

    // Mode changes at orbit boundaries
    commit_and_wait(24, 100, ORBIT);
    commit_and_wait(7, 126, ORBIT);
    commit_and_wait(7, 40, ORBIT);
    commit_and_wait(13, 90, ORBIT);
    commit_and_wait(24, 126, ORBIT);
    commit_and_wait(6, 60, ORBIT);
    commit_and_wait(6, 126, 1100);
    commit_and_wait(11, 110, ORBIT);

    // Reductions that need a transition gap, covering every remainder of the cycle shortfall
    commit_and_wait(8, 100, ORBIT);
    commit_and_wait(6, 90, ORBIT);
    commit_and_wait(6, 60, ORBIT);
    commit_and_wait(6, 100, ORBIT);
    commit_and_wait(8, 20, ORBIT);
    commit_and_wait(7, 60, ORBIT);
    commit_and_wait(7, 40, ORBIT);
    commit_and_wait(7, 100, ORBIT);
    commit_and_wait(6, 90, ORBIT);
    commit_and_wait(6, 20, ORBIT);
    commit_and_wait(6, 100, ORBIT);
    commit_and_wait(6, 40, ORBIT);
    commit_and_wait(7, 126, ORBIT);
    commit_and_wait(6, 90, ORBIT);
    commit_and_wait(6, 100, ORBIT);
    run(9 * ORBIT);
    commit_and_wait(6, 60, ORBIT);
    run_to_bunch(50);
    read_counters();

    // Requests on the bunch-0 cycle itself and on the cycle after it
    commit_near_boundary(12, 126, 0);
    commit_near_boundary(6, 100, 1);
    commit_near_boundary(9, 80, -1);

    // Reset with events in flight and a commit pending
    write_shadow(6, 126, ORBIT);
    run(20);
    commit_now = 1'b1;
    run(9 * 17 + 4);
    hold_reset = 1'b1;
    run(3);
    hold_reset = 1'b0;
    run(40);
    for (int bank = 0; bank < 2; bank++) begin
      bank_p[bank] = 6;
      bank_latency[bank] = 126;
      bank_orbit_length[bank] = ORBIT;
    end
    run(9 * 3);

    // Commit while unlocked takes effect at once
    write_shadow(8, 70, ORBIT);
    run(20);
    commit_and_wait(8, 70, ORBIT);
    want_lock = 1'b1;
    while (!model_locked) step();
    want_lock = 1'b0;
    run_to_bunch(ORBIT - 1);
    run(9 * 60);
    read_counters();
    run(400);

    $display(
        "tfc: %0d slots, %0d L1As, %0d commits, %0d transition gaps, %0d after a gap, remainders %b, %0d cycles",
        slots_seen, l1a_seen, done_seen, gaps_seen, shifted_seen, remainders_seen, cycle);
    if (errors != 0 || slots_seen < 100 || gaps_seen < 10 || remainders_seen[8:1] != 8'hFF) begin
      $display("FAIL tb_tfc: %0d mismatches", errors);
    end else begin
      $display("PASS tb_tfc");
    end
    $finish;
  end

endmodule
