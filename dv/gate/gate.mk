# GATE-LEVEL RESET CHECK
# make gate-reset GATE_UNIT=tfc [GATE_NETLIST=<netlist of make synth UNIT=tfc>]
# The unit netlist runs in Icarus with the ASAP7 cell models from an unknown state, and every control
# output must be 0 or 1 on each cycle after reset. Outside CI.
IVERILOG ?= iverilog
VVP ?= vvp
GATE_UNIT ?= tfc
GATE_NETLIST ?= $(BUILD)/syn/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/1_2_yosys.v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v
GATE_MACROS := $(wildcard rtl/common/macros/*.v)
GATE_WORK := $(BUILD)/gate/$(GATE_UNIT)

.PHONY: gate-reset

gate-reset:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate-reset: FLOW_HOME is not set"; exit 1; }
	@test -s "$(GATE_NETLIST)" || { echo "FAIL gate-reset: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -e dv/gate/tb_gate_$(GATE_UNIT).v || { echo "FAIL gate-reset: no bench for $(GATE_UNIT)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@echo "BUILD gate $(GATE_UNIT) from $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -o $(GATE_WORK)/sim -s tb_gate_$(GATE_UNIT) -I rtl \
	  dv/gate/tb_gate_watch.v dv/gate/tb_gate_$(GATE_UNIT).v $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_WORK)/build.log 2>&1 || { tail -n 20 $(GATE_WORK)/build.log; echo "FAIL gate-reset: build"; exit 1; }; \
	echo "RUN   gate $(GATE_UNIT), built in $$(( $$(date +%s) - start )) s"; \
	start=$$(date +%s); status=0; \
	$(VVP) -n $(GATE_WORK)/sim > $(GATE_WORK)/run.log 2>&1 || status=$$?; \
	echo "run took $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ] || ! grep -qx 'PASS tb_gate_$(GATE_UNIT)' $(GATE_WORK)/run.log || \
	   grep -q '^FAIL' $(GATE_WORK)/run.log; then \
	  tail -n 20 $(GATE_WORK)/run.log; echo "FAIL gate-reset $(GATE_UNIT): see $(GATE_WORK)/run.log"; exit 1; \
	fi; \
	echo "PASS  gate-reset $(GATE_UNIT)"
