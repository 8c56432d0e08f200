# Goldfield-TOE build, run from the repository root

SHELL := /bin/bash

TOP ?= gft_toe
RTL_LIST ?= rtl/gft_toe.f
SIM_LIST ?= rtl/gft_toe_sim.f
SDC ?= syn/gft_toe.sdc
FEED_TOP = gft_feed
FEED_RTL_LIST = rtl/gft_feed.f
FEED_SIM_LIST = rtl/gft_feed_sim.f
BUILD ?= build
TESTS ?=
THREADS ?= $(shell nproc)

MACROS = fakeram7_256x256 fakeregfile_128x64
MACRO_MODELS = $(addprefix rtl/common/models/,$(addsuffix .sv,$(MACROS)))

PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
JOBS ?= $(shell nproc)
RANDOM_STATE_SEEDS ?= 1,2,3
UNIT_RANDOM_STATE_SEEDS ?= 1
SLANG ?= slang

include syn/asap7.mk
include tools/tools.mk
include tools/pnr.mk

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/lint_waivers.vlt
SLANG_LINT = $(SLANG) --quiet -Werror --top $(TOP)

.PHONY: all lists lint lint-feed test coverage elab elab-feed synth synth-engine synth-feed pnr gate gate-feed model formal mutants versions clean

all: lint test elab

lists:
	@$(PYTHON) dv/run_tests.py --check-lists $(RTL_LIST) $(SIM_LIST) $(FEED_RTL_LIST) $(FEED_SIM_LIST)

# The synthesis list sees the macro models as library files only
lint: lists
	$(VERILATOR_LINT) -f $(RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
	$(VERILATOR_LINT) -f $(SIM_LIST)
	$(SLANG_LINT) -f $(RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
	$(SLANG_LINT) -f $(SIM_LIST)
	$(MAKE) --no-print-directory lint-feed

# The feed handler, its own top with its own waivers
lint-feed: TOP := $(FEED_TOP)
lint-feed: lists
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/feed/lint_waivers.vlt \
		-f $(FEED_RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
	$(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/feed/lint_waivers.vlt \
		-f $(FEED_SIM_LIST)
	$(SLANG_LINT) -f $(FEED_RTL_LIST) $(addprefix -v ,$(MACRO_MODELS))
	$(SLANG_LINT) -f $(FEED_SIM_LIST)

test:
	$(PYTHON) dv/run_tests.py --build $(BUILD)/test $(TESTS)

# Every test folder under Verilator with line and branch coverage and
# assertions, again from random initial state (the top level on more seeds),
# then the merged report, the engine and the feed handler each against the target
coverage:
	rm -rf $(BUILD)/coverage
	$(PYTHON) dv/run_tests.py --verilator $(VERILATOR) --coverage --build $(BUILD)/coverage \
		--jobs $(JOBS) --random-state $(UNIT_RANDOM_STATE_SEEDS) --random-state dv/top=$(RANDOM_STATE_SEEDS) \
		--summary $(BUILD)/coverage/summary.json $(TESTS); \
	status=$$?; \
	$(PYTHON) dv/coverage/report.py --build $(BUILD)/coverage \
		--verilator-coverage $(VERILATOR_COVERAGE) && exit $$status

elab: lists
	$(ELAB_COMMAND)
	$(MAKE) --no-print-directory elab-feed

elab-feed: TOP := $(FEED_TOP)
elab-feed: RTL_LIST := $(FEED_RTL_LIST)
elab-feed: lists
	$(ELAB_COMMAND)

# Both blocks at the slow corner, the feed handler into a build folder of its own
synth: synth-engine synth-feed

synth-engine: lists
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the ASAP7 platform's flow folder"; exit 1; }
	mkdir -p $(BUILD)/synth
	$(SYNTH_COMMAND) 2>&1 | tee $(BUILD)/synth/synth.log; exit $${PIPESTATUS[0]}

synth-feed:
	$(MAKE) --no-print-directory synth-engine TOP=$(FEED_TOP) RTL_LIST=$(FEED_RTL_LIST) SDC=syn/gft_feed.sdc \
		BUILD=$(BUILD)/feed

# Release flow: every unit of both blocks laid out and proved equal to its RTL, then each block's
# synthesized netlist runs a top-level test from unknown register values. Every step runs, and any
# failure fails the target.
pnr: synth
	status=0; \
	$(PNR_COMMAND) $(TOP) $(BUILD)/pnr/$(TOP) || status=1; \
	$(PNR_COMMAND) $(FEED_TOP) $(BUILD)/pnr/$(FEED_TOP) || status=1; \
	$(MAKE) --no-print-directory gate || status=1; \
	$(MAKE) --no-print-directory gate-feed || status=1; \
	exit $$status

gate:
	@test -f $(BUILD)/synth/$(TOP).v || { echo "no netlist $(BUILD)/synth/$(TOP).v, run make synth"; exit 1; }
	mkdir -p build/gate
	printf '%s\n' $(ASAP7_CELL_MODELS) $(MACRO_MODELS) $(abspath $(BUILD)/synth/$(TOP).v) > build/gate/netlist.f
	SIM_COMMAND='$(GATE_SIM_COMMAND)' $(PYTHON) dv/run_tests.py --build $(BUILD)/gate --timeout 7200 dv/gate

gate-feed:
	@test -f $(BUILD)/feed/synth/$(FEED_TOP).v || { echo "no netlist $(BUILD)/feed/synth/$(FEED_TOP).v, run make synth-feed"; exit 1; }
	mkdir -p build/gate-feed
	printf '%s\n' $(ASAP7_CELL_MODELS) $(MACRO_MODELS) $(abspath $(BUILD)/feed/synth/$(FEED_TOP).v) > build/gate-feed/netlist.f
	SIM_COMMAND='$(GATE_SIM_COMMAND)' $(PYTHON) dv/run_tests.py --build $(BUILD)/gate-feed --timeout 7200 dv/feed/gate

model:
	bash model/run_models.sh $(BUILD)/model

formal:
	bash formal/run_formal.sh $(BUILD)/formal

# Both tables run, and either one failing fails the target
mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants; \
	status=$$?; \
	$(PYTHON) dv/mutants/run.py --block feed --build $(BUILD)/mutants && exit $$status

versions:
	@$(TOOL_VERSIONS); $(VERILATOR) --version; $(SLANG) --version; rumur --version

clean:
	rm -rf $(BUILD)
