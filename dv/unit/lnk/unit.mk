LNK_TB_SOURCES := +incdir+rtl -f rtl/lnk/abd_lnk.f \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/checkers/abd_lnk_checker.sv \
  dv/unit/lnk/tb_lnk.sv

TESTS += test-lnk test-lnk-second-bc0 test-lnk-two-bc0-pulse test-lnk-two-bc0-window \
  test-lnk-word0-pulse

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

# $(call lnk_watch_run,NAME,GENERATOR FLAGS,LANE,INDEX[,ORBIT]) runs the case on NAME's build with
# the lane's LANE_STAT word INDEX read on every cycle around the BC0 slot of ORBIT (10 if not given)
lnk_watch = watch_$(3)_$(4)$(if $(5),_$(5))
define lnk_watch_run
	@mkdir -p $(BUILD)/$(1)/$(lnk_watch)
	@$(PYTHON) dv/unit/lnk/gen_lnk.py --out $(BUILD)/$(1)/$(lnk_watch) --seed $(SEED) $(2) \
	  --watch $(3):$(4)$(if $(5),:$(5)) > $(BUILD)/$(1)/$(lnk_watch)/gen.log
$(call sim_run,$(1),tb_lnk,+cases=$(BUILD)/$(1)/$(lnk_watch),$(lnk_watch))
endef

# The losses (4) and status (6) of lanes 3, 1 and 5 of test-lnk-two-bc0-pulse on every cycle
# around the BC0 slot of orbit 10, then the status of a plain realignment (lane 3 at orbit 7) and
# of lanes leaving and joining the mask (lanes 14 and 15 at orbit 2)
test-lnk-two-bc0-window:
	$(call verilator_build,frontend/lnk_two_bc0_window,tb_lnk,$(LNK_TB_SOURCES))
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,3,4)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,3,6)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,1,4)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,1,6)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,5,4)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,5,6)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,3,6,7)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,14,6,2)
	$(call lnk_watch_run,frontend/lnk_two_bc0_window,--two-bc0-pulse,15,6,2)
	$(call test_pass)

# The same lanes with two BC0 headers held by lanes lost alone and a pulse on the BC0 word 0 read,
# then their losses and status on every cycle around it
test-lnk-word0-pulse:
	@mkdir -p $(BUILD)/frontend/lnk_word0_pulse
	@$(PYTHON) dv/unit/lnk/gen_lnk.py --out $(BUILD)/frontend/lnk_word0_pulse --seed $(SEED) \
	  --word0-pulse > $(BUILD)/frontend/lnk_word0_pulse/gen.log
	$(call verilator_build,frontend/lnk_word0_pulse,tb_lnk,$(LNK_TB_SOURCES))
	$(call sim_run,frontend/lnk_word0_pulse,tb_lnk,+cases=$(BUILD)/frontend/lnk_word0_pulse)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,3,4)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,3,6)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,5,4)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,5,6)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,7,4)
	$(call lnk_watch_run,frontend/lnk_word0_pulse,--word0-pulse,7,6)
	$(call test_pass)
