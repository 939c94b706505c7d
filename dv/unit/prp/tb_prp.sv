module tb_prp;

  localparam int LATENCY = 13;
  localparam int CSUM_BITS = 4 * `ABD_CSUM_WIDTH;
  localparam int RECORD_BITS = 4 * `ABD_OUT_WIDTH;
  localparam int RESET_CYCLE = 1500;  // earliest start of the reset in mid-traffic
  localparam int RESET_LENGTH = 3;
  localparam int WATCHDOG_CYCLES = 200000;

  logic clk;
  logic rst = 1'b1;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // DUT
  logic                          s_acc_valid = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0]     s_acc_seq = '0;
  logic [`ABD_SEED_ID_WIDTH-1:0] s_acc_base_id = '0;
  logic [3:0]                    s_acc_lane_valid = '0;
  logic [CSUM_BITS-1:0]          s_acc_csum = '0;
  logic                          s_acc_event_end = 1'b0;
  logic [`ABD_SEQ_WIDTH-1:0]     s_acc_event_seq = '0;
  logic [7:0]                    s_acc_cluster_count = '0;
  logic [`ABD_EVENT_E_WIDTH-1:0] s_acc_unclustered = '0;
  logic [`ABD_FLAG_WIDTH-1:0]    s_acc_event_flags = '0;
  logic                          m_prp_valid;
  logic [`ABD_SEQ_WIDTH-1:0]     m_prp_seq;
  logic [`ABD_SEED_ID_WIDTH-1:0] m_prp_base_id;
  logic [3:0]                    m_prp_lane_valid;
  logic [RECORD_BITS-1:0]        m_prp_record;
  logic                          m_prp_event_end;
  logic [`ABD_SEQ_WIDTH-1:0]     m_prp_event_seq;
  logic [7:0]                    m_prp_cluster_count;
  logic [`ABD_EVENT_E_WIDTH-1:0] m_prp_unclustered;
  logic [`ABD_FLAG_WIDTH-1:0]    m_prp_event_flags;

  abd_prp u_dut (.*);

  // EXPECTED TRANSFERS
  typedef struct {
    int                            due;
    bit                            event_end;
    logic [`ABD_SEQ_WIDTH-1:0]     seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [3:0]                    lane_valid;
    logic [RECORD_BITS-1:0]        record;
    logic [7:0]                    count;
    logic [31:0]                   unclustered;
    logic [`ABD_FLAG_WIDTH-1:0]    flags;
  } transfer_t;

  transfer_t pending[$];
  int expected_file;
  int cycle;
  int errors;
  int records_checked;
  int timed_checked;
  int untimed_checked;
  int shared_checked;
  int ends_checked;
  int dropped;
  int reset_start;
  int back_to_back;
  int shared;
  bit reset_before;
  bit end_before;

  initial begin
    cycle = 0;
    errors = 0;
    records_checked = 0;
    timed_checked = 0;
    untimed_checked = 0;
    shared_checked = 0;
    ends_checked = 0;
    dropped = 0;
    reset_start = 0;
    back_to_back = 0;
    shared = 0;
    reset_before = 1'b1;
    end_before = 1'b0;
  end

  function automatic transfer_t read_expected(input bit event_end);
    transfer_t item;
    string tag;
    int fields;
    item = '{default: '0};
    item.event_end = event_end;
    if (event_end) begin
      fields = $fscanf(expected_file, " %s %h %h %h %h", tag, item.seq, item.count, item.unclustered,
                       item.flags);
      if (fields != 5 || tag != "E") $fatal(1, "expected file out of step at an event end");
    end else begin
      fields = $fscanf(expected_file, " %h %h %h %h", item.seq, item.base_id, item.lane_valid,
                       item.record);
      if (fields != 4) $fatal(1, "expected file out of step at a cluster transfer");
    end
    return item;
  endfunction

  // DRIVER
  initial begin
    int stimulus_file;
    logic valid, event_end;
    logic [`ABD_SEQ_WIDTH-1:0] seq, event_seq;
    logic [`ABD_SEED_ID_WIDTH-1:0] base_id;
    logic [3:0] lane_valid;
    logic [CSUM_BITS-1:0] csum;
    logic [7:0] count;
    logic [31:0] unclustered;
    logic [`ABD_FLAG_WIDTH-1:0] flags;
    transfer_t item;
    string folder;

    if (!$value$plusargs("dir=%s", folder)) folder = "build/prp_out";
    stimulus_file = $fopen({folder, "/prp_stimulus.txt"}, "r");
    expected_file = $fopen({folder, "/prp_expected.txt"}, "r");
    if (stimulus_file == 0 || expected_file == 0) $fatal(1, "stimulus files missing");

    repeat (4) @(negedge clk);
    rst = 1'b0;

    while ($fscanf(stimulus_file, " %h %h %h %h %h %h %h %h %h %h", valid, seq, base_id, lane_valid, csum,
                   event_end, event_seq, count, unclustered, flags) == 10) begin
      @(negedge clk);
      s_acc_valid         = valid;
      s_acc_seq           = seq;
      s_acc_base_id       = base_id;
      s_acc_lane_valid    = lane_valid;
      s_acc_csum          = csum;
      s_acc_event_end     = event_end;
      s_acc_event_seq     = event_seq;
      s_acc_cluster_count = count;
      s_acc_unclustered   = unclustered;
      s_acc_event_flags   = flags;

      // The reset starts on the first cycle from RESET_CYCLE that still has a transfer in the
      // pipeline, so it cuts traffic whatever the gaps of the stimulus. Transfers already queued
      // that it catches are dropped.
      if (reset_start == 0 && cycle + 1 >= RESET_CYCLE &&
          (valid || event_end || (pending.size() != 0 && pending[$].due > cycle + 1))) begin
        reset_start = cycle + 1;
        while (pending.size() != 0 && pending[$].due > reset_start) begin
          void'(pending.pop_back());
          dropped++;
        end
      end
      rst = reset_start != 0 && cycle + 1 < reset_start + RESET_LENGTH;

      // The transfer is sampled at the next rising edge, cycle + 1. An event end beside a group
      // belongs to the previous event, so it is taken first.
      for (int kind = 1; kind >= 0; kind--) begin
        if (kind == 0 ? valid : event_end) begin : expected_transfer
          item = read_expected(kind == 1);
          item.due = cycle + 1 + LATENCY;
          if (reset_start != 0 && cycle + 1 < reset_start + RESET_LENGTH) dropped++;
          else pending.push_back(item);
        end
      end
    end

    @(negedge clk);
    s_acc_valid     = 1'b0;
    s_acc_event_end = 1'b0;
    repeat (LATENCY + 4) @(negedge clk);

    if (pending.size() != 0) begin
      $display("FAIL %0d expected transfers never appeared", pending.size());
      errors++;
    end
    if (records_checked == 0 || ends_checked == 0 || dropped == 0 || back_to_back == 0 || shared == 0 ||
        timed_checked == 0 || untimed_checked == 0 || shared_checked == 0)
    begin
      $display("FAIL a kind of transfer was never checked");
      errors++;
    end
    $display("prp: %0d cluster transfers and %0d event ends checked, %0d dropped by the reset",
             records_checked, ends_checked, dropped);
    $display("prp: reset on cycles %0d to %0d", reset_start, reset_start + RESET_LENGTH - 1);
    $display("prp: %0d event ends right after another, %0d beside a cluster transfer", back_to_back,
             shared);
    $display("prp: %0d clusters with time valid and %0d without checked", timed_checked,
             untimed_checked);
    $display("prp: %0d clusters with shared cells checked", shared_checked);
    if (errors == 0) $display("PASS tb_prp");
    $finish;
  end

  // MONITOR
  initial forever begin
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog");

    // Outputs seen on this edge were set on the previous one
    if (!reset_before && m_prp_event_end) begin
      if (end_before) back_to_back++;
      if (m_prp_valid) shared++;
    end
    if (!reset_before && (m_prp_valid || m_prp_event_end)) begin
      for (int kind = 1; kind >= 0; kind--) begin
        if (kind == 0 ? m_prp_valid : m_prp_event_end) begin : observed_transfer
          transfer_t item;
          if (pending.size() == 0 || pending[0].event_end != (kind == 1)) begin
            $display("FAIL cycle %0d: unexpected %s", cycle, kind != 0 ? "event end" : "cluster transfer");
            errors++;
          end else begin
            item = pending.pop_front();
            if (item.due != cycle) begin
              $display("FAIL cycle %0d: transfer due on cycle %0d", cycle, item.due);
              errors++;
            end
            if (kind == 1) begin
              ends_checked++;
              if ({m_prp_event_seq, m_prp_cluster_count, m_prp_unclustered, m_prp_event_flags} !==
                  {item.seq, item.count, item.unclustered, item.flags}) begin
                $display("FAIL cycle %0d: event end %h %h %h %h, expected %h %h %h %h", cycle,
                         m_prp_event_seq, m_prp_cluster_count, m_prp_unclustered, m_prp_event_flags,
                         item.seq, item.count, item.unclustered, item.flags);
                errors++;
              end
            end else begin
              records_checked++;
              if ({m_prp_seq, m_prp_base_id, m_prp_lane_valid} !== {item.seq, item.base_id, item.lane_valid}) begin
                $display("FAIL cycle %0d: seq %h base %h lanes %b, expected %h %h %b", cycle, m_prp_seq,
                         m_prp_base_id, m_prp_lane_valid, item.seq, item.base_id, item.lane_valid);
                errors++;
              end
              for (int lane = 0; lane < 4; lane++) begin
                if (item.lane_valid[lane]) begin
                  if (item.record[lane*256+`ABD_REC_TIME_VALID]) timed_checked++;
                  else untimed_checked++;
                  if (item.record[lane*256+48+:`ABD_SHARED_WIDTH] != 0) shared_checked++;
                  for (int field = 0; field < 16; field++) begin
                    if (m_prp_record[lane*256+field*16+:16] !== item.record[lane*256+field*16+:16]) begin
                      $display("FAIL cycle %0d: base %0d lane %0d bits %0d+:16 got %h expected %h", cycle,
                               item.base_id, lane, field * 16, m_prp_record[lane*256+field*16+:16],
                               item.record[lane*256+field*16+:16]);
                      errors++;
                    end
                  end
                end
              end
            end
          end
        end
      end
    end

    if (pending.size() != 0 && pending[0].due < cycle) begin
      $display("FAIL cycle %0d: transfer due on cycle %0d missing", cycle, pending[0].due);
      errors++;
      void'(pending.pop_front());
    end
    reset_before = rst;
    end_before = m_prp_event_end;
    if (errors > 20) $fatal(1, "too many errors");
  end

endmodule
