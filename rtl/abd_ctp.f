+incdir+rtl
rtl/common/abd_ram_1rw.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_sync_bits.v
rtl/common/abd_reset_sync.v
rtl/common/abd_sort_network.v
rtl/common/abd_csa_tree.v
rtl/tfc/abd_tfc_gap.v
rtl/tfc/abd_tfc_frame.v
rtl/tfc/abd_tfc.v
rtl/lnk/abd_lnk_crc.v
rtl/lnk/abd_lnk_second.v
rtl/lnk/abd_lnk_lane.v
rtl/lnk/abd_lnk.v
rtl/unp/abd_unp_vote.v
rtl/unp/abd_unp_tables.v
rtl/unp/abd_unp_time.v
rtl/unp/abd_unp.v
rtl/twr/abd_twr_slot.v
rtl/twr/abd_twr.v
rtl/hst/abd_hst_csa_tree.v
rtl/hst/abd_hst_merge.v
rtl/hst/abd_hst_scatter_bin.v
rtl/hst/abd_hst_smooth_bin.v
rtl/hst/abd_hst_smooth_window.v
rtl/hst/abd_hst_smooth.v
rtl/hst/abd_hst_engine.v
rtl/hst/abd_hst.v
rtl/sed/abd_sed_log2_table.v
rtl/sed/abd_sed_weight.v
rtl/sed/abd_sed_peak.v
rtl/sed/abd_sed_rank.v
rtl/sed/abd_sed.v
rtl/clu/abd_clu_deadline.v
rtl/clu/abd_clu_control.v
rtl/clu/abd_clu_seeds.v
rtl/clu/abd_clu_assign.v
rtl/clu/abd_clu_tables.v
rtl/clu/abd_clu_split_table.v
rtl/clu/abd_clu_split_cell.v
rtl/clu/abd_clu_split.v
rtl/clu/abd_clu_output.v
rtl/clu/abd_clu.v
rtl/acc/abd_acc_segment_node.v
rtl/acc/abd_acc_segment_total.v
rtl/acc/abd_acc_segment_sum.v
rtl/acc/abd_acc_segment_extreme.v
rtl/acc/abd_acc_moments.v
rtl/acc/abd_acc_merge.v
rtl/acc/abd_acc_route_mux.v
rtl/acc/abd_acc_route.v
rtl/acc/abd_acc_field.v
rtl/acc/abd_acc_pair.v
rtl/acc/abd_acc_resolve.v
rtl/acc/abd_acc_bank.v
rtl/acc/abd_acc_seeds.v
rtl/acc/abd_acc_send.v
rtl/acc/abd_acc_word.v
rtl/acc/abd_acc.v
rtl/prp/abd_prp_recip_table.v
rtl/prp/abd_prp_recip.v
rtl/prp/abd_prp_ratio.v
rtl/prp/abd_prp_root_digit.v
rtl/prp/abd_prp_width.v
rtl/prp/abd_prp_lane.v
rtl/prp/abd_prp.v
rtl/bdt/abd_bdt_tables.v
rtl/bdt/abd_bdt_tree.v
rtl/bdt/abd_bdt_sum.v
rtl/bdt/abd_bdt.v
rtl/out/abd_out_energy_sum.v
rtl/out/abd_out_rank.v
rtl/out/abd_out.v
rtl/rdo/abd_rdo_apb.v
rtl/rdo/abd_rdo_regs.v
rtl/rdo/abd_rdo_ring.v
rtl/rdo/abd_rdo_frame_writer.v
rtl/rdo/abd_rdo_tower_writer.v
rtl/rdo/abd_rdo_pointer.v
rtl/rdo/abd_rdo_accept.v
rtl/rdo/abd_rdo_stats.v
rtl/rdo/abd_rdo_timing.v
rtl/rdo/abd_rdo_crc.v
rtl/rdo/abd_rdo_derand.v
rtl/rdo/abd_rdo_packet.v
rtl/rdo/abd_rdo_copy_compact.v
rtl/rdo/abd_rdo_copy.v
rtl/rdo/abd_rdo_readout.v
rtl/rdo/abd_rdo.v
rtl/abd_ctp.v
