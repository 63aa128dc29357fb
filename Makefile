BUILD  ?= build
PYTHON ?= python3
JOBS   ?=

TOP       = avp_top
FILELIST  = rtl/$(TOP).f
CLOCK_GATE = avp_clock_gate
SDC       = syn/avp.sdc

# SIMULATORS, RANDOM_SIMULATORS, SYNTH_NETLIST, elab, synth, synth-paths and pnr come from the tool include
include tools/tools.mk

.PHONY: ci lint test coverage coverage-report formal clean

ci: lint test elab formal coverage-report mutants

lint:
	$(PYTHON) rtl/lint/lint.py --build $(BUILD)/lint

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --sims "$(SIMULATORS)" --random-sims "$(RANDOM_SIMULATORS)" \
		--coverage $(if $(JOBS),--jobs $(JOBS))

# Line and branch coverage of the last make test, without running the tests again
coverage-report:
	$(PYTHON) dv/coverage.py --build $(BUILD) --report-only $(if $(JOBS),--jobs $(JOBS))

coverage:
	$(PYTHON) dv/coverage.py --build $(BUILD)/coverage $(if $(JOBS),--jobs $(JOBS))

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal $(if $(JOBS),--jobs $(JOBS))

.PHONY: mutants
MUTANT_JOBS ?= 4

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --sim $(MUTANT_SIM)

# GATE LEVEL, OUTSIDE CI
# Both run on the netlist of make synth, which is made again when its inputs change.
# POWER_MODE=median runs the same workloads in the median mode, in a build folder of its own.
.PHONY: gate power
POWER_MODE ?= default
POWER_BUILD = $(BUILD)/power$(if $(filter-out default,$(POWER_MODE)),_$(POWER_MODE))

gate: $(SYNTH_NETLIST)
	$(PYTHON) dv/tests/gate/run.py --netlist $(SYNTH_NETLIST) --build $(BUILD)/gate

power: $(SYNTH_NETLIST)
	$(PYTHON) syn/power/power.py --netlist $(SYNTH_NETLIST) --build $(POWER_BUILD) --mode $(POWER_MODE)

clean:
	rm -rf $(BUILD)
