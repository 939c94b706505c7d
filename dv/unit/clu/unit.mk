CLU_SOURCES := -Irtl -f rtl/common/abd_common.f -f rtl/clu/abd_clu.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_clu_checker.sv \
  dv/unit/clu/tb_clu.sv
CLU_CASES := $(BUILD)/clu/cases-$(SEED)

TESTS += test-clu test-clu-macros

$(CLU_CASES)/counts.txt: dv/unit/clu/clu_cases.py $(wildcard dv/model/abd_model/*.py)
	@mkdir -p $(CLU_CASES)
	@$(PYTHON) dv/unit/clu/clu_cases.py --out $(CLU_CASES) --seed $(SEED)

test-clu: $(CLU_CASES)/counts.txt
	$(call verilator_test,clu,tb_clu,$(CLU_SOURCES),+cases=$(CLU_CASES))

test-clu-macros: $(CLU_CASES)/counts.txt
	$(call verilator_test,clu/macros,tb_clu,+define+ABD_RAM_MACROS -f $(MACROS_F) $(CLU_SOURCES),+cases=$(CLU_CASES))
