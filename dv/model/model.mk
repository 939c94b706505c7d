# THROTTLE DUTY
# Poisson L1As at 750 kHz from a sender that obeys throttle, one case per period and occupancy
# class. Each case runs as a top-level test, whose readout check fails on any packet word or
# throttle sample that disagrees with the model; the table is read back from its log.
DUTY_PERIODS := 6 12 24
DUTY_CLASSES := empty mixed full
DUTY_CASES := $(foreach p,$(DUTY_PERIODS),$(foreach class,$(DUTY_CLASSES),rdo_duty_p$(p)_$(class)))

.PHONY: throttle-duty
throttle-duty: $(addprefix test-top-,$(DUTY_CASES))
	@mkdir -p $(BUILD)/model
	@printf "%-4s %-6s %6s %6s %10s  %s\n" P class full short crossings "throttle high" \
	  | tee $(BUILD)/model/throttle-duty.txt
	@for p in $(DUTY_PERIODS); do for class in $(DUTY_CLASSES); do \
	  log=$(TB_CASES)/rdo_duty_p$${p}_$${class}/readout.log; \
	  grep -qx 'PASS readout' $$log || { echo "FAIL $@: no passing readout check in $$log"; exit 1; }; \
	  awk -v p=$$p -v class=$$class \
	    '/^records/ { full = $$3; short = $$5 } \
	     /^throttle high/ { printf "%-4s %-6s %6s %6s %10s  %s\n", p, class, full, short, $$6, $$7 }' \
	    $$log | tee -a $(BUILD)/model/throttle-duty.txt; \
	done; done
