ACC_SOURCES := +incdir+rtl -f rtl/common/abd_common.f -f rtl/acc/abd_acc.f \
  dv/unit/common/abd_ram_1r1w_checker.sv dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_acc_checker.sv dv/unit/acc/tb_acc.sv

TESTS += test-acc

test-acc:
	@mkdir -p $(BUILD)/acc
	@$(PYTHON) dv/unit/acc/gen_acc.py --out $(BUILD)/acc --seed $(SEED) > $(BUILD)/acc/stimulus.log
	$(call verilator_test,acc,tb_acc,$(ACC_SOURCES),+folder=$(BUILD)/acc)
