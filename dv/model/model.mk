# THROTTLE DUTY
# Poisson L1As at 750 kHz from a sender that obeys throttle. The whole-chip cases cover every
# period and occupancy class plus one loaded case under heavy backpressure, and the soak runs of
# rdo alone send 2,000 L1As each at full occupancy. Every run fails on any packet word or
# throttle sample that disagrees with the model, and the table is read back from its check log.
DUTY_PERIODS := 6 12 24
DUTY_CLASSES := empty mixed full
DUTY_CASES := $(foreach p,$(DUTY_PERIODS),$(foreach class,$(DUTY_CLASSES),rdo_duty_p$(p)_$(class)))
DUTY_LOGS := $(foreach case,$(DUTY_CASES) rdo_loaded_p6,chip:$(TB_CASES)/$(case)/readout.log) \
  $(foreach case,$(SOAK_CASES),rdo:$(SOAK_BUILD)/$(case)/readout.log)

.PHONY: throttle-duty
throttle-duty: $(addprefix test-top-,$(DUTY_CASES) rdo_loaded_p6) $(addprefix soak-,$(SOAK_CASES))
	@mkdir -p $(BUILD)/model
	@printf "%-5s %-24s %6s %5s %6s %9s %7s %8s %6s\n" bench case L1As full short crossings high \
	  fraction rises | tee $(BUILD)/model/throttle-duty.txt
	@for item in $(DUTY_LOGS); do \
	  bench=$${item%%:*}; log=$${item#*:}; name=$$(basename $$(dirname $$log)); \
	  grep -qx 'PASS readout' $$log || { echo "FAIL $@: no passing readout check in $$log"; exit 1; }; \
	  awk -v bench=$$bench -v name=$$name \
	    '/^records/ { full = $$3; short = $$5 } /^l1as/ { l1as = $$2 } \
	     /^throttle high/ { high = $$4; crossings = $$6; fraction = $$8 } /^throttle rises/ { rises = $$3 } \
	     END { if (l1as == "" || rises == "") { print "FAIL throttle-duty: " name " log incomplete"; exit 1 } \
	       gsub(/[()]/, "", fraction); \
	       printf "%-5s %-24s %6s %5s %6s %9s %7s %8s %6s\n", bench, name, l1as, full, short, crossings, high, fraction, rises }' \
	    $$log | tee -a $(BUILD)/model/throttle-duty.txt; \
	done
