// Drives the fast-control slots and keeps the BC0 cycles that date every crossing.
`include "abd_ctp_defs.vh"
module tb_fc_driver (
    input  logic clk,
    input  logic rst,
    input  int   cycle,
    output logic s_fc_valid,
    output logic s_fc_bc0,
    output logic s_fc_l1a,
    output logic s_fc_resync
);

  int bc0_cycles[$];  // cycle of bunch 0 of every orbit since the last core reset
  int slots;
  int l1as;
  int event_count;  // what EVENT_COUNT must read: L1As since the last RESYNC or core reset

  initial begin
    s_fc_valid = 1'b0;
    s_fc_bc0 = 1'b0;
    s_fc_l1a = 1'b0;
    s_fc_resync = 1'b0;
    slots = 0;
    l1as = 0;
    event_count = 0;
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

  task automatic drive_at(input int at, input bit bc0, input bit l1a, input bit resync);
    forever begin
      @(negedge clk);
      if (cycle > at) begin
        $display("FAIL fast control: slot for cycle %0d reached at cycle %0d", at, cycle);
        return;
      end
      if (cycle == at) begin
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
        return;
      end
      s_fc_valid = 1'b0;
      s_fc_bc0 = 1'($urandom_range(1));
      s_fc_l1a = 1'($urandom_range(1));
      s_fc_resync = 1'($urandom_range(1));
    end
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
