SED_WEIGHT_SOURCES := -Irtl rtl/sed/abd_sed_log2_table.v rtl/sed/abd_sed_weight.v \
  dv/unit/sed_weight/tb_sed_weight.sv

TESTS += test-sed-weight

# Four million values run in a few seconds with the C++ optimized, against half a minute without
test-sed-weight: TEST_OPT = -O2
test-sed-weight:
	$(call verilator_build,sed_weight,tb_sed_weight,$(SED_WEIGHT_SOURCES))
	$(call sim_run,sed_weight,tb_sed_weight,)
	@grep "^WORST G ERROR" $(BUILD)/sed_weight/run.log
	$(call test_pass)
