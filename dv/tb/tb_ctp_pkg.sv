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

endpackage
