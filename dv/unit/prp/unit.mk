PRP_SOURCES := +incdir+rtl -f rtl/prp/abd_prp.f dv/checkers/abd_prp_checker.sv dv/unit/prp/tb_prp.sv

TESTS += test-prp

test-prp:
	@mkdir -p $(BUILD)/prp_out
	@echo "RUN   prp accuracy"
	@cd dv/unit/prp && $(PYTHON) prp_accuracy.py 20000 $(SEED) > ../../../$(BUILD)/prp_out/accuracy.log 2>&1 || \
	  { cat ../../../$(BUILD)/prp_out/accuracy.log; echo "FAIL $@: accuracy"; exit 1; }
	@grep -E "worst|PASS" $(BUILD)/prp_out/accuracy.log
	@$(PYTHON) dv/unit/prp/prp_stimulus.py $(BUILD)/prp_out 60 $(SEED) | tee $(BUILD)/prp_out/stimulus.log
	$(call verilator_build,prp_out/prp,tb_prp,$(PRP_SOURCES))
	$(call sim_run,prp_out/prp,tb_prp,+dir=$(BUILD)/prp_out)
	$(call test_pass)
