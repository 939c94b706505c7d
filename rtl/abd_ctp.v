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
  wire [`ABD_CFG_UNITS-1:0]          cfg_valid;
  wire [`ABD_CFG_UNITS-1:0]          cfg_write;
  wire [`ABD_CFG_UNITS*`ABD_CFG_ADDR_WIDTH-1:0] cfg_addr;
  wire [`ABD_CFG_WDATA_COPY_WIDTH-1:0] cfg_wdata;
  wire [`ABD_CFG_BANK_UNITS-1:0]     cfg_bank;
  wire [`ABD_CFG_BANK_UNITS-1:0]     cfg_copy;
  wire [`ABD_CFG_CLEAR_UNITS-1:0]    stat_clear;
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
  wire [`ABD_CFG_DATA_WIDTH-1:0]     twr_cfg_rdata;
  wire                               twr_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     out_cfg_rdata;
  wire                               out_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     bdt_cfg_rdata;
  wire                               bdt_cfg_hit;
  wire [`ABD_CFG_DATA_WIDTH-1:0]     cfg_rdata;
  wire                               cfg_hit;

  // Units answer with their own fields only, so the read data are ORed
  assign cfg_rdata = tfc_cfg_rdata | lnk_cfg_rdata | unp_cfg_rdata | hst_cfg_rdata |
                     sed_cfg_rdata | clu_cfg_rdata | twr_cfg_rdata | out_cfg_rdata | bdt_cfg_rdata;
  assign cfg_hit = tfc_cfg_hit | lnk_cfg_hit | unp_cfg_hit | hst_cfg_hit |
                   sed_cfg_hit | clu_cfg_hit | twr_cfg_hit | out_cfg_hit | bdt_cfg_hit;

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
  wire [`ABD_SCH_COPIES-1:0]         sch_lane_valid;
  wire [`ABD_SCH_COPIES-1:0]         sch_lane_bc0;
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
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] unp_cell_toa;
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

  // TOWERS
  wire                               twr_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          twr_seq;
  wire [`ABD_TOWER_ROW_WIDTH-1:0]    twr_row;
  wire [`ABD_TOWER_ROW_TOWERS*`ABD_TOWER_OUT_WIDTH-1:0] twr_sums;
  wire [`ABD_TOWER_NONZERO_WIDTH-1:0] twr_nonzero;
  wire                               twr_saturated;
  wire                               twr_event_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          twr_event_seq;
  wire [`ABD_FLAG_WIDTH-1:0]         twr_event_flags;

  // HISTOGRAM TO SEED FINDER
  wire                               hst_valid;
  wire                               hst_first;
  wire [`ABD_SEQ_WIDTH-1:0]          hst_seq;
  wire                               hst_epoch;
  wire [1:0]                         hst_row_valid;
  wire [7:0]                         hst_row;
  wire [2*`ABD_PHI_BINS*`ABD_SMOOTH_WIDTH-1:0] hst_smooth;
  wire                               hst_event_end;

  // SEEDS
  wire                               sed_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          sed_seq;
  wire [`ABD_SEED_WINDOW-1:0]        sed_seed_valid;
  wire [`ABD_SEED_WINDOW*`ABD_SEED_POS_WIDTH-1:0] sed_seed_pos;
  wire [`ABD_SEED_WINDOW*`ABD_SEED_WEIGHT_WIDTH-1:0] sed_seed_weight;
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
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_TOA_WIDTH-1:0] clu_cell_toa;
  wire [`ABD_RECORDS_PER_CYCLE-1:0]  clu_cell_clustered;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] clu_cell_id;
  wire [`ABD_RECORDS_PER_CYCLE-1:0] clu_cell_shared;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_SEED_ID_WIDTH-1:0] clu_cell_second_id;
  wire [`ABD_RECORDS_PER_CYCLE*`ABD_ENERGY_WIDTH-1:0] clu_cell_second_energy;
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

  // PROPERTIES TO TREES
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

  // TREES TO OUTPUT
  wire                               bdt_valid;
  wire [`ABD_SEQ_WIDTH-1:0]          bdt_seq;
  wire [`ABD_SEED_ID_WIDTH-1:0]      bdt_base_id;
  wire [3:0]                         bdt_lane_valid;
  wire [4*`ABD_OUT_WIDTH-1:0]        bdt_record;
  wire                               bdt_event_end;
  wire [`ABD_SEQ_WIDTH-1:0]          bdt_event_seq;
  wire [7:0]                         bdt_cluster_count;
  wire [`ABD_EVENT_E_WIDTH-1:0]      bdt_unclustered;
  wire [`ABD_FLAG_WIDTH-1:0]         bdt_event_flags;

  // TIMING AND FAST CONTROL
  abd_tfc u_tfc (
      .clk(clk),
      .rst(rst),
      .s_fc_valid(s_fc_valid),
      .s_fc_bc0(s_fc_bc0),
      .s_fc_l1a(s_fc_l1a),
      .s_fc_resync(s_fc_resync),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_TFC]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_TFC]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_TFC*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_TFC]),
      .cfg_rdata(tfc_cfg_rdata),
      .cfg_hit(tfc_cfg_hit),
      .commit_req(commit_req),
      .commit_pending(commit_pending),
      .commit_busy(commit_busy),
      .commit_done(commit_done),
      .active_epoch(active_epoch),
      .sched_locked(sched_locked),
      .phase0(phase0),
      .m_sch_valid(sch_valid),
      .m_sch_word(sch_word),
      .m_sch_first(sch_first),
      .m_sch_last(sch_last),
      .m_sch_seq(sch_seq),
      .m_sch_epoch(sch_epoch),
      .m_sch_p(sch_p),
      .m_sch_bunch(sch_bunch),
      .m_sch_orbit(sch_orbit),
      .m_sch_lane_valid(sch_lane_valid),
      .m_sch_lane_bc0(sch_lane_bc0),
      .frm_start(frm_start),
      .frm_seq(frm_seq),
      .m_l1a_valid(l1a_valid),
      .m_l1a_bunch(l1a_bunch),
      .m_l1a_orbit(l1a_orbit),
      .m_l1a_event(l1a_event)
  );

  // LANES
  abd_lnk u_lnk (
      .clk(clk),
      .rst(rst),
      .s_lane_data(s_lane_data),
      .s_lane_valid(s_lane_valid),
      .s_sch_valid(sch_valid),
      .s_sch_word(sch_word),
      .s_sch_first(sch_first),
      .s_sch_last(sch_last),
      .s_sch_seq(sch_seq),
      .s_sch_epoch(sch_epoch),
      .s_sch_p(sch_p),
      .s_sch_bunch(sch_bunch),
      .s_sch_orbit(sch_orbit),
      .s_sch_lane_valid(sch_lane_valid),
      .s_sch_lane_bc0(sch_lane_bc0),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_LNK]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_LNK]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_LNK*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_LNK]),
      .cfg_rdata(lnk_cfg_rdata),
      .cfg_hit(lnk_cfg_hit),
      .s_unp_lane_misaligned(unp_lane_misaligned),
      .m_lnk_valid(lnk_valid),
      .m_lnk_word(lnk_word),
      .m_lnk_first(lnk_first),
      .m_lnk_last(lnk_last),
      .m_lnk_seq(lnk_seq),
      .m_lnk_epoch(lnk_epoch),
      .m_lnk_p(lnk_p),
      .m_lnk_bunch(lnk_bunch),
      .m_lnk_orbit(lnk_orbit),
      .m_lnk_data(lnk_data),
      .m_lnk_lane_usable(lnk_lane_usable),
      .m_lnk_lane_tc(lnk_lane_tc),
      .m_lnk_lane_tower(lnk_lane_tower),
      .m_lnk_tc_max(lnk_tc_max),
      .m_lnk_lane_header_error(lnk_lane_header_error),
      .m_lnk_lane_crc_error(lnk_lane_crc_error),
      .m_lnk_lane_align_error(lnk_lane_align_error)
  );

  // UNPACKER
  abd_unp u_unp (
      .clk(clk),
      .rst(rst),
      .s_lnk_valid(lnk_valid),
      .s_lnk_word(lnk_word),
      .s_lnk_first(lnk_first),
      .s_lnk_last(lnk_last),
      .s_lnk_seq(lnk_seq),
      .s_lnk_epoch(lnk_epoch),
      .s_lnk_p(lnk_p),
      .s_lnk_bunch(lnk_bunch),
      .s_lnk_orbit(lnk_orbit),
      .s_lnk_data(lnk_data),
      .s_lnk_lane_usable(lnk_lane_usable),
      .s_lnk_lane_tc(lnk_lane_tc),
      .s_lnk_lane_tower(lnk_lane_tower),
      .s_lnk_tc_max(lnk_tc_max),
      .s_lnk_lane_header_error(lnk_lane_header_error),
      .s_lnk_lane_crc_error(lnk_lane_crc_error),
      .s_lnk_lane_align_error(lnk_lane_align_error),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_UNP]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_UNP]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_UNP*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .cfg_wdata(cfg_wdata[`ABD_CFG_WDATA_COPY_UNP]),
      .cfg_bank(cfg_bank[`ABD_CFG_BANK_UNP]),
      .cfg_copy(cfg_copy[`ABD_CFG_BANK_UNP]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_UNP]),
      .cfg_rdata(unp_cfg_rdata),
      .cfg_hit(unp_cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_unp_lane_misaligned(unp_lane_misaligned),
      .m_unp_valid(unp_valid),
      .m_unp_word(unp_word),
      .m_unp_first(unp_first),
      .m_unp_last(unp_last),
      .m_unp_seq(unp_seq),
      .m_unp_epoch(unp_epoch),
      .m_unp_tc(unp_tc),
      .m_unp_tc_end(unp_tc_end),
      .m_unp_open_row(unp_open_row),
      .m_unp_open_next(unp_open_next),
      .m_unp_pair(unp_pair),
      .m_unp_cell_valid(unp_cell_valid),
      .m_unp_cell(unp_cell),
      .m_unp_cell_toa(unp_cell_toa),
      .m_unp_tower_valid(unp_tower_valid),
      .m_unp_tower_index(unp_tower_index),
      .m_unp_tower_energy(unp_tower_energy),
      .m_unp_event_valid(unp_event_valid),
      .m_unp_event_seq(unp_event_seq),
      .m_unp_event_epoch(unp_event_epoch),
      .m_unp_event_p(unp_event_p),
      .m_unp_event_bunch(unp_event_bunch),
      .m_unp_event_orbit(unp_event_orbit),
      .m_unp_event_total(unp_event_total),
      .m_unp_event_flags(unp_event_flags),
      .m_unp_event_usable(unp_event_usable),
      .m_unp_event_error_lanes(unp_event_error_lanes)
  );

  // TOWERS
  abd_twr u_twr (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(unp_valid),
      .s_unp_first(unp_first),
      .s_unp_last(unp_last),
      .s_unp_seq(unp_seq),
      .s_unp_tower_valid(unp_tower_valid),
      .s_unp_tower_index(unp_tower_index),
      .s_unp_tower_energy(unp_tower_energy),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_TWR]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_TWR]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_TWR*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_TWR]),
      .cfg_rdata(twr_cfg_rdata),
      .cfg_hit(twr_cfg_hit),
      .m_twr_valid(twr_valid),
      .m_twr_seq(twr_seq),
      .m_twr_row(twr_row),
      .m_twr_sums(twr_sums),
      .m_twr_nonzero(twr_nonzero),
      .m_twr_saturated(twr_saturated),
      .m_twr_event_valid(twr_event_valid),
      .m_twr_event_seq(twr_event_seq),
      .m_twr_event_flags(twr_event_flags)
  );

  // HISTOGRAM
  abd_hst u_hst (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(unp_valid),
      .s_unp_first(unp_first),
      .s_unp_seq(unp_seq),
      .s_unp_epoch(unp_epoch),
      .s_unp_tc(unp_tc),
      .s_unp_tc_end(unp_tc_end),
      .s_unp_open_row(unp_open_row),
      .s_unp_open_next(unp_open_next),
      .s_unp_pair(unp_pair),
      .s_unp_cell_valid(unp_cell_valid),
      .s_unp_cell(unp_cell),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_HST]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_HST]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_HST*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .cfg_wdata(cfg_wdata[`ABD_CFG_WDATA_COPY_HST]),
      .cfg_bank(cfg_bank[`ABD_CFG_BANK_HST]),
      .cfg_copy(cfg_copy[`ABD_CFG_BANK_HST]),
      .cfg_rdata(hst_cfg_rdata),
      .cfg_hit(hst_cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_hst_valid(hst_valid),
      .m_hst_first(hst_first),
      .m_hst_seq(hst_seq),
      .m_hst_epoch(hst_epoch),
      .m_hst_row_valid(hst_row_valid),
      .m_hst_row(hst_row),
      .m_hst_smooth(hst_smooth),
      .m_hst_event_end(hst_event_end)
  );

  // SEEDS
  abd_sed u_sed (
      .clk(clk),
      .rst(rst),
      .s_hst_valid(hst_valid),
      .s_hst_first(hst_first),
      .s_hst_seq(hst_seq),
      .s_hst_epoch(hst_epoch),
      .s_hst_row_valid(hst_row_valid),
      .s_hst_row(hst_row),
      .s_hst_smooth(hst_smooth),
      .s_hst_event_end(hst_event_end),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_SED]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_SED]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_SED*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_SED]),
      .cfg_rdata(sed_cfg_rdata),
      .cfg_hit(sed_cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_sed_valid(sed_valid),
      .m_sed_seq(sed_seq),
      .m_sed_seed_valid(sed_seed_valid),
      .m_sed_seed_pos(sed_seed_pos),
      .m_sed_seed_weight(sed_seed_weight),
      .m_sed_first_id(sed_first_id),
      .m_sed_rows_done(sed_rows_done),
      .m_sed_event_end(sed_event_end),
      .m_sed_seed_count(sed_seed_count),
      .m_sed_seed_cap(sed_seed_cap),
      .m_sed_window_cap(sed_window_cap)
  );

  // CLUSTERING
  abd_clu u_clu (
      .clk(clk),
      .rst(rst),
      .s_unp_valid(unp_valid),
      .s_unp_seq(unp_seq),
      .s_unp_epoch(unp_epoch),
      .s_unp_tc(unp_tc),
      .s_unp_tc_end(unp_tc_end),
      .s_unp_open_row(unp_open_row),
      .s_unp_open_next(unp_open_next),
      .s_unp_pair(unp_pair),
      .s_unp_cell_valid(unp_cell_valid),
      .s_unp_cell(unp_cell),
      .s_unp_cell_toa(unp_cell_toa),
      .s_sed_valid(sed_valid),
      .s_sed_seq(sed_seq),
      .s_sed_seed_valid(sed_seed_valid),
      .s_sed_seed_pos(sed_seed_pos),
      .s_sed_seed_weight(sed_seed_weight),
      .s_sed_first_id(sed_first_id),
      .s_sed_rows_done(sed_rows_done),
      .s_sed_event_end(sed_event_end),
      .s_sed_seed_count(sed_seed_count),
      .s_sed_seed_cap(sed_seed_cap),
      .s_sed_window_cap(sed_window_cap),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_CLU]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_CLU]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_CLU*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .cfg_wdata(cfg_wdata[`ABD_CFG_WDATA_COPY_CLU]),
      .cfg_bank(cfg_bank[`ABD_CFG_BANK_CLU]),
      .cfg_copy(cfg_copy[`ABD_CFG_BANK_CLU]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_CLU]),
      .cfg_rdata(clu_cfg_rdata),
      .cfg_hit(clu_cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .m_clu_valid(clu_valid),
      .m_clu_seq(clu_seq),
      .m_clu_cell_valid(clu_cell_valid),
      .m_clu_cell(clu_cell),
      .m_clu_cell_toa(clu_cell_toa),
      .m_clu_cell_clustered(clu_cell_clustered),
      .m_clu_cell_id(clu_cell_id),
      .m_clu_cell_shared(clu_cell_shared),
      .m_clu_cell_second_id(clu_cell_second_id),
      .m_clu_cell_second_energy(clu_cell_second_energy),
      .m_clu_floor(clu_floor),
      .m_clu_event_end(clu_event_end),
      .m_clu_event_seq(clu_event_seq),
      .m_clu_dropped_energy(clu_dropped_energy),
      .m_clu_q_cap(clu_q_cap)
  );

  // ACCUMULATOR
  abd_acc u_acc (
      .clk(clk),
      .rst(rst),
      .s_clu_valid(clu_valid),
      .s_clu_seq(clu_seq),
      .s_clu_cell_valid(clu_cell_valid),
      .s_clu_cell(clu_cell),
      .s_clu_cell_toa(clu_cell_toa),
      .s_clu_cell_clustered(clu_cell_clustered),
      .s_clu_cell_id(clu_cell_id),
      .s_clu_cell_shared(clu_cell_shared),
      .s_clu_cell_second_id(clu_cell_second_id),
      .s_clu_cell_second_energy(clu_cell_second_energy),
      .s_clu_floor(clu_floor),
      .s_clu_event_end(clu_event_end),
      .s_clu_event_seq(clu_event_seq),
      .s_clu_dropped_energy(clu_dropped_energy),
      .s_clu_q_cap(clu_q_cap),
      .s_sed_valid(sed_valid),
      .s_sed_seq(sed_seq),
      .s_sed_seed_valid(sed_seed_valid),
      .s_sed_seed_pos(sed_seed_pos),
      .s_sed_first_id(sed_first_id),
      .s_sed_rows_done(sed_rows_done),
      .s_sed_event_end(sed_event_end),
      .s_sed_seed_count(sed_seed_count),
      .s_sed_seed_cap(sed_seed_cap),
      .s_sed_window_cap(sed_window_cap),
      .m_acc_valid(acc_valid),
      .m_acc_seq(acc_seq),
      .m_acc_base_id(acc_base_id),
      .m_acc_lane_valid(acc_lane_valid),
      .m_acc_csum(acc_csum),
      .m_acc_event_end(acc_event_end),
      .m_acc_event_seq(acc_event_seq),
      .m_acc_cluster_count(acc_cluster_count),
      .m_acc_unclustered(acc_unclustered),
      .m_acc_event_flags(acc_event_flags)
  );

  // PROPERTIES
  abd_prp u_prp (
      .clk(clk),
      .rst(rst),
      .s_acc_valid(acc_valid),
      .s_acc_seq(acc_seq),
      .s_acc_base_id(acc_base_id),
      .s_acc_lane_valid(acc_lane_valid),
      .s_acc_csum(acc_csum),
      .s_acc_event_end(acc_event_end),
      .s_acc_event_seq(acc_event_seq),
      .s_acc_cluster_count(acc_cluster_count),
      .s_acc_unclustered(acc_unclustered),
      .s_acc_event_flags(acc_event_flags),
      .m_prp_valid(prp_valid),
      .m_prp_seq(prp_seq),
      .m_prp_base_id(prp_base_id),
      .m_prp_lane_valid(prp_lane_valid),
      .m_prp_record(prp_record),
      .m_prp_event_end(prp_event_end),
      .m_prp_event_seq(prp_event_seq),
      .m_prp_cluster_count(prp_cluster_count),
      .m_prp_unclustered(prp_unclustered),
      .m_prp_event_flags(prp_event_flags)
  );

  // TREES
  abd_bdt u_bdt (
      .clk(clk),
      .rst(rst),
      .s_sch_valid(sch_valid),
      .s_sch_first(sch_first),
      .s_sch_seq(sch_seq),
      .s_sch_epoch(sch_epoch),
      .s_prp_valid(prp_valid),
      .s_prp_seq(prp_seq),
      .s_prp_base_id(prp_base_id),
      .s_prp_lane_valid(prp_lane_valid),
      .s_prp_record(prp_record),
      .s_prp_event_end(prp_event_end),
      .s_prp_event_seq(prp_event_seq),
      .s_prp_cluster_count(prp_cluster_count),
      .s_prp_unclustered(prp_unclustered),
      .s_prp_event_flags(prp_event_flags),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_BDT]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_BDT]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_BDT*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .cfg_wdata(cfg_wdata[`ABD_CFG_WDATA_COPY_BDT]),
      .cfg_bank(cfg_bank[`ABD_CFG_BANK_BDT]),
      .cfg_copy(cfg_copy[`ABD_CFG_BANK_BDT]),
      .cfg_rdata(bdt_cfg_rdata),
      .cfg_hit(bdt_cfg_hit),
      .m_bdt_valid(bdt_valid),
      .m_bdt_seq(bdt_seq),
      .m_bdt_base_id(bdt_base_id),
      .m_bdt_lane_valid(bdt_lane_valid),
      .m_bdt_record(bdt_record),
      .m_bdt_event_end(bdt_event_end),
      .m_bdt_event_seq(bdt_event_seq),
      .m_bdt_cluster_count(bdt_cluster_count),
      .m_bdt_unclustered(bdt_unclustered),
      .m_bdt_event_flags(bdt_event_flags)
  );

  // OUTPUT
  abd_out u_out (
      .clk(clk),
      .rst(rst),
      .s_prp_valid(bdt_valid),
      .s_prp_seq(bdt_seq),
      .s_prp_base_id(bdt_base_id),
      .s_prp_lane_valid(bdt_lane_valid),
      .s_prp_record(bdt_record),
      .s_prp_event_end(bdt_event_end),
      .s_prp_event_seq(bdt_event_seq),
      .s_prp_cluster_count(bdt_cluster_count),
      .s_prp_unclustered(bdt_unclustered),
      .s_prp_event_flags(bdt_event_flags),
      .s_unp_event_valid(unp_event_valid),
      .s_unp_event_seq(unp_event_seq),
      .s_unp_event_epoch(unp_event_epoch),
      .s_unp_event_p(unp_event_p),
      .s_unp_event_bunch(unp_event_bunch),
      .s_unp_event_orbit(unp_event_orbit),
      .s_unp_event_total(unp_event_total),
      .s_unp_event_flags(unp_event_flags),
      .s_unp_event_usable(unp_event_usable),
      .s_unp_event_error_lanes(unp_event_error_lanes),
      .s_twr_event_valid(twr_event_valid),
      .s_twr_event_seq(twr_event_seq),
      .s_twr_event_flags(twr_event_flags),
      .frm_start(frm_start),
      .frm_seq(frm_seq),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .cfg_valid(cfg_valid[`ABD_CFG_UNIT_OUT]),
      .cfg_write(cfg_write[`ABD_CFG_UNIT_OUT]),
      .cfg_addr(cfg_addr[`ABD_CFG_UNIT_OUT*`ABD_CFG_ADDR_WIDTH+:`ABD_CFG_ADDR_WIDTH]),
      .stat_clear(stat_clear[`ABD_CFG_CLEAR_OUT]),
      .cfg_rdata(out_cfg_rdata),
      .cfg_hit(out_cfg_hit),
      .m_out_data(m_out_data),
      .m_out_valid(m_out_valid),
      .m_out_sof(m_out_sof)
  );

  // REGISTERS AND READOUT
  abd_rdo u_rdo (
      .pclk(pclk),
      .presetn(presetn),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .clk(clk),
      .rst(rst),
      .cfg_valid(cfg_valid),
      .cfg_write(cfg_write),
      .cfg_addr(cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_bank(cfg_bank),
      .cfg_copy(cfg_copy),
      .stat_clear(stat_clear),
      .cfg_rdata(cfg_rdata),
      .cfg_hit(cfg_hit),
      .cfg_scalars0(cfg_scalars0),
      .cfg_scalars1(cfg_scalars1),
      .commit_req(commit_req),
      .commit_pending(commit_pending),
      .commit_busy(commit_busy),
      .commit_done(commit_done),
      .active_epoch(active_epoch),
      .sched_locked(sched_locked),
      .phase0(phase0),
      .s_l1a_valid(l1a_valid),
      .s_l1a_bunch(l1a_bunch),
      .s_l1a_orbit(l1a_orbit),
      .s_l1a_event(l1a_event),
      .s_sch_valid(sch_valid),
      .s_sch_first(sch_first),
      .s_sch_seq(sch_seq),
      .s_out_data(m_out_data),
      .s_out_valid(m_out_valid),
      .s_out_sof(m_out_sof),
      .s_twr_valid(twr_valid),
      .s_twr_seq(twr_seq),
      .s_twr_row(twr_row),
      .s_twr_sums(twr_sums),
      .s_twr_nonzero(twr_nonzero),
      .s_twr_saturated(twr_saturated),
      .m_rdo_data(m_rdo_data),
      .m_rdo_valid(m_rdo_valid),
      .m_rdo_last(m_rdo_last),
      .m_rdo_ready(m_rdo_ready),
      .m_throttle(m_throttle)
  );

endmodule
