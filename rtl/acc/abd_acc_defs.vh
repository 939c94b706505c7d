// Internal field layouts of the cluster accumulator.
`ifndef ABD_ACC_DEFS_VH
`define ABD_ACC_DEFS_VH

// PER-CYCLE INCREMENT, one merged cluster of one word
// Fields above 32 bits keep their carry out of bit 31 in the top bit, as the held sums do
`define ABD_ACC_INC_E 20:0
`define ABD_ACC_INC_EX 47:21
`define ABD_ACC_INC_EX2 81:48
`define ABD_ACC_INC_EY 110:82
`define ABD_ACC_INC_EY2 148:111
`define ABD_ACC_INC_EL 175:149
`define ABD_ACC_INC_EL2 209:176
`define ABD_ACC_INC_ER0 230:210
`define ABD_ACC_INC_ER1 251:231
`define ABD_ACC_INC_ER2 272:252
`define ABD_ACC_INC_COUNT 278:273
`define ABD_ACC_INC_FIRST 284:279
`define ABD_ACC_INC_LAST 290:285
`define ABD_ACC_INC_ET 311:291
`define ABD_ACC_INC_ETT 342:312
`define ABD_ACC_INC_SHARED 348:343
`define ABD_ACC_INC_WIDTH 349

// CARRY-SAVE SUMS, one merged run's moment sums in the segmented prefix
// Each field is five bits wider than its cell moment, because a run holds at most 32 cells
`define ABD_ACC_CSA_E 20:0
`define ABD_ACC_CSA_EX 47:21
`define ABD_ACC_CSA_EX2 80:48
`define ABD_ACC_CSA_EY 109:81
`define ABD_ACC_CSA_EY2 146:110
`define ABD_ACC_CSA_EL 173:147
`define ABD_ACC_CSA_EL2 206:174
`define ABD_ACC_CSA_ER0 227:207
`define ABD_ACC_CSA_ER1 248:228
`define ABD_ACC_CSA_ER2 269:249
`define ABD_ACC_CSA_COUNT 275:270
`define ABD_ACC_CSA_ET 296:276
`define ABD_ACC_CSA_ETT 327:297
`define ABD_ACC_CSA_SHARED 333:328
`define ABD_ACC_CSA_WIDTH 334

// HELD SUMS, fields above 32 bits keep their carry out of bit 31 in the top bit
`define ABD_ACC_RAW_E 28:0
`define ABD_ACC_RAW_EX 64:29
`define ABD_ACC_RAW_EX2 106:65
`define ABD_ACC_RAW_EY 144:107
`define ABD_ACC_RAW_EY2 190:145
`define ABD_ACC_RAW_EL 226:191
`define ABD_ACC_RAW_EL2 268:227
`define ABD_ACC_RAW_ER0 297:269
`define ABD_ACC_RAW_ER1 326:298
`define ABD_ACC_RAW_ER2 355:327
`define ABD_ACC_RAW_COUNT 368:356
`define ABD_ACC_RAW_FIRST 374:369
`define ABD_ACC_RAW_LAST 380:375
`define ABD_ACC_RAW_ET 409:381
`define ABD_ACC_RAW_ETT 449:410
`define ABD_ACC_RAW_SHARED 456:450           // saturates at ABD_SHARED_MAX
`define ABD_ACC_RAW_WIDTH 457

// SORTED CELL, the data that travels with the bank key through the sort
// The slot (cluster ID above the bank key) sits on top, and its width follows the bank count
`define ABD_ACC_CELL_ROW 5:0
`define ABD_ACC_CELL_PHI 13:6
`define ABD_ACC_CELL_ENERGY 29:14
`define ABD_ACC_CELL_LAYER 35:30
`define ABD_ACC_CELL_REGION 37:36
`define ABD_ACC_CELL_TOA 47:38
`define ABD_ACC_CELL_SHARED 48
`define ABD_ACC_CELL_SLOT_LOW 49

// DEFAULT SIZE
`define ABD_ACC_BANKS 32
`define ABD_ACC_BANK_WIDTH 5
`define ABD_ACC_SLOT_WIDTH 2
`define ABD_ACC_CELL_WIDTH 51
`define ABD_ACC_SEND_LANES 4
`define ABD_ACC_TAG_WIDTH 2                 // seq bits that tell apart the events held in the unit
`define ABD_ACC_TAGS (1 << `ABD_ACC_TAG_WIDTH)  // events held in the unit, one per tag value

`endif
