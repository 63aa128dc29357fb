BUILD  ?= build
PYTHON ?= python3
JOBS   ?=

TOP       = avp_top
FILELIST  = rtl/$(TOP).f
CLOCK_GATE = avp_clock_gate
SDC       = syn/avp.sdc

# SIMULATORS, elab, synth and pnr come from the tool include
include tools/tools.mk

.PHONY: ci lint test clean

ci: lint test elab

lint:
	$(PYTHON) rtl/lint/lint.py --build $(BUILD)/lint

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD) --sims "$(SIMULATORS)" $(if $(JOBS),--jobs $(JOBS))

clean:
	rm -rf $(BUILD)
