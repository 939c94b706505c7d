# FORMAL
# make formal  SymbiYosys proofs, each task a pass only on a finished proof or reached covers
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS := derand:prove derand:cover
FORMAL_JOBS += handshake:prove handshake:cover

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	@for job in $(FORMAL_JOBS); do \
	  name=$${job%%:*}; task=$${job##*:}; log=$(CURDIR)/$(BUILD)/formal/$$name-$$task.log; \
	  echo "FORMAL $$name $$task, log in $$log"; \
	  status=0; \
	  ( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f \
	    --prefix $(CURDIR)/$(BUILD)/formal/$$name $$name.sby $$task ) > $$log 2>&1 || status=$$?; \
	  if [ $$status -ne 0 ] || ! grep -q 'DONE (PASS' $$log; then \
	    grep -E 'summary|ERROR|failed' $$log | tail -n 10; \
	    echo "FAIL formal: $$name $$task, exit status $$status"; exit 1; \
	  fi; \
	  grep -E 'summary: (successful|engine_0 .* returned)' $$log | sed 's/^.*summary: /  /'; \
	done
	@echo "formal: every proof and cover passed"
