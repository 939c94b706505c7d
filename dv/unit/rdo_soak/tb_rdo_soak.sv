// Long readout run of abd_rdo alone, fed model frames and towers and throttled Poisson L1As.
`include "abd_ctp_defs.vh"
module tb_rdo_soak;

  localparam int CLK_HALF_PS = 1389;  // 360 MHz
  localparam int PCLK_HALF_PS = 4999;  // about 100 MHz, drifting against clk
  localparam int RESET_CYCLES = 32;
  localparam int CYCLES_PER_BX = `ABD_CYCLES_PER_BX;
  localparam longint CROSSING_RATE_KHZ = 40000;
  localparam int TOWER_ROWS = 32;
  localparam int TOWER_LEAD = 12;  // first tower row after the slot's last word, in cycles
  localparam int TAIL_CROSSINGS = 100;  // after the last packet
  localparam int STATISTICS = 7;  // CHIP_STAT[9] to CHIP_STAT[15]
  localparam logic [15:0] STAT_ADDR = 16'h0A24;

  // CLOCKS AND RESETS
  logic clk;
  logic pclk;
  logic rst;
  logic presetn;
  logic rst_sampled;
  int cycle;  // index of the next rising edge of clk, 0 being the first with rst low

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(777);
    forever #(PCLK_HALF_PS) pclk = ~pclk;
  end

  initial begin
    cycle = -RESET_CYCLES;
    rst = 1'b1;
    presetn = 1'b0;
    rst_sampled = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_sampled <= rst;
  end

  // DESIGN
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`ABD_CFG_UNITS-1:0] cfg_valid;
  logic [`ABD_CFG_UNITS-1:0] cfg_write;
  logic [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  logic [`ABD_CFG_WDATA_COPY_WIDTH-1:0] cfg_wdata;
  logic [`ABD_CFG_BANK_UNITS-1:0] cfg_bank;
  logic [`ABD_CFG_BANK_UNITS-1:0] cfg_copy;
  logic [`ABD_CFG_CLEAR_UNITS-1:0] stat_clear;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars0;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars1;
  logic commit_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sched_locked;
  logic phase0;
  logic l1a_valid;
  logic [`ABD_BUNCH_WIDTH-1:0] l1a_bunch;
  logic [`ABD_ORBIT_WIDTH-1:0] l1a_orbit;
  logic [`ABD_EVENT_COUNT_WIDTH-1:0] l1a_event;
  logic sch_valid;
  logic sch_first;
  logic [`ABD_SEQ_WIDTH-1:0] sch_seq;
  logic [`ABD_OUT_WIDTH-1:0] out_data;
  logic out_valid;
  logic out_sof;
  logic twr_valid;
  logic [`ABD_SEQ_WIDTH-1:0] twr_seq;
  logic [`ABD_TOWER_ROW_WIDTH-1:0] twr_row;
  logic [`ABD_RDO_TOWER_ROW_WIDTH-1:0] twr_sums;
  logic [`ABD_TOWER_NONZERO_WIDTH-1:0] twr_nonzero;
  logic twr_saturated;
  logic [63:0] rdo_data;
  logic rdo_valid;
  logic rdo_last;
  logic rdo_ready;
  logic throttle;

  abd_rdo u_dut (
      .pclk           (pclk),
      .presetn        (presetn),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .clk            (clk),
      .rst            (rst),
      .cfg_valid      (cfg_valid),
      .cfg_write      (cfg_write),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_bank       (cfg_bank),
      .cfg_copy       (cfg_copy),
      .stat_clear     (stat_clear),
      .cfg_rdata      ('0),
      .cfg_hit        (1'b0),
      .cfg_scalars0   (cfg_scalars0),
      .cfg_scalars1   (cfg_scalars1),
      .commit_req     (commit_req),
      .commit_pending (1'b0),
      .commit_busy    (1'b0),
      .commit_done    (1'b0),
      .active_epoch   (1'b0),
      .sched_locked   (sched_locked),
      .phase0         (phase0),
      .s_l1a_valid    (l1a_valid),
      .s_l1a_bunch    (l1a_bunch),
      .s_l1a_orbit    (l1a_orbit),
      .s_l1a_event    (l1a_event),
      .s_sch_valid    (sch_valid),
      .s_sch_first    (sch_first),
      .s_sch_seq      (sch_seq),
      .s_out_data     (out_data),
      .s_out_valid    (out_valid),
      .s_out_sof      (out_sof),
      .s_twr_valid    (twr_valid),
      .s_twr_seq      (twr_seq),
      .s_twr_row      (twr_row),
      .s_twr_sums     (twr_sums),
      .s_twr_nonzero  (twr_nonzero),
      .s_twr_saturated(twr_saturated),
      .m_rdo_data     (rdo_data),
      .m_rdo_valid    (rdo_valid),
      .m_rdo_last     (rdo_last),
      .m_rdo_ready    (rdo_ready),
      .m_throttle     (throttle)
  );

  tb_rdo_sink u_sink (
      .clk        (clk),
      .rst_sampled(rst_sampled),
      .cycle      (cycle),
      .m_rdo_data (rdo_data),
      .m_rdo_valid(rdo_valid),
      .m_rdo_last (rdo_last),
      .m_rdo_ready(rdo_ready)
  );

  // SETTINGS
  string folder;
  int lock;  // t0 of crossing 0
  int period;
  int orbit_length;
  int latency;
  int rate_khz;
  int l1a_seed;
  int throttle_delay;
  int l1a_first;
  int l1a_count;
  int drain_max;
  int ready_mode;
  int ready_seed;
  int ready_duty;
  int template_count;
  int errors = 0;

  task automatic read_settings(output bit ok);
    int handle;
    string key;
    int value;
    ok = 1'b0;
    handle = $fopen({folder, "/case.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL tb_rdo_soak: cannot open %0s/case.txt", folder);
      return;
    end
    while ($fscanf(handle, " %s %d", key, value) == 2) begin
      case (key)
        "lock": lock = value;
        "p": period = value;
        "orbit_length": orbit_length = value;
        "latency": latency = value;
        "rate_khz": rate_khz = value;
        "l1a_seed": l1a_seed = value;
        "delay": throttle_delay = value;
        "first": l1a_first = value;
        "count": l1a_count = value;
        "drain_max": drain_max = value;
        "rdo_mode": ready_mode = value;
        "rdo_seed": ready_seed = value;
        "rdo_duty": ready_duty = value;
        "templates": template_count = value;
        default: ;
      endcase
    end
    $fclose(handle);
    ok = period > 0 && orbit_length > 0 && template_count > 0 && l1a_count > 0;
  endtask

  // TEMPLATES
  // Template t has its header and N slots from slot_first[t] in slots, and its tower rows from
  // 32t in tower_rows
  logic [`ABD_OUT_WIDTH-1:0] slots[$];
  logic [`ABD_RDO_TOWER_ROW_WIDTH-1:0] tower_rows[$];
  int slot_first[$];
  int slot_count[$];
  int template_nonzero[$];
  bit template_saturated[$];

  task automatic read_templates(output bit ok);
    int handle;
    string key;
    int fields[4];
    logic [`ABD_OUT_WIDTH-1:0] word;
    logic [`ABD_RDO_TOWER_ROW_WIDTH-1:0] row;
    ok = 1'b0;
    handle = $fopen({folder, "/templates.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL tb_rdo_soak: cannot open %0s/templates.txt", folder);
      return;
    end
    while ($fscanf(handle, " %s %d %d %d %d", key, fields[0], fields[1], fields[2], fields[3])
           == 5) begin
      if (key != "template") break;
      slot_first.push_back(slots.size());
      slot_count.push_back(fields[0]);
      template_nonzero.push_back(fields[2]);
      template_saturated.push_back(fields[3] != 0);
      for (int index = 0; index <= fields[0]; index++) begin
        if ($fscanf(handle, " %h", word) != 1) return;
        slots.push_back(word);
      end
      for (int index = 0; index < TOWER_ROWS; index++) begin
        if ($fscanf(handle, " %h", row) != 1) return;
        tower_rows.push_back(row);
      end
    end
    $fclose(handle);
    ok = slot_first.size() == template_count;
  endtask

  // SLOTS
  // Slots of P crossings start at bunch 0 of every orbit, and the orbit ends with its tail gap
  function automatic int slot_start(input int crossing);
    int bunch;
    if (crossing < 0) return -1;
    bunch = crossing % orbit_length;
    if (bunch / period >= orbit_length / period) return -1;
    return crossing - bunch % period;
  endfunction

  function automatic int slot_seq(input int start);
    return ((start / orbit_length) * (orbit_length / period) + (start % orbit_length) / period) %
        (1 << `ABD_SEQ_WIDTH);
  endfunction

  function automatic logic [`ABD_OUT_WIDTH-1:0] slot_header(input int start);
    logic [`ABD_OUT_WIDTH-1:0] header;
    int seq;
    seq = slot_seq(start);
    header = slots[slot_first[seq%template_count]];
    header[`ABD_FH_BUNCH] = `ABD_BUNCH_WIDTH'(start % orbit_length);
    header[`ABD_FH_SEQ] = `ABD_SEQ_WIDTH'(seq);
    header[`ABD_FH_ORBIT] = 32'(start / orbit_length);
    return header;
  endfunction

  // L1A SOURCE
  // One Bernoulli draw per crossing at rate / 40 MHz, from a seeded xorshift generator
  longint unsigned random_state;

  function automatic bit draw();
    longint unsigned value;
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    value = random_state >> 32;
    return value * CROSSING_RATE_KHZ < longint'(rate_khz) << 32;
  endfunction

  // DRIVER
  // Every input is set on the falling edge before the rising edge of its cycle
  bit throttle_seen[int];  // by crossing
  int l1as = 0;
  int suppressed = 0;
  int last_l1a = -1;
  int l1a_at = -1;  // cycle of the pending L1A strobe
  int l1a_crossing;
  int end_crossing = -1;
  bit logging = 1'b1;
  int sent_file;
  int throttle_file;
  int event_file;

  task automatic clear_inputs();
    phase0 = 1'b0;
    l1a_valid = 1'b0;
    l1a_bunch = '0;
    l1a_orbit = '0;
    l1a_event = '0;
    sch_valid = 1'b0;
    sch_first = 1'b0;
    sch_seq = '0;
    out_data = '0;
    out_valid = 1'b0;
    out_sof = 1'b0;
    twr_valid = 1'b0;
    twr_seq = '0;
    twr_row = '0;
    twr_sums = '0;
    twr_nonzero = '0;
    twr_saturated = 1'b0;
  endtask

  task automatic crossing_start(input int crossing);
    bit wanted;
    if (!logging) return;
    throttle_seen[crossing] = throttle;
    $fdisplay(throttle_file, "%0d %0d", crossing, throttle);
    if (crossing >= l1a_first && l1as < l1a_count && draw()) begin
      wanted = 1'b1;
      if (throttle_seen.exists(crossing - throttle_delay) &&
          throttle_seen[crossing-throttle_delay]) begin
        wanted = 1'b0;
        suppressed++;
      end
      if (wanted) begin
        l1a_at = cycle + 2;
        l1a_crossing = crossing;
        $fdisplay(sent_file, "%0d 0 1", crossing);
      end
    end
  endtask

  // tfc strobes phase 0, the L1A and the slot's word 0 two cycles after the fast-control slot
  task automatic drive_cycle();
    int time_in_run;
    int start;
    int offset;
    int seq;
    time_in_run = cycle - lock;
    clear_inputs();
    if (time_in_run >= 0 && time_in_run % CYCLES_PER_BX == 0)
      crossing_start(time_in_run / CYCLES_PER_BX);
    if (time_in_run < 2) return;

    if ((time_in_run - 2) % CYCLES_PER_BX == 0) begin
      phase0 = 1'b1;
      sched_locked = 1'b1;
    end
    if (cycle == l1a_at) begin
      l1a_valid = 1'b1;
      l1a_bunch = `ABD_BUNCH_WIDTH'(l1a_crossing % orbit_length);
      l1a_orbit = `ABD_ORBIT_WIDTH'(l1a_crossing / orbit_length);
      l1a_event = `ABD_EVENT_COUNT_WIDTH'(l1as);
      l1as++;
      last_l1a = l1a_crossing;
    end

    // Slot words
    offset = time_in_run - 2;
    start = slot_start(offset / CYCLES_PER_BX);
    if (start >= 0 && offset - CYCLES_PER_BX * start < CYCLES_PER_BX * period) begin
      sch_valid = 1'b1;
      sch_first = offset == CYCLES_PER_BX * start;
      sch_seq   = `ABD_SEQ_WIDTH'(slot_seq(start));
      if (sch_first && logging) $fdisplay(event_file, "%0d %0d", start, slot_seq(start));
    end

    // Tower rows after the slot's last word
    offset = time_in_run - CYCLES_PER_BX * period - TOWER_LEAD;
    start = slot_start(offset < 0 ? -1 : offset / CYCLES_PER_BX);
    if (start >= 0 && offset - CYCLES_PER_BX * start < TOWER_ROWS) begin
      seq = slot_seq(start);
      offset -= CYCLES_PER_BX * start;
      twr_valid = 1'b1;
      twr_seq = `ABD_SEQ_WIDTH'(seq);
      twr_row = `ABD_TOWER_ROW_WIDTH'(offset);
      twr_sums = tower_rows[TOWER_ROWS*(seq%template_count)+offset];
      if (offset == TOWER_ROWS - 1) begin
        twr_nonzero = `ABD_TOWER_NONZERO_WIDTH'(template_nonzero[seq%template_count]);
        twr_saturated = template_saturated[seq%template_count];
      end
    end

    // Frame header and N slots, L cycles after the slot's last word
    offset = time_in_run - (CYCLES_PER_BX * period - 1 + latency);
    start = slot_start(offset < 0 ? -1 : offset / CYCLES_PER_BX);
    seq = start < 0 ? 0 : slot_seq(start);
    if (start >= 0 && offset - CYCLES_PER_BX * start <= slot_count[seq%template_count]) begin
      offset -= CYCLES_PER_BX * start;
      out_valid = 1'b1;
      out_sof = offset == 0;
      out_data = offset == 0 ? slot_header(start) :
          slots[slot_first[seq%template_count]+offset];
    end
  endtask

  initial begin
    clear_inputs();
    sched_locked = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst) drive_cycle();
    end
  end

  // APB READ
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data, output bit error);
    @(negedge pclk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    @(negedge pclk);
    penable = 1'b1;
    while (!pready) @(negedge pclk);
    data  = prdata;
    error = pslverr;
    @(negedge pclk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // RUN
  // The run ends once every L1A is sent and every packet has left, or when the port has not
  // caught up drain_max crossings after the last L1A
  initial begin
    bit ok;
    int stat_file;
    int end_file;
    logic [31:0] data;
    bit error;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    if (!$value$plusargs("folder=%s", folder)) $fatal(1, "no +folder=DIR given");
    read_settings(ok);
    if (!ok) $fatal(1, "settings unreadable");
    read_templates(ok);
    if (!ok) $fatal(1, "templates unreadable");
    random_state = 64'h9E3779B97F4A7C15 ^ longint'(l1a_seed);
    u_sink.configure(ready_mode, ready_seed, ready_duty, lock, folder);
    sent_file = $fopen({folder, "/l1a_sent.txt"}, "w");
    throttle_file = $fopen({folder, "/throttle.txt"}, "w");
    event_file = $fopen({folder, "/events.txt"}, "w");

    repeat (4) @(posedge pclk);
    presetn = 1'b1;
    while (cycle < 0) @(negedge clk);
    rst = 1'b0;

    forever begin
      @(negedge clk);
      if (cycle <= lock || (cycle - lock) % CYCLES_PER_BX != 0) continue;
      if (l1as < l1a_count || (cycle - lock) / CYCLES_PER_BX < last_l1a + TAIL_CROSSINGS) continue;
      if (u_sink.packets == l1as || (cycle - lock) / CYCLES_PER_BX > last_l1a + drain_max) break;
    end
    end_crossing = (cycle - lock) / CYCLES_PER_BX + TAIL_CROSSINGS;

    // Logging stops on the cycle before the end crossing, so its slot is not logged
    while (cycle < lock + CYCLES_PER_BX * end_crossing - 1) @(negedge clk);
    logging = 1'b0;
    u_sink.close();
    $fclose(sent_file);
    $fclose(throttle_file);
    $fclose(event_file);
    end_file = $fopen({folder, "/end.txt"}, "w");
    $fdisplay(end_file, "end_crossing %0d", end_crossing);
    $fclose(end_file);

    stat_file = $fopen({folder, "/stat_reads.txt"}, "w");
    for (int index = 0; index < STATISTICS; index++) begin
      apb_read(STAT_ADDR + 16'(4 * index), data, error);
      if (error) begin
        $display("FAIL tb_rdo_soak: read of CHIP_STAT[%0d] refused", 9 + index);
        errors++;
      end
      $fdisplay(stat_file, "%0d %0d", 9 + index, data);
    end
    $fclose(stat_file);

    $display("rdo soak: %0d crossings, %0d L1As, %0d held back by throttle, %0d packets, %0d words",
             end_crossing, l1as, suppressed, u_sink.packets, u_sink.words);
    errors += u_sink.errors + u_sink.crc_errors;
    if (errors == 0) $display("PASS tb_rdo_soak");
    else $display("FAIL tb_rdo_soak: %0d errors", errors);
    $finish;
  end

endmodule
