TWR_SOURCES := +incdir+rtl -f rtl/common/abd_common.f -f rtl/twr/abd_twr.f \
  dv/unit/common/abd_ram_1r1w_checker.sv dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_twr_checker.sv dv/unit/twr/tb_twr.sv

TESTS += test-twr

test-twr:
	@mkdir -p $(BUILD)/twr
	@$(PYTHON) dv/unit/twr/twr_cases.py --out $(BUILD)/twr --seed $(SEED) > $(BUILD)/twr/cases.log
	$(call verilator_test,twr,tb_twr,$(TWR_SOURCES),+folder=$(BUILD)/twr)
