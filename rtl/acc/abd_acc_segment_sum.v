// Segmented prefix sum over 32 sorted entries in carry-save form with one final carry-propagate add.
module abd_acc_segment_sum #(
    parameter WIDTH = 32
) (
    input  wire [32*WIDTH-1:0] value,
    input  wire [    5*32-1:0] join_left,  // bit 32*level+i: entry i takes entry i-2^level
    output wire [32*WIDTH-1:0] total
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

    // CARRY-PROPAGATE ADD
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_output
      assign total[entry*WIDTH+:WIDTH] = sum_chain[LEVELS*ENTRIES*WIDTH+entry*WIDTH+:WIDTH] +
          carry_chain[LEVELS*ENTRIES*WIDTH+entry*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
