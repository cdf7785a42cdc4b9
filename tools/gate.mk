# Gate-level runs of the large build's synthesized netlist (make synth) in
# Poppy, with the ASAP7 cell models and the macro models, started from X.
# Outside CI.
GATE_NETLIST = $(SYNTH_DIR)/large/$(DESIGN_TOP).v
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(GATE_CELL_DIR)/*_RVT_*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SUITES  := $(sort $(patsubst dv/gate/%/suite.mk,%,$(wildcard dv/gate/*/suite.mk)))

.PHONY: gate

# The cell models' timing checks are left out (-nospecify), because the
# netlist runs without delays.
gate:
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	@rm -rf $(BUILD)/sim/gate-*/*/counts
	-+@$(MAKE) --no-print-directory -k -O $(addprefix gate-,$(GATE_SUITES))
	@$(PYTHON) dv/results.py total --dir $(BUILD)/sim $(addprefix gate-,$(GATE_SUITES))

gate-%:
	@test -f $(GATE_NETLIST) || { echo "gate: $(GATE_NETLIST) is missing, run make synth"; exit 1; }
	+@$(MAKE) --no-print-directory suite SUITE=$@ SUITE_DIR=dv/gate/$* MODE=sim POPPY_FLAGS=-nospecify
