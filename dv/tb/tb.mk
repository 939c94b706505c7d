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

# The smallest passing L is found by bisection between 1 and 126, assuming that a larger L never
# fails where a smaller one passes; both L_MIN and L_MIN - 1 are run, so the edge itself is measured
.PHONY: test-latency
test-latency: $(BUILD)/tb/obj/tb_ctp
	@mkdir -p $(TB_CASES)/latency
	@run_case() { \
	  folder=$(TB_CASES)/latency/$$1-$$2; \
	  TOP_LATENCY=$$2 $(PYTHON) dv/tb/top_case.py dv/tests/cases/top_$$1.json $$folder \
	    > $$folder.log 2>&1 || return 1; \
	  $(BUILD)/tb/obj/tb_ctp $(SIM_FLAGS) +case=$$folder > $$folder/run.log 2>&1 || true; \
	  grep -qx 'PASS tb_ctp' $$folder/run.log && ! grep -qE '^(%Error|%Fatal|FAIL)' $$folder/run.log; \
	}; \
	smallest=0; \
	for name in $(TOP_LATENCY_CASES); do \
	  if ! run_case $$name 126; then echo "FAIL test-latency: $$name fails at L = 126"; exit 1; fi; \
	  low=0; high=126; \
	  while [ $$((high - low)) -gt 1 ]; do \
	    middle=$$(((low + high) / 2)); \
	    if run_case $$name $$middle; then high=$$middle; else low=$$middle; fi; \
	  done; \
	  echo "$$name: smallest passing L $$high, first failure at L = $$low in $(TB_CASES)/latency/$$name-$$low/run.log"; \
	  if [ $$high -gt $$smallest ]; then smallest=$$high; fi; \
	done; \
	echo "L_MIN measured $$smallest"
