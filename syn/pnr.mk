# LAYOUT
# make pnr               every run below (each unit, or each part of a unit laid out by parts),
#                        PNR_JOBS at a time, then one row per run; fails if any run misses
# make pnr UNIT=<unit>   the unit through the stock flow to a routed block, at the layout size
#                        of the table below, in $(BUILD)/pnr/<unit>, or every part of a unit that
#                        is laid out by parts
# make pnr UNIT=<unit> PART=<module>
#                        one submodule of the unit (abd_<unit>_<module>) whole, in
#                        $(BUILD)/pnr/<unit>_<module>
# make pnr-report        one row per finished or failed run in $(BUILD)/pnr
# make pnr-tree UNIT=<unit> [PART=<module>]
#                        the same run up to CTS without hold repair, in $(BUILD)/pnr/<name>_tree,
#                        and the insertion delay of its clock leaves (PNR_RESUME=1 keeps a copy of a
#                        placed run there)
# make pnr-netlist UNIT=<unit> [PART=<module>]
#                        only the flat synthesis of the same run, at the same size, to the Yosys
#                        netlist in $(BUILD)/syn/<name>_layout
# Units past 40,000 cells are laid out at a reduced size of the same RTL, set through the unit's
# parameters (the flow's VERILOG_TOP_PARAMS, a list of name and value). syn/README.rst gives each
# size and why it was chosen.
PNR_PARAMS_tfc :=
PNR_PARAMS_acc := CELLS 2 BANKS 2 SEED_LANES 2 SEND_LANES 2
# acc's flat synthesis at its smallest size has 84,588 cells, and its detailed route would need more
# memory than this machine has, so plain make pnr UNIT=acc lays out its eight submodules, and
# PNR_PARAMS_acc stays the size of the gate-level reset check. The sort part is the shared network
# at eight entries, the least that keeps five compare levels in one stage.
PNR_PARTS_acc := word sort merge route pair bank seeds send
PNR_TOP_acc_sort := abd_sort_network
PNR_PARAMS_acc_word :=
PNR_PARAMS_acc_sort := ENTRIES 8 KEY_WIDTH 3 DATA_WIDTH 53 LEVELS_PER_STAGE 5
PNR_PARAMS_acc_merge := ENTRIES 2 KEY_WIDTH 1 SLOT_WIDTH 6
PNR_PARAMS_acc_route := ENTRIES 4 DATA_WIDTH 354
PNR_PARAMS_acc_pair :=
PNR_PARAMS_acc_bank :=
PNR_PARAMS_acc_seeds :=
PNR_PARAMS_acc_send := BANKS 2 LANES 2
PNR_PARAMS_bdt := LANES 2 TREES 2
PNR_PARAMS_prp := LANES 1 COORDINATES 1 REGIONS 1
PNR_PARAMS_hst := PHI_BINS 13 RECORDS_PER_CYCLE 4
PNR_PARAMS_hst_smooth_bin :=
PNR_PARAMS_hst_scatter_bin :=
PNR_PARAMS_hst_merge := RECORDS_PER_CYCLE 16
PNR_PARAMS_hst_engine := PHI_BINS 13 RECORDS_PER_CYCLE 2
PNR_PARAMS_hst_smooth_window := PHI_BINS 13
PNR_PARAMS_twr := SLOTS 8 ROWS 4
PNR_PARAMS_unp := LANES 4 LAYERS 16 ROWS 16
PNR_PARAMS_clu := RECORDS_PER_CYCLE 4 SEED_WINDOW 16 SEEDS_MAX 32 ROWS 8
PNR_PARAMS_clu_control :=
PNR_PARAMS_clu_seeds := SEED_WINDOW 16 SEEDS_MAX 32 ROWS 8
PNR_PARAMS_sed := PHI_BINS 16
PNR_PARAMS_lnk := LANES 2 DESKEW_DEPTH 16
PNR_PARAMS_out := CLUSTERS 12 SUM_LEVELS_PER_STAGE 2
PNR_PARAMS_rdo_readout := DERAND_WORDS 2048
PNR_PARAMS_rdo_ring := WIDTH 256 DEPTH 512 ADDR_WIDTH 9
PNR_PARAMS_rdo_apb :=
PNR_PARAMS_rdo_regs :=
PNR_PARAMS_rdo_pointer :=
PNR_PARAMS_rdo_accept :=
PNR_PARAMS_rdo_stats :=
PNR_PARAMS_rdo_timing :=
PNR_PARAMS_rdo_frame_writer :=
PNR_PARAMS_rdo_tower_writer :=
PNR_PARAMS_rdo_apb_regs :=
# The APB slave and the register file meet only in rdo's top, which also holds the readout part.
# The vehicle syn/abd_rdo_apb_regs.v joins the two alone, so that one layout holds both ends of
# every crossing between pclk and clk. It is not part of the RTL file lists.
PNR_SOURCES_rdo_apb_regs := $(CURDIR)/syn/abd_rdo_apb_regs.v
# A block with many ports for its cells gets a lower utilization, so that its edge holds the pins
PNR_UTILIZATION_rdo_tower_writer := 25
PNR_UTILIZATION_hst_smooth_window := 25
# acc's send part has 31,564 ports at full size (the raw sums of every bank in and the send lanes
# out), far more than the edge of a block of its cells holds, so it is laid out at two banks and
# two lanes with a die large enough for its 3,000 or so pins
PNR_UTILIZATION_acc_send := 10
# acc's route part at four entries has 2,858 ports, and at 40 percent its die edge held 2,424
PNR_UTILIZATION_acc_route := 25
# The readout part's 16 RAM macros are placed in rows and columns. At the common 2 um halo they
# abut, and the channels between them hold no row for tie cells and leaf clock buffers. At 6 um
# every channel keeps 8 um of rows after the 2 um row halo, wider than the 5.4 um pitch of the
# power stripes. The macros and their halos then need a die at 25 percent utilization, because at
# 40 the macro placer found no tiling for them (MPL-0003).
PNR_HALO_rdo_readout := 6 6
PNR_UTILIZATION_rdo_readout := 25
# A unit whose own clock tree is deeper than the 200 ps of the constraints takes the source latency
# of its inputs from its own tree, at most the smallest leaf insertion delay at WC that make pnr-tree
# gives at the same size and settings, because a neighbouring unit on the chip's balanced tree
# launches from a leaf no earlier. The smallest leaves are RAM macro clock pins: 413.7 ps in out
# and 453.6 ps in the readout part, whose register leaves start at 489.2 and 503.3 ps. acc's bank
# macros of the time mode deepened its tree to 419.6 ps at the smallest macro leaf and 555.0 ps at
# the smallest register leaf.
PNR_IO_LATENCY_out := 410
PNR_IO_LATENCY_acc := 415
PNR_IO_LATENCY_rdo_readout := 450
# acc's send part registers the raw sums of the banks straight from its ports. In acc they come from
# registers on acc's own tree, so its inputs take acc's latency. From the 200 ps of the constraints
# the hold repair at CTS stopped at its buffer limit with -135.4 ps left at those registers.
PNR_IO_LATENCY_acc_send := 415
# acc's first run with the time mode's bank macros reached the default limit of hold buffers after
# CTS (11,278 buffers, -228.5 ps left)
PNR_HOLD_BUFFERS_acc := 40
# acc's bank part at full size reached that default too (1,820 buffers at the write-data pins of its
# RAM macros, with the hold margin not yet met)
PNR_HOLD_BUFFERS_acc_bank := 40
# clu's tree reaches its registers at 468.8 to 529.3 ps at WC and its RAM macros from 419.7 ps
# (make pnr-tree with the settings below), so its inputs take 410 ps. From the 200 ps of the
# constraints, 1,759 registered inputs failed hold at WC after CTS, by up to 317 ps, and hold repair
# inserted about 20,000 buffers.
PNR_IO_LATENCY_clu := 410
# The macro placer put clu's payload RAM on the left edge and its word RAM in the far corner, and
# the clock branch that reached them over long wires made their clock pins the earliest and the
# latest leaves of the tree (430.9 and 568.5 ps at WC). At BC the payload RAM's clock then came
# about 140 ps after its write-data registers. The five macros are placed in one row instead, which
# the tree reaches through one branch with delay buffers (syn/pnr_macros_clu.tcl).
PNR_MACROS_clu := $(CURDIR)/syn/pnr_macros_clu.tcl
PNR_TIMEOUT ?= 10800
# PNR_RESUME=1 continues a run in its own folder from the last stage it finished, such as a run whose
# detailed route the kernel killed for memory. Its runtime adds the time of the run before.
PNR_RESUME ?=
# Command put in front of the detailed routing, the step that needs the most memory, such as a
# job-slot wrapper on a shared machine
PNR_ROUTE_WRAP ?=

# RUNS OF MAKE PNR
# hst, acc and rdo are laid out by their parts (syn/README.rst, Layout sizes), every other unit
# whole. rdo's APB slave and register file are laid out alone and together.
PNR_RUNS_acc := $(addprefix acc_,$(PNR_PARTS_acc))
PNR_RUNS_hst := $(addprefix hst_,smooth_bin scatter_bin merge engine smooth_window)
PNR_RUNS_rdo := $(addprefix rdo_,apb regs apb_regs pointer accept stats timing frame_writer \
  tower_writer readout ring)
pnr_runs = $(or $(PNR_RUNS_$(1)),$(1))
PNR_JOBS ?= 2
# The detailed routes of the units took 8 to 15 GiB each, so they run one at a time under a lock,
# while the other stages of the runs go on beside them
PNR_ROUTE_LOCK = $(abspath $(BUILD))/pnr/route.lock
# Several runs, when no unit or a unit laid out by parts is given without a part
PNR_LIST = $(if $(UNIT),$(if $(PART),,$(PNR_RUNS_$(UNIT))),$(foreach unit,$(SYN_UNITS),$(call pnr_runs,$(unit))))

PNR_NAME = $(UNIT)$(if $(PART),_$(PART))
PNR_TOP = $(or $(PNR_TOP_$(PNR_NAME)),abd_$(PNR_NAME))
PNR_WORK = $(BUILD)/pnr/$(PNR_NAME)
PNR_PARAMS = $(PNR_PARAMS_$(PNR_NAME))
PNR_UTILIZATION = $(PNR_UTILIZATION_$(PNR_NAME))
PNR_HALO = $(PNR_HALO_$(PNR_NAME))
PNR_MACROS = $(PNR_MACROS_$(PNR_NAME))
PNR_IO_LATENCY = $(PNR_IO_LATENCY_$(PNR_NAME))
PNR_HOLD_BUFFERS = $(PNR_HOLD_BUFFERS_$(PNR_NAME))
PNR_SOURCES = $(PNR_SOURCES_$(PNR_NAME))
PNR_FLOW = env ABD_IO_LATENCY=$(PNR_IO_LATENCY) \
  $(if $(PNR_HOLD_BUFFERS),ABD_MAX_BUFFER_PERCENT=$(PNR_HOLD_BUFFERS) PRE_CTS_TCL=$(CURDIR)/syn/pnr_buffer_limit.tcl) \
  $(call syn_flow,$(PNR_NAME),$(PNR_TOP),$(SYN_SOURCES) $(PNR_SOURCES)) \
  WORK_HOME=$(abspath $(PNR_WORK)) $(if $(PNR_HALO),MACRO_PLACE_HALO="$(PNR_HALO)") \
  $(if $(PNR_MACROS),MACRO_PLACEMENT_TCL=$(PNR_MACROS))

.PHONY: pnr pnr-report pnr-tree pnr-netlist

ifneq ($(PNR_LIST),)
# A run that fails does not stop the others, and every run gets its row
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-run-,$(PNR_LIST)) || status=1; \
	python3 syn/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_LIST)) || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL pnr: a run missed, see the rows above"; exit 1; fi; \
	echo "pnr: $(words $(PNR_LIST)) runs routed with no DRC violation and no negative slack at WC and BC"

pnr-run-%:
	@$(MAKE) --no-print-directory pnr UNIT=$(firstword $(subst _, ,$*)) \
	  $(if $(findstring _,$*),PART=$(patsubst $(firstword $(subst _, ,$*))_%,%,$*))
else
# Synthesis is flat, because a reduced unit is small enough for abc to map as one module, and
# the reset ports are timed like every other input. The route lock is taken outside the time-out.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "FAIL pnr: no unit $(UNIT)"; exit 1; }
	@test "$(origin PNR_PARAMS_$(PNR_NAME))" != undefined || \
	  { echo "FAIL pnr: no layout size for $(PNR_NAME) in syn/pnr.mk"; exit 1; }
	@$(if $(PNR_RESUME),,rm -rf $(PNR_WORK);) mkdir -p $(PNR_WORK)
	@echo "PNR   $(PNR_TOP) ($(if $(PNR_PARAMS),$(PNR_PARAMS),full size)), log in $(PNR_WORK)/flow.log"
	@start=$$(date +%s); status=0; \
	$(if $(PNR_RESUME),start=$$(( start - $$(cut -d' ' -f1 $(PNR_WORK)/flow.status 2>/dev/null || echo 0) )); \
	  echo "resumed after $$(cat $(PNR_WORK)/flow.status 2>/dev/null)" >> $(PNR_WORK)/flow.log;) \
	echo "$(PNR_PARAMS)" > $(PNR_WORK)/params; \
	for stage in grt finish; do \
	  wrap=; if [ $$stage = finish ]; then \
	    wrap="$(PNR_ROUTE_WRAP) flock $(PNR_ROUTE_LOCK)"; \
	  fi; \
	  TMPDIR=/tmp $$wrap timeout $(PNR_TIMEOUT) $(PNR_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" \
	    SYNTH_HIERARCHICAL=0 $(if $(PNR_UTILIZATION),CORE_UTILIZATION=$(PNR_UTILIZATION)) \
	    $$stage >> $(PNR_WORK)/flow.log 2>&1 || { status=$$?; break; }; \
	done; \
	echo "$$(( $$(date +%s) - start )) $$status" > $(PNR_WORK)/flow.status; \
	if [ $$status -eq 0 ]; then \
	  TMPDIR=/tmp ABD_PNR_REPORT=$(abspath $(PNR_WORK))/corners.rpt timeout 1800 $(PNR_FLOW) \
	    run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl > $(PNR_WORK)/corners.log 2>&1 || status=$$?; \
	fi; \
	python3 syn/pnr_report.py $(PNR_WORK) || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL pnr $(PNR_TOP): see $(PNR_WORK)/flow.log"; exit 1; fi
endif

# The runs of make pnr-tree stop at CTS and are not rows
pnr-report:
	@python3 syn/pnr_report.py $(filter-out %_tree %.lock,$(wildcard $(BUILD)/pnr/*))

pnr-tree: PNR_WORK = $(BUILD)/pnr/$(PNR_NAME)_tree
pnr-tree:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr-tree: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "FAIL pnr-tree: no unit $(UNIT)"; exit 1; }
	@$(if $(PNR_RESUME),,rm -rf $(PNR_WORK);) mkdir -p $(PNR_WORK)
	@echo "TREE  $(PNR_TOP) ($(if $(PNR_PARAMS),$(PNR_PARAMS),full size)), log in $(PNR_WORK)/flow.log"
	@TMPDIR=/tmp timeout $(PNR_TIMEOUT) $(PNR_FLOW) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" SYNTH_HIERARCHICAL=0 \
	  $(if $(PNR_UTILIZATION),CORE_UTILIZATION=$(PNR_UTILIZATION)) SKIP_CTS_REPAIR_TIMING=1 cts \
	  > $(PNR_WORK)/flow.log 2>&1 || { tail -n 20 $(PNR_WORK)/flow.log; echo "FAIL pnr-tree $(PNR_TOP)"; exit 1; }
	@TMPDIR=/tmp timeout 1800 $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_tree.tcl > $(PNR_WORK)/tree.log 2>&1 || \
	  { tail -n 20 $(PNR_WORK)/tree.log; echo "FAIL pnr-tree $(PNR_TOP): see $(PNR_WORK)/tree.log"; exit 1; }
	@grep -q '^register leaves ' $(PNR_WORK)/tree.log || \
	  { echo "FAIL pnr-tree $(PNR_TOP): no register leaves in $(PNR_WORK)/tree.log"; exit 1; }
	@sed -n '/^register leaves /p; /^Clock p\{0,1\}clk$$/,/^ *latency$$/p' $(PNR_WORK)/tree.log

# For the gate-level reset check of a unit too large to simulate at chip size
pnr-netlist: PNR_NETLIST_NAME = $(PNR_NAME)_layout
pnr-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr-netlist: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || { echo "FAIL pnr-netlist: no unit $(UNIT)"; exit 1; }
	@test "$(origin PNR_PARAMS_$(PNR_NAME))" != undefined || \
	  { echo "FAIL pnr-netlist: no layout size for $(PNR_NAME) in syn/pnr.mk"; exit 1; }
	@$(call syn_run,$(PNR_NETLIST_NAME),$(PNR_TOP),$(SYN_SOURCES) $(PNR_SOURCES), \
	  VERILOG_TOP_PARAMS="$(PNR_PARAMS)" SYNTH_HIERARCHICAL=0 $(abspath $(call syn_netlist,$(PNR_NETLIST_NAME))))
	@read seconds peak < $(BUILD)/syn/$(PNR_NETLIST_NAME)/synth.usage; \
	echo "netlist in $(call syn_netlist,$(PNR_NETLIST_NAME)), $$seconds s, peak $$(( peak / 1024 )) MB"
