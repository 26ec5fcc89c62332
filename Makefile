# =============================================================================
# Makefile
# Lint, synthesis lint, tests, coverage, proofs and mutants of Nisida-DPD
# =============================================================================

include tools/tools.mk

PYTHON    ?= python3
BUILD     := build
BUILDS    := dpd1 dpd4
JOBS      ?= $(shell nproc)

# Runners started at once share JOBS processor slots in this folder, so two
# targets of make ci together run at most JOBS simulations and proofs
export NSD_SLOTS      := $(CURDIR)/$(BUILD)/slots
export NSD_SLOT_COUNT := $(JOBS)

# Every test of the same DPI C sources shares one build of them (tools.mk)
export NSD_CC_CACHE := $(SIM_CC_CACHE)
export PATH         := $(SIM_CC_BIN):$(PATH)
$(shell mkdir -p $(SIM_CC_BIN) && ln -sf $(SIM_CC_SHIM) $(SIM_CC_BIN)/cc)

TEST_LISTS ?= dv/tests/unit.list dv/tests/tests.list dv/tests/loop.list dv/tests/regs.list dv/tests/defence.list \
              dv/tests/targets.list dv/tests/elem_targets.list dv/tests/upkeep.list dv/tests/obs2.list \
              dv/tests/operating.list dv/tests/operating_nightly.list dv/tests/reject2.list dv/tests/reject3.list dv/tests/reject4.list dv/tests/cover.list \
              dv/tests/audit.list dv/tests/cover2.list
KNOWN     := dv/tests/known_failures.list
VSIM      := $(CURDIR)/dv/tests/vsim.sh

VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all ci lint lint-verilator lint-slang docs elab test test-sim test-verilator compare-cover nightly phi-rates accuracy-tail coverage formal mutants \
        mutant-proofs synth pnr netlist-check netlist-equiv netlist-sim clean

all: ci

# The per-landing run. Two targets run at once (.ci/run), and the test runs,
# proofs and mutants of both draw on the same JOBS slots, so the proofs and
# mutants fill the cores beside the test runs without oversubscribing them.
# The coverage run of the breadth list also serves as the per-landing
# comparison of the two simulators on those tests. A Verilator run of every
# list would add about the processor time of test-sim again, so make test
# runs outside it, with the nightly tests.
ci: test-sim coverage formal mutants lint docs elab compare-cover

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
# Documents: every reStructuredText file parses without a warning, the
# verification plan names every test and proof, and the review record has a
# covered row for every finding
# -----------------------------------------------------------------------------
RST_FILES := $(shell git ls-files '*.rst' 2>/dev/null)

docs:
	@test -n "$(RST_FILES)" || { echo "no documents found"; exit 1; }
	@for f in $(RST_FILES); do \
	  $(PYTHON) -m docutils --halt=warning $$f /dev/null > /dev/null || exit 1; \
	done
	$(PYTHON) scripts/check_plan.py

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
# Every per-landing list runs under the simulator and under Verilator, from
# the same sources and seeds, and a test must end the same way in both.
# Verilator builds one optimized model per hardware build and testbench,
# before the runs, and make coverage a second set with coverage, because
# that set runs about half as fast. Verilator's time-outs are stretched, so
# that a loaded machine does not fail a test.
VSIM_ENV           := VSIM_CACHE=$(CURDIR)/$(BUILD)/vsim VSIM_BUILD_JOBS=2
VSIM_TIMEOUT_SCALE ?= 4
SIM_ALL             = $(SIM_RUN) $(SIM_RUN_FLAGS) $(SIM_RANDOM_INIT)

test: test-sim test-verilator
	$(PYTHON) dv/run_tests.py --compare $(BUILD)/test/results.tsv $(BUILD)/vtest/results.tsv

# Outcomes of the coverage list under both simulators
compare-cover: test-sim coverage
	$(PYTHON) dv/run_tests.py --compare $(BUILD)/test/results.tsv $(BUILD)/vcov/results.tsv --names $(COVER_TESTS)

test-sim: | $(BUILD)
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) \
	  --sim "$(SIM_ALL)" --out $(BUILD)/test

test-verilator: | $(BUILD)
	rm -rf $(BUILD)/vtest
	$(VSIM_ENV) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --prebuild --timeout-scale $(VSIM_TIMEOUT_SCALE) \
	  $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) --sim $(VSIM) --out $(BUILD)/vtest

# Tests marked nightly in the lists run here, outside the per-landing run,
# under both simulators
nightly: | $(BUILD)
	$(PYTHON) dv/run_tests.py --nightly --jobs $(JOBS) $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) \
	  --sim "$(SIM_ALL)" --out $(BUILD)/nightly
	rm -rf $(BUILD)/vnightly
	$(VSIM_ENV) $(PYTHON) dv/run_tests.py --nightly --jobs $(JOBS) --prebuild --timeout-scale $(VSIM_TIMEOUT_SCALE) \
	  $(addprefix --list ,$(TEST_LISTS)) --known $(KNOWN) --sim $(VSIM) --out $(BUILD)/vnightly
	$(PYTHON) dv/run_tests.py --compare $(BUILD)/nightly/results.tsv $(BUILD)/vnightly/results.tsv

# -----------------------------------------------------------------------------
# Clean-window refusal rates of the phi scale tests, from a model of the rules
# -----------------------------------------------------------------------------
phi-rates:
	$(PYTHON) dv/model/phi_scale_rates.py --log2n 4,5,6,7,10,12,16 --windows 4000

# -----------------------------------------------------------------------------
# Worst r3 error by level at N = 4,096, over a seed sweep
# -----------------------------------------------------------------------------
# The steady-level and level-drop tests of audit.list run on ACCURACY_SEEDS
# seeds each, from each test's own in steps of ACCURACY_SEED_STEP, outside
# the per-landing run. A run that fails its own bound still counts, and one
# that ends without its measurement fails the target.
ACCURACY_SEEDS     ?= 128
ACCURACY_SEED_STEP ?= 10000
ACCURACY_TESTS := ^(accuracy_levels|accuracy_coarse_010|phi_drop_first|phi_drop_first_005|phi_drop_first_008)_dpd[14]$$

accuracy-tail: | $(BUILD)
	rm -rf $(BUILD)/accuracy
	-$(PYTHON) dv/run_tests.py --seeds $(ACCURACY_SEEDS) --seed-step $(ACCURACY_SEED_STEP) --jobs $(JOBS) --list dv/tests/audit.list \
	  --only '$(ACCURACY_TESTS)' --known $(KNOWN) --sim "$(SIM_ALL)" --out $(BUILD)/accuracy
	$(PYTHON) dv/model/accuracy_tail.py $(BUILD)/accuracy --seeds $(ACCURACY_SEEDS) --out $(BUILD)/accuracy/accuracy_tail.txt

# -----------------------------------------------------------------------------
# Line, branch and cover-point coverage
# -----------------------------------------------------------------------------
# The coverage models run the tests named in COVER_TESTS, chosen from the
# per-landing lists for breadth, and the figures are read from their data.
COVER_TESTS   := dv/tests/coverage_tests.list
COVER_EXCLUDE := dv/tests/coverage_exclusions.list
COVER_MIN     := 90

coverage: | $(BUILD)
	rm -rf $(BUILD)/vcov
	VSIM_COVERAGE=1 $(VSIM_ENV) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --prebuild \
	  --timeout-scale $(VSIM_TIMEOUT_SCALE) --names $(COVER_TESTS) $(addprefix --list ,$(TEST_LISTS)) \
	  --known $(KNOWN) --sim $(VSIM) --out $(BUILD)/vcov
	$(PYTHON) dv/tests/coverage.py --runs $(BUILD)/vcov --results $(BUILD)/vcov/results.tsv \
	  --exclude $(COVER_EXCLUDE) --min $(COVER_MIN) --out $(BUILD)/coverage

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# Every task of every proof file is one job, and the jobs share the cores.
# sby ends with a non-zero status for a failed, undecided or broken proof,
# and a task that passes FORMAL_TIMEOUT is stopped. Each of those fails the
# target, after every task has run.
SBY_FILES      := $(wildcard formal/*/*.sby)
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 3600

formal: | $(BUILD)
	@rm -rf $(BUILD)/formal; mkdir -p $(BUILD)/formal
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@for f in $(SBY_FILES); do \
	  tasks=$$(sby --dumptasks $$f) || { echo "cannot read $$f"; exit 1; }; \
	  if [ -z "$$tasks" ]; then echo "$$f -"; else for t in $$tasks; do echo "$$f $$t"; done; fi; \
	done > $(BUILD)/formal/tasks.txt
	@xargs -P $(FORMAL_JOBS) -L 1 sh -c ' \
	  file=$$0; task=$$1; name=$$(basename $$file .sby); [ "$$task" = - ] && task=""; \
	  label="$$file$${task:+ $$task}"; log=$(CURDIR)/$(BUILD)/formal/$$name$${task:+_$$task}.log; \
	  if ( cd $$(dirname $$file) && $(PYTHON) $(CURDIR)/dv/run_tests.py --hold-slot \
	       /usr/bin/time -f "%e s, %U s processor" -o $$log.time \
	       timeout $(FORMAL_TIMEOUT) sby -f -j 1 --prefix $(CURDIR)/$(BUILD)/formal/$$name$${task:+_$$task} $$(basename $$file) $$task ) \
	       > $$log 2>&1; \
	  then echo "PASS   $$label $$(tail -1 $$log.time)"; \
	  else tail -20 $$log; echo "FAILED $$label $$(tail -1 $$log.time)"; exit 1; fi' \
	  < $(BUILD)/formal/tasks.txt

# -----------------------------------------------------------------------------
# Mutants of the units whose own tests pass
# -----------------------------------------------------------------------------
MUTANT_UNITS ?= frontend,qualifier,correlation,solver,controller,sequencer,registers,skew_search

mutants: | $(BUILD)
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --units $(MUTANT_UNITS) $(addprefix --list ,$(TEST_LISTS)) --sim "$(SIM_ALL)" --out $(BUILD)/mutants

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
# Synthesis at the slow corner, outside the per-landing run
# -----------------------------------------------------------------------------
synth: | $(BUILD)
	@for b in $(BUILDS); do \
	  rm -rf $(BUILD)/synth/$$b; mkdir -p $(BUILD)/synth/$$b; \
	  start=$$(date +%s); \
	  $(call SYN_RUN,nsd_$$b,rtl/nsd_$$b.f,$(BUILD)/synth/$$b) > $(BUILD)/synth/$$b/run.log 2>&1 \
	    || { tail -20 $(BUILD)/synth/$$b/run.log; exit 1; }; \
	  echo "seconds $$(( $$(date +%s) - start ))" > $(BUILD)/synth/$$b/time.txt; \
	  $(PYTHON) syn/unit_counts.py $(BUILD)/synth/$$b/nsd_$$b.v nsd_$$b > $(BUILD)/synth/$$b/units.txt || exit 1; \
	  echo "synthesis nsd_$$b"; cat $(BUILD)/synth/$$b/results.txt; \
	done

# -----------------------------------------------------------------------------
# Layout of each build at the slow and fast corners, outside the per-landing run
# -----------------------------------------------------------------------------
PNR_BUILDS ?= $(BUILDS)

pnr: synth tool-check
	@for b in $(PNR_BUILDS); do \
	  rm -rf $(BUILD)/pnr/$$b; mkdir -p $(BUILD)/pnr/$$b; \
	  start=$$(date +%s); \
	  $(call PNR_RUN,$(CURDIR)/pnr/$$b/config.mk,$(CURDIR)/$(BUILD)/pnr/$$b,$(CURDIR)/$(BUILD)/synth/$$b/nsd_$$b.v) \
	    > $(BUILD)/pnr/$$b/run.log 2>&1 || echo "layout flow of nsd_$$b failed" >> $(BUILD)/pnr/$$b/run.log; \
	  echo "seconds $$(( $$(date +%s) - start ))" > $(BUILD)/pnr/$$b/time.txt; \
	done
	@status=0; for b in $(PNR_BUILDS); do \
	  echo "layout nsd_$$b"; \
	  $(PYTHON) pnr/check_reports.py --work $(BUILD)/pnr/$$b --design $$b || status=1; \
	done; exit $$status

# -----------------------------------------------------------------------------
# Netlist checks, outside the per-landing run
# -----------------------------------------------------------------------------
# netlist-equiv proves each routed netlist of make pnr equal to its RTL.
# netlist-sim runs one top-level test of each build with the synthesized
# netlist beside the RTL top, from unknown values. The netlist's outputs must
# equal the RTL's in every cycle from the first reset on, and be known from
# the end of reset on.
GATE_TESTS   ?= clean_1k_dpd1 clean_1k_dpd4
GATE_TIMEOUT ?= 3600
GATE_JOBS    ?= 2
CELL_MODELS  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
PNR_RESULTS   = $(BUILD)/pnr/$(1)/results/ihp-sg13g2/$(1)/base

netlist-check: netlist-equiv netlist-sim

netlist-equiv: | $(BUILD)
	@status=0; for b in $(BUILDS); do \
	  test -s $(call PNR_RESULTS,$$b)/6_final.v || { echo "no routed netlist of nsd_$$b: run make pnr"; status=1; continue; }; \
	  $(call EQ_RUN,nsd_$$b,rtl/nsd_$$b.f,$(call PNR_RESULTS,$$b)/6_final.v,$(BUILD)/synth/$$b/stages,$(BUILD)/netlist/equiv_$$b) \
	    || status=1; \
	done; exit $$status

netlist-sim: | $(BUILD)
	@mkdir -p $(BUILD)/netlist
	@rm -f $(BUILD)/netlist/gates.list
	@for b in $(BUILDS); do \
	  test -s $(BUILD)/synth/$$b/nsd_$$b.v || { echo "no netlist of nsd_$$b: run make synth"; exit 1; }; \
	  mkdir -p $(BUILD)/netlist/$$b; \
	  $(PYTHON) syn/gate_netlist.py $(BUILD)/synth/$$b/nsd_$$b.v $(BUILD)/netlist/$$b/gates.v || exit 1; \
	  { echo "-F $(CURDIR)/dv/tb/nsd_tb.f"; \
	    if [ $$b = dpd4 ]; then echo "+define+NSD_GATES_DPD4"; fi; \
	    echo "$(SIM_LIBRARY) $(CELL_MODELS)/sg13g2_stdcell.v"; \
	    echo "$(SIM_LIBRARY) $(CELL_MODELS)/sg13g2_udp.v"; \
	    echo "$(CURDIR)/$(BUILD)/netlist/$$b/gates.v"; \
	    echo "$(CURDIR)/syn/nsd_gate_compare.sv"; } > $(BUILD)/netlist/$$b/gates.f; \
	done
	@for t in $(GATE_TESTS); do \
	  b=$${t##*_}; \
	  line=$$(awk -v name=$$t '$$1 == name' dv/tests/tests.list); \
	  test -n "$$line" || { echo "no test $$t in dv/tests/tests.list"; exit 1; }; \
	  echo "$$line" | awk -v list=$(BUILD)/netlist/$$b/gates.f -v limit=$(GATE_TIMEOUT) \
	    '{ $$2 = list; sub(/timeout=[0-9]+/, "timeout=" limit); print }' >> $(BUILD)/netlist/gates.list; \
	done
	$(PYTHON) dv/run_tests.py --jobs $(GATE_JOBS) --list $(BUILD)/netlist/gates.list \
	  --sim "$(SIM_RUN) $(SIM_RUN_FLAGS) $(SIM_GATE_FLAGS)" --out $(BUILD)/netlist/test

clean:
	rm -rf $(BUILD)
