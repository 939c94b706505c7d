// Position of every seed candidate among the candidates of its row.
`include "abd_ctp_defs.vh"

module abd_sed_rank #(
    parameter PHI_BINS = `ABD_PHI_BINS
) (
    input                           clk,
    input                           rst,
    input                           s_valid,
    input                           s_first,
    input                           s_end,
    input      [               1:0] s_row_valid,
    input      [               7:0] s_row,
    input      [`ABD_SEQ_WIDTH-1:0] s_seq,
    input      [    2*PHI_BINS-1:0] s_candidate,
    output reg                      m_valid,
    output reg                      m_first,
    output reg                      m_end,
    output reg [               1:0] m_row_valid,
    output reg [               7:0] m_row,
    output reg [`ABD_SEQ_WIDTH-1:0] m_seq,
    output reg [    2*PHI_BINS-1:0] m_candidate,
    output reg [  2*PHI_BINS*6-1:0] m_rank,
    output reg [              15:0] m_count
);

  localparam BINS = PHI_BINS;
  localparam GROUP = 8;
  localparam GROUPS = BINS / GROUP;
  localparam RANK_WIDTH = 6;  // ranks of 32 and above only need to read as "not kept"
  localparam RANK_LIMIT = 6'd32;

  // GROUP COUNTS AND PREFIXES
  // Eight-bin groups keep the prefix shallow: a local count inside the group, one multi-operand
  // sum over the earlier groups, and one add.
  reg [3:0] group_count[0:2*GROUPS-1];
  reg [7:0] group_base[0:2*GROUPS-1];
  reg [2*BINS*RANK_WIDTH-1:0] rank_next;
  reg [15:0] count_next;
  reg [7:0] rank;
  reg [2:0] local_rank;

  integer lane;
  integer group;
  integer earlier;
  integer bin;

  always @(*) begin
    for (lane = 0; lane < 2; lane = lane + 1) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        group_count[lane*GROUPS+group] = 4'd0;
        for (bin = 0; bin < GROUP; bin = bin + 1) begin
          group_count[lane*GROUPS+group] = group_count[lane*GROUPS+group] +
              {3'd0, s_candidate[lane*BINS+group*GROUP+bin]};
        end
      end

      for (group = 0; group < GROUPS; group = group + 1) begin
        group_base[lane*GROUPS+group] = 8'd0;
        for (earlier = 0; earlier < group; earlier = earlier + 1) begin
          group_base[lane*GROUPS+group] = group_base[lane*GROUPS+group] +
              {4'd0, group_count[lane*GROUPS+earlier]};
        end
      end

      for (group = 0; group < GROUPS; group = group + 1) begin
        local_rank = 3'd0;
        for (bin = 0; bin < GROUP; bin = bin + 1) begin
          rank = group_base[lane*GROUPS+group] + {5'd0, local_rank};
          rank_next[(lane*BINS+group*GROUP+bin)*RANK_WIDTH+:RANK_WIDTH] =
              rank >= {2'd0, RANK_LIMIT} ? RANK_LIMIT : rank[RANK_WIDTH-1:0];
          local_rank = local_rank + {2'd0, s_candidate[lane*BINS+group*GROUP+bin]};
        end
      end

      count_next[lane*8+:8] = group_base[lane*GROUPS+GROUPS-1] +
          {4'd0, group_count[lane*GROUPS+GROUPS-1]};
    end
  end

  // STAGE REGISTER
  always @(posedge clk) begin
    if (rst) begin
      m_valid <= 1'b0;
      m_first <= 1'b0;
      m_end <= 1'b0;
      m_row_valid <= 2'b00;
    end else begin
      m_valid <= s_valid;
      m_first <= s_valid && s_first;
      m_end <= s_valid && s_end;
      m_row_valid <= s_valid ? s_row_valid : 2'b00;
    end
  end

  always @(posedge clk) begin
    m_row <= s_row;
    m_seq <= s_seq;
    m_candidate <= s_candidate;
    m_rank <= rank_next;
    m_count <= count_next;
  end

endmodule
