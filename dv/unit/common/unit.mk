COMMON_TB_SOURCES := -f rtl/common/abd_common.f \
  dv/unit/common/abd_ram_1rw_checker.sv \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/unit/common/abd_sort_network_checker.sv \
  dv/unit/common/tb_sort_driver.sv \
  dv/unit/common/tb_ram_1rw_driver.sv \
  dv/unit/common/tb_ram_1r1w_driver.sv \
  dv/unit/common/tb_common.sv

TESTS += test-common test-common-macros

test-common:
	$(call verilator_test,common,tb_common,$(COMMON_TB_SOURCES))

test-common-macros:
	$(call verilator_test,common-macros,tb_common,+define+ABD_RAM_MACROS -f $(MACROS_F) $(COMMON_TB_SOURCES))
