BDT_SOURCES := +incdir+rtl -f rtl/bdt/abd_bdt.f dv/checkers/abd_bdt_checker.sv dv/unit/bdt/tb_bdt.sv

TESTS += test-bdt

test-bdt:
	@mkdir -p $(BUILD)/bdt
	@$(PYTHON) dv/unit/bdt/bdt_stimulus.py $(BUILD)/bdt --seed $(SEED) | tee $(BUILD)/bdt/stimulus.log
	@! grep -q '^FAIL' $(BUILD)/bdt/stimulus.log || { echo "FAIL $@: stimulus misses a case"; exit 1; }
	$(call verilator_build,bdt,tb_bdt,$(BDT_SOURCES))
	$(call sim_run,bdt,tb_bdt,+folder=$(BUILD)/bdt)
	$(call test_pass)
