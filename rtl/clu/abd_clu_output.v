// Primary and secondary parts, seed IDs and event ends of the words that clu sends to acc.
`include "abd_ctp_defs.vh"

module abd_clu_output #(
    parameter RECORDS_PER_CYCLE = `ABD_RECORDS_PER_CYCLE,
    parameter POSITION_WIDTH = 20,
    parameter INDEX_WIDTH = 5
) (
    input wire clk,
    input wire rst,
    input wire word_valid,  // stage 6
    input wire [`ABD_SEQ_WIDTH-1:0] word_seq,
    input wire [RECORDS_PER_CYCLE-1:0] word_cell_valid,
    input wire [RECORDS_PER_CYCLE*POSITION_WIDTH-1:0] word_position,
    input wire [6:0] word_floor,
    input wire [`ABD_SEED_ID_WIDTH-1:0] word_base,
    input wire [RECORDS_PER_CYCLE*(`ABD_CELL_WIDTH-POSITION_WIDTH-`ABD_ENERGY_WIDTH)-1:0] word_rest,
    input wire [RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] word_toa,
    input wire [RECORDS_PER_CYCLE-1:0] word_share,
    input wire [RECORDS_PER_CYCLE-1:0] first_found,
    input wire [RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] first_index,
    input wire [RECORDS_PER_CYCLE*INDEX_WIDTH-1:0] second_index,
    input wire [RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] part_first,  // stage 9
    input wire [RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] part_second,
    input wire event_end,  // stage 1
    input wire [`ABD_SEQ_WIDTH-1:0] event_seq,
    input wire [`ABD_EVENT_E_WIDTH-1:0] event_dropped_energy,
    input wire event_q_cap,
    output wire q_cap_event,
    output reg m_clu_valid,
    output reg [`ABD_SEQ_WIDTH-1:0] m_clu_seq,
    output reg [RECORDS_PER_CYCLE-1:0] m_clu_cell_valid,
    output reg [RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] m_clu_cell,
    output reg [RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] m_clu_cell_toa,
    output reg [RECORDS_PER_CYCLE-1:0] m_clu_cell_clustered,
    output reg [RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_id,
    output reg [RECORDS_PER_CYCLE-1:0] m_clu_cell_shared,
    output reg [RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] m_clu_cell_second_id,
    output reg [RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] m_clu_cell_second_energy,
    output reg [6:0] m_clu_floor,
    output reg m_clu_event_end,
    output reg [`ABD_SEQ_WIDTH-1:0] m_clu_event_seq,
    output reg [`ABD_EVENT_E_WIDTH-1:0] m_clu_dropped_energy,
    output reg m_clu_q_cap
);

  localparam CELLS = RECORDS_PER_CYCLE;
  localparam ID_WIDTH = `ABD_SEED_ID_WIDTH;
  localparam FLOOR_WIDTH = 7;
  localparam TOA_WIDTH = `ABD_TOA_WIDTH;
  localparam ENERGY_WIDTH = `ABD_ENERGY_WIDTH;
  localparam REST_WIDTH = `ABD_CELL_WIDTH - POSITION_WIDTH - ENERGY_WIDTH;

  localparam END_STAGES = 8;  // event end from stage 1 to the output register

  // STAGES 7 TO 9: WORD CARRY
  reg                            s7_valid_reg;
  reg                            s8_valid_reg;
  reg                            s9_valid_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s7_seq_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s8_seq_reg;
  reg [      `ABD_SEQ_WIDTH-1:0] s9_seq_reg;
  reg [               CELLS-1:0] s7_cell_valid_reg;
  reg [               CELLS-1:0] s8_cell_valid_reg;
  reg [               CELLS-1:0] s9_cell_valid_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s7_position_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s8_position_reg;
  reg [CELLS*POSITION_WIDTH-1:0] s9_position_reg;
  reg [         FLOOR_WIDTH-1:0] s7_floor_reg;
  reg [         FLOOR_WIDTH-1:0] s8_floor_reg;
  reg [         FLOOR_WIDTH-1:0] s9_floor_reg;
  reg [            ID_WIDTH-1:0] s7_base_reg;
  reg [            ID_WIDTH-1:0] s8_base_reg;
  reg [            ID_WIDTH-1:0] s9_base_reg;
  reg [    CELLS*REST_WIDTH-1:0] s7_rest_reg;
  reg [    CELLS*REST_WIDTH-1:0] s8_rest_reg;
  reg [    CELLS*REST_WIDTH-1:0] s9_rest_reg;
  reg [     CELLS*TOA_WIDTH-1:0] s7_toa_reg;
  reg [     CELLS*TOA_WIDTH-1:0] s8_toa_reg;
  reg [     CELLS*TOA_WIDTH-1:0] s9_toa_reg;
  reg [               CELLS-1:0] s7_found_reg;
  reg [               CELLS-1:0] s8_found_reg;
  reg [               CELLS-1:0] s9_found_reg;
  reg [               CELLS-1:0] s7_share_reg;
  reg [               CELLS-1:0] s8_share_reg;
  reg [               CELLS-1:0] s9_share_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s7_first_index_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s8_first_index_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s9_first_index_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s7_second_index_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s8_second_index_reg;
  reg [   CELLS*INDEX_WIDTH-1:0] s9_second_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      s7_valid_reg <= 1'b0;
      s8_valid_reg <= 1'b0;
      s9_valid_reg <= 1'b0;
      s7_share_reg <= {CELLS{1'b0}};
      s8_share_reg <= {CELLS{1'b0}};
      s9_share_reg <= {CELLS{1'b0}};
    end else begin
      s7_valid_reg <= word_valid;
      s8_valid_reg <= s7_valid_reg;
      s9_valid_reg <= s8_valid_reg;
      s7_share_reg <= word_share;
      s8_share_reg <= s7_share_reg;
      s9_share_reg <= s8_share_reg;
    end
  end

  always @(posedge clk) begin
    s7_seq_reg <= word_seq;
    s7_cell_valid_reg <= word_cell_valid;
    s7_position_reg <= word_position;
    s7_floor_reg <= word_floor;
    s7_base_reg <= word_base;
    s7_rest_reg <= word_rest;
    s7_toa_reg <= word_toa;
    s7_found_reg <= first_found;
    s7_first_index_reg <= first_index;
    s7_second_index_reg <= second_index;
    s8_seq_reg <= s7_seq_reg;
    s8_cell_valid_reg <= s7_cell_valid_reg;
    s8_position_reg <= s7_position_reg;
    s8_floor_reg <= s7_floor_reg;
    s8_base_reg <= s7_base_reg;
    s8_rest_reg <= s7_rest_reg;
    s8_toa_reg <= s7_toa_reg;
    s8_found_reg <= s7_found_reg;
    s8_first_index_reg <= s7_first_index_reg;
    s8_second_index_reg <= s7_second_index_reg;
    s9_seq_reg <= s8_seq_reg;
    s9_cell_valid_reg <= s8_cell_valid_reg;
    s9_position_reg <= s8_position_reg;
    s9_floor_reg <= s8_floor_reg;
    s9_base_reg <= s8_base_reg;
    s9_rest_reg <= s8_rest_reg;
    s9_toa_reg <= s8_toa_reg;
    s9_found_reg <= s8_found_reg;
    s9_first_index_reg <= s8_first_index_reg;
    s9_second_index_reg <= s8_second_index_reg;
  end

  // EVENT END CARRY
  reg [END_STAGES-1:0] end_pipe_reg;
  reg [`ABD_SEQ_WIDTH-1:0] end_seq_pipe_reg[0:END_STAGES-1];
  reg [`ABD_EVENT_E_WIDTH-1:0] end_energy_pipe_reg[0:END_STAGES-1];
  reg [END_STAGES-1:0] end_q_cap_pipe_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_pipe_reg <= {END_STAGES{1'b0}};
    end else begin
      end_pipe_reg <= {end_pipe_reg[END_STAGES-2:0], event_end};
    end
  end

  always @(posedge clk) begin : end_stage_register
    integer stage;

    end_seq_pipe_reg[0] <= event_seq;
    end_energy_pipe_reg[0] <= event_dropped_energy;
    end_q_cap_pipe_reg <= {end_q_cap_pipe_reg[END_STAGES-2:0], event_q_cap};
    for (stage = 1; stage < END_STAGES; stage = stage + 1) begin
      end_seq_pipe_reg[stage] <= end_seq_pipe_reg[stage-1];
      end_energy_pipe_reg[stage] <= end_energy_pipe_reg[stage-1];
    end
  end

  // Capped events for the statistics
  assign q_cap_event = end_pipe_reg[END_STAGES-1] && end_q_cap_pipe_reg[END_STAGES-1];

  // OUTPUT
  // A cell whose s1 part is zero leaves whole to s2 as its primary part. A cell without a second
  // candidate or with split mode clear has a zero s2 part and leaves whole to s1.
  reg [CELLS*`ABD_CELL_WIDTH-1:0] out_cell;
  reg [CELLS*ID_WIDTH-1:0] out_id;
  reg [CELLS-1:0] out_shared;
  reg [CELLS*ID_WIDTH-1:0] out_second_id;
  reg [CELLS*ENERGY_WIDTH-1:0] out_second_energy;
  reg [ENERGY_WIDTH-1:0] out_first_part;
  reg [ENERGY_WIDTH-1:0] out_second_part;
  reg out_to_second;
  reg [INDEX_WIDTH-1:0] out_index;
  reg [INDEX_WIDTH-1:0] out_second_index;

  always @* begin : output_assemble
    integer c;

    for (c = 0; c < CELLS; c = c + 1) begin
      out_first_part = part_first[c*ENERGY_WIDTH+:ENERGY_WIDTH];
      out_second_part = part_second[c*ENERGY_WIDTH+:ENERGY_WIDTH];
      out_to_second = s9_share_reg[c] && out_first_part == {ENERGY_WIDTH{1'b0}} &&
          out_second_part != {ENERGY_WIDTH{1'b0}};
      out_shared[c] = s9_valid_reg && s9_share_reg[c] && out_first_part != {ENERGY_WIDTH{1'b0}} &&
          out_second_part != {ENERGY_WIDTH{1'b0}};
      out_index = out_to_second ? s9_second_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH] :
          s9_first_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH];
      out_second_index = s9_second_index_reg[c*INDEX_WIDTH+:INDEX_WIDTH];
      out_cell[c*`ABD_CELL_WIDTH+:`ABD_CELL_WIDTH] = {
        s9_rest_reg[c*REST_WIDTH+:REST_WIDTH],
        out_to_second ? out_second_part : out_first_part,
        s9_position_reg[c*POSITION_WIDTH+:POSITION_WIDTH]
      };
      out_id[c*ID_WIDTH+:ID_WIDTH] = s9_found_reg[c] ?
          s9_base_reg + {{(ID_WIDTH - INDEX_WIDTH) {1'b0}}, out_index} : {ID_WIDTH{1'b0}};
      out_second_id[c*ID_WIDTH+:ID_WIDTH] = out_shared[c] ?
          s9_base_reg + {{(ID_WIDTH - INDEX_WIDTH) {1'b0}}, out_second_index} : {ID_WIDTH{1'b0}};
      out_second_energy[c*ENERGY_WIDTH+:ENERGY_WIDTH] = out_shared[c] ? out_second_part :
          {ENERGY_WIDTH{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_clu_valid <= 1'b0;
      m_clu_event_end <= 1'b0;
      m_clu_cell_valid <= {CELLS{1'b0}};
      m_clu_cell_clustered <= {CELLS{1'b0}};
      m_clu_cell_shared <= {CELLS{1'b0}};
    end else begin
      m_clu_valid <= s9_valid_reg;
      m_clu_event_end <= end_pipe_reg[END_STAGES-1];

      // The cell bits come from the word FIFO, which has no reset, so they are qualified here
      m_clu_cell_valid <= s9_valid_reg ? s9_cell_valid_reg : {CELLS{1'b0}};
      m_clu_cell_clustered <= s9_valid_reg ? s9_found_reg & s9_cell_valid_reg : {CELLS{1'b0}};
      m_clu_cell_shared <= out_shared;
    end
  end

  always @(posedge clk) begin
    m_clu_seq <= s9_seq_reg;
    m_clu_cell <= out_cell;
    m_clu_cell_toa <= s9_toa_reg;
    m_clu_cell_id <= out_id;
    m_clu_cell_second_id <= out_second_id;
    m_clu_cell_second_energy <= out_second_energy;
    m_clu_floor <= s9_floor_reg;
    m_clu_event_seq <= end_seq_pipe_reg[END_STAGES-1];
    m_clu_dropped_energy <= end_energy_pipe_reg[END_STAGES-1];
    m_clu_q_cap <= end_q_cap_pipe_reg[END_STAGES-1];
  end

endmodule
