# =============================================================================
# Makefile
# Lint, synthesis lint, tests and proofs of Nisida-DPD
# =============================================================================

include tools/tools.mk

PYTHON    ?= python3
BUILD     := build
BUILDS    := dpd1 dpd4
JOBS      ?= $(shell nproc)
TEST_LISTS ?= dv/tests/unit.list dv/tests/tests.list dv/tests/loop.list dv/tests/regs.list dv/tests/defence.list \
              dv/tests/targets.list dv/tests/elem_targets.list dv/tests/upkeep.list

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all lint lint-verilator lint-slang docs elab test formal mutants mutant-proofs synth clean

all: lint docs elab test mutants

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
test: | $(BUILD)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(addprefix --list ,$(TEST_LISTS)) --known dv/tests/known_failures.list \
	  --sim "$(SIM_RUN) $(SIM_RUN_FLAGS)" --out $(BUILD)/test

# -----------------------------------------------------------------------------
# Proofs, outside the per-landing run
# -----------------------------------------------------------------------------
SBY_FILES := $(wildcard formal/*/*.sby)

formal: | $(BUILD)
	mkdir -p $(BUILD)/formal
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@for f in $(SBY_FILES); do \
	  echo "sby $$f"; \
	  ( cd $$(dirname $$f) && sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$(basename $$f .sby) $$(basename $$f) ) \
	    > $(BUILD)/formal_$$(basename $$f .sby).log 2>&1 \
	    || { tail -20 $(BUILD)/formal_$$(basename $$f .sby).log; echo "FAILED $$f"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= frontend,qualifier,correlation,solver,controller,registers,skew_search

mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS) $(addprefix --list ,$(TEST_LISTS)) --sim "$(SIM_RUN) $(SIM_RUN_FLAGS)" --out $(BUILD)/mutants

# Equivalence proofs of the mutants that no test can kill, outside the
# per-landing run because each takes minutes
mutant-proofs: | $(BUILD)
	@$(PYTHON) -c 'import csv; [print(r["id"], r["proof"]) for r in csv.DictReader(open("dv/mutants/mutants.tsv"), delimiter="\t") if r["proof"]]' \
	  > $(BUILD)/mutant_proofs.txt
	@test -s $(BUILD)/mutant_proofs.txt || { echo "no mutant proofs listed"; exit 1; }
	@while read id args; do \
	  $(PYTHON) dv/mutants/prove.py --id $$id $$args --out $(BUILD)/mutant_proofs || exit 1; \
	done < $(BUILD)/mutant_proofs.txt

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
