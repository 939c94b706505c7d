// Stimulus and expected-result files of one top-level case.
`include "abd_ctp_defs.vh"
module tb_ctp_reader
  import tb_ctp_pkg::*;
;

  string case_dir;
  int packet_file;
  int out_file;
  int apb_file;
  int event_file;

  int run_cycles;  // cycle 0 is the first with rst low
  int lock_cycle;  // fast-control slot of bunch 0 of orbit 0
  int rdo_mode;
  int rdo_seed;
  int rdo_duty;  // per mille
  int resets_first[$];
  int resets_last[$];
  int busy_resets[$];  // first cycles that must meet a readout word with throttle low
  int pclk_ps;  // APB clock period, 0 for the testbench default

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
    rdo_mode = 1;
    rdo_seed = 1;
    rdo_duty = 600;
    pclk_ps = 0;
    case_file = open_file("case.txt", 1'b1);
    if (case_file == 0) return;
    while ($fscanf(case_file, " %s %d", key, value) == 2) begin
      if (key == "cycles") run_cycles = value;
      else if (key == "lock_cycle") lock_cycle = value;
      else if (key == "rdo_mode") rdo_mode = value;
      else if (key == "rdo_seed") rdo_seed = value;
      else if (key == "rdo_duty") rdo_duty = value;
      else if (key == "reset_busy") busy_resets.push_back(value);
      else if (key == "pclk_ps") pclk_ps = value;
      else if (key == "reset" && $fscanf(case_file, " %d", last) == 1) begin
        resets_first.push_back(value);
        resets_last.push_back(last);
      end
    end
    $fclose(case_file);
    packet_file = open_file("packets.txt", 1'b1);
    out_file = open_file("expected.hex", 1'b1);
    apb_file = open_file("apb.txt", 1'b0);
    load_checks();
    event_file = open_file("events.txt", 1'b0);
    ok = packet_file != 0 && out_file != 0 && run_cycles > 0;
  endtask

  // LANE TRANSACTIONS
  // packets.txt starts with first_read, skew and fault lines. Then every event slot has a line
  // "packet index start P bunch", a "tc lane T" line with 2T records for each lane that has a
  // TC section, and a "towers n" line with n pairs of tower index and partial energy.
  int first_read;
  int skew[`ABD_LANES];
  lane_fault_t faults[$];
  bit packet_pending;

  task automatic read_lane_settings(output bit ok);
    string key;
    lane_fault_t fault;
    ok = 1'b0;
    packet_pending = 1'b0;
    while (!packet_pending && $fscanf(packet_file, " %s", key) == 1) begin
      case (key)
        "first_read": void'($fscanf(packet_file, " %d", first_read));
        "skew":
        for (int lane = 0; lane < `ABD_LANES; lane++)
          void'($fscanf(packet_file, " %d", skew[lane]));
        "fault":
        if ($fscanf(packet_file, " %d %d %s %d %d", fault.index, fault.lane, fault.kind, fault.word,
                    fault.cycles) == 5)
          faults.push_back(fault);
        "packet": packet_pending = 1'b1;
        default: begin
          $display("FAIL reader: unknown key %0s in packets.txt", key);
          return;
        end
      endcase
    end
    ok = 1'b1;
  endtask

  task automatic next_packet(output lane_packet packet, output bit ok);
    string key;
    int lane;
    int count;
    int tower;
    logic [15:0] energy;
    logic [31:0] records[2];
    ok = 1'b0;
    if (!packet_pending) return;
    packet = new;
    if ($fscanf(packet_file, " %d %d %d %d", packet.index, packet.start, packet.p, packet.bunch)
        != 4) begin
      $display("FAIL reader: short packet line in packets.txt");
      return;
    end
    forever begin
      if ($fscanf(packet_file, " %s", key) != 1) break;
      if (key == "tc" && $fscanf(packet_file, " %d %d", lane, count) == 2) begin
        if (lane < 0 || lane >= `ABD_LANES) begin
          $display("FAIL reader: lane %0d in packet %0d of packets.txt", lane, packet.index);
          return;
        end
        for (int index = 0; index < count; index++) begin
          void'($fscanf(packet_file, " %h %h", records[0], records[1]));
          packet.tc[lane].push_back(records[0]);
          packet.tc[lane].push_back(records[1]);
        end
      end else if (key == "towers" && $fscanf(packet_file, " %d", count) == 1) begin
        for (int index = 0; index < count; index++) begin
          void'($fscanf(packet_file, " %d %h", tower, energy));
          packet.tower.push_back(tower);
          packet.tower_energy.push_back(energy);
        end
        break;
      end else begin
        $display("FAIL reader: unexpected %0s in packet %0d of packets.txt", key, packet.index);
        return;
      end
    end
    ok = 1'b1;
    packet_pending = $fscanf(packet_file, " %s", key) == 1 && key == "packet";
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
  // the EVENT_COUNT and ORBIT_COUNT registers against the slots sent, rc a read near a core reset
  // whose outcome the testbench takes from the pclk edges around it, and rl and rf such reads set
  // up to end on the second and the third pclk edge after rst falls.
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
  // One line per frame: seq, frame cycle, cells, clustered cells, sum of cluster cell counts,
  // shared cells.
  task automatic next_event(output int seq, output int frame, output int cells,
                            output int clustered, output int counted, output int shared,
                            output bit ok);
    ok = event_file != 0 && $fscanf(event_file, " %d %d %d %d %d %d", seq, frame, cells,
                                    clustered, counted, shared) == 6;
  endtask

endmodule
