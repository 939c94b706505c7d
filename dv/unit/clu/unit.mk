CLU_SOURCES := -Irtl -f rtl/common/abd_common.f -f rtl/clu/abd_clu.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/checkers/abd_clu_checker.sv \
  dv/unit/clu/tb_clu.sv

TESTS += test-clu

test-clu:
	@mkdir -p $(BUILD)/clu
	@$(PYTHON) dv/unit/clu/clu_cases.py --out $(BUILD)/clu --seed $(SEED)
	$(call verilator_test,clu,tb_clu,$(CLU_SOURCES),+cases=$(BUILD)/clu)
