#ifndef ABD_CTP_REGS_H
#define ABD_CTP_REGS_H

/* Byte addresses on APB */
#define ABD_ID                      0x0000u
#define ABD_STATUS                  0x0004u
#define ABD_COMMIT                  0x0008u
#define ABD_STAT_CLEAR              0x000Cu
#define ABD_EVENT_COUNT             0x0010u
#define ABD_ORBIT_COUNT             0x0014u
#define ABD_TM_PERIOD               0x0100u
#define ABD_LATENCY                 0x0104u
#define ABD_OUT_COUNT               0x0108u
#define ABD_LANE_MASK               0x010Cu
#define ABD_ORBIT_LENGTH            0x0110u
#define ABD_L1A_LATENCY             0x0114u
#define ABD_THROTTLE_DEPTH          0x0118u
#define ABD_GEOMETRY                0x011Cu
#define ABD_SEED_THRESHOLD          0x0120u
#define ABD_OUT_THRESHOLD           0x0124u
#define ABD_TREE_COUNT              0x0128u
#define ABD_TIME_MODE               0x012Cu
#define ABD_SPLIT_MODE              0x0130u
#define ABD_LAYER(l)                (0x0400u + 4u * (l))
#define ABD_TYPE_WEIGHT(t)          (0x0500u + 4u * (t))
#define ABD_ROW(r)                  (0x0600u + 4u * (r))
#define ABD_SPLIT_ATTEN(d)          (0x0700u + 4u * (d))
#define ABD_LANE_STAT(k, i)         (0x0800u + 0x20u * (k) + 4u * (i))
#define ABD_CHIP_STAT(i)            (0x0A00u + 4u * (i))
#define ABD_TREE_NODE(t, n)         (0x2000u + 0x80u * (t) + 4u * (n))
#define ABD_TREE_LEAF(t, k)         (0x2040u + 0x80u * (t) + 4u * (k))

/* Table sizes */
#define ABD_LAYERS                  47u
#define ABD_TYPES                   4u
#define ABD_ROWS                    64u
#define ABD_SPLIT_ATTEN_ENTRIES     19u
#define ABD_LANES                   16u
#define ABD_TREES                   32u
#define ABD_TREE_NODES              15u
#define ABD_TREE_LEAVES             16u

/* ID */
#define ABD_ID_VALUE                0xABDC0001u

/* STATUS, read only; CUT_SEEN and CUT_APPLIED clear when STATUS is read */
#define ABD_STATUS_COMMIT_PENDING   (1u << 0)
#define ABD_STATUS_COMMIT_BUSY      (1u << 1)
#define ABD_STATUS_ACTIVE_EPOCH     (1u << 2)
#define ABD_STATUS_LOCKED           (1u << 3)
#define ABD_STATUS_CUT_SEEN         (1u << 4)
#define ABD_STATUS_CUT_APPLIED      (1u << 5)

/* COMMIT and STAT_CLEAR, write only */
#define ABD_COMMIT_REQUEST          (1u << 0)
#define ABD_STAT_CLEAR_ALL          (1u << 0)

/* Banked scalar fields */
#define ABD_TM_PERIOD_P_SHIFT       0
#define ABD_TM_PERIOD_P_MASK        0x0000001Fu
#define ABD_LATENCY_L_SHIFT         0
#define ABD_LATENCY_L_MASK          0x0000007Fu
#define ABD_OUT_COUNT_N_SHIFT       0
#define ABD_OUT_COUNT_N_MASK        0x000000FFu
#define ABD_LANE_MASK_SHIFT         0
#define ABD_LANE_MASK_MASK          0x0000FFFFu
#define ABD_ORBIT_LENGTH_SHIFT      0
#define ABD_ORBIT_LENGTH_MASK       0x00000FFFu
#define ABD_L1A_LATENCY_SHIFT       0
#define ABD_L1A_LATENCY_MASK        0x000003FFu
#define ABD_THROTTLE_DEPTH_SHIFT    0
#define ABD_THROTTLE_DEPTH_MASK     0x0000000Fu
#define ABD_GEOMETRY_ROWS_SHIFT     0
#define ABD_GEOMETRY_ROWS_MASK      0x0000007Fu
#define ABD_GEOMETRY_PHI_SHIFT      8
#define ABD_GEOMETRY_PHI_MASK       0x0000FF00u
#define ABD_SEED_THRESHOLD_SHIFT    0
#define ABD_SEED_THRESHOLD_MASK     0x003FFFFFu
#define ABD_OUT_THRESHOLD_SHIFT     0
#define ABD_OUT_THRESHOLD_MASK      0x1FFFFFFFu
#define ABD_TREE_COUNT_SHIFT        0
#define ABD_TREE_COUNT_MASK         0x0000003Fu
#define ABD_TIME_MODE_ENABLE        (1u << 0)
#define ABD_SPLIT_MODE_ENABLE       (1u << 0)

/* Banked table fields */
#define ABD_LAYER_GAIN_SHIFT        0
#define ABD_LAYER_GAIN_MASK         0x00000FFFu
#define ABD_LAYER_REGION_SHIFT      12
#define ABD_LAYER_REGION_MASK       0x00003000u
#define ABD_LAYER_R2_SHIFT          16
#define ABD_LAYER_R2_MASK           0x001F0000u
#define ABD_TYPE_WEIGHT_SHIFT       0
#define ABD_TYPE_WEIGHT_MASK        0x000000FFu
#define ABD_ROW_PRESCALE_SHIFT      0
#define ABD_ROW_PRESCALE_MASK       0x000000FFu
#define ABD_ROW_HALF_WIDTH_SHIFT    8
#define ABD_ROW_HALF_WIDTH_MASK     0x00000700u
#define ABD_SPLIT_ATTEN_SHIFT       0
#define ABD_SPLIT_ATTEN_MASK        0x000000FFu
#define ABD_TREE_THRESHOLD_SHIFT    0
#define ABD_TREE_THRESHOLD_MASK     0x0000FFFFu
#define ABD_TREE_FEATURE_SHIFT      16
#define ABD_TREE_FEATURE_MASK       0x000F0000u
#define ABD_TREE_LEAF_SHIFT         0
#define ABD_TREE_LEAF_MASK          0x00000FFFu

/* Ranges checked on write; a value outside completes with PSLVERR */
#define ABD_P_MIN                   6u
#define ABD_P_MAX                   24u
#define ABD_LATENCY_MIN             120u
#define ABD_LATENCY_MAX             126u
#define ABD_OUT_COUNT_MAX           128u
#define ABD_ORBIT_LENGTH_MIN        1024u
#define ABD_L1A_LATENCY_MIN         1u
#define ABD_L1A_LATENCY_MAX         1000u
#define ABD_GEOMETRY_ROWS_MAX       64u
#define ABD_GEOMETRY_PHI_MAX        192u
#define ABD_TREE_COUNT_MAX          32u
#define ABD_R2_MAX                  18u
#define ABD_HALF_WIDTH_MAX          6u
#define ABD_FEATURE_MAX             11u

/* LANE_STAT index i */
#define ABD_LANE_STAT_WORDS         0u
#define ABD_LANE_STAT_PACKETS       1u
#define ABD_LANE_STAT_HEADER_ERRORS 2u
#define ABD_LANE_STAT_CRC_ERRORS    3u
#define ABD_LANE_STAT_ALIGN_LOSSES  4u
#define ABD_LANE_STAT_DROPPED       5u
#define ABD_LANE_STAT_STATUS        6u
#define ABD_LANE_STAT_TIME_CHECK    7u  /* time lanes 12 to 15 only */
#define ABD_LANE_STATUS_ALIGNED     (1u << 0)
#define ABD_LANE_STATUS_USABLE      (1u << 1)

/* CHIP_STAT index i */
#define ABD_CHIP_STAT_BC0_ERRORS    0u
#define ABD_CHIP_STAT_FC_SPACING    1u
#define ABD_CHIP_STAT_EVENTS        2u
#define ABD_CHIP_STAT_SEED_CAP      3u
#define ABD_CHIP_STAT_WINDOW_CAP    4u
#define ABD_CHIP_STAT_Q_CAP         5u
#define ABD_CHIP_STAT_TRUNCATED     6u
#define ABD_CHIP_STAT_LATE          7u
#define ABD_CHIP_STAT_TOWER         8u
#define ABD_CHIP_STAT_L1A           9u
#define ABD_CHIP_STAT_L1A_THROTTLED 10u
#define ABD_CHIP_STAT_L1A_REFUSED   11u
#define ABD_CHIP_STAT_NOT_HELD      12u
#define ABD_CHIP_STAT_OVERFLOW      13u
#define ABD_CHIP_STAT_PACKETS       14u
#define ABD_CHIP_STAT_WORDS         15u

#endif
