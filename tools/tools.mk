# =============================================================================
# tools.mk
# Commands of the simulator, synthesis and equivalence tools
# =============================================================================

# Simulator: compiles and runs one test in one call
SIM_TOOL      := poppy
SIM_RUN       := poppy sim
SIM_RUN_FLAGS := --timescale 1ns/1ps

# The simulator builds a test's DPI C sources into a library with cc from PATH
# at every start. cc_cache.py stands first in PATH as cc and reuses the library
# for every test of the same sources (Makefile).
SIM_CC_BIN    = $(CURDIR)/$(BUILD)/cc/bin
SIM_CC_CACHE  = $(CURDIR)/$(BUILD)/cc/cache
SIM_CC_SHIM   = $(CURDIR)/tools/cc_cache.py

# Gate-level runs: cell models as a library, timing checks and paths off
SIM_LIBRARY   := -v
SIM_GATE_FLAGS := -nospecify --threads 2

# Random start state: the registers of the core take random values before
# reset, drawn from the test's seed ({seed} is filled in by the test runner)
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module nsd_core

# Synthesis lint: no latch, loop, undriven or multiply driven net
ELAB_TOOL     := gatesyn
ELAB_RUN       = gatesyn lint --top $(1) --rules chip --no-latches -F $(2)

# Synthesis on at most four threads
SYN_TOOL      := gatesyn
SYN_THREADS   ?= 4
SYN_RUN        = gatesyn tools/synth.tcl $(1) $(2) $(3) $(SYN_THREADS)

# Layout: the stock OpenROAD flow with the router in place of openroad
PNR_TOOL      := laypnr
PNR_CORES     ?= 4
PNR_RUN        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) WORK_HOME=$(2) \
                 SYNTH_NETLIST_FILES=$(3) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES)

# Equivalence of a netlist with its RTL
EQ_TOOL       := eqcheck
EQ_THREADS    ?= 4
EQ_RUN         = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(EQ_THREADS)

TOOL_VERSIONS  = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn laypnr eqcheck; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
