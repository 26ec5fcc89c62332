# =============================================================================
# Makefile
# Lint, synthesis lint, tests and proofs of Nisida-DPD
# =============================================================================

include tools/tools.mk

PYTHON    ?= python3
BUILD     := build
BUILDS    := dpd1 dpd4
JOBS      ?= $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all lint lint-verilator lint-slang elab test test-sim test-verilator formal mutants clean

all: lint elab test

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

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang nsd_$$b"; \
	  $(SLANG) -Weverything -Wno-unused-but-set-net --error-limit 0 -F rtl/nsd_$$b.f --top nsd_$$b > $(BUILD)/slang_$$b.log 2>&1 \
	    || { cat $(BUILD)/slang_$$b.log; exit 1; }; \
	  if grep -q "warning:" $(BUILD)/slang_$$b.log; then cat $(BUILD)/slang_$$b.log; exit 1; fi; \
	done

$(BUILD):
	@mkdir -p $(BUILD)

lint-slang: | $(BUILD)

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
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --list dv/tests/tests.list --known dv/tests/known_failures.list \
	  --sim "$(SIM_RUN) $(SIM_RUN_FLAGS)" --out $(BUILD)/test

clean:
	rm -rf $(BUILD)
