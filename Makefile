# =============================================================================
# Makefile : lint, test, elaboration and protocol-model targets
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
FULL_TOP    := th_home
REDUCED_TOP := th_home_reduced
export TMPDIR := /tmp

.PHONY: ci lint lint-verilator lint-slang test elab elab-full elab-reduced mutants mutants-all acceptance perf model formal synth clean

# Lint, elaboration and the test lists share the machine; mutants follow so
# that their builds do not compete with the test builds.
ci:
	$(MAKE) --no-print-directory -j5 lint-verilator lint-slang elab-full elab-reduced test
	$(MAKE) --no-print-directory mutants

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the full and reduced builds
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/th_lint.vlt -f rtl/th_home.f --top-module $(FULL_TOP)
	verilator --lint-only -Wall -Irtl rtl/th_lint.vlt -f rtl/th_home_reduced.f --top-module $(REDUCED_TOP)

lint-slang:
	slang -q -Wextra -Werror -f rtl/th_home.f --top $(FULL_TOP)
	slang -q -Wextra -Werror -f rtl/th_home_reduced.f --top $(REDUCED_TOP)

# -----------------------------------------------------------------------------
# Tests: unit and top-level lists on fixed seeds
# -----------------------------------------------------------------------------

test:
	BUILD_DIR=$(CURDIR)/$(BUILD)/test dv/run_tests.sh

# -----------------------------------------------------------------------------
# Acceptance: 200,000 random requests over the hot and the wide set (outside CI)
# -----------------------------------------------------------------------------

ACCEPT_DIR  := $(CURDIR)/$(BUILD)/accept
ACCEPT_ARGS := +verilator+rand+reset+2 +STALL_PCT=20 +REQUESTS=100000 +WATCHDOG=5000000 \
               +SF_CHECK +IMAGE_CHECK

acceptance:
	BUILD_DIR=$(ACCEPT_DIR) dv/run_tests.sh --build-top full
	BUILD_DIR=$(ACCEPT_DIR) dv/run_tests.sh --build-top reduced
	$(ACCEPT_DIR)/top_full/sim $(ACCEPT_ARGS) +verilator+seed+16 +TEST=random_hot | tee $(ACCEPT_DIR)/hot.log
	grep -q '^PASS' $(ACCEPT_DIR)/hot.log
	$(ACCEPT_DIR)/top_reduced/sim $(ACCEPT_ARGS) +verilator+seed+17 +TEST=random_wide | tee $(ACCEPT_DIR)/wide.log
	grep -q '^PASS' $(ACCEPT_DIR)/wide.log

# -----------------------------------------------------------------------------
# Performance report: the specification's workloads on the full build (outside CI)
# -----------------------------------------------------------------------------

PERF_DIR := $(CURDIR)/$(BUILD)/perf

perf:
	BUILD_DIR=$(PERF_DIR) dv/run_tests.sh --build-top full
	test -x $(PERF_DIR)/top_full/sim
	rm -f $(PERF_DIR)/failed
	grep -v '^\s*\(#\|$$\)' dv/tests/cases/perf_tests.txt | while read -r name seed args; do \
	  $(PERF_DIR)/top_full/sim +verilator+rand+reset+2 +verilator+seed+$$seed +TEST=$$name $$args \
	    >$(PERF_DIR)/$$name.log 2>&1; \
	  grep -q '^PASS' $(PERF_DIR)/$$name.log || \
	    echo "FAIL $$name (see $(PERF_DIR)/$$name.log)" | tee -a $(PERF_DIR)/failed; \
	done
	@printf '%-44s | %-22s | %-24s | %s\n' Figure Target Measured Result
	@grep -h '^PERF' $(PERF_DIR)/*.log | sed 's/^PERF //'
	test ! -e $(PERF_DIR)/failed

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------

ELAB_CHECKS := proc; check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

elab: elab-full elab-reduced

elab-full:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/full.log \
	  -p 'read_slang -f rtl/th_home.f --top $(FULL_TOP); hierarchy -top $(FULL_TOP); $(ELAB_CHECKS)'

elab-reduced:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/reduced.log \
	  -p 'read_slang -f rtl/th_home_reduced.f --top $(REDUCED_TOP); hierarchy -top $(REDUCED_TOP); $(ELAB_CHECKS)'

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults applied to a copy of the RTL
# -----------------------------------------------------------------------------

mutants:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh --ci

mutants-all:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh

# -----------------------------------------------------------------------------
# Synthesis: both builds mapped to ASAP7 with a timing estimate (outside CI)
# -----------------------------------------------------------------------------

synth:
	syn/synth.sh $(REDUCED_TOP) rtl/th_home_reduced.f $(BUILD)/syn/reduced
	syn/synth.sh $(FULL_TOP) rtl/th_home.f $(BUILD)/syn/full

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs and their Verilator mirrors (outside CI)
# -----------------------------------------------------------------------------

formal:
	dv/formal/run.sh $(CURDIR)/$(BUILD)/formal

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------

model:
	dv/murphi/run_models.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)
