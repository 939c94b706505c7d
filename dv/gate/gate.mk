# GATE-LEVEL RESET CHECK
# make gate-reset GATE_UNIT=tfc [GATE_NETLIST=<netlist of make synth UNIT=tfc>]
# make gate-reset GATE_UNIT=acc GATE_NETLIST=<netlist of make pnr-netlist UNIT=acc> \
#   GATE_PARAMS="CELLS=2 SEED_LANES=2 SEND_LANES=2"
# The unit netlist runs in Icarus with the ASAP7 cell models from an unknown state, and every control
# output must be 0 or 1 on each cycle after reset. GATE_PARAMS sets the bench's port sizes to those
# of a netlist synthesized at a reduced size. Icarus only warns when a port is connected at another
# width, and pads or drops the bits, so such a warning on the unit's ports fails the check. Outside
# CI.
IVERILOG ?= iverilog
VVP ?= vvp
GATE_UNIT ?= tfc
GATE_PARAMS ?=
GATE_NETLIST ?= $(BUILD)/syn/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/1_2_yosys.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(wildcard rtl/common/macros/*.v)
GATE_WORK := $(BUILD)/gate/$(GATE_UNIT)

.PHONY: gate-reset

gate-reset:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate-reset: FLOW_HOME is not set"; exit 1; }
	@test -s "$(GATE_NETLIST)" || { echo "FAIL gate-reset: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -e dv/gate/tb_gate_$(GATE_UNIT).v || { echo "FAIL gate-reset: no bench for $(GATE_UNIT)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "BUILD gate $(GATE_UNIT) from $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -o $(GATE_WORK)/sim -s tb_gate_$(GATE_UNIT) \
	  $(addprefix -Ptb_gate_$(GATE_UNIT).,$(GATE_PARAMS)) -I rtl \
	  dv/gate/tb_gate_watch.v dv/gate/tb_gate_$(GATE_UNIT).v $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_WORK)/build.log 2>&1 || { tail -n 20 $(GATE_WORK)/build.log; echo "FAIL gate-reset: build"; exit 1; }; \
	if grep -F 'of module abd_$(GATE_UNIT) expects' $(GATE_WORK)/build.log; then \
	  echo "FAIL gate-reset: the bench's ports differ from the netlist's, check GATE_PARAMS"; exit 1; \
	fi; \
	echo "RUN   gate $(GATE_UNIT), built in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); status=0; \
	$(VVP) -n $(GATE_WORK)/sim > $(GATE_WORK)/run.log 2>&1 || status=$$?; \
	echo "run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -qx 'PASS tb_gate_$(GATE_UNIT)' $(GATE_WORK)/run.log || \
	   grep -q '^FAIL' $(GATE_WORK)/run.log; then \
	  tail -n 20 $(GATE_WORK)/run.log; echo "FAIL gate-reset $(GATE_UNIT): see $(GATE_WORK)/run.log"; exit 1; \
	fi; \
	echo "PASS  gate-reset $(GATE_UNIT)"

# GATE-LEVEL SMOKE RUN
# make gate-smoke [GATE_NETLIST_DIR=<prefixed netlists of make synth>] [GATE_SMOKE_UNITS="hst acc"]
# The case top_smoke runs through tb_ctp in Verilator on the synthesized netlists and is checked
# against the model exactly as test-top-smoke is. With all twelve units (the default) the top's
# glue netlist is used too; a shorter list puts only those units' netlists into the RTL chip.
# Outside CI. Put a job-slot wrapper in GATE_WRAP, because the build is large.
GATE_NETLIST_DIR ?= $(BUILD)/syn/prefixed
GATE_SMOKE_UNITS ?= $(SYN_UNITS)
GATE_WRAP ?=
GATE_SMOKE_JOBS ?= 2
gate_space := $(eval) $(eval)
GATE_SMOKE_WHOLE := $(if $(filter-out $(GATE_SMOKE_UNITS),$(SYN_UNITS)),,1)
GATE_SMOKE_NAME := $(if $(GATE_SMOKE_WHOLE),ctp,$(subst $(gate_space),_,$(sort $(GATE_SMOKE_UNITS))))
GATE_SMOKE_WORK := $(BUILD)/gate/smoke_$(GATE_SMOKE_NAME)
GATE_SMOKE_NETLISTS := $(if $(GATE_SMOKE_WHOLE),$(GATE_NETLIST_DIR)/abd_ctp.v) \
  $(foreach unit,$(GATE_SMOKE_UNITS),$(GATE_NETLIST_DIR)/abd_$(unit).v)
# Only the top file of a replaced unit is left out, because other units use modules from its folder
# (rdo uses abd_lnk_crc). The netlist's other modules carry the unit's prefix and clash with none.
GATE_SMOKE_RTL_PATTERN := ^rtl/($(subst $(gate_space),|,$(foreach unit,$(GATE_SMOKE_UNITS),$(unit)/abd_$(unit))))\.v$$

# Every netlist module is verilated on its own as a hierarchical block, so a slice instantiated
# hundreds of times is compiled once; flattened, the chip needs far more memory than the machine
# has. Verilator matches a block by name only when the name is not escaped, so the modules are
# renamed first. Its DFG pass grows faster than linearly on long gate lists and is turned off.
# The generated block makefile names two targets in one rule, so a parallel make verilates the
# same block twice at once. Verilator is therefore run without --build, which verilates one block
# at a time (-j 1), and the compile is a second make over the verilated blocks.
GATE_VERILATOR_FLAGS := -fno-dfg --x-initial unique --x-assign unique
GATE_VERILATOR_FLAGS += -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN
GATE_VERILATOR_FLAGS += --output-split 20000 --output-split-cfuncs 5000
GATE_SMOKE_FLAGS := --cc --exe --main --timing --hierarchical $(GATE_VERILATOR_FLAGS)
GATE_SMOKE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilator turns the sequential UDP of the library's flop model into a blocking update, so a flop
# whose D is wired straight to another flop's Q can take that flop's new value on the same edge. The
# smoke build therefore replaces the library's sequential cells with dv/gate/verilator_cells.v. The
# netlists use DFFHQx4 alone, and a sequential cell missing from that file stops the build.
GATE_SMOKE_CELLS := $(filter-out $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_%,$(GATE_CELLS)) dv/gate/verilator_cells.v

# The bound checkers look inside the RTL modules, so the testbench is built without them. The cell
# models set a timescale of their own and go last.
GATE_SMOKE_TB := $(filter dv/tb/%,$(TB_SOURCES))

# $(call gate_timed,STEP,LOG,COMMAND) runs COMMAND after GATE_WRAP and prints its time and peak memory
define gate_timed
	@status=0; \
	$(GATE_WRAP) /usr/bin/time -f '%e %M' -o $(2).usage sh -c '$(3)' > $(2).log 2>&1 || status=$$?; \
	usage=$$(tail -n 1 $(2).usage 2>/dev/null); seconds=$${usage% *}; peak=$${usage#* }; \
	echo "$(1) took $${seconds:-?} s, largest process $$(( $${peak:-0} / 1024 )) MB"; \
	if [ $$status -ne 0 ]; then \
	  tail -n 20 $(2).log; echo "FAIL $@: $(1), exit status $$status, see $(2).log"; exit 1; \
	fi
endef

# $(call gate_blocks,NETLIST,TOP,OUT) writes a Verilator control file that makes every module of
# NETLIST but TOP a hierarchical block
define gate_blocks
	@{ echo '`verilator_config'; \
	  awk '$$1 == "module" {name = $$2; sub(/\(.*/, "", name); \
	    if (name != "$(2)") print "hier_block -module \"" name "\""}' $(1); \
	} > $(3)
endef

# $(call gate_case,WORK) writes the smoke case and the model's expected output into WORK/case
define gate_case
	@echo "MODEL smoke"
	@$(PYTHON) dv/tb/top_case.py dv/tests/cases/top_smoke.json $(1)/case \
	  > $(1)/case.log 2>&1 || { cat $(1)/case.log; exit 1; }
endef

# $(call gate_run,WORK) plays the case on WORK/obj/tb_ctp and checks its log and its readout
define gate_run
	@start=$$(date +%s); status=0; log=$(1)/run.log; \
	timeout $(TEST_TIMEOUT) $(1)/obj/tb_ctp $(SIM_FLAGS) +case=$(1)/case > $$log 2>&1 || status=$$?; \
	echo "run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -qx 'PASS tb_ctp' $$log || grep -qE '^(%Error|%Fatal|FAIL)' $$log; then \
	  tail -n 30 $$log; echo "FAIL $@: exit status $$status, see $$log"; exit 1; \
	fi
	$(call readout_check,$(1)/case)
endef

# Verilator 5.052 declares the sequence number of a hierarchical block's wrapper without an initial
# value, and the wrapper keeps the newer of its combinational and clocked results by that number.
# It is set to zero in the generated C++ between verilation and compile, and the build stops if the
# wrapper of a block listed in BLOCKS, or WRAPPER, has no such line.
# $(call gate_seqnum,OBJ,BLOCKS,WRAPPER)
define gate_seqnum
	@grep -rl --include='*.cpp' 'long long m_seqnum;' $(1) | \
	  xargs -r sed -i 's/^\( *long long m_seqnum\);/\1 = 0;/'
	@for wrapper in $(3) $$(sed -n 's|^hier_block -module "\(.*\)"$$|$(1)/V\1/\1.cpp|p' $(2)); do \
	  grep -qs 'm_seqnum = 0;' $$wrapper || { echo "FAIL $@: no sequence number in $$wrapper"; exit 1; }; \
	done
endef

.PHONY: gate-smoke

gate-smoke:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate-smoke: FLOW_HOME is not set"; exit 1; }
	@for netlist in $(GATE_SMOKE_NETLISTS); do \
	  test -s $$netlist || { echo "FAIL gate-smoke: no netlist $$netlist"; exit 1; }; \
	done
	@rm -rf $(GATE_SMOKE_WORK)
	@mkdir -p $(GATE_SMOKE_WORK)

# NETLIST, BLOCKS AND RTL
	@cat $(GATE_SMOKE_NETLISTS) > $(GATE_SMOKE_WORK)/joined.v
	@awk -f dv/gate/plain_modules.awk $(GATE_SMOKE_WORK)/joined.v $(GATE_SMOKE_WORK)/joined.v \
	  > $(GATE_SMOKE_WORK)/netlist.v
	$(call gate_blocks,$(GATE_SMOKE_WORK)/netlist.v,abd_ctp,$(GATE_SMOKE_WORK)/blocks.vlt)
	@$(if $(GATE_SMOKE_WHOLE),echo "+incdir+rtl",grep -vE '$(GATE_SMOKE_RTL_PATTERN)' $(TOP_F)) \
	  > $(GATE_SMOKE_WORK)/rtl.f

# CASE
	$(call gate_case,$(GATE_SMOKE_WORK))

# BUILD
	@echo "BUILD gate smoke ($(GATE_SMOKE_NAME)), logs in $(GATE_SMOKE_WORK)"
	$(call gate_timed,verilation,$(GATE_SMOKE_WORK)/verilate, \
	  $(VERILATOR) $(GATE_SMOKE_FLAGS) -j 1 --top-module tb_ctp \
	  --Mdir $(GATE_SMOKE_WORK)/obj -o tb_ctp --timescale 1ps/1ps \
	  -f $(GATE_SMOKE_WORK)/rtl.f $(GATE_SMOKE_TB) $(GATE_SMOKE_WORK)/netlist.v $(GATE_MACROS) \
	  $(GATE_SMOKE_CELLS) $(GATE_SMOKE_WORK)/blocks.vlt)
	$(call gate_seqnum,$(GATE_SMOKE_WORK)/obj,$(GATE_SMOKE_WORK)/blocks.vlt,)
	$(call gate_timed,compile,$(GATE_SMOKE_WORK)/compile, \
	  make -C $(GATE_SMOKE_WORK)/obj -f Vtb_ctp_hier.mk -j $(GATE_SMOKE_JOBS) hier_build $(GATE_SMOKE_OPT))

# RUN AND CHECK
	@echo "RUN   gate smoke ($(GATE_SMOKE_NAME))"
	$(call gate_run,$(GATE_SMOKE_WORK))
	@echo "PASS  gate-smoke ($(GATE_SMOKE_NAME))"

# GATE-LEVEL SMOKE RUN, ONE LIBRARY PER UNIT
# make gate-smoke-split [GATE_NETLIST_DIR=<prefixed netlists>] [GATE_SMOKE_UNITS="tfc twr"]
# The same case and checks as gate-smoke, but each unit netlist is verilated and compiled on its own
# into a library (--lib-create), and tb_ctp is built with the generated wrapper modules and linked
# with the libraries. No process holds more than one unit, so the whole chip fits the machine. A
# library is kept in $(BUILD)/gate/lib/<unit> until its netlist changes.
GATE_LIB_DIR := $(BUILD)/gate/lib
GATE_LIB_FLAGS := --cc --hierarchical $(GATE_VERILATOR_FLAGS) --timescale 1ps/1ps
GATE_SPLIT_WORK := $(BUILD)/gate/split_$(GATE_SMOKE_NAME)
GATE_SPLIT_LIBS := $(foreach unit,$(GATE_SMOKE_UNITS),$(GATE_LIB_DIR)/$(unit)/obj/libabd_$(unit).a)
GATE_SPLIT_STAMPS := $(foreach unit,$(GATE_SMOKE_UNITS),$(GATE_LIB_DIR)/$(unit)/built)
GATE_SPLIT_WRAPPERS := $(foreach unit,$(GATE_SMOKE_UNITS),$(GATE_LIB_DIR)/$(unit)/obj/abd_$(unit).sv)

# A library is remade when the size or time of its netlist changes. The netlist is no prerequisite
# of its own, because the rule that makes it runs the synthesis.
$(GATE_LIB_DIR)/%.netlist: gate-netlist-check
	@mkdir -p $(@D)
	@stat -L -c '%n %s %Y' $(GATE_NETLIST_DIR)/abd_$*.v > $@.new 2>/dev/null || \
	  { echo "FAIL gate-smoke-split: no netlist $(GATE_NETLIST_DIR)/abd_$*.v"; exit 1; }
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

.PRECIOUS: $(GATE_LIB_DIR)/%.netlist

# The precompiled headers take about 160 MB a block and are deleted once the library is made.
$(GATE_LIB_DIR)/%/built: $(GATE_LIB_DIR)/%.netlist dv/gate/plain_modules.awk dv/gate/verilator_cells.v
	@rm -rf $(GATE_LIB_DIR)/$*
	@mkdir -p $(GATE_LIB_DIR)/$*
	@awk -f dv/gate/plain_modules.awk $(GATE_NETLIST_DIR)/abd_$*.v $(GATE_NETLIST_DIR)/abd_$*.v \
	  > $(GATE_LIB_DIR)/$*/netlist.v
	$(call gate_blocks,$(GATE_LIB_DIR)/$*/netlist.v,abd_$*,$(GATE_LIB_DIR)/$*/blocks.vlt)
	@echo "LIB   $* from $(GATE_NETLIST_DIR)/abd_$*.v"
	$(call gate_timed,verilation of $*,$(GATE_LIB_DIR)/$*/verilate, \
	  $(VERILATOR) $(GATE_LIB_FLAGS) -j 1 --lib-create abd_$* --top-module abd_$* \
	  --Mdir $(GATE_LIB_DIR)/$*/obj $(GATE_LIB_DIR)/$*/netlist.v $(GATE_MACROS) $(GATE_SMOKE_CELLS) \
	  $(GATE_LIB_DIR)/$*/blocks.vlt)
	$(call gate_seqnum,$(GATE_LIB_DIR)/$*/obj,$(GATE_LIB_DIR)/$*/blocks.vlt,$(GATE_LIB_DIR)/$*/obj/abd_$*.cpp)
	$(call gate_timed,compile of $*,$(GATE_LIB_DIR)/$*/compile, \
	  make -C $(GATE_LIB_DIR)/$*/obj -f Vabd_$*.mk -j $(GATE_SMOKE_JOBS) libabd_$*.a $(GATE_SMOKE_OPT))
	@find $(GATE_LIB_DIR)/$*/obj -name '*.gch' -delete
	@touch $@

.PHONY: gate-smoke-split gate-netlist-check

# Every netlist, the glue included, is checked before the first library is built, because the
# libraries of the whole chip take hours
gate-netlist-check:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate-smoke-split: FLOW_HOME is not set"; exit 1; }
	@for netlist in $(GATE_SMOKE_NETLISTS); do \
	  test -s $$netlist || { echo "FAIL gate-smoke-split: no netlist $$netlist"; exit 1; }; \
	done

gate-smoke-split: gate-netlist-check $(GATE_SPLIT_STAMPS)
	@rm -rf $(GATE_SPLIT_WORK)
	@mkdir -p $(GATE_SPLIT_WORK)

# GLUE OR RTL
	@$(if $(GATE_SMOKE_WHOLE), \
	  awk -f dv/gate/plain_modules.awk $(GATE_NETLIST_DIR)/abd_ctp.v $(GATE_NETLIST_DIR)/abd_ctp.v \
	    > $(GATE_SPLIT_WORK)/glue.v && echo "+incdir+rtl $(GATE_SPLIT_WORK)/glue.v", \
	  grep -vE '$(GATE_SMOKE_RTL_PATTERN)' $(TOP_F)) > $(GATE_SPLIT_WORK)/rtl.f

# CASE
	$(call gate_case,$(GATE_SPLIT_WORK))

# TESTBENCH
	@echo "BUILD gate smoke from libraries ($(GATE_SMOKE_NAME))"
	$(call gate_timed,verilation of tb_ctp,$(GATE_SPLIT_WORK)/verilate, \
	  $(VERILATOR) --cc --exe --main --timing $(GATE_VERILATOR_FLAGS) -j 1 --top-module tb_ctp --Mdir $(GATE_SPLIT_WORK)/obj -o tb_ctp --timescale 1ps/1ps \
	  -f $(GATE_SPLIT_WORK)/rtl.f $(GATE_SMOKE_TB) $(GATE_SPLIT_WRAPPERS) $(GATE_MACROS) \
	  $(GATE_SMOKE_CELLS) $(abspath $(GATE_SPLIT_LIBS)))
	$(call gate_timed,compile of tb_ctp,$(GATE_SPLIT_WORK)/compile, \
	  make -C $(GATE_SPLIT_WORK)/obj -f Vtb_ctp.mk -j $(GATE_SMOKE_JOBS) $(GATE_SMOKE_OPT))

# RUN AND CHECK
	@echo "RUN   gate smoke from libraries ($(GATE_SMOKE_NAME))"
	$(call gate_run,$(GATE_SPLIT_WORK))
	@echo "PASS  gate-smoke-split ($(GATE_SMOKE_NAME))"
