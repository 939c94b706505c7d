# FORMAL
# make formal  SymbiYosys proofs, each task a pass only on a finished proof or reached covers
FORMAL_TIMEOUT ?= 1200
# Tasks run side by side, each sby task on one core
FORMAL_PARALLEL ?= 6
FORMAL_JOBS := handshake:prove handshake:div4 handshake:div32 handshake:cover
FORMAL_JOBS += throttle:depth0 throttle:depth1 throttle:depth3 throttle:depth15 throttle:decision
FORMAL_JOBS += throttle:cover
FORMAL_JOBS += records:bmc records:cover derand:prove derand:cover ring:prove ring:cover
FORMAL_TASKS := $(addprefix formal-,$(subst :,-,$(FORMAL_JOBS)))

.PHONY: formal formal-tasks $(FORMAL_TASKS)

formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_PARALLEL) formal-tasks
	@echo "formal: every proof and cover passed"

formal-tasks: $(FORMAL_TASKS)

$(FORMAL_TASKS): formal-%:
	@mkdir -p $(BUILD)/formal
	@name=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	log=$(CURDIR)/$(BUILD)/formal/$$name-$$task.log; \
	echo "FORMAL $$name $$task, log in $$log"; \
	status=0; \
	( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f \
	  --prefix $(CURDIR)/$(BUILD)/formal/$$name-$$task $$name.sby $$task ) > $$log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS' $$log; then \
	  grep -E 'summary|ERROR|failed' $$log | tail -n 10; \
	  echo "FAIL formal: $$name $$task, exit status $$status"; exit 1; \
	fi; \
	grep -E 'summary: (successful|engine_0 .* returned)' $$log | sed "s/^.*summary: /  $$name $$task: /"
