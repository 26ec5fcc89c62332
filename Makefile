# =============================================================================
# Makefile
# Lint, synthesis lint, tests, coverage, proofs and mutants of Nisida-DPD
# =============================================================================

include tools/tools.mk

PYTHON    ?= python3
BUILD     := build
BUILDS    := dpd1 dpd4
JOBS      ?= $(shell nproc)
TEST_LISTS ?= dv/tests/unit.list dv/tests/tests.list dv/tests/loop.list dv/tests/regs.list dv/tests/defence.list \
              dv/tests/targets.list dv/tests/elem_targets.list dv/tests/upkeep.list
KNOWN     := dv/tests/known_failures.list
VSIM      := $(CURDIR)/dv/tests/vsim.sh

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all ci lint lint-verilator lint-slang docs elab test test-sim test-verilator nightly coverage formal mutants \
        mutant-proofs synth clean

all: ci

ci: lint docs elab test coverage formal mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator -Wall nsd_$$b"; \
	  $(VERILATOR) --lint-only -Wall lint/waivers.vlt -F rtl/nsd_$$b.f --top-module nsd_$$b || exit 1; \
	  $(VERILATOR) --lint-only -Wall lint/waivers.vlt -F rtl/nsd_$$b.f --top-module nsd_$$b -GLOG2N_LOW=4 || exit 1; \
	done

# slang waivers
#   empty-output-connection  The one-element wrapper leaves the coupler select
#                            of the shared core open, because it has no switch.
SLANG_WAIVERS := -Wno-empty-output-connection

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang nsd_$$b"; \
	  $(SLANG) -Weverything $(SLANG_WAIVERS) --error-limit 0 -F rtl/nsd_$$b.f --top nsd_$$b > $(BUILD)/slang_$$b.log 2>&1 \
	    || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	  if grep -q "warning:" $(BUILD)/slang_$$b.log; then cat $(BUILD)/slang_$$b.log; exit 1; fi; \
	done

$(BUILD):
	@mkdir -p $(BUILD)

lint-slang: | $(BUILD)

# -----------------------------------------------------------------------------
# Documents: every reStructuredText file parses without a warning
# -----------------------------------------------------------------------------
RST_FILES := $(shell git ls-files '*.rst' 2>/dev/null)

docs:
	@test -n "$(RST_FILES)" || { echo "no documents found"; exit 1; }
	@for f in $(RST_FILES); do \
	  $(PYTHON) -m docutils --halt=warning $$f /dev/null > /dev/null || exit 1; \
	done

# -----------------------------------------------------------------------------
# Synthesis lint
# -----------------------------------------------------------------------------
elab: | $(BUILD)
	@for b in $(BUILDS); do \
	  echo "synthesis lint nsd_$$b"; \
	  $(call ELAB_RUN,nsd_$$b,rtl/nsd_$$b.f) > $(BUILD)/elab_$$b.log 2>&1; rc=$$?; \
	  if [ $$rc -ne 0 ] || grep -q "ERROR" $(BUILD)/elab_$$b.log; then cat $(BUILD)/elab_$$b.log; exit 1; fi; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# Every list runs under the simulator and under Verilator, from the same
# sources and seeds, and a test must end the same way in both. The Verilator
# run also writes the coverage data that make coverage reads.
test: test-sim test-verilator
	$(PYTHON) dv/run_tests.py --compare $(BUILD)/test/results.tsv $(BUILD)/vtest/results.tsv

test-sim: | $(BUILD)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) \
	  --sim "$(SIM_RUN) $(SIM_RUN_FLAGS) $(SIM_RANDOM_INIT)" --out $(BUILD)/test

test-verilator: | $(BUILD)
	VSIM_COVERAGE=1 VSIM_CACHE=$(CURDIR)/$(BUILD)/vsim $(PYTHON) dv/run_tests.py --jobs $(JOBS) --prebuild \
	  $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) --sim $(VSIM) --out $(BUILD)/vtest

# Tests marked nightly in the lists run here, outside the half-hour CI, under
# both simulators
nightly: | $(BUILD)
	$(PYTHON) dv/run_tests.py --nightly --jobs $(JOBS) $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) \
	  --sim "$(SIM_RUN) $(SIM_RUN_FLAGS) $(SIM_RANDOM_INIT)" --out $(BUILD)/nightly
	VSIM_COVERAGE=1 VSIM_CACHE=$(CURDIR)/$(BUILD)/vsim $(PYTHON) dv/run_tests.py --nightly --jobs $(JOBS) --prebuild \
	  $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) --sim $(VSIM) --out $(BUILD)/vnightly
	$(PYTHON) dv/run_tests.py --compare $(BUILD)/nightly/results.tsv $(BUILD)/vnightly/results.tsv

# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage of the Verilator run
# -----------------------------------------------------------------------------
COVER_EXCLUDE := dv/tests/coverage_exclusions.list
COVER_MIN     := 90

coverage: test-verilator
	$(PYTHON) dv/tests/coverage.py --runs $(BUILD)/vtest --exclude $(COVER_EXCLUDE) --min $(COVER_MIN) \
	  --out $(BUILD)/coverage

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# Each proof file runs with all its tasks, several files at once. sby ends
# with a non-zero status for a failed, undecided, timed-out or broken proof,
# and every one of those fails the target.
SBY_FILES   := $(wildcard formal/*/*.sby)
FORMAL_JOBS ?= 4

formal: | $(BUILD)
	@mkdir -p $(BUILD)/formal
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@printf '%s\n' $(SBY_FILES) | xargs -P $(FORMAL_JOBS) -I{} sh -c ' \
	  name=$$(basename {} .sby); log=$(CURDIR)/$(BUILD)/formal_$$name.log; \
	  start=$$(date +%s); \
	  if ( cd $$(dirname {}) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$name $$(basename {}) ) > $$log 2>&1; \
	  then echo "PASS   {} $$(( $$(date +%s) - start )) s"; \
	  else tail -20 $$log; echo "FAILED {}"; exit 1; fi'

# -----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= frontend,qualifier,correlation,solver,controller,sequencer,registers,skew_search

mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS) $(addprefix --list ,$(TEST_LISTS)) --sim "$(SIM_RUN) $(SIM_RUN_FLAGS) $(SIM_RANDOM_INIT)" --out $(BUILD)/mutants

# Equivalence proofs of the mutants that no test can kill, outside the
# per-landing run because each takes minutes. Every listed proof runs before
# the target reports a failure.
mutant-proofs: | $(BUILD)
	@$(PYTHON) -c 'import csv; [print(r["id"], r["proof"]) for r in csv.DictReader(open("dv/mutants/mutants.tsv"), delimiter="\t") if r["proof"]]' \
	  > $(BUILD)/mutant_proofs.txt
	@test -s $(BUILD)/mutant_proofs.txt || { echo "no mutant proofs listed"; exit 1; }
	@rc=0; while read id args; do \
	  $(PYTHON) dv/mutants/prove.py --id $$id $$args --out $(BUILD)/mutant_proofs || rc=1; \
	done < $(BUILD)/mutant_proofs.txt; exit $$rc

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
synth: | $(BUILD)
	@for b in $(BUILDS); do \
	  mkdir -p $(BUILD)/synth/$$b; \
	  $(call SYN_RUN,nsd_$$b,rtl/nsd_$$b.f,$(BUILD)/synth/$$b) > $(BUILD)/synth/$$b/run.log 2>&1 \
	    || { tail -20 $(BUILD)/synth/$$b/run.log; exit 1; }; \
	done

clean:
	rm -rf $(BUILD)
