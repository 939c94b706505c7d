SHELL := /bin/bash
.SHELLFLAGS := -e -o pipefail -c
.DEFAULT_GOAL := help

# TOOLS
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 5400

export PYTHONPATH := $(CURDIR)/dv/model$(if $(PYTHONPATH),:$(PYTHONPATH))

# When test is among the goals, lint and elab run beside the tests in the same JOBS slots
ifneq ($(filter test,$(MAKECMDGOALS)),)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
endif

# DESIGN
TOP ?= abd_ctp
TOP_F ?= rtl/abd_ctp.f
MACROS_F := rtl/common/macros/abd_macros.f
WAIVERS := rtl/lint_waivers.vlt
BUILD := build
INFRA := $(BUILD)/infra

# VERILATOR TESTBENCH BUILD
# A fragment in dv/unit/<name>/unit.mk, dv/tb/tb.mk or dv/model/model.mk registers its targets:
#
#   TESTS += test-<name>
#   test-<name>:
#   	$(call verilator_test,<name>,<tb top>,<sources and options>,<plusargs>)
#
# The testbench must print the line "PASS <tb top>" at the end of a clean run. The run fails on a
# non-zero exit, a %Error or %Fatal line, a line starting with FAIL, or a missing PASS line.
# verilator_build, sim_run and test_pass are the same steps for targets that need more than one
# build or run, or a step of their own in between. SEED can be set per target.
VERILATOR_TEST_FLAGS := --binary --timing --assert -Wall -O2 --x-initial unique --x-assign unique
VERILATOR_TEST_FLAGS += -j 2 $(WAIVERS)
# Functions and files are split small and compiled one by one, so gcc runs in parallel in little
# memory. Left whole, the chip's clocked logic comes out as functions of up to 18 MB.
VERILATOR_TEST_FLAGS += --output-split 20000 --output-split-cfuncs 5000 --output-groups 0
# Unit testbenches run for seconds, so they are compiled without optimization. A build can set its
# own level as a target variable (the whole-chip testbench does).
TEST_OPT = -O0
VERILATOR_OPT_FLAGS = -MAKEFLAGS "OPT_FAST=$(TEST_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(TEST_OPT)"
SIM_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Line and branch coverage and the checkers' cover points are collected in every test build. Each
# simulation writes its own data file and lists it in COVERAGE_RUNS for make coverage.
COVERAGE ?= 1
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_RUNS = $(COVERAGE_DIR)/runs.txt
# RTL files left out of coverage are the coverage_off lines of a Verilator control file, each group
# under the comment that gives its reason
COVERAGE_EXCLUSIONS := dv/tests/coverage_exclusions.vlt
ifeq ($(COVERAGE),1)
VERILATOR_TEST_FLAGS += --coverage-line --coverage-user $(COVERAGE_EXCLUSIONS)
endif

TESTS :=

# $(call verilator_build,NAME,TOP,SOURCES) builds $(BUILD)/NAME/obj/TOP
define verilator_build
	@mkdir -p $(BUILD)/$(1)
	@echo "BUILD $(1)"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(VERILATOR_OPT_FLAGS) --top-module $(2) \
	  --Mdir $(BUILD)/$(1)/obj -o $(2) $(3) > $(BUILD)/$(1)/build.log 2>&1 || \
	  { tail -n 30 $(BUILD)/$(1)/build.log; echo "FAIL $@: build of $(1), see $(BUILD)/$(1)/build.log"; exit 1; }
endef

# $(call sim_run,NAME,TOP,PLUSARGS,LOG) runs from the repository root into $(BUILD)/NAME/LOG.log
define sim_run
	@echo "RUN   $(1) $(3)"
	@log=$(BUILD)/$(1)/$(or $(4),run).log; \
	data=$(BUILD)/$(1)/$(or $(4),run).coverage.dat; \
	rm -f $$data; mkdir -p $(COVERAGE_DIR); echo "$@ $$data" >> $(COVERAGE_RUNS); \
	status=0; \
	timeout $(TEST_TIMEOUT) $(BUILD)/$(1)/obj/$(2) $(SIM_FLAGS) +verilator+coverage+file+$$data $(3) \
	  > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -qx 'PASS $(2)' $$log || grep -qE '^(%Error|%Fatal|FAIL)' $$log; then \
	  tail -n 30 $$log; echo "FAIL $@: exit status $$status, see $$log"; exit 1; \
	fi
endef

define test_pass
	@mkdir -p $(BUILD)/results
	@touch $(BUILD)/results/$@
	@echo "PASS  $@"
endef

define verilator_test
$(call verilator_build,$(1),$(2),$(3))
$(call sim_run,$(1),$(2),$(4))
$(call test_pass)
endef

-include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/gate/gate.mk

# TARGETS
.PHONY: help lint elab test coverage mutants clean $(TESTS)

help:
	@echo "make lint   Verilator -Wall and slang on $(TOP_F), with and without RAM macros"
	@echo "make test   every unit and top-level test, then a pass and fail count"
	@echo "make elab   Yosys elaboration, failing on latches, loops, undriven or multiply driven nets"
	@echo "make coverage  line, branch and cover point figures of the last make test, goal $(COVERAGE_GOAL)%"
	@echo "make mutants  run the listed deliberate test bugs of MUTANT_UNITS against their tests"
	@echo "make formal  the SymbiYosys proofs of dv/formal"
	@echo "make soak   the 2000-event occupancy cases and the readout soak runs, outside CI"
	@echo "make soak-readout  the readout soak runs alone, outside CI"
	@echo "make test-latency  measure L_MIN, outside CI"
	@echo "make throttle-duty  print the throttle duty table, outside CI"
	@echo "make synth [UNIT=<unit>]  synthesize and time the chip or one unit, outside CI (synth-timing times it again)"
	@echo "make syn-parts  the unit and glue netlists of make synth, each unit timed with its model, outside CI"
	@echo "make syn-top  time the top of make synth with the unit models, outside CI"
	@echo "make pnr [UNIT=<unit> [PART=<module>]]  lay out every unit, or one unit or part, at its layout size, outside CI"
	@echo "make pnr-report  the figures of every layout run in $(BUILD)/pnr"
	@echo "make pnr-tree UNIT=<unit>  the clock tree of a unit's layout and its leaf latencies, outside CI"
	@echo "make pnr-netlist UNIT=<unit> [PART=<module>]  only the flat synthesis of make pnr, for gate-reset GATE_PARAMS, outside CI"
	@echo "make gate-reset GATE_UNIT=<unit>  the unit's synthesized netlist from X through reset, outside CI"
	@echo "make gate-smoke [GATE_SMOKE_UNITS=<units>]  the smoke case on the synthesized netlists, outside CI"
	@echo "make gate-smoke-split [GATE_SMOKE_UNITS=<units>]  the same with each unit netlist built as a library, outside CI"
	@echo "make clean  remove $(BUILD)/"
	@echo "Tests: $(TESTS)"
	@echo "Variables: SEED=$(SEED) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON)"

$(TOP_F):
	@echo "$(TOP_F) does not exist, so the design cannot be checked"
	@exit 1

# The four lint runs are independent, so they share the job slots like the tests
LINT_RUNS := lint-verilator lint-verilator-macros lint-slang lint-slang-macros
.PHONY: $(LINT_RUNS)

lint: $(LINT_RUNS)
	@echo "lint: clean with and without RAM macros"

lint-verilator: $(TOP_F)
	@mkdir -p $(INFRA)
	@echo "LINT  verilator $(TOP)"
	@$(VERILATOR) --lint-only -Wall +1364-2005ext+v $(WAIVERS) -f $(TOP_F) --top-module $(TOP) \
	  > $(INFRA)/lint-verilator.log 2>&1 || { cat $(INFRA)/lint-verilator.log; exit 1; }

lint-verilator-macros: $(TOP_F)
	@mkdir -p $(INFRA)
	@echo "LINT  verilator $(TOP) with RAM macros"
	@$(VERILATOR) --lint-only -Wall +1364-2005ext+v +define+ABD_RAM_MACROS $(WAIVERS) \
	  -f $(TOP_F) -f $(MACROS_F) --top-module $(TOP) \
	  > $(INFRA)/lint-verilator-macros.log 2>&1 || { cat $(INFRA)/lint-verilator-macros.log; exit 1; }

lint-slang: $(TOP_F)
	@mkdir -p $(INFRA)
	@echo "LINT  slang $(TOP)"
	@$(SLANG) -q -Werror -f $(TOP_F) --top $(TOP) > $(INFRA)/lint-slang.log 2>&1 || \
	  { cat $(INFRA)/lint-slang.log; exit 1; }

lint-slang-macros: $(TOP_F)
	@mkdir -p $(INFRA)
	@echo "LINT  slang $(TOP) with RAM macros"
	@$(SLANG) -q -Werror -DABD_RAM_MACROS -f $(TOP_F) -f $(MACROS_F) --top $(TOP) \
	  > $(INFRA)/lint-slang-macros.log 2>&1 || { cat $(INFRA)/lint-slang-macros.log; exit 1; }

# The hst and sed selection loops unroll past the default limit of 4000 iterations
ELAB_SCRIPT := read_slang --unroll-limit 100000 -f $(TOP_F) --top $(TOP);
ELAB_SCRIPT += hierarchy -check -top $(TOP);
ELAB_SCRIPT += proc;
ELAB_SCRIPT += select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr;
ELAB_SCRIPT += flatten;
ELAB_SCRIPT += check -nolatches -assert;
ELAB_SCRIPT += scc -expect 0

elab: $(TOP_F)
	@mkdir -p $(INFRA)
	@echo "ELAB  yosys $(TOP)"
	@TMPDIR=/tmp $(YOSYS) -q -l $(INFRA)/elab.log -p '$(ELAB_SCRIPT)' > /dev/null 2>&1 || \
	  { grep -iE -A8 '^(warning|error)' $(INFRA)/elab.log | tail -n 60; \
	    echo "elab failed, see $(INFRA)/elab.log"; exit 1; }
	@echo "elab: no latch, loop, undriven or multiply driven net in $(TOP)"

# Deliberate test bugs from dv/mutants/mutants.tsv, each applied to a copy and run against its test
MUTANT_UNITS ?= lnk tfc unp rdo hst sed clu acc prp out twr bdt
# A mutant needs only its test's verdict, so its builds leave coverage out
mutants:
	@COVERAGE=0 $(PYTHON) scripts/mutants.py run --jobs $(JOBS) $(MUTANT_UNITS)

# Every test runs even when another fails, so the count is complete. A test named in
# dv/tests/known_failing.txt still runs; its failure is reported on its own line and, because
# it is listed in doc/known_issues.rst, does not fail the target.
KNOWN_FAILING := $(shell sed -e 's/\#.*//' dv/tests/known_failing.txt 2>/dev/null)

test:
	@rm -rf $(BUILD)/results $(COVERAGE_RUNS)
	@mkdir -p $(BUILD)/results
	@$(if $(TESTS),,echo "no test is registered"; exit 1)
	@$(MAKE) --no-print-directory -k $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS)) $(TESTS) || true
	@passed=0; failed=0; known=0; \
	for name in $(TESTS); do \
	  listed=0; for other in $(KNOWN_FAILING); do [ "$$other" = "$$name" ] && listed=1; done; \
	  if [ -e $(BUILD)/results/$$name ]; then \
	    passed=$$((passed + 1)); \
	    [ $$listed -eq 1 ] && echo "known failure now passes: $$name"; \
	  elif [ $$listed -eq 1 ]; then \
	    known=$$((known + 1)); echo "known failure, listed in doc/known_issues.rst: $$name"; \
	  else \
	    failed=$$((failed + 1)); echo "failed: $$name"; \
	  fi; \
	done; \
	echo "$$known known failures ran and failed"; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test-summary.txt; \
	[ $$failed -eq 0 ]

# COVERAGE
# The data files of the last make test are merged, cut to the files under rtl/ and summarized by
# lcov. Lines and branches must reach COVERAGE_GOAL percent, and every cover point of the checkers
# must be hit in some testbench that binds its checker. A figure that misses fails the target
# unless its name (coverage-lines, coverage-branches or coverage-cover-points) is in
# dv/tests/known_failing.txt.
#
# A branch is one arm of an if, case or conditional operator in an RTL file (a Verilator point of
# any kind but block), counted once per file, line, column, kind and parameter variant and hit when
# any run hits it. lcov's own branch figure is printed beside it for information only, because
# verilator_coverage keys every point by its instance path, so lcov counts an arm once per
# testbench that builds it and turns a plain statement into a branch once two testbenches build it.
VERILATOR_COVERAGE ?= verilator_coverage
LCOV ?= lcov
COVERAGE_GOAL ?= 90
COVERAGE_NO_SIMULATION := test-model
LCOV_FLAGS := --rc branch_coverage=1 --quiet

coverage:
	@test -s $(COVERAGE_RUNS) || { echo "FAIL coverage: no run is listed in $(COVERAGE_RUNS)"; exit 1; }
	@missing=0; \
	for name in $(filter-out $(COVERAGE_NO_SIMULATION),$(TESTS)); do \
	  grep -q "^$$name " $(COVERAGE_RUNS) || { echo "FAIL coverage: $$name ran no simulation"; missing=1; }; \
	done; \
	while read -r name data; do \
	  listed=0; for other in $(KNOWN_FAILING); do [ "$$other" = "$$name" ] && listed=1; done; \
	  if [ -s "$$data" ]; then continue; fi; \
	  if [ $$listed -eq 1 ]; then echo "known failure left no coverage data: $$name"; \
	  else echo "FAIL coverage: $$name left no $$data"; missing=1; fi; \
	done < $(COVERAGE_RUNS); \
	[ $$missing -eq 0 ]

# MERGE
# A known failure that left no data is left out of the merge
	@cd $(COVERAGE_DIR) && rm -f merged.dat all.info rtl.info summary.txt branches.txt missed_branches.txt
	@cut -d' ' -f2 $(COVERAGE_RUNS) | sort -u | while read -r data; do [ -s "$$data" ] && echo "$$data"; done \
	  > $(COVERAGE_DIR)/merged_runs.txt || true
	@echo "COVER merge of $$(wc -l < $(COVERAGE_DIR)/merged_runs.txt) runs"
	@$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/merged_runs.txt) \
	  > $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: merge"; exit 1; }
	@unparsed=$$(grep -cvE "^(# SystemC::Coverage-3|C '[^']*' [0-9]+)$$" $(COVERAGE_DIR)/merged.dat || true); \
	[ "$$unparsed" -eq 0 ] || { echo "FAIL coverage: $$unparsed unparsed lines in $(COVERAGE_DIR)/merged.dat"; exit 1; }
	@$(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/all.info $(COVERAGE_DIR)/merged.dat \
	  >> $(COVERAGE_DIR)/merge.log 2>&1 || { cat $(COVERAGE_DIR)/merge.log; echo "FAIL coverage: lcov export"; exit 1; }

# RTL FILES
	@awk '/^coverage_off/ && previous !~ /^(\/\/|coverage_off)/ { print "FAIL coverage: no reason above " $$0; bad = 1 } \
	  NF { previous = $$0 } END { exit bad }' $(COVERAGE_EXCLUSIONS)
	@$(LCOV) $(LCOV_FLAGS) --extract $(COVERAGE_DIR)/all.info 'rtl/*' -o $(COVERAGE_DIR)/rtl.info \
	  > $(COVERAGE_DIR)/lcov.log 2>&1 && \
	$(LCOV) --rc branch_coverage=1 --summary $(COVERAGE_DIR)/rtl.info > $(COVERAGE_DIR)/summary.txt 2>&1 || \
	  { cat $(COVERAGE_DIR)/lcov.log $(COVERAGE_DIR)/summary.txt; echo "FAIL coverage: lcov"; exit 1; }

# FIGURES
	@status=0; \
	check() { \
	  name=$$1; hit=$$2; total=$$3; goal=$$4; \
	  [ "$$total" -gt 0 ] || { echo "FAIL coverage: $$name has no points"; exit 1; }; \
	  listed=0; for other in $(KNOWN_FAILING); do [ "$$other" = "$$name" ] && listed=1; done; \
	  if [ $$((hit * 100)) -ge $$((goal * total)) ]; then \
	    if [ $$listed -eq 1 ]; then echo "known failure now passes: $$name"; fi; \
	  elif [ $$listed -eq 1 ]; then \
	    echo "known failure, listed in doc/known_issues.rst: $$name"; \
	  else \
	    echo "FAIL coverage: $$name below $$goal%"; status=1; \
	  fi; \
	}; \
	figures() { \
	  awk -v kind="$$1" -v hit=$$2 -v total=$$3 'BEGIN { printf "%-34s %6.2f%% (%d of %d)\n", kind, 100 * hit / total, hit, total }'; \
	}; \
	for kind in lines branches; do \
	  figure=$$(sed -nE "s/^ *$$kind\.+: [0-9.]+% \(([0-9]+) of ([0-9]+) $$kind\)$$/\1 \2/p" $(COVERAGE_DIR)/summary.txt); \
	  [ -n "$$figure" ] || { cat $(COVERAGE_DIR)/summary.txt; echo "FAIL coverage: no $$kind figure"; exit 1; }; \
	  set -- $$figure; \
	  if [ $$kind = lines ]; then \
	    figures lines $$1 $$2; check coverage-lines $$1 $$2 $(COVERAGE_GOAL); \
	  else \
	    figures "lcov branches, once per instance" $$1 $$2; \
	  fi; \
	done; \
	awk -F"'" '/^C / { \
	    n = split($$2, parts, "\001"); delete field; \
	    for (i = 1; i <= n; i++) { split(parts[i], pair, "\002"); field[pair[1]] = pair[2] } \
	    if (field["f"] !~ /^rtl\// || field["o"] == "block" || (field["t"] != "line" && field["t"] != "branch")) next; \
	    arm = field["f"] ":" field["l"] " " field["o"] " column " field["n"] " " field["page"]; hits[arm] += $$3 } \
	  END { for (arm in hits) { total++; if (hits[arm] == 0) { missed++; print arm > "$(COVERAGE_DIR)/missed_branches.txt" } } \
	    close("$(COVERAGE_DIR)/missed_branches.txt"); print total - missed, total > "$(COVERAGE_DIR)/branches.txt" }' \
	  $(COVERAGE_DIR)/merged.dat; \
	set -- $$(cat $(COVERAGE_DIR)/branches.txt); \
	figures branches $$1 $$2; \
	[ $$1 -eq $$2 ] || echo "  branches not hit are listed in $(COVERAGE_DIR)/missed_branches.txt"; \
	check coverage-branches $$1 $$2 $(COVERAGE_GOAL); \
	awk -F"'" '/^C / && index($$2, "\001t\002user\001") { \
	    n = split($$2, parts, "\001"); delete field; \
	    for (i = 1; i <= n; i++) { split(parts[i], pair, "\002"); field[pair[1]] = pair[2] } \
	    point = field["f"] ":" field["l"] " " field["o"]; hits[point] += $$3 } \
	  END { for (point in hits) { total++; if (hits[point] == 0) { missed++; print "  not hit: " point } } \
	    printf "cover points %d of %d hit\n", total - missed, total; print total - missed, total > "$(COVERAGE_DIR)/cover_points.txt" }' \
	  $(COVERAGE_DIR)/merged.dat; \
	check coverage-cover-points $$(cat $(COVERAGE_DIR)/cover_points.txt) 100; \
	exit $$status

clean:
	rm -rf $(BUILD)
