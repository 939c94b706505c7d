// Sends one fast-control slot per crossing with BC0, L1A and RESYNC, and logs what it sent.
`include "abd_ctp_defs.vh"
module tb_fc_bfm (
    input  logic clk,
    input  logic rst,
    input  int   cycle,
    input  logic m_throttle,
    output logic s_fc_valid,
    output logic s_fc_bc0,
    output logic s_fc_l1a,
    output logic s_fc_resync
);

  localparam longint CROSSING_RATE_KHZ = 40000;

  // SETTINGS
  int first_cycle;  // first slot
  int lock_cycle;  // slot of bunch 0 of orbit 0
  int end_cycle;
  int orbit_lengths[$];  // from the lock, the last repeating
  int bc0_flag[int];  // crossing -> BC0 flag replacing the default
  logic [2:0] extra_slots[int];  // cycle -> {bc0, l1a, resync} of a misplaced slot
  bit dropped[int];  // cycles without their slot
  bit l1a_list[int];
  bit resync_list[int];
  bit poisson;
  int rate_khz;
  longint unsigned random_state;
  bit obey_throttle;
  int throttle_delay;  // D: an L1A is held back when throttle was high D crossings earlier
  int l1a_first;
  int l1a_last;  // -1 for the end of the run

  // STATE AND LOGS
  int bc0_cycles[$];  // cycle of bunch 0 of every orbit since the last core reset
  bit throttle_seen[int];  // by crossing
  int slots;
  int l1as;
  int suppressed;
  int throttle_crossings;
  int throttle_high;
  int event_count;  // what EVENT_COUNT must read: L1As since the last RESYNC or core reset
  int sent_file;
  int throttle_file;

  initial begin
    s_fc_valid = 1'b0;
    s_fc_bc0 = 1'b0;
    s_fc_l1a = 1'b0;
    s_fc_resync = 1'b0;
    slots = 0;
    l1as = 0;
    suppressed = 0;
    throttle_crossings = 0;
    throttle_high = 0;
    event_count = 0;
    first_cycle = 0;
    lock_cycle = 0;
    end_cycle = 0;
    poisson = 1'b0;
    rate_khz = 0;
    random_state = 64'd1;
    obey_throttle = 1'b0;
    throttle_delay = 0;
    l1a_first = 0;
    l1a_last = -1;
    sent_file = 0;
    throttle_file = 0;
  end

  // The core restarts its counters at the first BC0 after a reset
  initial begin
    forever begin
      @(posedge clk);
      if (rst) begin
        bc0_cycles.delete();
        event_count = 0;
      end
    end
  end

  // SETTINGS FILE
  // fc.txt: first, lock and end cycles, one orbit line per orbit length, then bc0, extra, drop,
  // l1a (poisson, rate, seed, obey, delay, first, last), l1a_at and resync lines by crossing
  task automatic configure(input string case_dir, output bit ok);
    int handle;
    string key;
    int value;
    int extra[5];
    int settings[7];
    ok = 1'b0;
    handle = $fopen({case_dir, "/fc.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL fast control: cannot open %s/fc.txt", case_dir);
      return;
    end
    while ($fscanf(handle, " %s", key) == 1) begin
      case (key)
        "first": void'($fscanf(handle, " %d", first_cycle));
        "lock": void'($fscanf(handle, " %d", lock_cycle));
        "end": void'($fscanf(handle, " %d", end_cycle));
        "orbit": if ($fscanf(handle, " %d", value) == 1) orbit_lengths.push_back(value);
        "bc0": if ($fscanf(handle, " %d %d", value, extra[0]) == 2) bc0_flag[value] = extra[0];
        "extra":
        if ($fscanf(handle, " %d %d %d %d %d", extra[0], extra[1], extra[2], extra[3], extra[4])
            == 5) begin
          value = lock_cycle + `ABD_CYCLES_PER_BX * extra[0] + extra[1];
          extra_slots[value] = {extra[2] != 0, extra[3] != 0, extra[4] != 0};
        end
        "drop":
        if ($fscanf(handle, " %d %d", extra[0], extra[1]) == 2) begin
          value = lock_cycle + `ABD_CYCLES_PER_BX * extra[0] + extra[1];
          dropped[value] = 1'b1;
        end
        "l1a":
        if ($fscanf(handle, " %d %d %d %d %d %d %d", settings[0], settings[1], settings[2],
                    settings[3], settings[4], settings[5], settings[6]) == 7) begin
          if (settings[0] != 0) set_poisson(settings[1], settings[2]);
          obey_throttle = settings[3] != 0;
          throttle_delay = settings[4];
          l1a_first = settings[5];
          l1a_last = settings[6];
        end
        "l1a_at": if ($fscanf(handle, " %d", value) == 1) l1a_list[value] = 1'b1;
        "resync": if ($fscanf(handle, " %d", value) == 1) resync_list[value] = 1'b1;
        default: begin
          $display("FAIL fast control: unknown key %0s in fc.txt", key);
          $fclose(handle);
          return;
        end
      endcase
    end
    $fclose(handle);
    ok = orbit_lengths.size() > 0 && end_cycle > 0;
  endtask

  // POISSON SOURCE
  // One Bernoulli draw per crossing at rate / 40 MHz, from a seeded xorshift generator
  task automatic set_poisson(input int rate, input int seed);
    poisson = 1'b1;
    rate_khz = rate;
    random_state = 64'h9E3779B97F4A7C15 ^ longint'(seed);
  endtask

  function automatic bit draw();
    longint unsigned value;
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    value = random_state >> 32;
    return value * CROSSING_RATE_KHZ < longint'(rate_khz) << 32;
  endfunction

  // PLAYER
  // Throttle is sampled on every phase 0 cycle, the cycle on which a slot is driven
  task automatic play(input string case_dir);
    int next_orbit;
    int orbit_index;
    sent_file = $fopen({case_dir, "/l1a_sent.txt"}, "w");
    throttle_file = $fopen({case_dir, "/throttle.txt"}, "w");
    next_orbit = 0;
    orbit_index = 0;
    while (cycle < end_cycle) begin
      @(negedge clk);
      s_fc_valid = 1'b0;
      s_fc_bc0 = 1'($urandom_range(1));
      s_fc_l1a = 1'($urandom_range(1));
      s_fc_resync = 1'($urandom_range(1));
      if (cycle >= first_cycle && (cycle - first_cycle) % `ABD_CYCLES_PER_BX == 0) begin
        int crossing;
        bit bc0;
        bit l1a;
        bit resync;
        crossing = (cycle - lock_cycle) / `ABD_CYCLES_PER_BX;
        throttle_seen[crossing] = m_throttle;
        if (crossing >= 0) begin
          $fdisplay(throttle_file, "%0d %0d", crossing, m_throttle);
          throttle_crossings++;
          throttle_high += int'(m_throttle);
        end
        bc0 = crossing == next_orbit;
        if (bc0) begin
          next_orbit += orbit_lengths[orbit_index];
          if (orbit_index < orbit_lengths.size() - 1) orbit_index++;
        end
        if (bc0_flag.exists(crossing)) bc0 = bc0_flag[crossing] != 0;
        l1a = pick_l1a(crossing);
        resync = resync_list.exists(crossing);
        if (!dropped.exists(cycle)) drive(crossing, bc0, l1a, resync);
      end else if (extra_slots.exists(cycle)) begin
        s_fc_valid = 1'b1;
        {s_fc_bc0, s_fc_l1a, s_fc_resync} = extra_slots[cycle];
      end
    end
    idle();
    $fclose(sent_file);
    $fclose(throttle_file);
  endtask

  function automatic bit pick_l1a(input int crossing);
    bit wanted;
    int earlier;
    if (crossing < l1a_first || (l1a_last >= 0 && crossing > l1a_last)) return 1'b0;
    wanted = poisson ? draw() : l1a_list.exists(crossing);
    earlier = crossing - throttle_delay;
    if (wanted && obey_throttle && throttle_seen.exists(earlier) && throttle_seen[earlier]) begin
      suppressed++;
      return 1'b0;
    end
    return wanted;
  endfunction

  task automatic drive(input int crossing, input bit bc0, input bit l1a, input bit resync);
    s_fc_valid = 1'b1;
    s_fc_bc0 = bc0;
    s_fc_l1a = l1a;
    s_fc_resync = resync;
    slots++;
    if (resync) event_count = 0;
    if (l1a) begin
      l1as++;
      event_count = (event_count + 1) % (1 << `ABD_EVENT_COUNT_WIDTH);
    end
    if (bc0) bc0_cycles.push_back(cycle);
    if ((l1a || resync) && crossing >= 0)
      $fdisplay(sent_file, "%0d %0d %0d", crossing, resync, l1a);
  endtask

  task automatic idle();
    @(negedge clk);
    s_fc_valid = 1'b0;
    s_fc_bc0 = 1'b0;
    s_fc_l1a = 1'b0;
    s_fc_resync = 1'b0;
  endtask

  function automatic int orbit_count();
    return bc0_cycles.size() == 0 ? 0 : bc0_cycles.size() - 1;
  endfunction

  // Cycle of a crossing from the header tags, or -1 when that orbit was not seen
  function automatic int crossing_cycle(input longint orbit, input int bunch);
    if (orbit >= longint'(bc0_cycles.size())) return -1;
    return bc0_cycles[orbit] + `ABD_CYCLES_PER_BX * bunch;
  endfunction

endmodule
