# READOUT SOAK
# Poisson L1As at 750 kHz into abd_rdo alone for at least 2,000 L1As per case, too long for the
# whole-chip testbench. These runs are outside CI; each run's readout is checked by the model.
SOAK_CASES := rdo_soak_p6 rdo_soak_p12 rdo_soak_p24
SOAK_BUILD := $(BUILD)/rdo_soak
SOAK_SOURCES := --timescale 1ps/1ps -Irtl -f rtl/rdo/abd_rdo.f \
  dv/checkers/abd_rdo_checker.sv \
  dv/checkers/abd_rdo_readout_checker.sv \
  dv/unit/common/abd_ram_1rw_checker.sv \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/tb/tb_ctp_pkg.sv \
  dv/tb/tb_rdo_sink.sv \
  dv/unit/rdo_soak/tb_rdo_soak.sv

# A run of a million cycles needs an optimized build, and coverage counters would halve its speed
$(SOAK_BUILD)/obj/tb_rdo_soak: TEST_OPT = -O2
$(SOAK_BUILD)/obj/tb_rdo_soak: VERILATOR_TEST_FLAGS := $(filter-out --coverage-line \
  --coverage-user $(COVERAGE_EXCLUSIONS),$(VERILATOR_TEST_FLAGS))
$(SOAK_BUILD)/obj/tb_rdo_soak: $(filter %.sv,$(SOAK_SOURCES)) \
  $(wildcard rtl/*.vh rtl/rdo/*.v rtl/common/*.v)
	$(call verilator_build,rdo_soak,tb_rdo_soak,$(SOAK_SOURCES))

.PHONY: soak-readout $(addprefix soak-,$(SOAK_CASES))
soak-readout: $(addprefix soak-,$(SOAK_CASES))

$(addprefix soak-,$(SOAK_CASES)): soak-%: $(SOAK_BUILD)/obj/tb_rdo_soak
	@rm -rf $(SOAK_BUILD)/$*
	@$(PYTHON) dv/unit/rdo_soak/soak.py write dv/tests/cases/$*.json $(SOAK_BUILD)/$*
	@echo "RUN   rdo_soak $*"
	@log=$(SOAK_BUILD)/$*/run.log; status=0; \
	timeout $(TEST_TIMEOUT) $< $(SIM_FLAGS) +folder=$(SOAK_BUILD)/$* > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -qx 'PASS tb_rdo_soak' $$log || grep -qE '^(%Error|%Fatal|FAIL)' $$log; then \
	  tail -n 30 $$log; echo "FAIL $@: exit status $$status, see $$log"; exit 1; \
	fi
	$(call readout_soak_check,$(SOAK_BUILD)/$*)
	@echo "PASS  $@"

define readout_soak_check
	@log=$(1)/readout.log; status=0; \
	$(PYTHON) dv/unit/rdo_soak/soak.py check $(1) > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || grep -q '^FAIL' $$log || ! grep -qx 'PASS readout' $$log; then \
	  tail -n 30 $$log; echo "FAIL $@: readout check exit status $$status, see $$log"; exit 1; \
	fi
endef
