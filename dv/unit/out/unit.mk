OUT_SOURCES := +incdir+rtl -f rtl/common/abd_common.f -f rtl/out/abd_out.f \
  dv/unit/common/abd_ram_1r1w_checker.sv dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_out_checker.sv dv/unit/out/tb_out.sv

TESTS += test-out

test-out:
	@mkdir -p $(BUILD)/prp_out
	@$(PYTHON) dv/unit/out/out_stimulus.py $(BUILD)/prp_out $(SEED) > $(BUILD)/prp_out/out_stimulus.log
	$(call verilator_build,prp_out/out,tb_out,$(OUT_SOURCES))
	$(call sim_run,prp_out/out,tb_out,+folder=$(BUILD)/prp_out)
	$(call test_pass)
