# SYNTHESIS AND TIMING
# make synth                   full chip, bottom-up: every unit synthesized and timed at full size
#                              with its own repair, then the top timed with the units as the
#                              Liberty models of their runs
# make synth UNIT=clu          one unit, top abd_clu from rtl/clu/abd_clu.f and rtl/common/abd_common.f
# make synth-timing [UNIT=clu] timing report again on the netlist of the last run
# make synth-timing SYN_REPAIR=0 the same without repair_design
SYN_UNITS := sed clu acc hst bdt twr prp lnk rdo unp out tfc  # longest first
SYN_PARALLEL ?= 2
# Command put in front of every synthesis and unit timing, such as a job-slot wrapper
SYN_WRAP ?=
# sed's synthesis alone takes about 6,600 s
SYN_TIMEOUT ?= 9000
# acc's timing with its repair and model took 3,099 s beside layouts
STA_TIMEOUT ?= 5400
# 0 times the netlist without repair_design
SYN_REPAIR ?= 1

SYN_NAME := $(or $(UNIT),ctp)
SYN_TOP := abd_$(or $(UNIT),ctp)
SYN_LISTS := $(if $(UNIT),rtl/common/abd_common.f rtl/$(UNIT)/abd_$(UNIT).f,$(TOP_F))
SYN_WORK := $(BUILD)/syn/$(SYN_NAME)
SYN_REPORT := $(SYN_WORK)/timing.rpt

# Sources and include folders from the file lists, in order and without repeats
syn_sources = $(shell awk '!/^ *(\/\/|\#|\+|-)/ && NF && !seen[$$1]++ {print "$(CURDIR)/" $$1}' $(1))
SYN_SOURCES = $(call syn_sources,$(SYN_LISTS))
SYN_INCLUDES = $(addprefix $(CURDIR)/,$(sort rtl $(shell sed -n 's|^+incdir+||p' $(SYN_LISTS))))
syn_unit_lists = rtl/common/abd_common.f rtl/$(1)/abd_$(1).f
syn_netlist = $(BUILD)/syn/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# $(call syn_flow,NAME,TOP,SOURCES) runs the flow in $(BUILD)/syn/NAME. The flow's make runs alone
# (-j1), because its rule for the Yosys netlist names two targets, and under a parallel make such as
# make -j3 syn-parts it ran the whole synthesis of a unit twice at once in one folder.
syn_flow = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/syn/$(1) \
  ABD_SYN_TOP=$(2) ABD_SYN_NAME=$(1) ABD_SYN_DIR=$(CURDIR)/syn \
  ABD_SYN_SOURCES="$(3)" ABD_SYN_INCLUDES="$(SYN_INCLUDES)"

# $(call syn_run,NAME,TOP,SOURCES,FLOW ARGUMENTS) runs the flow's synthesis in $(BUILD)/syn/NAME
# and keeps the runtime and the peak memory of its steps in synth.usage
define syn_run
work=$(BUILD)/syn/$(1); rm -rf $$work; mkdir -p $$work; \
echo "SYNTH $(2) ($(1)), log in $$work/synth.log"; \
start=$$(date +%s); status=0; \
TMPDIR=/tmp timeout $(SYN_TIMEOUT) $(call syn_flow,$(1),$(2),$(3)) $(4) > $$work/synth.log 2>&1 || \
  status=$$?; \
peak=$$(cat $$work/logs/asap7/$(1)/base/*.log 2>/dev/null | sed -n 's/.*Peak memory: \([0-9]*\)KB.*/\1/p' | \
  sort -n | tail -n 1); \
echo "$$(( $$(date +%s) - start )) $${peak:-0}" > $$work/synth.usage; \
if [ $$status -ne 0 ]; then \
  tail -n 20 $$work/synth.log; \
  if [ $$status -eq 124 ]; then result="timed out"; else result="failed with status $$status"; fi; \
  echo "FAIL synth $(2): synthesis $$result after $$(cut -d' ' -f1 $$work/synth.usage) s"; exit 1; \
fi
endef

# The report must hold every section, or the run counts as failed
SYN_SECTIONS = '^design ' '^corner ' '^cells ' '^worst setup slack ' '^failing endpoints ' '^path 1 ' \
  '^path classes' '^sta peak memory ' $(if $(UNIT),'^nets over 64 loads','^unit cells' '^top worst setup slack ')

# $(call syn_close,STEP,STATUS,START) adds the outcome to the report, prints it and sets the exit status
define syn_close
step=$(1); status=$(2); runtime=$$(( $$(date +%s) - $(3) )); \
if [ $$status -eq 124 ]; then result="timed out in $$step"; \
elif [ $$status -ne 0 ]; then result="failed in $$step with status $$status"; \
else result=finished; fi; \
for section in $(SYN_SECTIONS); do \
  if [ "$$result" = finished ] && ! grep -q "$$section" $(SYN_REPORT); then \
    result="report section $$section is missing"; \
  fi; \
done; \
{ echo "run         $$result"; echo "runtime     $$runtime s"; } >> $(SYN_REPORT); \
if [ "$$result" != finished ]; then \
  tail -n 20 $(SYN_WORK)/sta.log; \
  echo "FAIL synth $(SYN_TOP): $$result after $$runtime s"; exit 1; \
fi; \
sed -n '/^design /,/^failing endpoints /p' $(SYN_REPORT); \
sed -n '/^unit cells/,/^$$/p' $(SYN_REPORT); \
sed -n '/^path classes/,/^$$/p' $(SYN_REPORT); \
grep -E '^(sta peak memory|run|runtime) ' $(SYN_REPORT); \
echo "report in $(SYN_REPORT)"; \
if grep -q '^failing endpoints 0$$' $(SYN_REPORT); then \
  echo "synth $(SYN_TOP): timing met at WC"; \
else \
  echo "FAIL synth $(SYN_TOP): setup violated at WC"; exit 1; \
fi
endef

# Timing loads the WC libraries alone. SYN_MODEL names the file for the unit's boundary model.
SYN_STA = TMPDIR=/tmp ABD_SYN_REPORT=$(abspath $(SYN_REPORT)) ABD_SYN_UNIT="$(UNIT)" ABD_SYN_REPAIR=$(SYN_REPAIR) \
  ABD_SYN_MODEL=$(SYN_MODEL) timeout $(STA_TIMEOUT) $(call syn_flow,$(SYN_NAME),$(SYN_TOP),$(SYN_SOURCES)) run CORNERS=WC \
  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl > $(SYN_WORK)/sta.log 2>&1

# BOTTOM-UP PARTS
# Each unit keeps its hierarchy and is mapped on its own, then timed alone at full size with its
# repair, which writes the Liberty model of its boundary for the top. For the gate-level cases the
# unit's modules take the unit's name as a prefix, because shared modules (abd_ram_1rw,
# abd_sync_bits, $paramod names) are defined in several unit netlists and a netlist of the chip
# may hold each name once.
SYN_GLUE := $(call syn_netlist,ctp_top)
SYN_PREFIXED := $(foreach unit,$(SYN_UNITS),$(BUILD)/syn/prefixed/abd_$(unit).v)
syn_model = $(BUILD)/syn/$(1)/model.lib
SYN_MODELS := $(foreach unit,$(SYN_UNITS),$(call syn_model,$(unit)))

define syn_unit_rules
$(call syn_netlist,$(1)): $(call syn_sources,$(call syn_unit_lists,$(1)))
	@$(SYN_WRAP) $(MAKE) --no-print-directory syn-netlist UNIT=$(1)

$(call syn_model,$(1)): $(call syn_netlist,$(1)) syn/timing.tcl syn/constraint.sdc
	@$(SYN_WRAP) $(MAKE) --no-print-directory syn-unit-timing UNIT=$(1)

$(BUILD)/syn/prefixed/abd_$(1).v: $(call syn_netlist,$(1)) syn/prefix_modules.awk
	@mkdir -p $$(@D)
	@awk -v top=abd_$(1) -v prefix=$(1)_ -f syn/prefix_modules.awk $$< $$< > $$@ || \
	  { rm -f $$@; echo "FAIL synth: module prefix of abd_$(1)"; exit 1; }
endef
$(foreach unit,$(SYN_UNITS),$(eval $(call syn_unit_rules,$(unit))))

# The top alone, every unit a black box. Its netlist gives each black box the unit's parameters,
# which the netlist readers refuse, so they are dropped.
$(SYN_GLUE): $(SYN_SOURCES)
	@$(SYN_WRAP) $(MAKE) --no-print-directory syn-glue

$(BUILD)/syn/prefixed/abd_ctp.v: $(SYN_GLUE)
	@mkdir -p $(@D)
	@awk '/^  abd_[a-z]+ #\($$/ {type = $$1; skip = 1; next} \
	  skip && /^  \) [^ ]+ \($$/ {print "  " type " " $$2 " ("; skip = 0; next} !skip' $< > $@

.PHONY: synth synth-timing syn-netlist syn-glue syn-parts syn-unit-timing syn-top

syn-netlist:
	@$(call syn_run,$(SYN_NAME),$(SYN_TOP),$(SYN_SOURCES),synth)

# The hierarchical pass cannot weigh a black box, so the top is synthesized flat, and only up to
# the netlist
syn-glue:
	@$(call syn_run,ctp_top,abd_ctp,$(SYN_SOURCES),SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES="$(addprefix abd_,$(SYN_UNITS))" $(abspath $(SYN_GLUE)))

syn-parts: $(BUILD)/syn/prefixed/abd_ctp.v $(SYN_PREFIXED) $(SYN_MODELS)

# The model is kept only when the unit meets timing. syn/model_clock.py drops the insertion delay
# of the unbuffered clock net from it.
syn-unit-timing: SYN_MODEL = $(abspath $(SYN_WORK))/model.part
syn-unit-timing:
	@echo "STA   $(SYN_TOP) at WC with its model, log in $(SYN_WORK)/sta.log"
	@rm -f $(SYN_WORK)/model.lib $(SYN_MODEL); start=$$(date +%s); status=0; \
	$(SYN_STA) || status=$$?; \
	if [ $$status -eq 0 ] && [ ! -s $(SYN_MODEL) ]; then \
	  echo "FAIL synth $(SYN_TOP): no model written" >> $(SYN_WORK)/sta.log; status=1; \
	fi; \
	$(call syn_close,timing,$$status,$$start); \
	python3 syn/model_clock.py $(SYN_MODEL) $(SYN_WORK)/model.lib

# The top's Liberty files are those of the flow's WC corner, read in OpenSTA, because the models
# have no LEF for the OpenROAD database
SYN_TOP_STA = TMPDIR=/tmp ABD_SYN_REPORT=$(abspath $(SYN_REPORT)) ABD_SYN_UNITS="$(SYN_UNITS)" \
  ABD_SYN_BUILD=$(abspath $(BUILD))/syn ABD_TOP_LIBS="$$libs" \
  ABD_TOP_NETLIST=$(abspath $(BUILD))/syn/prefixed/abd_ctp.v ABD_TOP_SDC=$(CURDIR)/syn/constraint.sdc \
  timeout $(STA_TIMEOUT) sta -no_init -no_splash -exit $(CURDIR)/syn/timing_top.tcl > $(SYN_WORK)/sta.log 2>&1

syn-top:
	@for file in $(BUILD)/syn/prefixed/abd_ctp.v $(SYN_MODELS); do \
	  test -e $$file || { echo "FAIL synth: $$file is missing, run make syn-parts"; exit 1; }; \
	done
	@mkdir -p $(SYN_WORK); rm -f $(SYN_REPORT)
	@echo "STA   abd_ctp at WC with the unit models, log in $(SYN_WORK)/sta.log"
	@start=$$(date +%s); status=0; \
	libs=$$($(call syn_flow,ctp,abd_ctp,) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	if [ -z "$$libs" ]; then echo "FAIL synth: the flow gave no WC Liberty files"; exit 1; fi; \
	$(SYN_TOP_STA) || status=$$?; \
	$(call syn_close,timing,$$status,$$start)

# RUNNING
synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@for list in $(SYN_LISTS); do \
	  test -e $$list || { echo "FAIL synth: $$list does not exist"; exit 1; }; \
	done
ifeq ($(UNIT),)
	@$(MAKE) --no-print-directory -j$(SYN_PARALLEL) syn-parts
	@$(MAKE) --no-print-directory syn-top
else
	@start=$$(date +%s); \
	$(call syn_run,$(SYN_NAME),$(SYN_TOP),$(SYN_SOURCES),synth); \
	echo "STA   $(SYN_TOP) at WC, log in $(SYN_WORK)/sta.log"; \
	status=0; $(SYN_STA) || status=$$?; \
	$(call syn_close,timing,$$status,$$start)
endif

synth-timing:
	@test -e $(SYN_WORK)/results/asap7/$(SYN_NAME)/base/1_synth.odb || \
	  { echo "FAIL synth-timing: no netlist for $(SYN_TOP), run make synth first"; exit 1; }
	@echo "STA   $(SYN_TOP) at WC, log in $(SYN_WORK)/sta.log"
	@start=$$(date +%s); status=0; \
	$(SYN_STA) || status=$$?; \
	$(call syn_close,timing,$$status,$$start)
