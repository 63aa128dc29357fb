SIMULATORS ?= verilator poppy

# The random regression runs on Poppy alone, which ran it about 1.5 times
# faster than the -O1 Verilator model built once for all top-level tests.
# Poppy counts no coverage, so line coverage comes from the other Verilator runs.
RANDOM_SIMULATORS ?= poppy

# ELABORATION
.PHONY: elab
elab:
	$(PYTHON) tools/elab.py --top $(TOP) --filelist $(FILELIST) --clock-gate $(CLOCK_GATE) --build $(BUILD)/elab

# SYNTHESIS
.PHONY: synth
synth:
	bash tools/synth.sh $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth

# PLACE AND ROUTE, THEN EQUIVALENCE OF EACH ROUTED UNIT
# Every line of the unit list is laid out, and the target fails if any unit
# fails its checks. PNR_UNITS picks a few of them by name.
PNR_LIST  = syn/layout/units.txt
PNR_UNITS ?=

.PHONY: pnr
pnr:
	bash tools/pnr_all.sh $(PNR_LIST) $(BUILD)/pnr $(PNR_UNITS)
