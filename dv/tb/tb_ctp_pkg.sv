// Types shared by the top-level testbench modules.
`include "abd_ctp_defs.vh"
package tb_ctp_pkg;

  typedef struct {
    int cycle;
    bit sof;
    logic [`ABD_OUT_WIDTH-1:0] data;
  } word_t;

  typedef struct {
    int at;
    string op;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
  } check_t;

  typedef struct {
    int index;  // event slot, counted from the lock
    int lane;
    string kind;  // crc, header, skip, garbage, slip, late or down
    int word;
    int cycles;
  } lane_fault_t;

  // One event's packet on every lane, before its words are formed. Verilator does not see the
  // members used through handles in other modules, and it asks for a file per class.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class lane_packet;
    int index;
    int start;  // read cycle of word 0
    int p;
    int bunch;
    logic [31:0] tc[`ABD_LANES][$];  // slot 0 then slot 1 of every TC word
    int tower[$];
    logic [15:0] tower_energy[$];
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

  // CRC-32 as zlib computes it, one 64-bit word at a time, least significant byte first
  function automatic logic [31:0] crc32_step(input logic [31:0] crc, input logic [63:0] data);
    logic [31:0] value;
    value = crc;
    for (int bit_index = 0; bit_index < 64; bit_index++)
      value = (value >> 1) ^ ((value[0] ^ data[bit_index]) ? 32'hEDB88320 : 32'h0);
    return value;
  endfunction

endpackage
