// Timing and fast control: crossing counters, event schedule, configuration epochs and L1A tags.
`include "abd_ctp_defs.vh"

module abd_tfc (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              s_fc_valid,
    input  wire                              s_fc_bc0,
    input  wire                              s_fc_l1a,
    input  wire                              s_fc_resync,
    input  wire [         `ABD_CS_WIDTH-1:0] cfg_scalars0,
    input  wire [         `ABD_CS_WIDTH-1:0] cfg_scalars1,
    input  wire                              cfg_valid,
    input  wire                              cfg_write,
    input  wire [   `ABD_CFG_ADDR_WIDTH-1:0] cfg_addr,
    output wire [   `ABD_CFG_DATA_WIDTH-1:0] cfg_rdata,
    output wire                              cfg_hit,
    input  wire                              stat_clear,
    input  wire                              commit_req,
    output wire                              commit_pending,
    output wire                              commit_busy,
    output wire                              commit_done,
    output wire                              active_epoch,
    output wire                              sched_locked,
    output wire                              phase0,
    output wire                              m_sch_valid,
    output wire [ `ABD_WORD_INDEX_WIDTH-1:0] m_sch_word,
    output wire                              m_sch_first,
    output wire                              m_sch_last,
    output wire [        `ABD_SEQ_WIDTH-1:0] m_sch_seq,
    output wire                              m_sch_epoch,
    output wire [          `ABD_P_WIDTH-1:0] m_sch_p,
    output wire [      `ABD_BUNCH_WIDTH-1:0] m_sch_bunch,
    output wire [      `ABD_ORBIT_WIDTH-1:0] m_sch_orbit,
    output wire [       `ABD_SCH_COPIES-1:0] m_sch_lane_valid,
    output wire [       `ABD_SCH_COPIES-1:0] m_sch_lane_bc0,
    output wire                              frm_start,
    output wire [                      15:0] frm_seq,
    output wire                              m_l1a_valid,
    output wire [      `ABD_BUNCH_WIDTH-1:0] m_l1a_bunch,
    output wire [      `ABD_ORBIT_WIDTH-1:0] m_l1a_orbit,
    output wire [`ABD_EVENT_COUNT_WIDTH-1:0] m_l1a_event
);

  localparam PHASE_LAST = `ABD_CYCLES_PER_BX - 1;
  localparam SLOT_WIDTH = `ABD_BUNCH_WIDTH + 1;
  localparam STAT_WIDTH = 32;

  // BANK SCALARS
  wire [`ABD_P_WIDTH-1:0] p_bank0 = cfg_scalars0[`ABD_CS_P];
  wire [`ABD_P_WIDTH-1:0] p_bank1 = cfg_scalars1[`ABD_CS_P];
  wire [`ABD_LATENCY_WIDTH-1:0] latency_bank0 = cfg_scalars0[`ABD_CS_LATENCY];
  wire [`ABD_LATENCY_WIDTH-1:0] latency_bank1 = cfg_scalars1[`ABD_CS_LATENCY];
  wire [`ABD_BUNCH_WIDTH-1:0] orbit_length_bank0 = cfg_scalars0[`ABD_CS_ORBIT_LENGTH];
  wire [`ABD_BUNCH_WIDTH-1:0] orbit_length_bank1 = cfg_scalars1[`ABD_CS_ORBIT_LENGTH];

  reg active_epoch_reg;

  wire [`ABD_P_WIDTH-1:0] p_active = active_epoch_reg ? p_bank1 : p_bank0;
  wire [  `ABD_BUNCH_WIDTH-1:0] orbit_length_active =
      active_epoch_reg ? orbit_length_bank1 : orbit_length_bank0;

  // Derived per-bank constants, registered. A bank never changes while a slot of its epoch can
  // start, so the one-cycle lag is harmless.
  reg [7:0] frame_length_reg[0:1];  // 9P
  reg [7:0] last_word_reg[0:1];  // 9P - 1
  reg [9:0] frame_offset_reg[0:1];  // slot start to frame start strobe
  reg [`ABD_BUNCH_WIDTH-1:0] last_bunch_value_reg[0:1];

  wire [7:0] frame_length_bank0 = {p_bank0, 3'b000} + {3'b000, p_bank0};
  wire [7:0] frame_length_bank1 = {p_bank1, 3'b000} + {3'b000, p_bank1};

  // The strobe leads the header by the frame lead, the crossing is seen one cycle after the port,
  // and the queue pop leads the strobe by one cycle.
  localparam [9:0] FRAME_OFFSET_TRIM = `ABD_FRAME_LEAD + 3;

  always @(posedge clk) begin
    frame_length_reg[0] <= frame_length_bank0;
    frame_length_reg[1] <= frame_length_bank1;
    last_word_reg[0] <= frame_length_bank0 - 8'd1;
    last_word_reg[1] <= frame_length_bank1 - 8'd1;
    frame_offset_reg[0] <= {2'b00, frame_length_bank0} + {3'b000, latency_bank0} - FRAME_OFFSET_TRIM;
    frame_offset_reg[1] <= {2'b00, frame_length_bank1} + {3'b000, latency_bank1} - FRAME_OFFSET_TRIM;
    last_bunch_value_reg[0] <= orbit_length_bank0 - 1'b1;
    last_bunch_value_reg[1] <= orbit_length_bank1 - 1'b1;
  end

  // FAST-CONTROL INPUT
  reg fc_valid_reg;
  reg fc_bc0_reg;
  reg fc_l1a_reg;
  reg fc_resync_reg;

  always @(posedge clk) begin
    if (rst) begin
      fc_valid_reg  <= 1'b0;
      fc_bc0_reg    <= 1'b0;
      fc_l1a_reg    <= 1'b0;
      fc_resync_reg <= 1'b0;
    end else begin
      fc_valid_reg  <= s_fc_valid;
      fc_bc0_reg    <= s_fc_bc0;
      fc_l1a_reg    <= s_fc_l1a;
      fc_resync_reg <= s_fc_resync;
    end
  end

  // PHASE
  reg        phase_set_reg;
  reg  [3:0] phase_reg;
  reg        phase0_reg;

  wire       first_slot = !phase_set_reg && fc_valid_reg;
  wire       crossing = first_slot || (phase_set_reg && phase_reg == 4'd0);
  wire       slot_present = crossing && fc_valid_reg;
  wire       phase_end = phase_set_reg && phase_reg == PHASE_LAST;
  wire       spacing_error = phase_set_reg && (fc_valid_reg != (phase_reg == 4'd0));

  always @(posedge clk) begin
    if (rst) begin
      phase_set_reg <= 1'b0;
      phase_reg     <= 4'd0;
      phase0_reg    <= 1'b0;
    end else begin
      phase_set_reg <= phase_set_reg || fc_valid_reg;
      if (first_slot) phase_reg <= 4'd1;
      else if (phase_end) phase_reg <= 4'd0;
      else if (phase_set_reg) phase_reg <= phase_reg + 4'd1;
      phase0_reg <= crossing;
    end
  end

  // BUNCH AND ORBIT COUNTERS
  // The counters hold the current crossing from its phase 0 and advance after its last phase.
  reg                         locked_reg;
  reg  [`ABD_BUNCH_WIDTH-1:0] bunch_reg;
  reg  [`ABD_ORBIT_WIDTH-1:0] orbit_reg;
  reg                         last_bunch_reg;

  wire                        lock_now = slot_present && fc_bc0_reg && !locked_reg;
  wire                        locked_crossing = crossing && (locked_reg || lock_now);
  wire [`ABD_BUNCH_WIDTH-1:0] crossing_bunch = lock_now ? {`ABD_BUNCH_WIDTH{1'b0}} : bunch_reg;
  wire [`ABD_ORBIT_WIDTH-1:0] crossing_orbit = lock_now ? {`ABD_ORBIT_WIDTH{1'b0}} : orbit_reg;
  wire                        orbit_boundary = locked_reg && phase_end && last_bunch_reg;

  always @(posedge clk) begin
    if (rst) begin
      locked_reg     <= 1'b0;
      bunch_reg      <= {`ABD_BUNCH_WIDTH{1'b0}};
      orbit_reg      <= {`ABD_ORBIT_WIDTH{1'b0}};
      last_bunch_reg <= 1'b0;
    end else begin
      if (lock_now) begin
        locked_reg <= 1'b1;
        bunch_reg  <= {`ABD_BUNCH_WIDTH{1'b0}};
        orbit_reg  <= {`ABD_ORBIT_WIDTH{1'b0}};
      end else if (locked_reg && phase_end) begin
        bunch_reg <= last_bunch_reg ? {`ABD_BUNCH_WIDTH{1'b0}} : bunch_reg + 1'b1;
        orbit_reg <= orbit_reg + {{(`ABD_ORBIT_WIDTH - 1) {1'b0}}, last_bunch_reg};
      end
      last_bunch_reg <= locked_reg && bunch_reg == last_bunch_value_reg[active_epoch_reg];
    end
  end

  // COMMIT AND EPOCH
  reg        commit_pending_reg;
  reg        commit_busy_reg;
  reg        commit_done_reg;
  wire [1:0] epoch_in_flight;

  // A request on the last cycle of the orbit still applies at its boundary
  wire       commit_now = commit_req && !locked_reg;
  wire       commit_flip = orbit_boundary && (commit_pending_reg || commit_req);
  wire       epoch_swap = commit_now || commit_flip;
  wire       old_in_flight = epoch_in_flight[!active_epoch_reg];

  always @(posedge clk) begin
    if (rst) begin
      active_epoch_reg   <= 1'b0;
      commit_pending_reg <= 1'b0;
      commit_busy_reg    <= 1'b0;
      commit_done_reg    <= 1'b0;
    end else begin
      active_epoch_reg <= active_epoch_reg ^ epoch_swap;
      if (commit_flip) commit_pending_reg <= 1'b0;
      else if (commit_req && locked_reg) commit_pending_reg <= 1'b1;
      commit_busy_reg <= epoch_swap || (commit_busy_reg && old_in_flight);
      commit_done_reg <= commit_busy_reg && !old_in_flight && !epoch_swap;
    end
  end

  // TRANSITION GAP
  // slot_next_reg is the bunch of the next slot start, one bit wider than the bunch so that a slot
  // past the orbit never matches. After the last slot of an orbit has started it is the bunch at
  // which that slot ends, which sets the gap when the old orbit itself began with one.
  wire [5:0] gap;
  reg [SLOT_WIDTH-1:0] slot_next_reg;

  abd_tfc_gap u_gap (
      .clk(clk),
      .p_old(p_active),
      .latency_old(active_epoch_reg ? latency_bank1 : latency_bank0),
      .orbit_length_old(orbit_length_active),
      .orbit_end(slot_next_reg),
      .p_new(active_epoch_reg ? p_bank0 : p_bank1),
      .latency_new(active_epoch_reg ? latency_bank0 : latency_bank1),
      .gap(gap)
  );

  // SLOT SCHEDULE
  // slot_fits_reg says whether the next slot ends inside the orbit.
  reg slot_fits_reg;
  reg [`ABD_SEQ_WIDTH-1:0] seq_reg;

  wire slot_start = locked_crossing &&
      (lock_now || ({1'b0, bunch_reg} == slot_next_reg && slot_fits_reg));
  wire [SLOT_WIDTH-1:0] slot_after_next =
      slot_next_reg + {{(SLOT_WIDTH - `ABD_P_WIDTH) {1'b0}}, p_active};

  always @(posedge clk) begin
    if (rst) begin
      slot_next_reg <= {SLOT_WIDTH{1'b0}};
      slot_fits_reg <= 1'b0;
      seq_reg       <= {`ABD_SEQ_WIDTH{1'b0}};
    end else begin
      if (slot_start) begin
        slot_next_reg <= {1'b0, crossing_bunch} + {{(SLOT_WIDTH - `ABD_P_WIDTH) {1'b0}}, p_active};
      end else if (orbit_boundary) begin
        slot_next_reg <= commit_flip ? {{(SLOT_WIDTH - 6) {1'b0}}, gap} : {SLOT_WIDTH{1'b0}};
      end

      // The gap is at most 33 crossings, so the first slot of an orbit always fits
      if (orbit_boundary) slot_fits_reg <= 1'b1;
      else slot_fits_reg <= slot_after_next <= {1'b0, orbit_length_active};

      if (slot_start) seq_reg <= seq_reg + 1'b1;
    end
  end

  // WORD STROBE
  // Word 0 of a slot is strobed two cycles after the port cycle of its first crossing, on the
  // same cycle as phase0, and the lanes are read on that strobe.
  reg                              sch_valid_reg;
  reg                              sch_first_reg;
  reg                              sch_last_reg;
  reg  [`ABD_WORD_INDEX_WIDTH-1:0] sch_word_reg;
  reg  [`ABD_WORD_INDEX_WIDTH-1:0] sch_last_word_reg;
  reg  [       `ABD_SEQ_WIDTH-1:0] sch_seq_reg;
  reg                              sch_epoch_reg;
  reg  [         `ABD_P_WIDTH-1:0] sch_p_reg;
  reg  [     `ABD_BUNCH_WIDTH-1:0] sch_bunch_reg;
  reg  [     `ABD_ORBIT_WIDTH-1:0] sch_orbit_reg;

  wire [`ABD_WORD_INDEX_WIDTH-1:0] sch_word_next = sch_word_reg + 1'b1;
  wire sch_valid_next = slot_start || (sch_valid_reg && !sch_last_reg);
  wire sch_bc0_next = slot_start && crossing_bunch == {`ABD_BUNCH_WIDTH{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      sch_valid_reg <= 1'b0;
      sch_first_reg <= 1'b0;
      sch_last_reg  <= 1'b0;
    end else begin
      sch_valid_reg <= sch_valid_next;
      if (slot_start) begin
        sch_first_reg <= 1'b1;
        sch_last_reg  <= 1'b0;
      end else if (sch_valid_reg && !sch_last_reg) begin
        sch_first_reg <= 1'b0;
        sch_last_reg  <= sch_word_next == sch_last_word_reg;
      end else begin
        sch_first_reg <= 1'b0;
        sch_last_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_start) begin
      sch_word_reg      <= {`ABD_WORD_INDEX_WIDTH{1'b0}};
      sch_last_word_reg <= last_word_reg[active_epoch_reg];
      sch_seq_reg       <= seq_reg;
      sch_epoch_reg     <= active_epoch_reg;
      sch_p_reg         <= p_active;
      sch_bunch_reg     <= crossing_bunch;
      sch_orbit_reg     <= crossing_orbit;
    end else if (sch_valid_reg) begin
      sch_word_reg <= sch_word_next;
    end
  end

  // LANE GROUP COPIES
  // Each group of four lnk lanes reads its own copy of the strobe and of the bunch 0 slot flag,
  // because the lanes are kept modules and no buffer tree can be built into them. A copy loads the
  // same next-state wire as sch_valid_reg, or a slot start at bunch 0, so it equals the strobe or
  // the flag on every cycle. Each copy is a register of its own with a keep always block, because
  // Yosys merges copies that share their input.
  genvar group;
  generate
    for (group = 0; group < `ABD_SCH_COPIES; group = group + 1) begin : g_lane_group
      (* keep *)
      reg lane_valid_reg;
      (* keep *)
      reg lane_bc0_reg;

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          lane_valid_reg <= 1'b0;
          lane_bc0_reg   <= 1'b0;
        end else begin
          lane_valid_reg <= sch_valid_next;
          lane_bc0_reg   <= sch_bc0_next;
        end
      end

      assign m_sch_lane_valid[group] = lane_valid_reg;
      assign m_sch_lane_bc0[group]   = lane_bc0_reg;
    end
  endgenerate

  assign m_sch_valid = sch_valid_reg;
  assign m_sch_word  = sch_word_reg;
  assign m_sch_first = sch_first_reg;
  assign m_sch_last  = sch_last_reg;
  assign m_sch_seq   = sch_seq_reg;
  assign m_sch_epoch = sch_epoch_reg;
  assign m_sch_p     = sch_p_reg;
  assign m_sch_bunch = sch_bunch_reg;
  assign m_sch_orbit = sch_orbit_reg;

  // FRAME START
  abd_tfc_frame u_frame (
      .clk(clk),
      .rst(rst),
      .push(slot_start),
      .push_seq(seq_reg),
      .push_epoch(active_epoch_reg),
      .push_offset(frame_offset_reg[active_epoch_reg]),
      .frame_length0(frame_length_reg[0]),
      .frame_length1(frame_length_reg[1]),
      .frm_start(frm_start),
      .frm_seq(frm_seq),
      .epoch_in_flight(epoch_in_flight)
  );

  // L1A TAGS AND EVENT COUNTER
  reg l1a_valid_reg;
  reg [`ABD_BUNCH_WIDTH-1:0] l1a_bunch_reg;
  reg [`ABD_ORBIT_WIDTH-1:0] l1a_orbit_reg;
  reg [`ABD_EVENT_COUNT_WIDTH-1:0] l1a_event_reg;
  reg [`ABD_EVENT_COUNT_WIDTH-1:0] event_count_reg;

  wire l1a_accept = slot_present && fc_l1a_reg && (locked_reg || lock_now);
  wire resync = slot_present && fc_resync_reg;

  always @(posedge clk) begin
    if (rst) begin
      l1a_valid_reg   <= 1'b0;
      event_count_reg <= {`ABD_EVENT_COUNT_WIDTH{1'b0}};
    end else begin
      l1a_valid_reg <= l1a_accept;
      if (resync) begin
        event_count_reg <= {{(`ABD_EVENT_COUNT_WIDTH - 1) {1'b0}}, l1a_accept};
      end else if (l1a_accept) begin
        event_count_reg <= event_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (l1a_accept) begin
      l1a_bunch_reg <= crossing_bunch;
      l1a_orbit_reg <= crossing_orbit;
      l1a_event_reg <= resync ? {`ABD_EVENT_COUNT_WIDTH{1'b0}} : event_count_reg;
    end
  end

  assign m_l1a_valid = l1a_valid_reg;
  assign m_l1a_bunch = l1a_bunch_reg;
  assign m_l1a_orbit = l1a_orbit_reg;
  assign m_l1a_event = l1a_event_reg;

  // STATISTICS
  reg [STAT_WIDTH-1:0] bc0_errors_reg;
  reg [STAT_WIDTH-1:0] spacing_errors_reg;
  reg [STAT_WIDTH-1:0] events_reg;

  wire bc0_error = locked_reg && crossing && ((slot_present && fc_bc0_reg) != (bunch_reg == 0));

  always @(posedge clk) begin
    if (rst || stat_clear) begin
      bc0_errors_reg     <= {STAT_WIDTH{1'b0}};
      spacing_errors_reg <= {STAT_WIDTH{1'b0}};
      events_reg         <= {STAT_WIDTH{1'b0}};
    end else begin
      if (bc0_error && ~&bc0_errors_reg) bc0_errors_reg <= bc0_errors_reg + 1'b1;
      if (spacing_error && ~&spacing_errors_reg) spacing_errors_reg <= spacing_errors_reg + 1'b1;
      if (slot_start && ~&events_reg) events_reg <= events_reg + 1'b1;
    end
  end

  // CONFIGURATION PORT
  reg                           cfg_hit_reg;
  reg [`ABD_CFG_DATA_WIDTH-1:0] cfg_rdata_reg;
  reg                           cfg_select;
  reg [`ABD_CFG_DATA_WIDTH-1:0] cfg_value;

  always @* begin
    cfg_select = 1'b1;
    cfg_value  = {`ABD_CFG_DATA_WIDTH{1'b0}};
    case (cfg_addr)
      `ABD_ADDR_EVENT_COUNT: begin
        cfg_value = {{(`ABD_CFG_DATA_WIDTH - `ABD_EVENT_COUNT_WIDTH) {1'b0}}, event_count_reg};
      end
      `ABD_ADDR_ORBIT_COUNT: cfg_value = orbit_reg;
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_BC0: cfg_value = bc0_errors_reg;
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_FC_SPACING: cfg_value = spacing_errors_reg;
      `ABD_ADDR_CHIP_STAT_BASE + `ABD_CSTAT_EVENTS: cfg_value = events_reg;
      default: cfg_select = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      cfg_hit_reg   <= 1'b0;
      cfg_rdata_reg <= {`ABD_CFG_DATA_WIDTH{1'b0}};
    end else begin
      cfg_hit_reg <= cfg_valid && cfg_select;
      cfg_rdata_reg <= cfg_valid && cfg_select && !cfg_write ? cfg_value : {`ABD_CFG_DATA_WIDTH{1'b0}};
    end
  end

  assign cfg_rdata      = cfg_rdata_reg;
  assign cfg_hit        = cfg_hit_reg;

  // STATUS
  assign commit_pending = commit_pending_reg;
  assign commit_busy    = commit_busy_reg;
  assign commit_done    = commit_done_reg;
  assign active_epoch   = active_epoch_reg;
  assign sched_locked   = locked_reg;
  assign phase0         = phase0_reg;

endmodule
