// Cluster trigger processor top level.
`include "abd_ctp_defs.vh"

module abd_ctp (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [`ABD_LANES*`ABD_LANE_WIDTH-1:0] s_lane_data,
    input  wire [`ABD_LANES-1:0]                s_lane_valid,
    input  wire                                 s_fc_valid,
    input  wire                                 s_fc_bc0,
    input  wire                                 s_fc_l1a,
    input  wire                                 s_fc_resync,
    output wire [`ABD_OUT_WIDTH-1:0]            m_out_data,
    output wire                                 m_out_valid,
    output wire                                 m_out_sof,
    output wire [63:0]                          m_rdo_data,
    output wire                                 m_rdo_valid,
    output wire                                 m_rdo_last,
    input  wire                                 m_rdo_ready,
    output wire                                 m_throttle,
    input  wire                                 pclk,
    input  wire                                 presetn,
    input  wire                                 s_apb_psel,
    input  wire                                 s_apb_penable,
    input  wire                                 s_apb_pwrite,
    input  wire [15:0]                          s_apb_paddr,
    input  wire [31:0]                          s_apb_pwdata,
    output wire [31:0]                          s_apb_prdata,
    output wire                                 s_apb_pready,
    output wire                                 s_apb_pslverr
);

  // CONFIGURATION PORT
  wire                               cfg_valid;
  wire                               cfg_write;
  wire [`ABD_CFG_ADDR_WIDTH-1:0]     cfg_addr;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     cfg_wdata;
  wire                               cfg_bank;
  wire                               cfg_copy;
  wire                               stat_clear;
  wire [`ABD_CS_WIDTH-1:0]           cfg_scalars0;
  wire [`ABD_CS_WIDTH-1:0]           cfg_scalars1;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     tfc_cfg_rdata;
  wire                               tfc_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     lnk_cfg_rdata;
  wire                               lnk_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     unp_cfg_rdata;
  wire                               unp_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     hst_cfg_rdata;
  wire                               hst_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     sed_cfg_rdata;
  wire                               sed_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     clu_cfg_rdata;
  wire                               clu_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     out_cfg_rdata;
  wire                               out_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     cfg_rdata;
  wire                               cfg_hit;

  // Units answer with their own fields only, so the read data are ORed
  assign cfg_rdata = tfc_cfg_rdata | lnk_cfg_rdata | unp_cfg_rdata | hst_cfg_rdata |
                     sed_cfg_rdata | clu_cfg_rdata | out_cfg_rdata;
  assign cfg_hit = tfc_cfg_hit | lnk_cfg_hit | unp_cfg_hit | hst_cfg_hit |
                   sed_cfg_hit | clu_cfg_hit | out_cfg_hit;

  // COMMIT AND EPOCH
  wire                               commit_req;
  wire                               commit_pending;
  wire                               commit_busy;
  wire                               commit_done;
  wire                               active_epoch;
  wire                               sched_locked;

  // SCHEDULE
  wire                               sch_valid;
  wire [`ABD_WORD_INDEX_WIDTH-1:0]   sch_word;
  wire                               sch_first;
  wire                               sch_last;
  wire [`ABD_SEQ_WIDTH-1:0]          sch_seq;
  wire                               sch_epoch;
  wire [`ABD_P_WIDTH-1:0]            sch_p;
  wire [`ABD_BUNCH_WIDTH-1:0]        sch_bunch;
  wire [`ABD_ORBIT_WIDTH-1:0]        sch_orbit;
  wire                               frm_start;
  wire [`ABD_SEQ_WIDTH-1:0]          frm_seq;
  wire                               phase0;
  wire                               l1a_valid;
  wire [`ABD_BUNCH_WIDTH-1:0]        l1a_bunch;
  wire [`ABD_ORBIT_WIDTH-1:0]        l1a_orbit;
  wire [`ABD_EVENT_COUNT_WIDTH-1:0]  l1a_event;

  // LINK TO UNPACKER
  wire                               lnk_valid;
  wire [`ABD_WORD_INDEX_WIDTH-1:0]   lnk_word;
  wire                               lnk_first;
  wire                               lnk_last;
  wire [`ABD_SEQ_WIDTH-1:0]          lnk_seq;
  wire                               lnk_epoch;
  wire [`ABD_P_WIDTH-1:0]            lnk_p;
  wire [`ABD_BUNCH_WIDTH-1:0]        lnk_bunch;
  wire [`ABD_ORBIT_WIDTH-1:0]        lnk_orbit;
  wire [`ABD_LANES*`ABD_LANE_WIDTH-1:0] lnk_data;
  wire [`ABD_LANES-1:0]              lnk_lane_usable;
  wire [`ABD_LANES-1:0]              lnk_lane_tc;
  wire [`ABD_LANES-1:0]              lnk_lane_tower;
  wire [`ABD_WORD_INDEX_WIDTH-1:0]   lnk_tc_max;
  wire [`ABD_LANES-1:0]              lnk_lane_header_error;
  wire [`ABD_LANES-1:0]              lnk_lane_crc_error;
  wire [`ABD_LANES-1:0]              lnk_lane_align_error;
  wire [`ABD_LANES-1:0]              unp_lane_misaligned;

  // UNPACKER OUTPUTS
  wire                               unp_valid;
  wire [`ABD_WORD_INDEX_WIDTH-1:0]   unp_word;
  wire                               unp_first;
  wire                               unp_last;
  wire [`ABD_SEQ_WIDTH-1:0]          unp_seq;
  wire                               unp_epoch;
  wire                               unp_tc;
  wire                               unp_tc_end;
  wire [6:0]                         unp_open_row;
  wire [6:0]                         unp_open_next;
  wire [`ABD_ROW_WIDTH-1:0]          unp_pair;
  wire [`ABD_RECORDS_PER_CYCLE-1:0]  unp_cell_valid;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] unp_cell;
  wire [`ABD_RECORDS_PER_CYCLE-1:0]  unp_tower_valid;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_TOWER_INDEX_WIDTH-1:0] unp_tower_index;
  wire [`ABD_RECORDS_PER_CYCLE*16-1:0] unp_tower_energy;
  wire                               unp_event_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          unp_event_seq;
  wire                               unp_event_epoch;
  wire [`ABD_P_WIDTH-1:0]            unp_event_p;
  wire [`ABD_BUNCH_WIDTH-1:0]        unp_event_bunch;
  wire [`ABD_ORBIT_WIDTH-1:0]        unp_event_orbit;
  wire [`ABD_EVENT_E_WIDTH-1:0]      unp_event_total;
  wire [`ABD_FLAG_WIDTH-1:0]         unp_event_flags;
  wire [`ABD_LANES-1:0]              unp_event_usable;
  wire [`ABD_LANES-1:0]              unp_event_error_lanes;

  // HISTOGRAM TO SEED FINDER (internal to the pair, listed for the top level)
  wire                               hst_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          hst_seq;
  wire                               hst_epoch;
  wire [1:0]                         hst_row_valid;
  wire [`ABD_ROW_WIDTH-1:0]          hst_row;
  wire [2*`ABD_PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] hst_smooth;
  wire                               hst_event_end;

  // SEEDS
  wire                               sed_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          sed_seq;
  wire [`ABD_SEED_WINDOW-1:0]        sed_seed_valid;
  wire [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] sed_seed_pos;
  wire [7:0]                         sed_first_id;
  wire [6:0]                         sed_rows_done;
  wire                               sed_event_end;
  wire [7:0]                         sed_seed_count;
  wire                               sed_seed_cap;
  wire                               sed_window_cap;

  // CLUSTERING TO ACCUMULATOR
  wire                               clu_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          clu_seq;
  wire [`ABD_RECORDS_PER_CYCLE-1:0]  clu_cell_valid;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_CELL_WIDTH-1:0] clu_cell;
  wire [`ABD_RECORDS_PER_CYCLE-1:0]  clu_cell_clustered;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] clu_cell_id;
  wire [6:0]                         clu_floor;
  wire                               clu_event_end;
  wire [`ABD_SEQ_WIDTH-1:0]          clu_event_seq;
  wire [`ABD_EVENT_E_WIDTH-1:0]      clu_dropped_energy;
  wire                               clu_q_cap;

  // ACCUMULATOR TO PROPERTIES
  wire                               acc_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          acc_seq;
  wire [`ABD_SEED_ID_WIDTH-1:0]      acc_base_id;
  wire [3:0]                         acc_lane_valid;
  wire [4*`ABD_CSUM_WIDTH-1:0]       acc_csum;
  wire                               acc_event_end;
  wire [`ABD_SEQ_WIDTH-1:0]          acc_event_seq;
  wire [7:0]                         acc_cluster_count;
  wire [`ABD_EVENT_E_WIDTH-1:0]      acc_unclustered;
  wire [`ABD_FLAG_WIDTH-1:0]         acc_event_flags;

  // PROPERTIES TO OUTPUT
  wire                               prp_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          prp_seq;
  wire [`ABD_SEED_ID_WIDTH-1:0]      prp_base_id;
  wire [3:0]                         prp_lane_valid;
  wire [4*`ABD_OUT_WIDTH-1:0]        prp_record;
  wire                               prp_event_end;
  wire [`ABD_SEQ_WIDTH-1:0]          prp_event_seq;
  wire [7:0]                         prp_cluster_count;
  wire [`ABD_EVENT_E_WIDTH-1:0]      prp_unclustered;
  wire [`ABD_FLAG_WIDTH-1:0]         prp_event_flags;

  // UNITS
  // (instances are added here as the units land)

endmodule
