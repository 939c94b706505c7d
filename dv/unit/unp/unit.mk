UNP_TB_SOURCES := -Irtl -f rtl/unp/abd_unp.f dv/checkers/abd_unp_checker.sv dv/unit/unp/tb_unp.sv
UNP_BUILD := $(BUILD)/unp_rdo/unp

TESTS += test-unp

test-unp:
	@mkdir -p $(UNP_BUILD)
	@$(PYTHON) dv/unit/unp/unp_vectors.py $(UNP_BUILD) $(SEED) > $(UNP_BUILD)/vectors.log
	$(call verilator_test,unp_rdo/unp,tb_unp,$(UNP_TB_SOURCES),+vectors=$(UNP_BUILD))
