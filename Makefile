# =============================================================================
# Makefile : lint, test, elaboration and protocol-model targets
# =============================================================================

SHELL       := /bin/bash
BUILD       ?= build
FULL_TOP    := th_home
REDUCED_TOP := th_home_reduced
export TMPDIR := /tmp

.PHONY: ci lint lint-verilator lint-slang lint-format test elab elab-full elab-reduced mutants mutants-rows mutants-score mutants-prove mutants-check coverage acceptance acceptance-report perf perf-report model formal synth pnr pnr-unit pnr-table gate gate-netlist clean

# Lint, elaboration, formal, the test lists and the mutant rows share the
# machine. The test lists run once, with coverage points, so coverage stands
# for test here, and their unmutated runs score the mutant rows afterwards,
# so no slice variant is built twice.
ci:
	$(MAKE) --no-print-directory -j8 lint-verilator lint-slang lint-format elab-full elab-reduced \
	  coverage formal mutants-rows
	$(MAKE) --no-print-directory mutants-score

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the full and reduced builds
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall -Irtl rtl/th_lint.vlt -f rtl/th_home.f --top-module $(FULL_TOP)
	verilator --lint-only -Wall -Irtl rtl/th_lint.vlt -f rtl/th_home_reduced.f --top-module $(REDUCED_TOP)

lint-slang:
	slang -q -Wextra -Werror -f rtl/th_home.f --top $(FULL_TOP)
	slang -q -Wextra -Werror -f rtl/th_home_reduced.f --top $(REDUCED_TOP)

# Every RTL file as verible-verilog-format writes it
lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "missing tool: verible-verilog-format"; exit 1; }
	@fail=0; for file in rtl/*.sv; do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not in Verible format: $$file"; fail=1; }; \
	done; exit $$fail

# -----------------------------------------------------------------------------
# Tests: unit and top-level lists on fixed seeds
# -----------------------------------------------------------------------------

test:
	BUILD_DIR=$(CURDIR)/$(BUILD)/test dv/run_tests.sh

# -----------------------------------------------------------------------------
# Acceptance: 200,000 random requests on each of the hot and the wide set
# (outside CI)
# -----------------------------------------------------------------------------

# Each set is split into shards of test:build:seed:requests that run side by
# side, and the target passes only when every shard prints PASS.
ACCEPT_DIR    := $(CURDIR)/$(BUILD)/accept
ACCEPT_JOBS   ?= 4
ACCEPT_ARGS   := +verilator+rand+reset+2 +STALL_PCT=20 +WATCHDOG=5000000 \
                 +SF_CHECK +SF_RANDOM_CHECK +IMAGE_CHECK \
                 +FEATURE_WEIGHT=1 +PERSIST_WEIGHT=1 +EXCL_PCT=20
ACCEPT_SHARDS := random_hot:full:16:50000      random_hot:full:116:50000 \
                 random_hot:full:216:50000     random_hot:full:316:50000 \
                 random_wide:full:817:50000    random_wide:full:917:50000 \
                 random_wide:full:1017:50000   random_wide:full:1117:50000 \
                 random_wide:reduced:17:50000  random_wide:reduced:117:50000 \
                 random_wide:reduced:217:50000 random_wide:reduced:317:50000

acceptance:
	BUILD_DIR=$(ACCEPT_DIR) dv/run_tests.sh --build-top full
	BUILD_DIR=$(ACCEPT_DIR) dv/run_tests.sh --build-top reduced
	test -x $(ACCEPT_DIR)/top_full/sim && test -x $(ACCEPT_DIR)/top_reduced/sim
	rm -f $(ACCEPT_DIR)/*.log
	printf '%s\n' $(ACCEPT_SHARDS) | tr : ' ' | xargs -P $(ACCEPT_JOBS) -L 1 sh -c \
	  'name=$$0 top=$$1 seed=$$2 count=$$3 start=$$(date +%s); \
	  log=$(ACCEPT_DIR)/$$name-$$top-$$seed.log; \
	  $(ACCEPT_DIR)/top_$$top/sim $(ACCEPT_ARGS) +verilator+seed+$$seed +TEST=$$name \
	  +REQUESTS=$$count >$$log 2>&1; \
	  echo "shard wall time $$(( $$(date +%s) - start )) s" >>$$log; exit 0'
	$(MAKE) --no-print-directory acceptance-report

# One row per shard, then one row per set and build summed over the shards
# that passed
ACCEPT_ROW   := '%-12s %-8s %-6s %10s %13s %15s %10s %8s  %s\n'
ACCEPT_TOTAL := '%-12s %-8s %6s %10s %13s %15s\n'

acceptance-report:
	@printf $(ACCEPT_ROW) Test Build Seed Requests "Reads checked" "Seq-checked" Cycles "Wall s" Result
	@printf '%s\n' $(ACCEPT_SHARDS) | tr : ' ' | while read -r name top seed count; do \
	  log=$(ACCEPT_DIR)/$$name-$$top-$$seed.log; \
	  result=FAIL; grep -q "^PASS $$name" $$log 2>/dev/null && result=PASS; \
	  cycles=$$(sed -n "s/^$$name: cycles \([0-9]*\) requests .*/\1/p" $$log 2>/dev/null); \
	  requests=$$(sed -n "s/^$$name: cycles [0-9]* requests \([0-9]*\) .*/\1/p" $$log 2>/dev/null); \
	  reads=$$(sed -n "s/^$$name: .* reads checked \([0-9]*\) .*/\1/p" $$log 2>/dev/null); \
	  checked=$$(sed -n "s/^$$name: seq \([0-9]*\) transactions checked.*/\1/p" $$log 2>/dev/null); \
	  wall=$$(sed -n "s/^shard wall time \([0-9]*\) s/\1/p" $$log 2>/dev/null); \
	  printf $(ACCEPT_ROW) $$name $$top $$seed "$${requests:--}" "$${reads:--}" "$${checked:--}" \
	    "$${cycles:--}" "$${wall:--}" $$result; \
	done | tee $(ACCEPT_DIR)/report.txt
	@echo
	@printf $(ACCEPT_TOTAL) Set Build Passed Requests "Reads checked" "Seq-checked"
	@awk -v row=$(ACCEPT_TOTAL) \
	  '{set = $$1 " " $$2; if (!(set in shards)) order[++sets] = set; shards[set]++} \
	  $$9 == "PASS" {passed[set]++; requests[set] += $$4; reads[set] += $$5; checked[set] += $$6} \
	  END {for (i = 1; i <= sets; i++) {set = order[i]; split(set, part, " "); \
	    printf row, part[1], part[2], (passed[set] + 0) "/" shards[set], requests[set] + 0, \
	      reads[set] + 0, checked[set] + 0}}' \
	  $(ACCEPT_DIR)/report.txt
	@! grep -qv ' PASS$$' $(ACCEPT_DIR)/report.txt

# -----------------------------------------------------------------------------
# Performance report: the specification's workloads on the full build (outside CI)
# -----------------------------------------------------------------------------

PERF_DIR  := $(CURDIR)/$(BUILD)/perf
PERF_JOBS ?= 2
PERF_LIST := grep -v '^\s*\(\#\|$$\)' dv/tests/cases/perf_tests.txt
PERF_ROW  := '%-18s %-5s | %-52s | %-26s | %-36s | %s\n'

PERF_SOURCES := rtl/th_home.f dv/tb_top.f $(shell cat rtl/th_home.f dv/tb_top.f | grep -v '^+') \
                $(wildcard dv/top/tests/*.svh)

$(PERF_DIR)/top_full/sim: $(PERF_SOURCES)
	BUILD_DIR=$(PERF_DIR) dv/run_tests.sh --build-top full
	test -x $@ && touch $@

# Each workload prints PLAN rows when it starts and PERF rows when it has
# measured. A run without PASS shows its PLAN rows as failed, never a figure.
perf: $(PERF_DIR)/top_full/sim
	rm -f $(PERF_DIR)/*.log
	$(PERF_LIST) | xargs -P $(PERF_JOBS) -L 1 sh -c 'name=$$0 seed=$$1; shift; \
	  timeout 7200 $(PERF_DIR)/top_full/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	  +TEST=$$name "$$@" >$(PERF_DIR)/$$name.log 2>&1; exit 0'
	$(MAKE) --no-print-directory perf-report

perf-report:
	@printf $(PERF_ROW) Workload Seed Figure Target Measured Result
	@$(PERF_LIST) | while read -r name seed args; do \
	  log=$(PERF_DIR)/$$name.log; \
	  if ! grep -q '^PLAN' $$log 2>/dev/null; then \
	    printf $(PERF_ROW) $$name $$seed - - "not run" FAIL; \
	  elif grep -q '^PASS' $$log; then \
	    sed -n 's/^PERF //p' $$log | \
	      awk -F'|' -v f=$(PERF_ROW) -v n=$$name -v s=$$seed \
	        '{gsub(/^ +| +$$/, "", $$4); printf f, n, s, $$1, $$2, $$3, $$4}'; \
	  else \
	    sed -n 's/^PLAN //p' $$log | \
	      awk -F'|' -v f=$(PERF_ROW) -v n=$$name -v s=$$seed '{printf f, n, s, $$1, $$2, "failed", "FAIL"}'; \
	  fi; \
	done
	@echo
	@echo "Lines per cycle count the read data that the 32 clusters receive (from the slice, by DMT,"
	@echo "Sep or DCT) and the write data that they send (to the slice or by DWT), over a window of"
	@echo "20,000 cycles after warm-up. Lines at the slice ports are counted as in section 9.2 of"
	@echo "the interface specification. Retry waits run from the first RetryAck on tx_rsp to the"
	@echo "re-sent request on rx_req. Grants awaiting re-send count, every cycle of the window, the"
	@echo "PCrdGrants sent on tx_rsp whose re-sent request has not reached rx_req. Grant to re-send"
	@echo "is the mean wait of the re-sends that arrived in the window, then its three parts (response"
	@echo "mesh to the cluster, in the cluster, request mesh to rx_req), then the new requests that"
	@echo "reached rx_req while the re-send was in the request mesh. Logs are in $(PERF_DIR)."
	@echo
	@echo "Slice probes over the window (passing runs only):"
	@$(PERF_LIST) | while read -r name seed args; do \
	  grep -q '^PASS' $(PERF_DIR)/$$name.log 2>/dev/null && sed -n 's/^PROBE //p' $(PERF_DIR)/$$name.log; \
	done; true
	@! $(PERF_LIST) | while read -r name seed args; do \
	  grep -q '^PASS' $(PERF_DIR)/$$name.log 2>/dev/null || echo $$name; \
	done | grep .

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

# Every row of the table: killed by its test, proved, or waived (at most two)
mutants:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh

# Beside the test lists the rows are built with their flags, and the slice
# rows wait for their builds, so that only the mutated C++ files compile.
# Three rows run at once, one on a small machine.
MUTANT_JOBS ?= $(if $(filter 1 2 3,$(shell nproc)),1,3)

mutants-rows:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants COVERAGE=1 TOP_OPT=-O1 TOP_JOBS=2 JOBS=$(MUTANT_JOBS) \
	  AFTER_BUILDS=$(CURDIR)/$(BUILD)/test dv/mutants/run.sh --rows

mutants-score:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh --score $(CURDIR)/$(BUILD)/test

mutants-prove:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/prove.sh

# Rows whose old text is no longer where the table says, after RTL moves
mutants-check:
	BUILD_DIR=$(CURDIR)/$(BUILD)/mutants dv/mutants/run.sh --check

# -----------------------------------------------------------------------------
# Coverage: the test lists with line and branch points, per unit against 90%
# -----------------------------------------------------------------------------

coverage:
	BUILD_DIR=$(CURDIR)/$(BUILD)/test dv/coverage/run.sh

# -----------------------------------------------------------------------------
# Synthesis: both builds mapped to ASAP7 with a timing estimate (outside CI)
# -----------------------------------------------------------------------------

synth:
	syn/synth.sh $(REDUCED_TOP) rtl/th_home_reduced.f $(BUILD)/syn/reduced
	syn/synth.sh $(FULL_TOP) rtl/th_home.f $(BUILD)/syn/full

# -----------------------------------------------------------------------------
# Place and route: the reduced build unit by unit (outside CI)
# -----------------------------------------------------------------------------

# The reduced build is past what one layout can take, so every unit of
# th_home_reduced is laid out alone from syn/config.mk and syn/constraints.sdc.
# Units run smallest first, and a unit that fails does not stop the rest.
PNR_DIR   := $(CURDIR)/$(BUILD)/pnr
PNR_UNITS := th_rsp_tx th_rsp_route th_dat_tx th_regs th_excl th_dat_route th_ingress \
             th_mem th_hazard th_snoop th_dbuf th_tracker th_atomic th_trk_store th_slc th_sf
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_DIR)

pnr:
ifeq ($(UNIT),)
	@fail=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || fail=1; \
	done; \
	python3 syn/pnr_table.py $(PNR_DIR) $(PNR_UNITS) || fail=1; exit $$fail
else
	$(MAKE) --no-print-directory pnr-unit UNIT=$(UNIT)
	python3 syn/pnr_table.py $(PNR_DIR) $(UNIT)
endif

pnr-unit:
	@: "$${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts/flow}"
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) UNIT=$(UNIT) >$(PNR_DIR)/$(UNIT).log 2>&1 || { tail -20 $(PNR_DIR)/$(UNIT).log; exit 1; }

pnr-table:
	python3 syn/pnr_table.py $(PNR_DIR) $(or $(UNIT),$(PNR_UNITS))

# -----------------------------------------------------------------------------
# Gate level: the synthesized reduced build in Icarus from unknown state (outside CI)
# -----------------------------------------------------------------------------

GATE_DIR     := $(CURDIR)/$(BUILD)/gate
GATE_NETLIST := $(BUILD)/syn/reduced/$(REDUCED_TOP).v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_MACROS  := $(sort $(wildcard dv/macros/*.sv))

$(GATE_NETLIST): rtl/th_home_reduced.f $(shell cat rtl/th_home.f) rtl/th_home_reduced.sv \
                 syn/synth.sh syn/synth.tcl $(wildcard syn/fake*.v)
	syn/synth.sh $(REDUCED_TOP) rtl/th_home_reduced.f $(BUILD)/syn/reduced

gate-netlist: $(GATE_NETLIST)

# The cell models carry timing checks that Icarus does not support and
# reports once per cell type. They are not needed at zero delay.
gate: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(GATE_DIR)
	iverilog -g2012 -s tb_gate -o $(GATE_DIR)/tb_gate.vvp $(GATE_CELLS) $(GATE_MACROS) \
	  $(GATE_NETLIST) dv/gate/tb_gate.sv 2>$(GATE_DIR)/compile.log || { cat $(GATE_DIR)/compile.log; exit 1; }
	vvp -n $(GATE_DIR)/tb_gate.vvp | tee $(GATE_DIR)/tb_gate.log
	grep -q '^PASS' $(GATE_DIR)/tb_gate.log

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs and their Verilator mirrors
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
