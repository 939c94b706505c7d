# SYNTHESIS AND TIMING
# make synth                  full chip, top abd_ctp from $(TOP_F)
# make synth UNIT=clu         one unit, top abd_clu from rtl/clu/abd_clu.f and rtl/common/abd_common.f
# make synth-timing UNIT=clu  timing report again on the netlist of the last synth run
SYN_NAME := $(or $(UNIT),ctp)
SYN_TOP := abd_$(SYN_NAME)
SYN_LISTS := $(if $(UNIT),rtl/common/abd_common.f rtl/$(UNIT)/abd_$(UNIT).f,$(TOP_F))
SYN_WORK := $(BUILD)/syn/$(SYN_NAME)
SYN_REPORT := $(SYN_WORK)/timing.rpt
SYN_TIMEOUT ?= 5400
STA_TIMEOUT ?= 1800

# Sources and include folders from the file lists, in order and without repeats
SYN_SOURCES = $(shell awk '!/^ *(\/\/|\#|\+|-)/ && NF && !seen[$$1]++ {print "$(CURDIR)/" $$1}' $(SYN_LISTS))
SYN_INCLUDES = $(addprefix $(CURDIR)/,$(sort rtl $(shell sed -n 's|^+incdir+||p' $(SYN_LISTS))))

SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYN_WORK) \
  ABD_SYN_TOP=$(SYN_TOP) ABD_SYN_NAME=$(SYN_NAME) ABD_SYN_DIR=$(CURDIR)/syn \
  ABD_SYN_SOURCES="$(SYN_SOURCES)" ABD_SYN_INCLUDES="$(SYN_INCLUDES)"

# The report must hold every section, or the run counts as failed
SYN_SECTIONS := '^design ' '^corner ' '^cells ' '^worst setup slack ' '^failing endpoints ' '^path 1 ' \
  '^path classes'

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
  tail -n 20 $(SYN_WORK)/$$( [ $$step = synthesis ] && echo synth || echo sta ).log; \
  echo "FAIL synth $(SYN_TOP): $$result after $$runtime s"; exit 1; \
fi; \
sed -n '/^design /,/^failing endpoints /p' $(SYN_REPORT); \
sed -n '/^path classes/,/^  register to output/p' $(SYN_REPORT); \
grep -E '^(run|runtime) ' $(SYN_REPORT); \
echo "report in $(SYN_REPORT)"; \
if grep -q '^failing endpoints 0$$' $(SYN_REPORT); then \
  echo "synth $(SYN_TOP): timing met at WC"; \
else \
  echo "FAIL synth $(SYN_TOP): setup violated at WC"; exit 1; \
fi
endef

SYN_STA = TMPDIR=/tmp ABD_SYN_REPORT=$(CURDIR)/$(SYN_REPORT) ABD_SYN_UNIT="$(UNIT)" \
  timeout $(STA_TIMEOUT) $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl > $(SYN_WORK)/sta.log 2>&1

.PHONY: synth synth-timing

synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@for list in $(SYN_LISTS); do \
	  test -e $$list || { echo "FAIL synth: $$list does not exist"; exit 1; }; \
	done
	@rm -rf $(SYN_WORK)
	@mkdir -p $(SYN_WORK)
	@echo "SYNTH $(SYN_TOP), log in $(SYN_WORK)/synth.log"
	@start=$$(date +%s); status=0; step=synthesis; \
	TMPDIR=/tmp timeout $(SYN_TIMEOUT) $(SYN_FLOW) synth > $(SYN_WORK)/synth.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then \
	  echo "STA   $(SYN_TOP) at WC, log in $(SYN_WORK)/sta.log"; \
	  step=timing; \
	  $(SYN_STA) || status=$$?; \
	fi; \
	$(call syn_close,$$step,$$status,$$start)

synth-timing:
	@test -e $(SYN_WORK)/results/asap7/$(SYN_NAME)/base/1_synth.odb || \
	  { echo "FAIL synth-timing: no netlist for $(SYN_TOP), run make synth first"; exit 1; }
	@echo "STA   $(SYN_TOP) at WC, log in $(SYN_WORK)/sta.log"
	@start=$$(date +%s); status=0; \
	$(SYN_STA) || status=$$?; \
	$(call syn_close,timing,$$status,$$start)
