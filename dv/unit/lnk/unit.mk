LNK_TB_SOURCES := +incdir+rtl -f rtl/lnk/abd_lnk.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/checkers/abd_lnk_checker.sv \
  dv/unit/lnk/tb_lnk.sv

TESTS += test-lnk test-lnk-second-bc0 test-lnk-two-bc0-pulse

test-lnk:
	@mkdir -p $(BUILD)/frontend/lnk
	@$(PYTHON) dv/unit/lnk/gen_lnk.py --out $(BUILD)/frontend/lnk --seed $(SEED) \
	  > $(BUILD)/frontend/lnk/gen.log
	$(call verilator_test,frontend/lnk,tb_lnk,$(LNK_TB_SOURCES),+cases=$(BUILD)/frontend/lnk)

# The same lanes with one more lane lost alone near a second BC0 header
test-lnk-second-bc0:
	@mkdir -p $(BUILD)/frontend/lnk_second_bc0
	@$(PYTHON) dv/unit/lnk/gen_lnk.py --out $(BUILD)/frontend/lnk_second_bc0 --seed $(SEED) \
	  --second-bc0 > $(BUILD)/frontend/lnk_second_bc0/gen.log
	$(call verilator_test,frontend/lnk_second_bc0,tb_lnk,$(LNK_TB_SOURCES),+cases=$(BUILD)/frontend/lnk_second_bc0)

# The same lanes with two BC0 headers held by lanes lost alone and a pulse that picks one
test-lnk-two-bc0-pulse:
	@mkdir -p $(BUILD)/frontend/lnk_two_bc0_pulse
	@$(PYTHON) dv/unit/lnk/gen_lnk.py --out $(BUILD)/frontend/lnk_two_bc0_pulse --seed $(SEED) \
	  --two-bc0-pulse > $(BUILD)/frontend/lnk_two_bc0_pulse/gen.log
	$(call verilator_test,frontend/lnk_two_bc0_pulse,tb_lnk,$(LNK_TB_SOURCES),+cases=$(BUILD)/frontend/lnk_two_bc0_pulse)
