// Stimulus and expected-result files of one top-level case.
`include "abd_ctp_defs.vh"
module tb_ctp_reader
  import tb_ctp_pkg::*;
;

  string case_dir;
  int lane_file;
  int fc_file;
  int out_file;
  int apb_file;
  int event_file;

  int run_cycles;  // cycle 0 is the first with rst low
  int lock_cycle;  // fast-control slot of bunch 0 of orbit 0
  int lane_cycle;
  int fc_cycle;
  int resets_first[$];
  int resets_last[$];

  // OPEN AND RUN PARAMETERS
  function automatic int open_file(string name, bit required);
    int handle;
    handle = $fopen({case_dir, "/", name}, "r");
    if (handle == 0 && required) $display("FAIL reader: cannot open %s/%s", case_dir, name);
    return handle;
  endfunction

  // case.txt holds "key value" lines, and "reset first last" for every core reset
  task automatic open_case(output bit ok);
    int case_file;
    string key;
    int value;
    int last;
    ok = 1'b0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("FAIL reader: no +case=DIR given");
      return;
    end
    run_cycles = 0;
    lock_cycle = -1;
    lane_cycle = 0;
    fc_cycle = 0;
    case_file = open_file("case.txt", 1'b1);
    if (case_file == 0) return;
    while ($fscanf(case_file, " %s %d", key, value) == 2) begin
      if (key == "cycles") run_cycles = value;
      else if (key == "lock_cycle") lock_cycle = value;
      else if (key == "reset" && $fscanf(case_file, " %d", last) == 1) begin
        resets_first.push_back(value);
        resets_last.push_back(last);
      end
    end
    $fclose(case_file);
    lane_file = open_file("lanes.hex", 1'b1);
    fc_file = open_file("fc.hex", 1'b1);
    out_file = open_file("expected.hex", 1'b1);
    apb_file = open_file("apb.txt", 1'b0);
    load_checks();
    event_file = open_file("events.txt", 1'b0);
    ok = lane_file != 0 && fc_file != 0 && out_file != 0 && run_cycles > 0;
  endtask

  // LANE WORDS
  // One line per cycle from cycle 0: the valid mask and the words of lanes 15 down to 0.
  task automatic next_lane(output int cycle, output logic [`ABD_LANES-1:0] valid,
                           output logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] data, output bit ok);
    logic [`ABD_LANES*`ABD_LANE_WIDTH+`ABD_LANES-1:0] line;
    forever begin
      ok = $fscanf(lane_file, " %h", line) == 1;
      if (!ok) return;
      cycle = lane_cycle++;
      {valid, data} = line;
      if (valid != '0) return;
    end
  endtask

  // FAST-CONTROL SLOTS
  // One line per cycle: bit 0 s_fc_valid, bit 1 BC0, bit 2 L1A, bit 3 RESYNC.
  task automatic next_fc(output int cycle, output bit bc0, output bit l1a, output bit resync,
                         output bit ok);
    logic [3:0] value;
    forever begin
      ok = $fscanf(fc_file, " %h", value) == 1;
      if (!ok) return;
      cycle = fc_cycle++;
      {resync, l1a, bc0} = value[3:1];
      if (value[0]) return;
    end
  endtask

  // EXPECTED OUTPUT WORDS
  // One line per valid output word: cycle in hex, sof, the 256-bit word with lane 3 first.
  task automatic next_out(output int cycle, output bit sof,
                          output logic [`ABD_OUT_WIDTH-1:0] data, output bit ok);
    ok = $fscanf(out_file, " %h %d %h", cycle, sof, data) == 3;
  endtask

  // APB WRITES
  // One line per write as the model applies it: core cycle, byte address, data, refused.
  task automatic next_apb(output int at, output logic [15:0] addr, output logic [31:0] data,
                          output bit refused, output bit ok);
    ok = apb_file != 0 && $fscanf(apb_file, " %d %h %h %d", at, addr, data, refused) == 4;
  endtask

  // TESTBENCH CHECKS
  // Accesses that the model does not time, one a line: earliest core cycle, operation, byte
  // address, data, mask. Operations: r read compared under mask, re read refused, w write,
  // we write refused, wc write that an APB reset may cut, wt read repeated until the masked data
  // match, cut the check of an access cut by an APB reset (the register holds data if the core
  // performed it and mask if not), areset an APB reset as long as data in APB cycles, ec and oc
  // the EVENT_COUNT and ORBIT_COUNT registers against the slots sent, rx a read and wx a write
  // that the end of a core reset may still refuse (wx reads back data, or mask when refused).
  check_t checks[$];
  int next_check_index;

  task automatic load_checks();
    check_t item;
    int handle;
    handle = open_file("checks.txt", 1'b0);
    next_check_index = 0;
    if (handle == 0) return;
    while ($fscanf(handle, " %d %s %h %h %h", item.at, item.op, item.addr, item.data, item.mask)
           == 5)
      checks.push_back(item);
    $fclose(handle);
  endtask

  // APB resets are handed out apart, because they run beside the accesses
  task automatic next_check(output check_t item, output bit ok);
    ok = 1'b0;
    while (next_check_index < checks.size()) begin
      item = checks[next_check_index++];
      if (item.op == "areset") continue;
      ok = 1'b1;
      return;
    end
  endtask

  // EVENT BOOKKEEPING
  // One line per frame: seq, frame cycle, cells, clustered cells, sum of cluster cell counts.
  task automatic next_event(output int seq, output int frame, output int cells,
                            output int clustered, output int counted, output bit ok);
    ok = event_file != 0 && $fscanf(event_file, " %d %d %d %d %d", seq, frame, cells, clustered,
                                    counted) == 5;
  endtask

endmodule
