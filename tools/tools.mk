SIMULATORS ?= verilator poppy

# ELABORATION
.PHONY: elab
elab:
	$(PYTHON) tools/elab.py --top $(TOP) --filelist $(FILELIST) --clock-gate $(CLOCK_GATE) --build $(BUILD)/elab

# SYNTHESIS
.PHONY: synth
synth:
	bash tools/synth.sh $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth

# PLACE AND ROUTE
.PHONY: pnr
pnr:
	@echo "pnr: not run yet, there is no layout config for the router" >&2
	@exit 1
