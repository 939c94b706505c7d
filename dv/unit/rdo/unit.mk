RDO_TB_SOURCES := -Irtl -f rtl/rdo/abd_rdo.f \
  dv/unit/common/abd_ram_1rw_checker.sv \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_rdo_checker.sv \
  dv/checkers/abd_rdo_readout_checker.sv \
  dv/unit/rdo/tb_rdo.sv

TESTS += test-rdo

test-rdo:
	$(call verilator_test,unp_rdo/rdo,tb_rdo,$(RDO_TB_SOURCES))

RDO_ACCEPT_SOURCES := $(RDO_TB_SOURCES:dv/unit/rdo/tb_rdo.sv=dv/unit/rdo/tb_rdo_accept.sv)

TESTS += test-rdo-accept

test-rdo-accept:
	@mkdir -p $(BUILD)/rdo_accept
	@$(PYTHON) dv/unit/rdo/accept_cases.py --out $(BUILD)/rdo_accept --seed $(SEED) \
	  > $(BUILD)/rdo_accept/cases.log
	$(call verilator_test,rdo_accept,tb_rdo_accept,$(RDO_ACCEPT_SOURCES),+folder=$(BUILD)/rdo_accept)
