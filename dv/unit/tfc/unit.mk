TFC_TB_SOURCES := +incdir+rtl -f rtl/tfc/abd_tfc.f \
  dv/checkers/abd_tfc_checker.sv \
  dv/unit/tfc/tb_tfc.sv

TESTS += test-tfc

test-tfc:
	$(call verilator_test,frontend/tfc,tb_tfc,$(TFC_TB_SOURCES))
