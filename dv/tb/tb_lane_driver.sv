// Plays the 16 lane word streams on their cycles, with random data on idle lanes.
`include "abd_ctp_defs.vh"
module tb_lane_driver (
    input  logic                                  clk,
    input  int                                    cycle,
    output logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_lane_data,
    output logic [       `ABD_LANES-1:0]          s_lane_valid
);

  int words;

  initial begin
    s_lane_valid = '0;
    s_lane_data = '0;
    words = 0;
  end

  // Idle lanes carry random bits, so a design that reads data without valid is caught.
  function automatic logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] noise();
    logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] value;
    for (int index = 0; index < `ABD_LANES * `ABD_LANE_WIDTH / 32; index++)
      value[32*index+:32] = $urandom;
    return value;
  endfunction

  task automatic drive_at(input int at, input logic [`ABD_LANES-1:0] valid,
                          input logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] data);
    logic [`ABD_LANES*`ABD_LANE_WIDTH-1:0] filler;
    forever begin
      @(negedge clk);
      if (cycle > at) begin
        $display("FAIL lanes: stimulus for cycle %0d reached at cycle %0d", at, cycle);
        return;
      end
      filler = noise();
      if (cycle == at) begin
        for (int lane = 0; lane < `ABD_LANES; lane++)
          s_lane_data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH] = valid[lane] ?
              data[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH] :
              filler[lane*`ABD_LANE_WIDTH+:`ABD_LANE_WIDTH];
        s_lane_valid = valid;
        words += $countones(valid);
        return;
      end
      s_lane_valid = '0;
      s_lane_data = filler;
    end
  endtask

  task automatic idle();
    @(negedge clk);
    s_lane_valid = '0;
    s_lane_data = noise();
  endtask

endmodule
