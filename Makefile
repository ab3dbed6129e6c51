# =============================================================================
# Makefile : lint, test and elaboration of Sandalwood-OBB
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -euo pipefail -c

TOP     := sdw_top
RTL_F   := rtl/sdw.f
SVA_F   := rtl/sdw_sva.f
BUILD   := build
JOBS    ?= $(shell nproc)

export JOBS
export TMPDIR ?= /tmp

.PHONY: all lint lint-lists lint-verilator lint-slang test elab clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-lists lint-verilator lint-slang

# Every RTL and checker file must be in its list, or it escapes every flow.
lint-lists:
	@echo "lint: file lists against rtl/*.sv and rtl/sva/*.sv"
	@missing=0; \
	for file in rtl/*.sv; do \
	  grep -qx "$$file" $(RTL_F) || { echo "lint: $$file is not in $(RTL_F)"; missing=1; }; \
	done; \
	for file in rtl/sva/*.sv; do \
	  grep -qx "$$file" $(SVA_F) || { echo "lint: $$file is not in $(SVA_F)"; missing=1; }; \
	done; \
	exit $$missing

lint-verilator:
	@echo "lint: verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)"
	@verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F)

lint-slang:
	@echo "lint: slang -Werror --top $(TOP) -f $(RTL_F) -f $(SVA_F)"
	@slang -q -Werror --top $(TOP) -f $(RTL_F) -f $(SVA_F)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	@echo "test: scripts/run_tests.sh"
	@scripts/run_tests.sh

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys -s scripts/elab.ys (log in $(BUILD)/elab/yosys.log)"
	@yosys -q -l $(BUILD)/elab/yosys.log -s scripts/elab.ys > /dev/null || { \
	  grep -E "ERROR|Warning" $(BUILD)/elab/yosys.log | head -n 40; \
	  echo "elab: failed"; exit 1; }
	@if grep -E "^  connect .* [0-9]+'[01xz]*x[01xz]*$$" $(BUILD)/elab/sdw_top.il; then \
	  echo "elab: failed, the nets above have no driver"; exit 1; fi
	@echo "elab: passed"

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_WORK := $(CURDIR)/$(BUILD)/synth

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow directory"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@echo "synth: OpenROAD flow on $(TOP), ASAP7 (log in $(BUILD)/synth/flow.log)"
	@$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) \
	  DESIGN_NAME=$(TOP) synth-report > $(SYNTH_WORK)/flow.log 2>&1 || { \
	  tail -n 30 $(SYNTH_WORK)/flow.log; echo "synth: failed"; exit 1; }
	@$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) \
	  DESIGN_NAME=$(TOP) run RUN_SCRIPT=$(CURDIR)/syn/paths.tcl > $(SYNTH_WORK)/paths.log 2>&1 || { \
	  tail -n 30 $(SYNTH_WORK)/paths.log; echo "synth: path report failed"; exit 1; }
	@syn/report.sh $(SYNTH_WORK)/reports/asap7/$(TOP)/base $(SYNTH_WORK)/paths.log

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# JOBS cores in all, MUTANT_TEST_JOBS of them for each check (2 by default),
# so JOBS / MUTANT_TEST_JOBS checks run at a time unless MUTANT_JOBS is set.
.PHONY: mutants mutants-proofs

mutants:
	@echo "mutants: scripts/mutants_run.sh (copies and logs in $(BUILD)/mutants)"
	@scripts/mutants_run.sh

# Equivalence proofs of the rows that survive every test, outside CI because
# of their run time
mutants-proofs:
	@echo "mutants: eqy proofs of M12 and M26 (logs in $(BUILD)/mutants)"
	@status=0; \
	MUTANT_TIMEOUT=7200 scripts/mutants_run.sh --tests eqy:refill_tail_default M12 || status=1; \
	MUTANT_TIMEOUT=7200 scripts/mutants_run.sh --tests eqy:find_first_word M26 || status=1; \
	exit $$status
