RDO_READOUT_SOURCES := -f rtl/rdo/abd_rdo_readout.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_rdo_readout_checker.sv \
  dv/unit/rdo_readout/tb_rdo_readout.sv

TESTS += test-rdo-readout

test-rdo-readout:
	@mkdir -p $(BUILD)/rdo_readout
	@$(PYTHON) dv/unit/rdo_readout/gen_readout.py --out $(BUILD)/rdo_readout --seed $(SEED) \
	  > $(BUILD)/rdo_readout/gen.log
	$(call verilator_test,rdo_readout,tb_rdo_readout,$(RDO_READOUT_SOURCES),+cases=$(BUILD)/rdo_readout)
