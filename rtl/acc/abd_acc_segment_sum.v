// Segmented prefix sum over 32 sorted entries, registered in carry-save form before the final add.
module abd_acc_segment_sum #(
    parameter WIDTH = 32,
    parameter TOTAL_WIDTH = WIDTH > 32 ? WIDTH + 1 : WIDTH
) (
    input  wire                      clk,
    input  wire [      32*WIDTH-1:0] value,
    input  wire [          5*32-1:0] join_left,  // bit 32*level+i: entry i takes entry i-2^level
    output wire [32*TOTAL_WIDTH-1:0] total       // one cycle after value
);

  localparam ENTRIES = 32;
  localparam LEVELS = 5;

  // The carry vectors are kept modulo 2^WIDTH, which is exact because no run total reaches it
  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] sum_chain;
  wire [(LEVELS+1)*ENTRIES*WIDTH-1:0] carry_chain;

  genvar level;
  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_input
      assign sum_chain[entry*WIDTH+:WIDTH]   = value[entry*WIDTH+:WIDTH];
      assign carry_chain[entry*WIDTH+:WIDTH] = {WIDTH{1'b0}};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;
      localparam IN = level * ENTRIES * WIDTH;
      localparam OUT = (level + 1) * ENTRIES * WIDTH;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        wire [WIDTH-1:0] own_sum = sum_chain[IN+entry*WIDTH+:WIDTH];
        wire [WIDTH-1:0] own_carry = carry_chain[IN+entry*WIDTH+:WIDTH];

        if (entry >= DISTANCE) begin : g_join
          wire take = join_left[level*ENTRIES+entry];
          wire [WIDTH-1:0] left_sum = take ? sum_chain[IN+(entry-DISTANCE)*WIDTH+:WIDTH] : {WIDTH{1'b0}};
          wire [WIDTH-1:0] left_carry = take ? carry_chain[IN+(entry-DISTANCE)*WIDTH+:WIDTH] : {WIDTH{1'b0}};

          // 4:2 compression as two full-adder rows
          wire [WIDTH-1:0] first_sum = own_sum ^ own_carry ^ left_sum;
          wire [WIDTH-2:0] first_carry = (own_sum[WIDTH-2:0] & own_carry[WIDTH-2:0]) |
              (own_sum[WIDTH-2:0] & left_sum[WIDTH-2:0]) | (own_carry[WIDTH-2:0] & left_sum[WIDTH-2:0]);
          wire [WIDTH-1:0] first_shifted = {first_carry, 1'b0};
          wire [WIDTH-1:0] second_sum = first_sum ^ first_shifted ^ left_carry;
          wire [WIDTH-2:0] second_carry = (first_sum[WIDTH-2:0] & first_shifted[WIDTH-2:0]) |
              (first_sum[WIDTH-2:0] & left_carry[WIDTH-2:0]) | (first_shifted[WIDTH-2:0] & left_carry[WIDTH-2:0]);

          assign sum_chain[OUT+entry*WIDTH+:WIDTH]   = second_sum;
          assign carry_chain[OUT+entry*WIDTH+:WIDTH] = {second_carry, 1'b0};
        end else begin : g_pass
          assign sum_chain[OUT+entry*WIDTH+:WIDTH]   = own_sum;
          assign carry_chain[OUT+entry*WIDTH+:WIDTH] = own_carry;
        end
      end
    end

  endgenerate

  // CARRY-SAVE REGISTERS
  reg [ENTRIES*WIDTH-1:0] sum_reg;
  reg [ENTRIES*WIDTH-1:0] carry_reg;

  always @(posedge clk) begin
    sum_reg   <= sum_chain[LEVELS*ENTRIES*WIDTH+:ENTRIES*WIDTH];
    carry_reg <= carry_chain[LEVELS*ENTRIES*WIDTH+:ENTRIES*WIDTH];
  end

  // CARRY-PROPAGATE ADD
  // Totals above 32 bits keep the carry out of bit 31 on top, so no add is wider than 32 bits
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_output
      wire [WIDTH-1:0] sum = sum_reg[entry*WIDTH+:WIDTH];
      wire [WIDTH-1:0] carry = carry_reg[entry*WIDTH+:WIDTH];

      if (WIDTH > 32) begin : g_split
        wire [32:0] low = {1'b0, sum[31:0]} + {1'b0, carry[31:0]};
        wire [WIDTH-33:0] high = sum[WIDTH-1:32] + carry[WIDTH-1:32];

        assign total[entry*TOTAL_WIDTH+:TOTAL_WIDTH] = {low[32], high, low[31:0]};
      end else begin : g_direct
        assign total[entry*TOTAL_WIDTH+:TOTAL_WIDTH] = sum + carry;
      end
    end
  endgenerate

endmodule
