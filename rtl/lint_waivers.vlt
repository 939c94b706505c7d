`verilator_config

// The sort latency is read by the instantiating units and testbenches, not inside the network
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_sort_network.v" -match "*'LATENCY'*"

// The tile count is for reports and testbenches that check the macro mapping
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1rw.v" -match "*'TILES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1r1w.v" -match "*'TILES'*"

// The last macro column is padded past WIDTH, and its top read bits are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1rw.v" -match "*'row_read'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1r1w.v" -match "*'row_read'*"

// The vote reads the row, layer, phi and energy of a record and the low tower index bits; the cell
// type and the rest of the tower index are read by the calibration pipeline
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp_vote.v" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp_vote.v" -match "*'tower_index'*"

// The low product bits are the fraction that the floor shifts of the cell arithmetic drop
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp.v" -match "*'product*'*"
// The unpacker reads only the rows, phi bins, lane mask and time mode of the scalar set
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp.v" -match "*'scalars'*"

// tfc and lnk read only their own fields of the scalar vectors, which every unit gets whole
lint_off -rule UNUSEDSIGNAL -file "*rtl/tfc/abd_tfc.v" -match "*'cfg_scalars*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnk/abd_lnk.v" -match "*'cfg_scalars*"
// A unit built with fewer lanes, as for layout, reads only the low bits of the lane mask
lint_off -rule UNUSEDSIGNAL -file "*rtl/lnk/abd_lnk.v" -match "*'mask_all'*"

// The low product bits of the divide-by-nine fall below the rounding point
lint_off -rule UNUSEDSIGNAL -file "*rtl/tfc/abd_tfc_gap.v" -match "*'scaled'*"

// clu reads one field of each cell or seed word inside its loops
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu*.v" -match "*'cell_word'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu*.v" -match "*'energy_word'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu*.v" -match "*'seed_word'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s1_cell'*"

// The low bits of the split products are the fraction that the rounding shift drops
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu_split_cell.v" -match "*'product_*'*"

// clu releases on the close of raw rows; rows finished, the final count and the cap flags are for acc
// and for the bound checker, which holds sed to its timing
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s_sed_rows_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s_sed_event_end'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s_sed_seed_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s_sed_seed_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/clu/abd_clu.v" -match "*'s_sed_window_cap'*"

// Fast control, L1A and the readout sink are read by the readout path, which has not landed yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo.v" -match "*'phase0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo.v" -match "*'s_l1a_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo.v" -match "*'m_rdo_ready'*"
// APB address bits 1:0 are ignored, and reserved register bits are ignored on write
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo_apb.v" -match "*'s_apb_paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo_regs.v" -match "*'wdata'*"
// The lower latency bound is zero until the design constant L_MIN is defined, and the check stays
lint_off -rule UNSIGNED -file "*rtl/rdo/abd_rdo_regs.v"

// The accumulator learns seed rows from the seed lanes and has no use for the rows-done count
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc.v" -match "*'s_sed_rows_done'*"
// Each use of a cell record reads only its own fields, and the histogram energy is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc.v" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc_word.v" -match "*'record'*"
// The low bits of a seed ID equal the table column by construction
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc_seeds.v" -match "*'id'*"
// The bank copies take only the tag bits of the next send sequence number
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc_send.v" -match "*'send_seq_next'*"
// The accumulator checker binds its bank, seed and hand-off parts to the submodules they watch
lint_off -rule DECLFILENAME -file "*dv/checkers/abd_acc_checker.sv"
// The accumulator checks read the slot, energy and count fields of wider words
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'sorted_*'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'increment'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'csum'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'s_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'send_seq'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'group_reg'*"
// The pair check reads only the slot of each bank's primary and secondary entry
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'update_data'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/checkers/abd_acc_checker.sv" -match "*'second_update_data'*"

// The register file testbench reads only the fields it checks of the words it receives
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/rdo/tb_rdo.sv"

// The word index of the unp bus has no reader at the top level
lint_off -rule UNUSEDSIGNAL -file "rtl/abd_ctp.v" -match "*unp_word*"
// The accumulator keeps only the row of each seed
lint_off -rule UNUSEDSIGNAL -file "*rtl/acc/abd_acc_seeds.v" -match "*'position'*"

// The lane checker binds to each of the sixteen lane instances and sits beside the unit checker
lint_off -rule DECLFILENAME -file "*dv/checkers/abd_lnk_checker.sv"

// The tower checker binds its bank part to each of the 32 slot instances
lint_off -rule DECLFILENAME -file "*dv/checkers/abd_twr_checker.sv"

// The readout stages per-event results by seq modulo 8 and indexes the tower ring by seq modulo 256
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo.v" -match "*'s_sch_seq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo_tower_writer.v" -match "*'s_twr_seq'*"
// The ring write queue overflow flag is read by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/rdo/abd_rdo_ring.v" -match "*'overflow'*"

// The readout checker binds its copy-time part to the copy engine
lint_off -rule DECLFILENAME -file "*dv/checkers/abd_rdo_readout_checker.sv"

// The histogram checker binds its row control part to the smoothing stage
lint_off -rule DECLFILENAME -file "*dv/checkers/abd_hst_checker.sv"
