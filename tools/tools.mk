# =============================================================================
# tools.mk
# Commands of the simulator, synthesis and equivalence tools
# =============================================================================

# Simulator: compiles and runs one test in one call
SIM_TOOL      := poppy
SIM_RUN       := poppy sim
SIM_RUN_FLAGS := --timescale 1ns/1ps

# Random start state: the registers of the core take random values before
# reset, drawn from the test's seed ({seed} is filled in by the test runner)
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module nsd_core

# Synthesis lint: no latch, loop, undriven or multiply driven net
ELAB_TOOL     := gatesyn
ELAB_RUN       = gatesyn lint --top $(1) --rules chip --no-latches -F $(2)

# Synthesis
SYN_TOOL      := gatesyn
SYN_RUN        = gatesyn tools/synth.tcl $(1) $(2) $(3)

TOOL_VERSIONS  = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

.PHONY: tool-check
tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
