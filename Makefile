# oxbow-monitor: lint, test and elab targets. Every build goes under build/.
SHELL := /bin/bash
RTL_F     := rtl/oxbow.f
RTL_FILES := $(shell cat $(RTL_F))
BUILD     := build
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

# Sources Verible must find formatted: the RTL and the SystemVerilog testbenches.
FORMAT_FILES := $(RTL_FILES) rtl/oxbow_assert.svh $(wildcard tests/unit/*/*.sv tests/top/*.sv tests/gl/*.sv formal/*.sv)

.PHONY: all lint lint-verilator lint-slang lint-format format elab test clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl lint/verilator.vlt -f $(RTL_F) --top-module oxbow_monitor

lint-slang:
	$(SLANG) -Irtl --top oxbow_monitor -f $(RTL_F)

# --verify takes one file per call; every file is checked, then any miss fails.
lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ] && echo "lint-format: $(words $(FORMAT_FILES)) files formatted"

format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FILES)

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log flow/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# All unit and top-level tests listed in tests/cases/*.list; prints 'N passed, N failed'.
test:
	bash tests/run_tests.sh

# One test: make run-test T=<unit name or top test name>
run-test:
	bash tests/run_tests.sh $(T)

clean:
	rm -rf $(BUILD)

# Stock OpenROAD flow on IHP SG13G2 (outside the per-landing CI). Results in build/flow.
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
            WORK_HOME=$(CURDIR)/$(BUILD)/flow NUM_CORES=$(shell nproc)
.PHONY: synth pnr pnr-check
synth:
	$(MAKE) $(FLOW_ARGS) synth
# The flow itself does not fail on slack or DRC: pnr-check does.
pnr:
	$(MAKE) $(FLOW_ARGS)
	bash flow/pnr_check.sh
pnr-check:
	bash flow/pnr_check.sh

# Checks added once every unit runs at the top level; each script owns its build folder.
.PHONY: coverage formal mutants gl-test
coverage:
	bash tests/coverage/run_coverage.sh
formal:
	bash formal/run_formal.sh
mutants:
	bash tests/mutants/run_mutants.sh
# Gate-level checks of the synthesized netlist from 'make synth' (release only).
gl-test:
	bash flow/gl_test.sh
