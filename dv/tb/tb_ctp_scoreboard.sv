// Compares the captured frames with the expected words and checks every frame header.
`include "abd_ctp_defs.vh"
module tb_ctp_scoreboard
  import tb_ctp_pkg::*;
;

  localparam int SHOWN_MAX = 6;

  typedef struct {
    int seq;
    int frame;
    int cells;
    int clustered;
    int counted;
    int shared;
  } event_t;

  word_t expected[$];
  event_t events[int];  // model bookkeeping by frame header cycle, since seq restarts at a reset
  int frame_latency[$];  // per observed frame, -1 when its crossing was not seen
  int frame_epoch[$];
  int frame_cycle[$];

  int horizon;  // the model's files end here
  int mismatches;
  int balance_errors;
  int latency_errors;
  int cell_errors;
  int frames;
  int compared;

  initial begin
    mismatches = 0;
    balance_errors = 0;
    latency_errors = 0;
    cell_errors = 0;
    frames = 0;
    compared = 0;
  end

  function automatic logic [63:0] lane_of(input logic [`ABD_OUT_WIDTH-1:0] data, input int lane);
    return data[64*lane+:64];
  endfunction

  function automatic void show(input string what, input int cycle,
                               input logic [`ABD_OUT_WIDTH-1:0] want,
                               input logic [`ABD_OUT_WIDTH-1:0] seen);
    mismatches++;
    if (mismatches > SHOWN_MAX) return;
    $display("out: %s at cycle %0d", what, cycle);
    for (int lane = 0; lane < `ABD_OUT_LANES; lane++)
      if (lane_of(want, lane) !== lane_of(seen, lane))
        $display("  lane %0d expected 0x%016h observed 0x%016h", lane, lane_of(want, lane),
                 lane_of(seen, lane));
  endfunction

  // WORD COMPARISON
  // Both lists are in cycle order, so a missing or extra word shows as a cycle mismatch.
  function automatic void compare(ref word_t observed[$]);
    int index_expected = 0;
    int index_observed = 0;
    while (observed.size() > 0 && observed[$].cycle >= horizon) void'(observed.pop_back());
    while (index_expected < expected.size() || index_observed < observed.size()) begin
      word_t want;
      word_t seen;
      if (index_expected < expected.size()) want = expected[index_expected];
      if (index_observed < observed.size()) seen = observed[index_observed];
      if (index_observed == observed.size() ||
          (index_expected < expected.size() && want.cycle < seen.cycle)) begin
        show(want.sof ? "missing header" : "missing word", want.cycle, want.data, '0);
        index_expected++;
      end else if (index_expected == expected.size() || seen.cycle < want.cycle) begin
        show(seen.sof ? "unexpected header" : "unexpected word", seen.cycle, '0, seen.data);
        index_observed++;
      end else begin
        if (want.data !== seen.data || want.sof != seen.sof)
          show(want.sof != seen.sof ? "sof mismatch" : "word mismatch", want.cycle, want.data,
               seen.data);
        compared++;
        index_expected++;
        index_observed++;
      end
    end
  endfunction

  // FRAME HEADERS
  // Sent energies plus the energy not sent plus the unclustered energy give the input total.
  function automatic void check_frames(ref word_t observed[$]);
    int index = 0;
    while (index < observed.size()) begin
      logic [31:0] total;
      logic [31:0] unclustered;
      logic [31:0] not_sent;
      logic [31:0] balance;
      int seq;
      int slots;
      int sent_cells;
      int sent_shared;
      int received;
      bit split_mode;
      if (!observed[index].sof || observed[index].cycle + int'(observed[index].data[`ABD_FH_SLOTS]) >=
          horizon) begin
        index++;
        continue;
      end
      frames++;
      total = lane_of(observed[index].data, 2)[63:32];
      unclustered = lane_of(observed[index].data, 2)[31:0];
      not_sent = lane_of(observed[index].data, 3)[63:32];
      seq = int'(observed[index].data[`ABD_FH_SEQ]);
      slots = int'(observed[index].data[`ABD_FH_SLOTS]);
      split_mode = observed[index].data[`ABD_FH_SPLIT_MODE];
      balance = unclustered + not_sent;
      sent_cells = 0;
      sent_shared = 0;
      received = 0;
      for (int slot = 1; slot <= slots && index + slot < observed.size(); slot++) begin
        word_t record = observed[index+slot];
        if (record.sof || record.cycle != observed[index].cycle + slot) break;
        received++;
        if (record.data[`ABD_REC_VALID]) begin
          balance += record.data[`ABD_REC_ENERGY];
          sent_cells += int'(record.data[`ABD_REC_COUNT]);
          sent_shared += int'(record.data[`ABD_REC_SHARED]);
        end
      end
      // A frame cut short by a core reset cannot balance; its missing words are reported by the
      // word comparison with the model
      if (received == slots && balance != total && balance_errors++ < SHOWN_MAX)
        $display("frame seq %0d at cycle %0d: energy balance 0x%08h, input total 0x%08h", seq,
                 observed[index].cycle, balance, total);
      // A cell joins at most one cluster with split mode clear. In split mode a shared cell is a
      // member of exactly two clusters, so it counts twice in the cell counts and in the shared
      // counts.
      if (events.exists(observed[index].cycle)) begin
        event_t model = events[observed[index].cycle];
        if ((model.clustered + model.shared != model.counted || model.clustered > model.cells ||
             model.shared > model.clustered || (!split_mode && model.shared != 0) ||
             sent_cells > model.counted || sent_shared > 2 * model.shared) &&
            cell_errors++ < SHOWN_MAX)
          $display("frame seq %0d (model seq %0d, split mode %0d): %0d cells, %0d clustered, %0d shared, %0d in clusters, %0d sent, %0d sent shared",
                   seq, model.seq, split_mode, model.cells, model.clustered, model.shared,
                   model.counted, sent_cells, sent_shared);
      end
      index++;
    end
  endfunction

  // FRAME LATENCY
  // Every frame of an epoch starts the same number of cycles after its last input word.
  function automatic void check_latency();
    int first_latency = -1;
    int first_epoch = -1;
    int measured = 0;
    for (int index = 0; index < frame_latency.size(); index++) begin
      if (frame_latency[index] < 0) continue;
      if (first_epoch != frame_epoch[index]) begin
        if (measured > 0)
          $display("latency: %0d frames of epoch %0d start %0d cycles after their last input word",
                   measured, first_epoch, first_latency);
        first_epoch = frame_epoch[index];
        first_latency = frame_latency[index];
        measured = 0;
      end
      measured++;
      if (frame_latency[index] != first_latency && latency_errors++ < SHOWN_MAX)
        $display("latency: frame at cycle %0d starts %0d cycles after its last input word, not %0d",
                 frame_cycle[index], frame_latency[index], first_latency);
    end
    if (measured > 0)
      $display("latency: %0d frames of epoch %0d start %0d cycles after their last input word",
               measured, first_epoch, first_latency);
  endfunction

  function automatic int errors();
    return mismatches + balance_errors + latency_errors + cell_errors;
  endfunction

endmodule
