TB_DUT ?= -f rtl/abd_ctp.f
# A SEED other than 1 draws the cases' events, skews, Poisson L1As and readout backpressure afresh
# (top_case.py --seed), so its cases and logs are kept apart from those of SEED 1
TB_SEED_SUFFIX := $(if $(filter-out 1,$(SEED)),_seed$(SEED))
TB_CASES := $(BUILD)/tb/cases$(TB_SEED_SUFFIX)
TB_SOURCES := +incdir+rtl --timescale 1ps/1ps $(TB_DUT) \
  $(wildcard dv/checkers/*.sv) \
  dv/unit/common/abd_ram_1rw_checker.sv \
  dv/unit/common/abd_ram_1r1w_checker.sv \
  dv/unit/common/abd_ram_driver_reset.sv \
  dv/unit/common/abd_sort_network_checker.sv \
  dv/tb/tb_ctp_pkg.sv \
  dv/tb/tb_ctp_reader.sv \
  dv/tb/tb_lane_bfm.sv \
  dv/tb/tb_fc_bfm.sv \
  dv/tb/tb_apb_master.sv \
  dv/tb/tb_out_monitor.sv \
  dv/tb/tb_rdo_sink.sv \
  dv/tb/tb_ctp_scoreboard.sv \
  dv/tb/tb_ctp.sv

# The top-level tests go ahead of the unit tests, longest model run first, so that the shared build
# and the long cases start at once.
TOP_CASES := occupancy_p12 occupancy_p24 occupancy_p6 mode_change resets showers_p6 \
  back_to_back_p6 back_to_back_p12 latency_p6 latency_p12 lane_errors lane_slip clustering \
  l1a_resync
TOP_CASES += rdo_orbit_wrap rdo_burst rdo_node_events_p6 rdo_full_copy_p24 rdo_commit_lower \
  rdo_ignore_throttle rdo_resync rdo_resets rdo_commit_inflight \
  $(foreach p,6 12 24,$(foreach class,empty mixed full,rdo_duty_p$(p)_$(class))) \
  trees_random trees_saturate trees_commit towers_full_p24 towers_p6
TOP_CASES += rdo_loaded_p6 rdo_depth0 rdo_depth15 rdo_l1a_latency1000
TOP_CASES += lane_mask out_threshold zero_energy rdo_reset_busy smoke
TOP_CASES += late_release_p6 late_backlog_p6
TOP_CASES += apb_pclk_equal apb_pclk_div32
TOP_CASES += time_occupancy_p12 time_occupancy_p24 time_occupancy_p6 time_mode_change \
  time_lane_faults time_lane_mask time_resets time_short_section time_mode_change_full
TOP_CASES += split_occupancy_p12 split_occupancy_p24 split_occupancy_p6 \
  split_time_occupancy_p12 split_time_occupancy_p24 split_time_occupancy_p6 split_showers \
  split_caps split_mode_change split_lane_faults split_resets
TOP_CASES += lane_lost_15 lane_lost_16 lane_lost_two
TOP_CASES += deadline_q_cap_p8 empty_after_full_p6 wait_discard_p7
TOP_LATENCY_CASES := latency_p6 latency_p12 time_latency_p6 time_latency_p12
TOP_LATENCY_CASES += split_latency_p6 split_latency_p12 split_time_latency_p6 split_time_latency_p12
TOP_LATENCY_CASES += latency_worst_p6 latency_worst_p8 latency_worst_p12 deadline_q_cap_p8 late_backlog_p6

# The occupancy cases, with time mode and split mode clear and set, hold 2,000 events each and run
# whole as soaks outside CI (make soak). make test runs them over their first 3,100 crossings,
# which is three orbits of 1,024 crossings at every P.
OCCUPANCY_SOAKS := occupancy_p6 occupancy_p12 occupancy_p24
OCCUPANCY_SOAKS += time_occupancy_p6 time_occupancy_p12 time_occupancy_p24
OCCUPANCY_SOAKS += split_occupancy_p6 split_occupancy_p12 split_occupancy_p24
OCCUPANCY_SOAKS += split_time_occupancy_p6 split_time_occupancy_p12 split_time_occupancy_p24
SHORT_CROSSINGS := 3100

# Directed lane-fault tests, each a +test selection of tb_ctp on the case top_directed
TOP_DIRECTED := skew crc header slip drop silent late_bc0 lost_mid misaligned_last1 \
  misaligned_last2 misaligned_last3 misaligned_before_bc0 misaligned_before_bc0_last4
TESTS := $(addprefix test-top-,$(TOP_CASES)) $(addprefix test-top-directed-,$(TOP_DIRECTED)) \
  $(TESTS)

# A whole-chip run goes on past failed assertions, up to 1,000 errors, so that it still prints
# its summary and writes its coverage data. A run that stops at its first error leaves none,
# and a known failure would then be missing from make coverage.
TB_ERROR_LIMIT := +verilator+error+limit+1000

# The readout is checked by the model after the run, because L1As follow throttle
define readout_check
	@log=$(1)/readout.log; status=0; \
	$(PYTHON) -m abd_model.readout_check $(1) $(2) > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || grep -q '^FAIL' $$log || ! grep -qx 'PASS readout' $$log; then \
	  tail -n 30 $$log; echo "FAIL $@: readout check exit status $$status, see $$log"; exit 1; \
	fi
endef

# Every top-level case waits for this one build, so it takes all the job slots for gcc. It is
# compiled at -O1 because the 2000-event cases run for many minutes.
TB_BUILD_JOBS ?= $(JOBS)
TB_OPT ?= -O1
$(BUILD)/tb/obj/tb_ctp: TEST_OPT = $(TB_OPT)

$(BUILD)/tb/obj/tb_ctp: $(filter %.sv,$(TB_SOURCES)) $(wildcard rtl/*.vh rtl/*/*.v rtl/*/*.vh)
	$(call verilator_build,tb,tb_ctp,--build-jobs $(TB_BUILD_JOBS) $(TB_SOURCES))

$(TB_CASES)/%/case.txt: dv/tests/cases/top_%.json dv/tb/top_case.py $(wildcard dv/model/abd_model/*.py)
	@echo "MODEL $*"
	@mkdir -p $(TB_CASES)
	@TOP_CROSSINGS=$(if $(filter $*,$(OCCUPANCY_SOAKS)),$(SHORT_CROSSINGS)) \
	  $(PYTHON) dv/tb/top_case.py --seed $(SEED) $< $(@D) > $(@D).log 2>&1 || { cat $(@D).log; exit 1; }

$(addprefix test-top-,$(TOP_CASES)): test-top-%: $(BUILD)/tb/obj/tb_ctp $(TB_CASES)/%/case.txt
	$(call sim_run,tb,tb_ctp,$(TB_ERROR_LIMIT) +case=$(TB_CASES)/$*,$*$(TB_SEED_SUFFIX))
	$(call readout_check,$(TB_CASES)/$*)
	$(call test_pass)

# SOAKS
.PHONY: soak $(addprefix soak-,$(OCCUPANCY_SOAKS))
soak: $(addprefix soak-,$(OCCUPANCY_SOAKS)) soak-readout

$(TB_CASES)/soak_%/case.txt: dv/tests/cases/top_%.json dv/tb/top_case.py $(wildcard dv/model/abd_model/*.py)
	@echo "MODEL soak $*"
	@mkdir -p $(TB_CASES)
	@$(PYTHON) dv/tb/top_case.py --seed $(SEED) $< $(@D) > $(@D).log 2>&1 || { cat $(@D).log; exit 1; }

$(addprefix soak-,$(OCCUPANCY_SOAKS)): soak-%: $(BUILD)/tb/obj/tb_ctp $(TB_CASES)/soak_%/case.txt
	$(call sim_run,tb,tb_ctp,$(TB_ERROR_LIMIT) +case=$(TB_CASES)/soak_$*,soak_$*$(TB_SEED_SUFFIX))
	$(call readout_check,$(TB_CASES)/soak_$*)
	$(call test_pass)

# A plan run lists the test's skews and faults, so the model sees what the testbench will apply.
# $(call plan_case,KIND,CASE) writes the plan and the model case of test-top-KIND-$* on CASE, and
# $(call plan_test,KIND) runs that test.
define plan_case
	@echo "MODEL $(1) $*"
	@mkdir -p $(@D)
	@mkdir -p $(COVERAGE_DIR)
	@echo "test-top-$(1)-$* $(@D)/plan.coverage.dat" >> $(COVERAGE_RUNS)
	@$(BUILD)/tb/obj/tb_ctp $(SIM_FLAGS) +verilator+coverage+file+$(@D)/plan.coverage.dat +test=$* \
	  +plan=$(@D)/plan.txt > $(@D)/plan.log 2>&1 || { cat $(@D)/plan.log; exit 1; }
	@$(PYTHON) dv/tb/top_case.py --seed $(SEED) --plan $(@D)/plan.txt $(2) $(@D) > $(@D).log 2>&1 || \
	  { cat $(@D).log; exit 1; }
endef

define plan_test
$(call sim_run,tb,tb_ctp,$(TB_ERROR_LIMIT) +case=$(TB_CASES)/$(1)_$* +test=$*,$(1)_$*$(TB_SEED_SUFFIX))
$(call readout_check,$(TB_CASES)/$(1)_$*,--plan $(TB_CASES)/$(1)_$*/plan.txt)
$(call test_pass)
endef

$(TB_CASES)/directed_%/case.txt: $(BUILD)/tb/obj/tb_ctp dv/tests/cases/top_directed.json \
  dv/tb/top_case.py $(wildcard dv/model/abd_model/*.py)
	$(call plan_case,directed,dv/tests/cases/top_directed.json)

$(addprefix test-top-directed-,$(TOP_DIRECTED)): test-top-directed-%: $(BUILD)/tb/obj/tb_ctp \
  $(TB_CASES)/directed_%/case.txt
	$(call plan_test,directed)

# The smallest passing L is found by bisection between 1 and 126, assuming that a larger L never
# fails where a smaller one passes; both L_MIN and L_MIN - 1 are run, so the edge itself is measured.
# A case that fails at L = 126 is reported and left out of L_MIN, and the target fails at the end.
.PHONY: test-latency
test-latency: $(BUILD)/tb/obj/tb_ctp
	@mkdir -p $(TB_CASES)/latency
	@run_case() { \
	  folder=$(TB_CASES)/latency/$$1-$$2; \
	  TOP_LATENCY=$$2 $(PYTHON) dv/tb/top_case.py --seed $(SEED) dv/tests/cases/top_$$1.json $$folder \
	    > $$folder.log 2>&1 || return 1; \
	  $(BUILD)/tb/obj/tb_ctp $(SIM_FLAGS) $(TB_ERROR_LIMIT) +verilator+coverage+file+$$folder/coverage.dat \
	    +case=$$folder \
	    > $$folder/run.log 2>&1 || true; \
	  grep -qx 'PASS tb_ctp' $$folder/run.log && ! grep -qE '^(%Error|%Fatal|FAIL)' $$folder/run.log; \
	}; \
	smallest=0; failed=0; \
	for name in $(TOP_LATENCY_CASES); do \
	  if ! run_case $$name 126; then \
	    echo "FAIL test-latency: $$name fails at L = 126, see $(TB_CASES)/latency/$$name-126/run.log"; \
	    failed=1; continue; \
	  fi; \
	  low=0; high=126; \
	  while [ $$((high - low)) -gt 1 ]; do \
	    middle=$$(((low + high) / 2)); \
	    if run_case $$name $$middle; then high=$$middle; else low=$$middle; fi; \
	  done; \
	  echo "$$name: smallest passing L $$high, first failure at L = $$low in $(TB_CASES)/latency/$$name-$$low/run.log"; \
	  if [ $$high -gt $$smallest ]; then smallest=$$high; fi; \
	done; \
	echo "L_MIN measured $$smallest over the cases that pass at L = 126"; \
	[ $$failed -eq 0 ]

# Directed lane tests on the case top_directed_gapless, whose orbit is a whole number of slots, so
# that the BC0 slot follows the last slot of an orbit without a tail gap. A name gives the words
# that the lane runs ahead, its skew and the word of its vote, then the fault of the BC0 header.
# The vote_* tests put the lane's own empty read and the BC0 header's arrival, in the order named,
# between the judged read and the vote. alone_second_bc0, vote_header_before_judged and
# vote_between_two_bc0 are the realignment corners named after their stimulus in tb_ctp.sv.
TOP_GAPLESS := lead1_skew3_vote49 lead2_skew4_vote49 lead2_skew4_vote50 lead3_skew5_vote49 \
  lead0_skew3_vote51_badtag lead1_skew3_vote50_badtag lead2_skew4_vote50_badtag \
  lead1_skew3_vote50_badlength $(addprefix vote_bc0_then_missing_skew,2 3 4 5) \
  vote_missing_then_bc0 vote_late_then_bc0 alone_second_bc0 vote_header_before_judged \
  vote_between_two_bc0
TESTS := $(addprefix test-top-gapless-,$(TOP_GAPLESS)) $(TESTS)

$(TB_CASES)/gapless_%/case.txt: $(BUILD)/tb/obj/tb_ctp dv/tests/cases/top_directed_gapless.json \
  dv/tb/top_case.py $(wildcard dv/model/abd_model/*.py)
	$(call plan_case,gapless,dv/tests/cases/top_directed_gapless.json)

$(addprefix test-top-gapless-,$(TOP_GAPLESS)): test-top-gapless-%: $(BUILD)/tb/obj/tb_ctp \
  $(TB_CASES)/gapless_%/case.txt
	$(call plan_test,gapless)
