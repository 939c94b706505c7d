module abd_sed_checker (
    input logic                                               clk,
    input logic                                               rst,
    input logic                                               s_hst_valid,
    input logic                                               s_hst_first,
    input logic [15:0]                                        s_hst_seq,
    input logic [1:0]                                         s_hst_row_valid,
    input logic [7:0]                                         s_hst_row,
    input logic                                               s_hst_event_end,
    input logic                                               cfg_valid,
    input logic                                               cfg_hit,
    input logic                                               m_sed_valid,
    input logic [15:0]                                        m_sed_seq,
    input logic [`ABD_SEED_WINDOW-1:0]                        m_sed_seed_valid,
    input logic [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0]    m_sed_seed_pos,
    input logic [`ABD_SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] m_sed_seed_weight,
    input logic [7:0]                                         m_sed_first_id,
    input logic [6:0]                                         m_sed_rows_done,
    input logic                                               m_sed_event_end,
    input logic [7:0]                                         m_sed_seed_count,
    input logic                                               m_sed_seed_cap,
    input logic                                               m_sed_window_cap
);

  localparam int LATENCY = 3;
  localparam int SLOTS = `ABD_SEED_WINDOW;
  localparam int WEIGHT_WIDTH = `ABD_SEED_WEIGHT_WIDTH;
  localparam int TOP_OCTAVE = 16 * (`ABD_SMOOTH_WIDTH - 1);

  // HANDSHAKES
  no_x_after_reset :
  assert property (@(posedge clk) disable iff (rst)
    !$isunknown({m_sed_valid, m_sed_event_end, m_sed_seed_valid}));

  cfg_answer_next_cycle :
  assert property (@(posedge clk) disable iff (rst) cfg_hit |-> $past(cfg_valid));

  message_latency :
  assert property (@(posedge clk) disable iff (rst) s_hst_valid |-> ##LATENCY m_sed_valid);

  event_end_latency :
  assert property (@(posedge clk) disable iff (rst) s_hst_event_end |-> ##LATENCY m_sed_event_end);

  event_end_finishes_rows :
  assert property (@(posedge clk) disable iff (rst)
    m_sed_valid |-> m_sed_event_end == (m_sed_rows_done == 7'd64));

  seeds_are_a_prefix :
  assert property (@(posedge clk) disable iff (rst)
    (m_sed_seed_valid & (m_sed_seed_valid + 1'b1)) == '0);

  seeds_only_in_messages :
  assert property (@(posedge clk) disable iff (rst) |m_sed_seed_valid |-> m_sed_valid);

  // EVENT FRAMING
  // u_peak clears its stored row at reset and at the event end instead of on the first message,
  // so an event must begin with its first message right after the previous end or a reset.
  bit between_events;

  always @(posedge clk) begin
    if (rst) between_events <= 1'b1;
    else if (s_hst_valid) between_events <= s_hst_event_end;
  end

  first_after_end :
  assert property (@(posedge clk) disable iff (rst) s_hst_valid |-> s_hst_first == between_events);

  // SEED SHARE OF THE DEADLINE
  // Smoothed rows below r at the input give seeds of the rows below r-1 exactly LATENCY cycles
  // later.
  wire [7:0] seed_rows_ready = s_hst_row + {7'd0, s_hst_row_valid[0]} + {7'd0, s_hst_row_valid[1]} -
      8'd1;
  wire [6:0] expected_rows_done = seed_rows_ready[7] ? 7'd0 :
      seed_rows_ready[6] ? 7'd63 : seed_rows_ready[6:0];

  rows_done_follows_smoothing :
  assert property (@(posedge clk) disable iff (rst)
    s_hst_valid && !s_hst_event_end |-> ##LATENCY m_sed_rows_done == $past(expected_rows_done, LATENCY));

  // SEED NUMBERING
  int next_id;
  int last_rows_done;
  bit open_event;
  logic [15:0] open_seq;

  always @(posedge clk) begin
    if (rst) begin
      next_id <= 0;
      last_rows_done <= 0;
      open_event <= 1'b0;
    end else if (m_sed_valid) begin
      if (open_event) begin
        same_event :
        assert (m_sed_seq == open_seq)
        else $error("seed message of event %h inside event %h", m_sed_seq, open_seq);
        rows_done_never_falls :
        assert (int'(m_sed_rows_done) >= last_rows_done)
        else $error("rows done fell from %0d to %0d", last_rows_done, m_sed_rows_done);
      end

      ids_consecutive :
      assert (int'(m_sed_first_id) == (open_event ? next_id : 0))
      else $error("first ID %0d, expected %0d", m_sed_first_id, open_event ? next_id : 0);

      ids_within_cap :
      assert (int'(m_sed_first_id) + $countones(m_sed_seed_valid) <= `ABD_SEEDS_MAX)
      else $error("seed IDs past the event cap");

      if (m_sed_event_end) begin
        count_matches_ids :
        assert (int'(m_sed_seed_count) == int'(m_sed_first_id) + $countones(m_sed_seed_valid))
        else $error("seed count %0d after %0d IDs", m_sed_seed_count,
                    int'(m_sed_first_id) + $countones(m_sed_seed_valid));
        open_event <= 1'b0;
        next_id <= 0;
        last_rows_done <= 0;
      end else begin
        open_event <= 1'b1;
        open_seq <= m_sed_seq;
        next_id <= int'(m_sed_first_id) + $countones(m_sed_seed_valid);
        last_rows_done <= int'(m_sed_rows_done);
      end
    end
  end

  // SEED WEIGHTS
  logic [SLOTS-1:0] weight_zero;
  logic [SLOTS-1:0] weight_top_octave;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      weight_zero[slot] = m_sed_seed_weight[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH] == '0;
      weight_top_octave[slot] = int'(m_sed_seed_weight[slot*WEIGHT_WIDTH+:WEIGHT_WIDTH]) >=
          TOP_OCTAVE;
    end
  end

  weight_only_with_seed :
  assert property (@(posedge clk) disable iff (rst) (~m_sed_seed_valid & ~weight_zero) == '0);

  // Seed positions and weights are checked against the model by the testbench
  wire unused = &{1'b0, s_hst_seq, m_sed_seed_pos};

  // COVER POINTS
  cover_weight_zero :
  cover property (@(posedge clk) disable iff (rst) (m_sed_seed_valid & weight_zero) != '0);

  cover_weight_top_octave :
  cover property (@(posedge clk) disable iff (rst) (m_sed_seed_valid & weight_top_octave) != '0);

  cover_full_cycle_with_weights :
  cover property (@(posedge clk) disable iff (rst) &m_sed_seed_valid && weight_zero == '0);

  cover_seed_cap :
  cover property (@(posedge clk) disable iff (rst) m_sed_event_end && m_sed_seed_cap);

  cover_window_cap :
  cover property (@(posedge clk) disable iff (rst) m_sed_event_end && m_sed_window_cap);

endmodule

bind abd_sed abd_sed_checker u_abd_sed_checker (
    .clk(clk),
    .rst(rst),
    .s_hst_valid(s_hst_valid),
    .s_hst_first(s_hst_first),
    .s_hst_seq(s_hst_seq),
    .s_hst_row_valid(s_hst_row_valid),
    .s_hst_row(s_hst_row),
    .s_hst_event_end(s_hst_event_end),
    .cfg_valid(cfg_valid),
    .cfg_hit(cfg_hit),
    .m_sed_valid(m_sed_valid),
    .m_sed_seq(m_sed_seq),
    .m_sed_seed_valid(m_sed_seed_valid),
    .m_sed_seed_pos(m_sed_seed_pos),
    .m_sed_seed_weight(m_sed_seed_weight),
    .m_sed_first_id(m_sed_first_id),
    .m_sed_rows_done(m_sed_rows_done),
    .m_sed_event_end(m_sed_event_end),
    .m_sed_seed_count(m_sed_seed_count),
    .m_sed_seed_cap(m_sed_seed_cap),
    .m_sed_window_cap(m_sed_window_cap)
);
