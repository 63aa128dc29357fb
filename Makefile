BUILD  ?= build
PYTHON ?= python3
JOBS   ?=

TOP       = avp_top
FILELIST  = rtl/$(TOP).f
CLOCK_GATE = avp_clock_gate
SDC       = syn/avp.sdc

# SIMULATORS, elab, synth and pnr come from the tool include
include tools/tools.mk

.PHONY: ci lint test coverage formal clean

ci: lint test elab formal

lint:
	$(PYTHON) rtl/lint/lint.py --build $(BUILD)/lint

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --sims "$(SIMULATORS)" $(if $(JOBS),--jobs $(JOBS))

coverage:
	$(PYTHON) dv/coverage.py --build $(BUILD)/coverage $(if $(JOBS),--jobs $(JOBS))

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal $(if $(JOBS),--jobs $(JOBS))

clean:
	rm -rf $(BUILD)
