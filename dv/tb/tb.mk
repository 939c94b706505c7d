TB_DUT ?= -f rtl/abd_ctp.f
TB_CASES := $(BUILD)/tb/cases
TB_SOURCES := +incdir+rtl --timescale 1ps/1ps $(TB_DUT) \
  $(wildcard dv/checkers/*.sv) \
  dv/unit/common/abd_ram_1rw_checker.sv \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_sort_network_checker.sv \
  dv/tb/tb_ctp_pkg.sv \
  dv/tb/tb_ctp_reader.sv \
  dv/tb/tb_lane_driver.sv \
  dv/tb/tb_fc_driver.sv \
  dv/tb/tb_apb_master.sv \
  dv/tb/tb_out_monitor.sv \
  dv/tb/tb_rdo_sink.sv \
  dv/tb/tb_ctp_scoreboard.sv \
  dv/tb/tb_ctp.sv

# The 2000-event cases run in make test
TOP_CASES := occupancy_p6 occupancy_p12 occupancy_p24 showers_p6 back_to_back_p6 back_to_back_p12 \
  latency_p6 latency_p12 lane_errors lane_slip clustering mode_change l1a_resync resets
TOP_LATENCY_CASES := latency_p6 latency_p12
TESTS += $(addprefix test-top-,$(TOP_CASES))

$(BUILD)/tb/obj/tb_ctp: $(wildcard dv/tb/*.sv dv/checkers/*.sv rtl/*.vh rtl/*/*.v rtl/*/*.vh)
	$(call verilator_build,tb,tb_ctp,$(TB_SOURCES))

$(TB_CASES)/%/case.txt: dv/tests/cases/top_%.json dv/tb/top_case.py $(wildcard dv/model/abd_model/*.py)
	@echo "MODEL $*"
	@mkdir -p $(TB_CASES)
	@$(PYTHON) dv/tb/top_case.py $< $(@D) > $(@D).log 2>&1 || { cat $(@D).log; exit 1; }

$(addprefix test-top-,$(TOP_CASES)): test-top-%: $(BUILD)/tb/obj/tb_ctp $(TB_CASES)/%/case.txt
	$(call sim_run,tb,tb_ctp,+case=$(TB_CASES)/$*,$*)
	$(call test_pass)

# L is lowered one cycle at a time until a frame is late, a word differs or the write is refused
.PHONY: test-latency
test-latency: $(BUILD)/tb/obj/tb_ctp
	@mkdir -p $(TB_CASES)/latency
	@smallest=0; \
	for name in $(TOP_LATENCY_CASES); do \
	  latency=126; \
	  while [ $$latency -gt 0 ]; do \
	    folder=$(TB_CASES)/latency/$$name-$$latency; \
	    TOP_LATENCY=$$latency $(PYTHON) dv/tb/top_case.py dv/tests/cases/top_$$name.json $$folder \
	      > $$folder.log 2>&1 || break; \
	    $(BUILD)/tb/obj/tb_ctp $(SIM_FLAGS) +case=$$folder > $$folder/run.log 2>&1 || true; \
	    if ! grep -qx 'PASS tb_ctp' $$folder/run.log || \
	      grep -qE '^(%Error|%Fatal|FAIL)' $$folder/run.log; then break; fi; \
	    latency=$$((latency - 1)); \
	  done; \
	  echo "$$name: smallest passing L $$((latency + 1)), first failure in $$folder/run.log"; \
	  if [ $$((latency + 1)) -gt $$smallest ]; then smallest=$$((latency + 1)); fi; \
	done; \
	if [ $$smallest -gt 126 ]; then echo "FAIL test-latency: no L up to 126 passes"; exit 1; fi; \
	echo "L_MIN measured $$smallest"
