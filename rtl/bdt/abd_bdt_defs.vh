// Table shapes and pipeline depth of the tree unit.
`ifndef ABD_BDT_DEFS_VH
`define ABD_BDT_DEFS_VH

// TABLES
`define ABD_BDT_TREES 32
`define ABD_BDT_NODES 15                    // per tree, depth 4
`define ABD_BDT_LEAVES 16
`define ABD_BDT_FEATURES 12
`define ABD_BDT_FEATURE_WIDTH 16
`define ABD_BDT_LEAF_WIDTH 12               // signed
`define ABD_BDT_SCORE_WIDTH 16              // signed, saturated

// Node entry, as in the register
`define ABD_BDT_NODE_THRESHOLD 15:0
`define ABD_BDT_NODE_FEATURE 19:16
`define ABD_BDT_NODE_WIDTH 20

// PIPELINE
`define ABD_BDT_LATENCY 6                   // s_prp_* to m_bdt_*, in cycles

`endif
