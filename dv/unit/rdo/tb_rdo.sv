`include "abd_ctp_defs.vh"

module tb_rdo;

  localparam int REGISTERS = 147;  // 13 scalars, 47 layers, 4 type weights, 64 rows, 19 attenuations
  localparam int FIRST_TABLE = 13;
  localparam int FIRST_TYPE = 60;
  localparam int FIRST_ROW = 64;
  localparam int FIRST_ATTEN = 128;
  localparam int SCALAR_TIME_MODE = 11;
  localparam int SCALAR_SPLIT_MODE = 12;
  localparam int ACCESS_LIMIT = 400;  // pclk cycles before an access counts as hung
  localparam int CLK_HALF = 1389;  // 360 MHz
  localparam int PCLK_HALF = 4999;  // about 100 MHz, drifting against clk

  // CLOCKS AND RESETS
  logic clk;
  logic pclk;
  logic rst;
  logic presetn;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(777);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  // APB MASTER SIGNALS
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // CONFIGURATION PORT AND COMMIT
  logic [`ABD_CFG_UNITS-1:0] unit_cfg_valid;
  logic [`ABD_CFG_UNITS-1:0] unit_cfg_write;
  logic [`ABD_CFG_UNITS*14-1:0] unit_cfg_addr;
  logic [`ABD_CFG_WDATA_COPY_WIDTH-1:0] unit_cfg_wdata;
  logic [`ABD_CFG_BANK_UNITS-1:0] unit_cfg_bank;
  logic [`ABD_CFG_BANK_UNITS-1:0] unit_cfg_copy;
  logic [`ABD_CFG_CLEAR_UNITS-1:0] unit_stat_clear;
  logic cfg_valid;
  logic cfg_write;
  logic [13:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic cfg_bank;
  logic cfg_copy;
  logic stat_clear;
  logic [31:0] cfg_rdata;
  logic cfg_hit;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars0;
  logic [`ABD_CS_WIDTH-1:0] cfg_scalars1;
  logic commit_req;
  logic commit_pending;
  logic commit_busy;
  logic commit_done;
  logic active_epoch;
  logic sched_locked;
  logic [63:0] rdo_data;
  logic rdo_valid;
  logic rdo_last;
  logic throttle;

  // The unit stand-in sees the first copy of each field and the written word put together from the
  // units' data fields, and the checker compares every copy with rdo's own registers
  assign cfg_valid  = unit_cfg_valid[0];
  assign cfg_write  = unit_cfg_write[0];
  assign cfg_addr   = unit_cfg_addr[13:0];
  assign cfg_bank   = unit_cfg_bank[0];
  assign cfg_copy   = unit_cfg_copy[0];
  assign stat_clear = unit_stat_clear[0];

  always_comb begin
    cfg_wdata = '0;
    cfg_wdata[`ABD_CFG_WDATA_BDT] = unit_cfg_wdata[`ABD_CFG_WDATA_COPY_BDT];
    cfg_wdata[`ABD_CFG_WDATA_CLU] = unit_cfg_wdata[`ABD_CFG_WDATA_COPY_CLU];
    cfg_wdata[`ABD_CFG_WDATA_HST] = unit_cfg_wdata[`ABD_CFG_WDATA_COPY_HST];
    cfg_wdata[`ABD_CFG_WDATA_UNP] = unit_cfg_wdata[`ABD_CFG_WDATA_COPY_UNP];
  end

  // SPLIT_ATTEN lives in clu alone, so its entries are taken from clu's copy only
  logic [31:0] clu_wdata;

  always_comb begin
    clu_wdata = '0;
    clu_wdata[`ABD_CFG_WDATA_CLU] = unit_cfg_wdata[`ABD_CFG_WDATA_COPY_CLU];
  end

  abd_rdo u_dut (
      .pclk          (pclk),
      .presetn       (presetn),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .clk           (clk),
      .rst           (rst),
      .cfg_valid     (unit_cfg_valid),
      .cfg_write     (unit_cfg_write),
      .cfg_addr      (unit_cfg_addr),
      .cfg_wdata     (unit_cfg_wdata),
      .cfg_bank      (unit_cfg_bank),
      .cfg_copy      (unit_cfg_copy),
      .stat_clear    (unit_stat_clear),
      .cfg_rdata     (cfg_rdata),
      .cfg_hit       (cfg_hit),
      .cfg_scalars0  (cfg_scalars0),
      .cfg_scalars1  (cfg_scalars1),
      .commit_req    (commit_req),
      .commit_pending(commit_pending),
      .commit_busy   (commit_busy),
      .commit_done   (commit_done),
      .active_epoch  (active_epoch),
      .sched_locked  (sched_locked),
      .phase0        (1'b0),
      .s_l1a_valid   (1'b0),
      .s_l1a_bunch   ('0),
      .s_l1a_orbit   ('0),
      .s_l1a_event   ('0),
      .s_sch_valid   (1'b0),
      .s_sch_first   (1'b0),
      .s_sch_seq     ('0),
      .s_out_data    ('0),
      .s_out_valid   (1'b0),
      .s_out_sof     (1'b0),
      .s_twr_valid   (1'b0),
      .s_twr_seq     ('0),
      .s_twr_row     ('0),
      .s_twr_sums    ('0),
      .s_twr_nonzero ('0),
      .s_twr_saturated(1'b0),
      .m_rdo_data    (rdo_data),
      .m_rdo_valid   (rdo_valid),
      .m_rdo_last    (rdo_last),
      .m_rdo_ready   (1'b1),
      .m_throttle    (throttle)
  );

  int errors = 0;
  int checks = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) $display("FAIL %0t: %s", $time, message);
  endtask

  // REGISTER DESCRIPTION
  function automatic int register_index(input logic [13:0] word);
    int address = int'(word);
    if (address >= 'h040 && address < 'h04D) return address - 'h040;
    if (address >= 'h100 && address < 'h12F) return FIRST_TABLE + address - 'h100;
    if (address >= 'h140 && address < 'h144) return FIRST_TYPE + address - 'h140;
    if (address >= 'h180 && address < 'h1C0) return FIRST_ROW + address - 'h180;
    if (address >= 'h1C0 && address < 'h1D3) return FIRST_ATTEN + address - 'h1C0;
    return -1;
  endfunction

  function automatic logic [13:0] register_word(input int index);
    if (index < FIRST_TABLE) return 14'h040 + 14'(index);
    if (index < FIRST_TYPE) return 14'h100 + 14'(index - FIRST_TABLE);
    if (index < FIRST_ROW) return 14'h140 + 14'(index - FIRST_TYPE);
    if (index < FIRST_ATTEN) return 14'h180 + 14'(index - FIRST_ROW);
    return 14'h1C0 + 14'(index - FIRST_ATTEN);
  endfunction

  function automatic logic [31:0] register_mask(input int index);
    logic [31:0] scalar_masks[FIRST_TABLE] = '{
        32'h1F, 32'h7F, 32'hFF, 32'hFFFF, 32'hFFF, 32'h3FF, 32'hF, 32'hFF7F, 32'h3FFFFF,
        32'h1FFFFFFF, 32'h3F, 32'h1, 32'h1
    };
    if (index < FIRST_TABLE) return scalar_masks[index];
    if (index < FIRST_TYPE) return 32'h1F3FFF;
    if (index < FIRST_ROW) return 32'hFF;
    if (index < FIRST_ATTEN) return 32'h7FF;
    return 32'hFF;
  endfunction

  function automatic logic [31:0] register_reset(input int index);
    logic [31:0] scalar_resets[FIRST_TABLE] = '{
        6, 126, 16, 32'hFFFF, 3564, 500, 2, 64 | 192 << 8, 64, 0, 0, 0, 0
    };
    int layer;
    if (index < FIRST_TABLE) return scalar_resets[index];
    if (index < FIRST_TYPE) begin
      layer = index - FIRST_TABLE;
      return 32'd256 | (layer <= 12 ? 0 : layer <= 25 ? 1 : 2) << 12 | 8 << 16;
    end
    if (index < FIRST_ROW) return 32'd64;
    if (index < FIRST_ATTEN) return 32'd128 | 1 << 8;
    return 32'(8 * (index - FIRST_ATTEN));
  endfunction

  function automatic bit register_in_range(input int index, input logic [31:0] data);
    case (index)
      0: return data[4:0] >= 6 && data[4:0] <= 24;
      1: return data[6:0] >= `ABD_LATENCY_MIN && data[6:0] <= 126;
      2: return data[7:0] <= 128;
      4: return data[11:0] >= 1024;
      5: return data[9:0] >= 1 && data[9:0] <= 1000;
      7: return data[6:0] >= 1 && data[6:0] <= 64 && data[15:8] >= 1 && data[15:8] <= 192;
      10: return data[5:0] <= 32;
      default: begin
        if (index >= FIRST_TABLE && index < FIRST_TYPE) return data[20:16] <= 18;
        if (index >= FIRST_ROW && index < FIRST_ATTEN) return data[10:8] <= 6;
        return 1'b1;
      end
    endcase
  endfunction

  function automatic bit read_only(input logic [13:0] word);
    return word == 14'h0 || word == 14'h1 || word == 14'h4 || word == 14'h5 ||
           (word >= 14'h200 && word < 14'h300);
  endfunction

  function automatic logic [31:0] statistic_pattern(input logic [13:0] word);
    return 32'h5A00_0000 | 32'(word);
  endfunction

  function automatic bit statistic_mapped(input logic [13:0] word);
    if (word == 14'h4 || word == 14'h5) return 1'b1;
    if (word >= 14'h200 && word < 14'h280) return 1'b1;
    return word >= 14'h280 && word <= 14'h288;
  endfunction

  // CHIP_STAT 9 to 15 belong to rdo and stay zero without L1A traffic
  function automatic bit readout_statistic(input logic [13:0] word);
    return word >= 14'h289 && word <= 14'h28F;
  endfunction

  // UNIT STAND-IN ON THE CONFIGURATION PORT
  logic [31:0] unit_table[2][REGISTERS];
  int stat_clears;

  int cfg_index;

  assign cfg_index = register_index(cfg_addr);

  always @(posedge clk) begin
    cfg_hit   <= 1'b0;
    cfg_rdata <= '0;
    if (rst) begin
      stat_clears <= 0;
      for (int bank = 0; bank < 2; bank++)
        for (int table_index = FIRST_TABLE; table_index < REGISTERS; table_index++)
          unit_table[bank][table_index] <= register_reset(table_index);
    end else begin
      if (stat_clear) stat_clears <= stat_clears + 1;
      if (cfg_copy)
        for (int table_index = FIRST_TABLE; table_index < REGISTERS; table_index++)
          unit_table[cfg_bank][table_index] <= unit_table[!cfg_bank][table_index];
      if (cfg_valid) begin
        if (cfg_index >= 0 && cfg_index < FIRST_TABLE) fail($sformatf("scalar %0h forwarded", cfg_addr));
        if (cfg_index >= FIRST_TABLE) begin
          cfg_hit <= 1'b1;
          if (cfg_write) begin
            if (!register_in_range(cfg_index, cfg_wdata))
              fail($sformatf("out-of-range write %0h to %0h forwarded", cfg_wdata, cfg_addr));
            if (cfg_bank !== !active_epoch) fail("write forwarded to the active bank");
            unit_table[cfg_bank][cfg_index] <=
                (cfg_index >= FIRST_ATTEN ? clu_wdata : cfg_wdata) & register_mask(cfg_index);
          end else begin
            cfg_rdata <= unit_table[cfg_bank][cfg_index];
          end
        end else if (statistic_mapped(cfg_addr)) begin
          cfg_hit <= 1'b1;
          if (cfg_write) fail($sformatf("write to read-only %0h forwarded", cfg_addr));
          else cfg_rdata <= statistic_pattern(cfg_addr);
        end
      end
    end
  end

  // TFC STAND-IN
  // A nonzero request delay holds commit_pending back after commit_req, as a slower scheduler might
  int request_delay = 0;
  int pending_cycles = 400;
  int busy_cycles = 300;
  int commit_requests;
  int commit_completions;
  int request_timer;
  int pending_timer;
  int busy_timer;
  logic request_waiting;
  logic locked;

  assign sched_locked = locked;

  always @(posedge clk) begin
    if (rst) begin
      commit_pending     <= 1'b0;
      commit_busy        <= 1'b0;
      commit_done        <= 1'b0;
      active_epoch       <= 1'b0;
      commit_requests    <= 0;
      commit_completions <= 0;
      request_waiting    <= 1'b0;
    end else begin
      commit_done <= 1'b0;
      if (request_waiting) begin
        if (request_timer == 0) begin
          request_waiting <= 1'b0;
          commit_pending  <= 1'b1;
          pending_timer   <= pending_cycles;
        end else request_timer <= request_timer - 1;
      end else if (commit_req) begin
        commit_requests <= commit_requests + 1;
        if (locked && request_delay != 0) begin
          request_waiting <= 1'b1;
          request_timer   <= request_delay;
        end else if (locked) begin
          commit_pending <= 1'b1;
          pending_timer <= pending_cycles;
        end else begin
          active_epoch <= !active_epoch;
          commit_busy  <= 1'b1;
          busy_timer <= busy_cycles;
        end
      end else if (commit_pending) begin
        if (pending_timer == 0) begin
          commit_pending <= 1'b0;
          active_epoch   <= !active_epoch;
          commit_busy    <= 1'b1;
          busy_timer <= busy_cycles;
        end else pending_timer <= pending_timer - 1;
      end else if (commit_busy) begin
        if (busy_timer == 0) begin
          commit_busy <= 1'b0;
          commit_done <= 1'b1;
          commit_completions <= commit_completions + 1;
        end else busy_timer <= busy_timer - 1;
      end
    end
  end

  // SCOREBOARD
  // Shadow and active contents predicted from the register map, independent of the unit stand-in.
  logic [31:0] expected_value[2][REGISTERS];
  bit commit_open;

  task automatic expect_reset();
    for (int bank = 0; bank < 2; bank++)
      for (int index = 0; index < REGISTERS; index++)
        expected_value[bank][index] = register_reset(index);
    commit_open = 0;
  endtask

  // The shadow reads back the active values once the copy after commit_done has been made
  initial begin
    automatic int copy_countdown = 0;
    forever begin
      @(posedge clk);
      if (!rst && commit_done) begin
        for (int index = 0; index < REGISTERS; index++)
          expected_value[!active_epoch][index] = expected_value[active_epoch][index];
        copy_countdown = 3;
      end else if (copy_countdown != 0) begin
        copy_countdown--;
        if (copy_countdown == 0) commit_open = 0;
      end
    end
  end

  int cuts_seen = 0;
  int cuts_applied = 0;

  // APB MASTER
  typedef struct {
    bit completed;  // the transfer ended with PREADY, not by an APB reset
    bit taken;  // the setup phase was sampled out of reset
    bit error;
    logic [31:0] data;
    time start;
    time finish;
  } result_t;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  task automatic apb_access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                            output result_t result, input bit now = 0);
    int waited = 0;
    result.completed = 0;
    result.taken = 0;
    result.error = 0;
    result.data = '0;
    if (!now) @(negedge pclk);
    result.start = $time;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = wdata;
    @(negedge pclk);
    if (!presetn) begin
      psel = 1'b0;
      result.finish = $time;
      return;
    end
    penable = 1'b1;
    result.taken = 1;
    while (!pready) begin
      @(negedge pclk);
      if (!presetn) begin
        psel = 1'b0;
        penable = 1'b0;
        result.finish = $time;
        return;
      end
      if (++waited > ACCESS_LIMIT) begin
        fail($sformatf("access to %0h hung", address));
        $fatal(1);
      end
    end
    result.completed = 1;
    result.error = pslverr;
    result.data = prdata;
    @(negedge pclk);
    result.finish = $time;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Expected outcome of one access on a quiet core
  task automatic expect_access(input bit write, input logic [13:0] word, input logic [31:0] wdata,
                               output bit error, output logic [31:0] rdata);
    int index = register_index(word);
    bit shadow = !active_epoch;
    rdata = '0;
    error = 0;
    if (write) begin
      if (read_only(word)) error = 1;
      else if (word == 14'h3) error = 0;
      else if (commit_open) error = 1;
      else if (word == 14'h2) error = 0;
      else if (index < 0) error = 1;
      else if (!register_in_range(index, wdata)) error = 1;
    end else begin
      if (word == 14'h0) rdata = `ABD_ID_VALUE;
      else if (word == 14'h1) rdata = 'x;
      else if (word == 14'h2 || word == 14'h3) rdata = '0;
      else if (index >= 0) rdata = expected_value[shadow][index];
      else if (statistic_mapped(word)) rdata = statistic_pattern(word);
      else if (readout_statistic(word)) rdata = '0;
      else error = 1;
    end
  endtask

  task automatic apply_write(input logic [13:0] word, input logic [31:0] wdata);
    int index = register_index(word);
    if (word == 14'h2 && wdata[0]) commit_open = 1;
    if (index >= 0) expected_value[!active_epoch][index] = wdata & register_mask(index);
  endtask

  // One checked access on a quiet core
  task automatic access(input bit write, input logic [13:0] word, input logic [31:0] wdata);
    result_t result;
    bit error;
    logic [31:0] rdata;
    expect_access(write, word, wdata, error, rdata);
    apb_access(write, {word, 2'b00}, wdata, result);
    checks++;
    if (!result.completed) fail("access cut without a reset");
    if (result.error !== error)
      fail($sformatf("%s %0h: PSLVERR %0b, expected %0b", write ? "write" : "read", word,
                     result.error, error));
    if (!write && !error && !$isunknown(rdata) && result.data !== rdata)
      fail($sformatf("read %0h: %0h, expected %0h", word, result.data, rdata));
    if (error && result.data !== 0) fail($sformatf("PRDATA %0h with PSLVERR", result.data));
    if (write && !error) apply_write(word, wdata);
  endtask

  task automatic read_status(output logic [31:0] status, input bit now = 0);
    result_t result;
    apb_access(0, 16'h0004, 0, result, now);
    checks++;
    if (!result.completed || result.error) fail("STATUS read failed");
    status = result.data;
  endtask

  task automatic check_status(input logic [5:0] want, input string when);
    logic [31:0] status;
    read_status(status);
    if (status !== {26'd0, want}) fail($sformatf("STATUS %0h %s, expected %0h", status, when, want));
  endtask

  // Every banked register against the scoreboard, and the active scalars at the port
  task automatic check_all_registers(input string when);
    logic [`ABD_CS_WIDTH-1:0] active;
    for (int index = 0; index < REGISTERS; index++) access(0, register_word(index), 0);
    active = active_epoch ? cfg_scalars1 : cfg_scalars0;
    if (active[`ABD_CS_P] !== expected_value[active_epoch][0][4:0] ||
        active[`ABD_CS_LANE_MASK] !== expected_value[active_epoch][3][15:0] ||
        active[`ABD_CS_ROWS] !== expected_value[active_epoch][7][6:0] ||
        active[`ABD_CS_PHI_BINS] !== expected_value[active_epoch][7][15:8] ||
        active[`ABD_CS_OUT_THRESHOLD] !== expected_value[active_epoch][9][28:0] ||
        active[`ABD_CS_TIME_MODE] !== expected_value[active_epoch][SCALAR_TIME_MODE][0] ||
        active[`ABD_CS_SPLIT_MODE] !== expected_value[active_epoch][SCALAR_SPLIT_MODE][0])
      fail($sformatf("active scalars at the port differ %s", when));
  endtask

  function automatic logic [31:0] random_value(input int index);
    logic [31:0] value = $urandom();
    if ($urandom_range(3) != 0) begin
      case (index)
        0: value[4:0] = 5'($urandom_range(24, 6));
        1: value[6:0] = 7'($urandom_range(126, `ABD_LATENCY_MIN));
        2: value[7:0] = 8'($urandom_range(128));
        4: value[11:0] = 12'($urandom_range(4095, 1024));
        5: value[9:0] = 10'($urandom_range(1000, 1));
        7: begin
          value[6:0]  = 7'($urandom_range(64, 1));
          value[15:8] = 8'($urandom_range(192, 1));
        end
        10: value[5:0] = 6'($urandom_range(32));
        default: begin
          if (index >= FIRST_TABLE && index < FIRST_TYPE) value[20:16] = 5'($urandom_range(18));
          if (index >= FIRST_ROW && index < FIRST_ATTEN) value[10:8] = 3'($urandom_range(6));
        end
      endcase
    end
    return value;
  endfunction

  task automatic random_writes(input int count);
    int index;
    for (int step = 0; step < count; step++) begin
      index = $urandom_range(REGISTERS - 1);
      access(1, register_word(index), random_value(index));
    end
  endtask

  task automatic wait_commit_done();
    int guard = 0;
    while (commit_open) begin
      @(posedge clk);
      if (++guard > 20000) begin
        fail("commit never completed");
        $fatal(1);
      end
    end
  endtask

  // RESETS
  task automatic core_reset(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic apb_reset(input int cycles);
    @(negedge pclk);
    presetn = 1'b0;
    repeat (cycles) @(negedge pclk);
    presetn = 1'b1;
  endtask

  // SEQUENCES
  // SPLIT_MODE, every SPLIT_ATTEN entry and the unmapped words after the table
  task automatic split_registers();
    access(0, 14'h04C, 0);
    access(1, 14'h04C, 1);
    access(0, 14'h04C, 0);
    access(1, 14'h04C, 32'hFFFF_FFFE);
    access(0, 14'h04C, 0);
    access(1, 14'h04C, 32'hFFFF_FFFF);
    access(0, 14'h04C, 0);
    for (int entry = 0; entry < `ABD_SPLIT_ATTEN_ENTRIES; entry++) begin
      access(0, 14'h1C0 + 14'(entry), 0);
      access(1, 14'h1C0 + 14'(entry), 32'hFF);
      access(0, 14'h1C0 + 14'(entry), 0);
      access(1, 14'h1C0 + 14'(entry), 32'h0);
      access(0, 14'h1C0 + 14'(entry), 0);
      access(1, 14'h1C0 + 14'(entry), {24'($urandom()), 8'(entry * 13 + 7)});
      access(0, 14'h1C0 + 14'(entry), 0);
    end
    for (int word = 'h1D3; word < 'h200; word++) begin
      access(0, 14'(word), 0);
      access(1, 14'(word), 32'h1);
    end
  endtask

  // New values in SPLIT_MODE and every SPLIT_ATTEN entry, so that a commit moves all of them
  task automatic split_sweep();
    access(1, 14'h04C, 32'(!expected_value[!active_epoch][SCALAR_SPLIT_MODE][0]));
    for (int entry = 0; entry < `ABD_SPLIT_ATTEN_ENTRIES; entry++)
      access(1, 14'h1C0 + 14'(entry), $urandom());
  endtask

  task automatic register_classes();
    logic [13:0] unmapped[] = '{14'h006, 14'h03F, 14'h04D, 14'h0FF, 14'h12F, 14'h144, 14'h1D3,
                                 14'h207, 14'h290, 14'h800, 14'h80F, 14'h830, 14'hC00, 14'h3FFF};
    logic [13:0] statistics[] = '{14'h004, 14'h005, 14'h200, 14'h205, 14'h27E, 14'h280, 14'h288,
                                   14'h289, 14'h28C, 14'h28F};
    access(0, 14'h0, 0);
    check_status(6'b001000, "after reset");
    access(0, 14'h2, 0);
    access(0, 14'h3, 0);
    foreach (statistics[i]) begin
      access(0, statistics[i], 0);
      access(1, statistics[i], $urandom());
    end
    foreach (unmapped[i]) begin
      access(0, unmapped[i], 0);
      access(1, unmapped[i], 0);
    end
    access(1, 14'h0, 32'h1234);
    access(1, 14'h1, 32'h3F);
    check_all_registers("after reset");

    // Every range boundary, then random values
    access(1, 14'h040, 5);
    access(1, 14'h040, 25);
    access(1, 14'h040, 24);
    access(1, 14'h041, 127);
    // L_MIN: a LATENCY below it is refused and leaves the register as it was
    access(1, 14'h041, `ABD_LATENCY_MIN - 1);
    access(1, 14'h041, 0);
    access(0, 14'h041, 0);
    access(1, 14'h041, `ABD_LATENCY_MIN);
    access(0, 14'h041, 0);
    access(1, 14'h041, `ABD_LATENCY_MIN - 1);
    access(0, 14'h041, 0);
    access(1, 14'h042, 129);
    access(1, 14'h042, 128);
    access(1, 14'h044, 1023);
    access(1, 14'h045, 0);
    access(1, 14'h045, 1001);
    access(1, 14'h045, 1000);
    access(1, 14'h047, 64 | 193 << 8);
    access(1, 14'h047, 0 | 192 << 8);
    access(1, 14'h047, 65 | 192 << 8);
    access(1, 14'h047, 1 | 1 << 8);
    access(1, 14'h04A, 33);
    access(1, 14'h04A, 32);
    access(1, 14'h105, 19 << 16);
    access(1, 14'h105, 32'hFFF2_FFFF);
    access(1, 14'h185, 7 << 8);
    access(1, 14'h185, 32'hFFFF_F6FF);
    access(1, 14'h810, 12 << 16);
    access(1, 14'h810, 11 << 16);
    split_registers();
    random_writes(150);
    check_all_registers("after writes");

    // STAT_CLEAR pulses once per write of 1
    begin
      int clears_before = stat_clears;
      access(1, 14'h3, 1);
      access(1, 14'h3, 0);
      repeat (4) @(posedge clk);
      if (stat_clears != clears_before + 1)
        fail($sformatf("%0d STAT_CLEAR pulses", stat_clears - clears_before));
    end
  endtask

  task automatic commit_sequence(input bit with_lock);
    int requests;
    locked = with_lock;
    random_writes(40);
    split_sweep();
    requests = commit_requests;
    access(1, 14'h2, 1);
    if (with_lock) begin
      check_status({2'b00, 1'b1, active_epoch, 2'b01}, "while pending");
      access(1, 14'h040, 12);
      access(1, 14'h04C, 32'(!expected_value[!active_epoch][SCALAR_SPLIT_MODE][0]));
      access(1, 14'h1C0 + 14'($urandom_range(18)), $urandom());
      access(1, 14'h2, 1);
      access(1, 14'h3, 1);
      access(0, 14'h105, 0);
      wait (commit_busy);
      repeat (3) @(posedge clk);
      check_status({2'b00, 1'b1, active_epoch, 2'b10}, "while busy");
      access(1, 14'h186, 3);
      access(0, 14'h186, 0);
      access(1, 14'h1D2, 32'h55);
      access(0, 14'h1D2, 0);
    end
    wait_commit_done();
    if (commit_requests != requests + 1) fail("commit not requested exactly once");
    check_status({2'b00, locked, active_epoch, 2'b00}, "after the commit");
    check_all_registers("after the commit");
    random_writes(40);
    check_all_registers("after writes to the new shadow");
  endtask

  // Writes racing the end of a commit. The end moves by one clk cycle per trial across the cycle in
  // which the write is decoded. A write that completes without error must survive the copy, and a
  // refused one must leave the shadow as it was.
  task automatic commit_end_race();
    result_t result;
    result_t check;
    logic [31:0] shadow_before;
    logic [31:0] value;
    int refused_count = 0;
    int completions;
    locked = 1'b0;
    for (int trial = 0; trial < 48; trial++) begin
      busy_cycles = 4 + trial;
      shadow_before = expected_value[!active_epoch][3];
      value = shadow_before ^ 32'(trial + 1);
      completions = commit_completions;
      apb_access(1, 16'h0008, 1, result);
      if (result.error) fail("commit refused in the race test");
      apb_access(1, 16'h010C, value, result);
      wait (commit_completions != completions);
      repeat (4) @(posedge clk);
      apb_access(0, 16'h010C, 0, check);
      checks++;
      if (!result.error && check.data !== value) fail("accepted write lost at the end of a commit");
      if (result.error && check.data !== shadow_before) fail("refused write changed the shadow");
      if (!result.error) expected_value[!active_epoch][3] = value;
      refused_count += int'(result.error);
    end
    if (refused_count == 0 || refused_count == 48) fail("commit end race not covered");
    busy_cycles = 300;
    locked = 1'b1;
    check_all_registers("after the commit end race");
  endtask

  // Writes between commit_req and a late commit_pending are refused as well
  task automatic request_gap();
    request_delay = 300;
    access(1, 14'h2, 1);
    check_status({2'b00, 1'b1, active_epoch, 2'b01}, "before commit_pending");
    access(1, 14'h043, 32'h1234);
    access(1, 14'h101, 32'h5);
    if (commit_pending) fail("request gap too short for the test");
    wait_commit_done();
    request_delay = 0;
    check_all_registers("after a late commit_pending");
  endtask

  // Core reset under traffic. A write whose transfer overlaps the reset may have been performed
  // before it and lost, or after it. Either outcome is allowed for a write that completed without
  // error, and a write refused with PSLVERR must never be seen afterwards.
  task automatic core_reset_traffic(input int delay, input int length);
    time reset_start = '1;
    time reset_end = '1;
    logic [31:0] allowed[int][$];
    logic [31:0] refused[int][$];
    fork
      begin
        repeat (delay) @(posedge clk);
        reset_start = $time;
        core_reset(length);
        reset_end = $time;
        expect_reset();
      end
      begin
        result_t result;
        bit error;
        logic [31:0] rdata;
        int index;
        logic [31:0] value;
        bit write;
        bit overlap;
        for (int step = 0; step < 30; step++) begin
          index = $urandom_range(REGISTERS - 1);
          write = 1'($urandom_range(1));
          value = random_value(index);
          expect_access(write, register_word(index), value, error, rdata);
          apb_access(write, {register_word(index), 2'b00}, value, result);
          checks++;
          overlap = result.finish >= reset_start &&
                    (reset_end == '1 || result.start <= reset_end + 100000);
          if (!overlap) begin
            if (result.error !== error) fail("access near a core reset: wrong PSLVERR");
            if (!write && !error && !allowed.exists(index) && result.data !== rdata)
              fail("access near a core reset: data");
            if (write && !result.error) begin
              apply_write(register_word(index), value);
              if (result.finish > reset_end) begin
                allowed.delete(index);
                refused.delete(index);
              end
            end
          end else if (write && !error) begin
            if (result.error) refused[index].push_back(value & register_mask(index));
            else allowed[index].push_back(value & register_mask(index));
          end
        end
      end
    join

    foreach (refused[index]) if (!allowed.exists(index)) allowed[index] = {};
    foreach (allowed[index]) begin
      result_t result;
      logic [31:0] value;
      apb_access(0, {register_word(index), 2'b00}, 0, result);
      value = result.data;
      if (value == expected_value[!active_epoch][index] || value inside {allowed[index]}) begin
        expected_value[!active_epoch][index] = value;
      end else begin
        fail($sformatf("register %0h holds %0h after a core reset", register_word(index), value));
      end
      if (refused.exists(index) && value inside {refused[index]} &&
          !(value inside {allowed[index]}) && value != register_reset(index))
        fail($sformatf("refused write %0h to %0h performed", value, register_word(index)));
    end
    check_all_registers("after a core reset under traffic");
  endtask

  // An access set up in the first APB cycle after the core reset ends
  task automatic access_after_core_reset();
    result_t result;
    logic [31:0] value = 32'(17);
    core_reset(20);
    expect_reset();
    apb_access(1, 16'h0100, value, result);
    checks++;
    if (!result.completed) fail("first access after a core reset not completed");
    if (!result.error) apply_write(14'h040, value);
    access(0, 14'h040, 0);
    access(1, 14'h040, 7);
    access(0, 14'h040, 0);
  endtask

  // An APB reset cuts a write. It took effect exactly when the core reports it as applied.
  task automatic apb_reset_cut(input bit commit, input int delay, input int offset,
                               input int length);
    result_t result;
    logic [31:0] status;
    int requests = commit_requests;
    logic [31:0] old_value;
    logic [31:0] new_value = random_value(5);
    bit performed;
    old_value = expected_value[!active_epoch][5];
    if (!register_in_range(5, new_value)) new_value = 32'd333;
    if ((new_value & 32'h3FF) == old_value) new_value = old_value == 32'd333 ? 32'd334 : 32'd333;
    fork
      apb_access(1, commit ? 16'h0008 : 16'h0114, commit ? 32'd1 : new_value, result);
      begin
        // The reset falls anywhere in a pclk period, as close behind the request as one clk cycle
        // It is held over at least one rising edge and released just after a falling edge, so
        // that the master sees it and the first new access is set up in the first cycle after it.
        if (delay == 0) @(posedge u_dut.u_apb.m_req);
        else repeat (delay) @(posedge pclk);
        repeat (offset / 100) #100;
        presetn = 1'b0;
        @(posedge pclk);
        repeat (length) @(negedge pclk);
        #100;
        presetn = 1'b1;
      end
    join

    // The first access after the APB reset waits for an idle acknowledge and reads the outcome
    read_status(status, 1);
    if (commit) begin
      repeat (8) @(posedge clk);
      performed = commit_requests != requests;
      if (performed) commit_open = 1;
    end else begin
      result_t check;
      apb_access(0, 16'h0114, 0, check);
      performed = check.data == (new_value & 32'h3FF) && check.data != old_value;
      if (check.data != old_value && !performed) fail("cut write left another value");
      if (performed) expected_value[!active_epoch][5] = new_value & 32'h3FF;
    end
    if (result.completed) begin
      if (!result.error && !performed) fail("completed write not performed");
    end else if (result.taken && !status[4]) begin
      fail($sformatf("cut %s not reported in STATUS", commit ? "commit" : "write"));
    end else if (performed != (status[4] && status[5])) begin
      fail($sformatf("cut %s performed %0b with CUT_SEEN %0b CUT_APPLIED %0b",
                     commit ? "commit" : "write", performed, status[4], status[5]));
    end
    cuts_seen += int'(status[4]);
    cuts_applied += int'(status[5]);
    if (status[4]) begin
      read_status(status);
      if (status[5:4] != 0) fail("CUT bits not cleared by the STATUS read");
    end
    wait_commit_done();
  endtask

  // MAIN
  initial begin
    rst = 1'b1;
    presetn = 1'b0;
    locked = 1'b1;
    expect_reset();
    repeat (10) @(posedge pclk);
    presetn = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    repeat (20) @(posedge pclk);

    register_classes();
    commit_sequence(1);
    commit_sequence(0);
    locked = 1'b1;
    commit_sequence(1);
    request_gap();
    commit_end_race();

    // Long resets, and resets shorter than the APB side takes to answer, which end while a request
    // raised before them is still high
    for (int trial = 0; trial < 6; trial++) core_reset_traffic($urandom_range(400, 20), 40);
    for (int trial = 0; trial < 12; trial++)
      core_reset_traffic($urandom_range(400, 20), $urandom_range(8, 6));
    access_after_core_reset();

    // Resets anywhere in the access, and resets within a few clk cycles of the request rising
    for (int trial = 0; trial < 120; trial++)
      apb_reset_cut(trial % 2 == 0, $urandom_range(6, 1), $urandom_range(2 * PCLK_HALF - 200, 100),
                    $urandom_range(4, 1));
    for (int trial = 0; trial < 60; trial++)
      apb_reset_cut(trial % 2 == 0, 0, $urandom_range(4 * CLK_HALF, 100), $urandom_range(4, 1));
    if (cuts_seen == 0 || cuts_applied == 0 || cuts_seen == cuts_applied)
      fail($sformatf("cuts not covered: %0d seen, %0d applied", cuts_seen, cuts_applied));

    // An access set up in the first APB cycle after an APB reset alone
    apb_reset(3);
    begin
      result_t result;
      apb_access(0, 16'h0000, 0, result, 1);
      checks++;
      if (!result.completed || result.error || result.data !== `ABD_ID_VALUE)
        fail("first access after an APB reset");
    end
    access(1, 14'h041, 99);
    check_all_registers("after an APB reset");

    // Without a phase 0 from tfc the schedule never counts crossings, so throttle stays high
    if (rdo_valid !== 1'b0 || throttle !== 1'b1) fail($sformatf("readout valid %b throttle %b, expected idle with throttle high", rdo_valid, throttle));
    $display("rdo: %0d accesses checked, %0d commits, %0d cuts seen, %0d applied", checks,
             commit_completions, cuts_seen, cuts_applied);
    if (errors != 0) begin
      $display("FAIL tb_rdo: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_rdo");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("FAIL tb_rdo: watchdog");
    $fatal(1);
  end

endmodule
