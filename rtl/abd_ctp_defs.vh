// Shared widths, fields and constants of the cluster trigger processor.
`ifndef ABD_CTP_DEFS_VH
`define ABD_CTP_DEFS_VH

// CLOCKING AND SCHEDULE
`define ABD_CYCLES_PER_BX 9
`define ABD_P_MIN 6
`define ABD_P_MAX 24
`define ABD_P_WIDTH 5
`define ABD_WORD_INDEX_WIDTH 8             // word index within a packet, 0 to 9P-1
`define ABD_BUNCH_WIDTH 12
`define ABD_ORBIT_WIDTH 32
`define ABD_SEQ_WIDTH 16                    // event-slot sequence number
`define ABD_EVENT_COUNT_WIDTH 24            // L1A event counter
`define ABD_LATENCY_WIDTH 7
`define ABD_LATENCY_MAX 126
`define ABD_LATENCY_MIN 120                 // L_MIN, smallest LATENCY accepted
`define ABD_FRAME_LEAD 4                   // frame start strobe to frame header at the port
`define ABD_ORBIT_LENGTH_DEFAULT 3564
`define ABD_ORBIT_LENGTH_MIN 1024
`define ABD_L1A_LATENCY_WIDTH 10

// LANES
`define ABD_LANES 16
`define ABD_LANE_WIDTH 64
`define ABD_RECORDS_PER_CYCLE 32
`define ABD_DESKEW_DEPTH 32
`define ABD_LANE_ARRIVE_MIN 2              // a word arrives at least this many cycles before its read
`define ABD_LANE_ARRIVE_MAX 28             // and at most this many
`define ABD_LANE_GROUP 4                   // lanes served by one copy of a lane control
`define ABD_SCH_COPIES ((`ABD_LANES + `ABD_LANE_GROUP - 1) / `ABD_LANE_GROUP)

// Header word
`define ABD_HDR_MARKER 8'hD5
`define ABD_HDR_MARKER_RANGE 63:56
`define ABD_HDR_BC0_BIT 55
`define ABD_HDR_TAG_RANGE 47:36
`define ABD_HDR_TC_COUNT_RANGE 15:8
`define ABD_HDR_TOWER_COUNT_RANGE 7:0

// Trigger-cell record, 32 bits, slot 0 in bits 31:0 of the word and slot 1 in bits 63:32
`define ABD_TC_LAYER_RANGE 31:26
`define ABD_TC_ROW_RANGE 25:20
`define ABD_TC_PHI_RANGE 19:12
`define ABD_TC_TYPE_RANGE 11:10
`define ABD_TC_ENERGY_RANGE 9:0
`define ABD_LAYER_WIDTH 6
`define ABD_ROW_WIDTH 6
`define ABD_PHI_WIDTH 8
`define ABD_TYPE_WIDTH 2
`define ABD_RAW_ENERGY_WIDTH 10
`define ABD_LAYERS 47
`define ABD_LAYER_MAX 46
`define ABD_ROWS 64
`define ABD_PHI_BINS 192

// Tower partial record
`define ABD_TW_VALID_BIT 31
`define ABD_TW_INDEX_RANGE 26:16
`define ABD_TW_ENERGY_RANGE 15:0
`define ABD_TOWERS 2048
`define ABD_TOWER_INDEX_WIDTH 11
`define ABD_TOWER_SUM_WIDTH 18
`define ABD_TOWER_PARTIALS_MAX 4
`define ABD_TOWER_OUT_WIDTH 16              // sum saturated for the readout
`define ABD_TOWER_ROW_TOWERS 64             // towers per twr_* row, one per bank
`define ABD_TOWER_ROWS 32
`define ABD_TOWER_ROW_WIDTH 5
`define ABD_TOWER_NONZERO_WIDTH 12

// TIME MODE: lanes 12 to 15 carry the ToA of lane groups 0 to 3
`define ABD_TIME_GROUPS 4
`define ABD_TIME_GROUP_LANES 3              // record lanes 3g to 3g+2 of group g
`define ABD_TIME_LANE_BASE 12               // time lane of group g is 12+g
`define ABD_RECORD_LANES_TIMED 12           // record lanes with time mode set
`define ABD_TOA_WIDTH 10                    // time of arrival, 0 means no time
`define ABD_TOA_FIELDS 6                    // ToA fields per time word, field 2(l-3g)+s

// CALIBRATION AND HISTOGRAM ARITHMETIC
`define ABD_GAIN_WIDTH 12                   // unsigned, 256 is unity
`define ABD_TYPE_WEIGHT_WIDTH 8             // unsigned, 64 is unity
`define ABD_PRESCALE_WIDTH 8                // unsigned, 256 would be unity
`define ABD_REGION_WIDTH 2                  // 0 to 2, 3 means no region
`define ABD_R2_WIDTH 5                      // squared radius, 0 to 18
`define ABD_HALF_WIDTH_WIDTH 3              // phi half-width, 0 to 6
`define ABD_ENERGY_WIDTH 16                 // calibrated, weighted cell energy
`define ABD_HIST_WIDTH 20                   // histogram bin, saturating
`define ABD_SMOOTH_WIDTH 22                 // smoothed bin

// CLUSTERING
`define ABD_SEED_DELAY 14                   // S, cycles from a row's closing word entering hst to the seeds two rows below
`define ABD_SEEDS_MAX 128
`define ABD_SEED_ID_WIDTH 7
`define ABD_SEED_WINDOW 32                  // seeds per 8 consecutive rows
`define ABD_Q_CAP 40
`define ABD_CLU_DEADLINE 42                 // K, bound on the cycles past E plus the groups left
`define ABD_CLU_FIFO_DEPTH 96
`define ABD_CELL_COUNT_WIDTH 13
`define ABD_SUM_E_WIDTH 29
`define ABD_SUM_EX_WIDTH 35
`define ABD_SUM_EX2_WIDTH 41
`define ABD_SUM_EY_WIDTH 37
`define ABD_SUM_EY2_WIDTH 45
`define ABD_SUM_EL_WIDTH 35
`define ABD_SUM_EL2_WIDTH 41
`define ABD_SUM_ET_WIDTH 29                 // energy of the timed cells
`define ABD_SUM_ETT_WIDTH 39                // energy times ToA of the timed cells
`define ABD_TIME_K 14                       // T = E*t / Et in u10.6
`define ABD_EVENT_E_WIDTH 32                // event energy totals in the frame header

// SPLIT MODE: a cell within reach of two seeds is shared by weight
`define ABD_SEED_WEIGHT_WIDTH 9             // G, sixteenths of log2 of the seed's S2
`define ABD_LOG2_FRAC_BITS 6                // bits below the leading one that index LOG2_FRAC
`define ABD_SPLIT_ATTEN_WIDTH 8             // sixteenths of a factor of two
`define ABD_SPLIT_ATTEN_ENTRIES 19          // one per squared distance 0 to 18
`define ABD_SPLIT_D_WIDTH 11                // signed weight difference D
`define ABD_SPLIT_D_LIMIT 128               // |D| at or beyond gives the whole cell to one seed
`define ABD_SPLIT_F_WIDTH 9                 // fraction f of s1, 0 to 256
`define ABD_SPLIT_F_ONE 256
`define ABD_SHARED_WIDTH 7                  // shared cells of a cluster, saturating
`define ABD_SHARED_MAX 127

// OUTPUT
`define ABD_OUT_LANES 4
`define ABD_OUT_WIDTH 256
`define ABD_OUT_SLOTS_MAX 128
`define ABD_OUT_MARKER 8'hC5
`define ABD_PROP_WIDTH 16

// Frame header flags
`define ABD_FLAG_CRC 0
`define ABD_FLAG_HEADER 1
`define ABD_FLAG_ALIGN 2
`define ABD_FLAG_DROP 3
`define ABD_FLAG_SEED_CAP 4
`define ABD_FLAG_WINDOW_CAP 5
`define ABD_FLAG_Q_CAP 6
`define ABD_FLAG_OUT_TRUNC 7
`define ABD_FLAG_TOWER 8
`define ABD_FLAG_LATE 9
`define ABD_FLAG_WIDTH 10

// CONFIGURATION PORT
`define ABD_CFG_ADDR_WIDTH 14               // word address, byte address bits 15:2
`define ABD_CFG_DATA_WIDTH 32

// Configuration port copy of each unit, with cfg_valid, cfg_write and the whole word address.
// A unit takes the other fields only when it reads them.
`define ABD_CFG_UNIT_TFC 0
`define ABD_CFG_UNIT_LNK 1
`define ABD_CFG_UNIT_UNP 2
`define ABD_CFG_UNIT_TWR 3
`define ABD_CFG_UNIT_HST 4
`define ABD_CFG_UNIT_SED 5
`define ABD_CFG_UNIT_CLU 6
`define ABD_CFG_UNIT_BDT 7
`define ABD_CFG_UNIT_OUT 8
`define ABD_CFG_UNITS 9

// Bit of cfg_bank and cfg_copy of each unit with banked tables
`define ABD_CFG_BANK_UNP 0
`define ABD_CFG_BANK_HST 1
`define ABD_CFG_BANK_CLU 2
`define ABD_CFG_BANK_BDT 3
`define ABD_CFG_BANK_UNITS 4

// Bit of stat_clear of each unit with statistics
`define ABD_CFG_CLEAR_TFC 0
`define ABD_CFG_CLEAR_LNK 1
`define ABD_CFG_CLEAR_UNP 2
`define ABD_CFG_CLEAR_TWR 3
`define ABD_CFG_CLEAR_SED 4
`define ABD_CFG_CLEAR_CLU 5
`define ABD_CFG_CLEAR_OUT 6
`define ABD_CFG_CLEAR_UNITS 7

// Bits of the written word that each unit with tables takes
`define ABD_CFG_WDATA_UNP 13:0              // layer gain and region, type weight, row prescale
`define ABD_CFG_WDATA_HST 10:8              // row half width
`define ABD_CFG_WDATA_CLU 20:0              // layer R2 in 20:16, split attenuation in 7:0
`define ABD_CFG_WDATA_BDT 19:0              // tree node or leaf

// Place of those bits on rdo's bus of written data copies
`define ABD_CFG_WDATA_COPY_UNP 13:0
`define ABD_CFG_WDATA_COPY_HST 16:14
`define ABD_CFG_WDATA_COPY_CLU 37:17
`define ABD_CFG_WDATA_COPY_BDT 57:38
`define ABD_CFG_WDATA_COPY_WIDTH 58

// SCALAR CONFIGURATION VECTOR, one per bank
`define ABD_CS_P 4:0
`define ABD_CS_LATENCY 11:5
`define ABD_CS_OUT_COUNT 19:12
`define ABD_CS_LANE_MASK 35:20
`define ABD_CS_ORBIT_LENGTH 47:36
`define ABD_CS_L1A_LATENCY 57:48
`define ABD_CS_THROTTLE_DEPTH 61:58
`define ABD_CS_ROWS 68:62
`define ABD_CS_PHI_BINS 76:69
`define ABD_CS_SEED_THRESHOLD 98:77
`define ABD_CS_OUT_THRESHOLD 127:99
`define ABD_CS_TREE_COUNT 133:128
`define ABD_CS_TIME_MODE 134
`define ABD_CS_SPLIT_MODE 135
`define ABD_CS_WIDTH 136

// CELL RECORD on the unpacker and clustering buses
`define ABD_CELL_ROW 5:0
`define ABD_CELL_PHI 13:6
`define ABD_CELL_LAYER 19:14
`define ABD_CELL_ENERGY 35:20
`define ABD_CELL_HIST 51:36
`define ABD_CELL_REGION 53:52
`define ABD_CELL_WIDTH 54

// SEED POSITION
`define ABD_SEED_ROW 13:8
`define ABD_SEED_PHI 7:0
`define ABD_SEED_POS_WIDTH 14

// CLUSTER SUMS
`define ABD_CSUM_E 28:0
`define ABD_CSUM_EX 63:29
`define ABD_CSUM_EX2 104:64
`define ABD_CSUM_EY 141:105
`define ABD_CSUM_EY2 186:142
`define ABD_CSUM_EL 221:187
`define ABD_CSUM_EL2 262:222
`define ABD_CSUM_ER0 291:263
`define ABD_CSUM_ER1 320:292
`define ABD_CSUM_ER2 349:321
`define ABD_CSUM_COUNT 362:350
`define ABD_CSUM_FIRST 368:363
`define ABD_CSUM_LAST 374:369
`define ABD_CSUM_ET 403:375
`define ABD_CSUM_ETT 442:404
`define ABD_CSUM_SHARED 449:443
`define ABD_CSUM_WIDTH 450

// OUTPUT CLUSTER RECORD, bit positions within the 256-bit record (lane k at 64k)
`define ABD_REC_VALID 63
`define ABD_REC_ID 62:56
`define ABD_REC_COUNT 47:32
`define ABD_REC_ENERGY 31:0
`define ABD_REC_MEAN_ROW 127:112
`define ABD_REC_MEAN_PHI 111:96
`define ABD_REC_MEAN_LAYER 95:80
`define ABD_REC_SCORE 79:64
`define ABD_REC_FRAC0 191:176
`define ABD_REC_FRAC1 175:160
`define ABD_REC_FRAC2 159:144
`define ABD_REC_FIRST_LAYER 139:134
`define ABD_REC_LAST_LAYER 133:128
`define ABD_REC_WIDTH_ROW 255:240
`define ABD_REC_WIDTH_PHI 239:224
`define ABD_REC_WIDTH_LAYER 223:208
`define ABD_REC_TIME_VALID 55               // Et > 0
`define ABD_REC_TIME 207:192                // cluster time T, u10.6
`define ABD_REC_SHARED 54:48                // shared cells, saturated at 127

// Frame header, bit positions within the 256-bit header (lane k at 64k)
`define ABD_FH_MARKER 63:56
`define ABD_FH_EPOCH 55
`define ABD_FH_P 54:50
`define ABD_FH_SPLIT_MODE 49                // the event's SPLIT_MODE
`define ABD_FH_TIME_MODE 48                 // the event's TIME_MODE
`define ABD_FH_BUNCH 47:36
`define ABD_FH_SEQ 35:20
`define ABD_FH_SLOTS 19:12                  // effective N
`define ABD_FH_ORBIT 127:96
`define ABD_FH_CLUSTERS 95:88
`define ABD_FH_ELIGIBLE 87:80
`define ABD_FH_SENT 79:72

// CONFIGURATION ADDRESS MAP, word addresses (byte address >> 2)
`define ABD_ADDR_ID 14'h0000
`define ABD_ADDR_STATUS 14'h0001
`define ABD_ADDR_COMMIT 14'h0002
`define ABD_ADDR_STAT_CLEAR 14'h0003
`define ABD_ADDR_EVENT_COUNT 14'h0004
`define ABD_ADDR_ORBIT_COUNT 14'h0005
`define ABD_ADDR_SCALAR_BASE 14'h0040      // 0x0100
`define ABD_ADDR_LAYER_BASE 14'h0100       // 0x0400
`define ABD_ADDR_TYPE_BASE 14'h0140        // 0x0500
`define ABD_ADDR_ROW_BASE 14'h0180         // 0x0600
`define ABD_ADDR_SPLIT_ATTEN_BASE 14'h01C0 // 0x0700, one word per squared distance
`define ABD_ADDR_LANE_STAT_BASE 14'h0200   // 0x0800, 8 words per lane
`define ABD_ADDR_CHIP_STAT_BASE 14'h0280   // 0x0A00
`define ABD_ADDR_TREE_BASE 14'h0800        // 0x2000, 32 words per tree
`define ABD_ID_VALUE 32'hABDC0001

// Layer register fields
`define ABD_LAYER_GAIN 11:0
`define ABD_LAYER_REGION 13:12
`define ABD_LAYER_R2 20:16
// Split attenuation register field
`define ABD_SPLIT_ATTEN_FIELD 7:0
// Row register fields
`define ABD_ROWREG_PRESCALE 7:0
`define ABD_ROWREG_HALF_WIDTH 10:8

// LANE_STAT index of the time check errors, counted on time lanes
`define ABD_LSTAT_TIME_CHECK 7

// Chip statistics index
`define ABD_CSTAT_BC0 0
`define ABD_CSTAT_FC_SPACING 1
`define ABD_CSTAT_EVENTS 2
`define ABD_CSTAT_SEED_CAP 3
`define ABD_CSTAT_WINDOW_CAP 4
`define ABD_CSTAT_Q_CAP 5
`define ABD_CSTAT_TRUNCATED 6
`define ABD_CSTAT_LATE 7
`define ABD_CSTAT_TOWER 8
`define ABD_CSTAT_L1A 9
`define ABD_CSTAT_L1A_THROTTLED 10
`define ABD_CSTAT_L1A_REFUSED 11
`define ABD_CSTAT_NOT_HELD 12
`define ABD_CSTAT_OVERFLOW 13
`define ABD_CSTAT_PACKETS 14
`define ABD_CSTAT_WORDS 15

// READOUT
`define ABD_RDO_QUEUE_DEPTH 16              // K, records in the L1A queue
`define ABD_RDO_RETENTION 12288             // R, cycles an event stays intact after its frame header
`define ABD_RDO_PACKET_MAX 1030             // M_MAX, derandomizer words of the largest packet
`define ABD_RDO_COPY_MAX 387                // C_MAX, bound of any copy time in cycles
`define ABD_RDO_ACCEPT_DELAY 5              // A, L1A slot phase 0 to acceptance
`define ABD_RDO_DECIDE_DELAY 3              // L1A slot phase 0 to the state its decision uses
`define ABD_RDO_THROTTLE_DELAY 7            // crossing phase 0 to the state the next throttle uses
`define ABD_RDO_DERAND_WORDS 8192
`define ABD_RDO_DERAND_ADDR_WIDTH 13
`define ABD_RDO_FRAME_ROWS 16384
`define ABD_RDO_FRAME_ADDR_WIDTH 14
`define ABD_RDO_TOWER_EVENTS 256
`define ABD_RDO_TOWER_ROWS 32               // rows of 64 towers per event
`define ABD_RDO_TOWER_ADDR_WIDTH 13
`define ABD_RDO_TOWER_ROW_WIDTH 1024
`define ABD_RDO_PAYLOAD_WIDTH 12
`define ABD_RDO_COPY_TIME_WIDTH 9
`define ABD_RDO_DENSE_WORDS 512
`define ABD_RDO_MARKER 8'h5A
`define ABD_RDO_TIME_WIDTH 16              // cycle stamps of the readout, ages stay below 2^16

// Readout packet header and tag word
`define ABD_RH_MARKER 63:56
`define ABD_RH_FULL 55
`define ABD_RH_NOT_HELD 54
`define ABD_RH_SATURATED 53
`define ABD_RH_SPARSE 52
`define ABD_RH_OVERFLOW 51
`define ABD_RH_LOST 50
`define ABD_RH_EVENT 47:24
`define ABD_RH_BUNCH 23:12
`define ABD_RH_PAYLOAD 11:0
`define ABD_RT_ORBIT 63:32
`define ABD_RT_SEQ 31:16
`define ABD_RT_EPOCH 15
`define ABD_RT_NONZERO 11:0

// Readout record descriptor, L1A queue to copy engine
`define ABD_RD_HEADER 63:0                  // packet header word
`define ABD_RD_TAG 127:64                   // packet tag word
`define ABD_RD_FRAME_START 141:128          // first frame ring row
`define ABD_RD_SENT 149:142                 // cluster records after the frame header row
`define ABD_RD_TOWER_SLOT 157:150           // tower ring event slot, seq mod 256
`define ABD_RD_COPY_TIME 166:158
`define ABD_RD_WIDTH 167

`define ABD_DISAGREE_LIMIT 4

`endif
