HST_SOURCES := -Irtl -f rtl/common/abd_common.f -f rtl/hst/abd_hst.f -f rtl/sed/abd_sed.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_hst_checker.sv \
  dv/checkers/abd_sed_checker.sv \
  dv/unit/hst/tb_hst.sv

TESTS += test-hst

test-hst:
	@mkdir -p $(BUILD)/hst
	@$(PYTHON) dv/unit/hst/hst_cases.py --out $(BUILD)/hst --seed $(SEED)
	$(call verilator_test,hst,tb_hst,$(HST_SOURCES),+cases=$(BUILD)/hst)

