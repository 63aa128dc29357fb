SIMULATORS ?= verilator poppy

# The random regression runs on Poppy alone, which ran it about 1.5 times
# faster than the -O1 Verilator model built once for all top-level tests.
# Poppy counts no coverage, so line coverage comes from the other Verilator runs.
RANDOM_SIMULATORS ?= poppy

# The mutant rows run on Poppy, which gave every row the same result as
# Verilator on the release RTL without a model build per row
MUTANT_SIM ?= poppy

# ELABORATION
.PHONY: elab
elab:
	$(PYTHON) tools/elab.py --top $(TOP) --filelist $(FILELIST) --clock-gate $(CLOCK_GATE) --build $(BUILD)/elab

# SYNTHESIS
.PHONY: synth
# SYNTH_SEED picks another draw of the cells; the runs of a release use 0 and 1
SYNTH_SEED ?= 0

synth:
	SYNTH_SEED=$(SYNTH_SEED) SYNTH_NO_PORT_PATHS=1 bash tools/synth.sh $(TOP) $(FILELIST) $(SDC) $(BUILD)/synth

# Full paths to the worst register endpoints of a finished make synth, from
# its netlist read back with the same libraries and constraints
SYNTH_PATH_COUNT ?= 6

.PHONY: synth-paths
synth-paths:
	bash tools/synth_paths.sh $(TOP) $(SDC) $(BUILD)/synth $(SYNTH_PATH_COUNT)

# Each unit synthesized alone at its default sizes, for the unit margins
SYNTH_UNITS ?= $(shell awk '/^avp_/ {print $$1}' syn/layout/units.txt) avp_link_rx avp_out_fifo avp_power

.PHONY: synth-units
synth-units:
	bash tools/synth_units.sh $(BUILD)/synth-units $(SYNTH_UNITS)

# The full-size netlist for the gate-level targets
SYNTH_NETLIST = $(BUILD)/synth/$(TOP).v

$(SYNTH_NETLIST): $(FILELIST) $(SDC) $(wildcard rtl/*.v rtl/include/*.vh) tools/synth.sh tools/synth_libs.sh tools/synth.tcl
	$(MAKE) synth

# PLACE AND ROUTE, THEN EQUIVALENCE OF EACH ROUTED UNIT
# Every line of the unit list is laid out, and the target fails if any unit
# fails its checks. PNR_UNITS picks a few of them by name.
PNR_LIST  = syn/layout/units.txt
PNR_UNITS ?=

.PHONY: pnr
pnr:
	bash tools/pnr_all.sh $(PNR_LIST) $(BUILD)/pnr $(PNR_UNITS)
