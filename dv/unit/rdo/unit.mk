RDO_TB_SOURCES := -Irtl -f rtl/rdo/abd_rdo.f dv/checkers/abd_rdo_checker.sv dv/unit/rdo/tb_rdo.sv

TESTS += test-rdo

test-rdo:
	$(call verilator_test,unp_rdo/rdo,tb_rdo,$(RDO_TB_SOURCES))
