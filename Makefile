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

.PHONY: all lint lint-lists lint-verilator lint-slang lint-reduced test elab clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: lint-lists lint-verilator lint-slang lint-reduced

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

# Reduced size
lint-reduced:
	@echo "lint: verilator and slang as above with -D SDW_REDUCED"
	@verilator --lint-only -Wall -DSDW_REDUCED --top-module $(TOP) -f $(RTL_F)
	@slang -q -Werror -D SDW_REDUCED --top $(TOP) -f $(RTL_F) -f $(SVA_F)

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
SYNTH_WORK  := $(CURDIR)/$(BUILD)/synth
SYNTH_UNITS := sdw_regs sdw_ingress sdw_egress sdw_ordtab sdw_ovf sdw_deep sdw_ladder sdw_sched
SYNTH_PARTS := sdw_sched_refill_ctx
RTL_FILES   := $(shell grep -v '^//' $(RTL_F))
FLOW_MAKE    = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               NUM_CORES=$(JOBS)
NETLIST      = results/asap7/$(1)/base/1_2_yosys.v
STAT         = $(SYNTH_WORK)/$(1)/reports/asap7/$(2)/base/synth_stat.txt

# Parameters that sdw_top sets on its units
UNIT_PARAMS_sdw_deep := TagW 4

# The eight refill contexts hold nearly all multiplexers of the scheduler, so
# one context is synthesized alone and the scheduler keeps them as black boxes.
# Their instances use the context's default parameters.
UNIT_BOXES_sdw_sched := sdw_sched_refill_ctx

# OpenSTA reads no parameters on an instance, so the ones that Yosys writes
# on black boxes are dropped
STRIP_PARAMS = awk '/^  sdw_[a-z_]+ \#\($$/ { cell = $$1; skip = 1; next } \
  skip && /^  \) [^ ]+ +\($$/ { print "  " cell " " $$2 " ("; skip = 0; next } \
  !skip; END { exit skip }' $(1) > $(2) && \
  { ! grep -q '\#(' $(2) || { echo "synth: parameters left in $(2)"; exit 1; }; }

# Joins the prerequisite netlists under design $(1) and times them
define TIME_NETLISTS
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "synth: timing of $(1) from $(words $^) netlists (log in $(@D:$(CURDIR)/%=%)/flow.log)"
	@$(FLOW_MAKE) WORK_HOME=$(@D) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES="$^" \
	  synth-report > $(@D)/flow.log 2>&1 || { \
	  tail -n 30 $(@D)/flow.log; echo "synth: timing failed"; exit 1; }
	@! grep -E 'not found\. Creating black box|does not match net size' $(@D)/flow.log || { \
	  echo "synth: the netlists do not fit together"; exit 1; }
	@$(FLOW_MAKE) WORK_HOME=$(@D) DESIGN_NAME=$(1) SYNTH_NETLIST_FILES="$^" \
	  run RUN_SCRIPT=$(CURDIR)/syn/paths.tcl > $@.tmp 2>&1 || { \
	  tail -n 30 $@.tmp; echo "synth: path report failed"; exit 1; }
	@mv $@.tmp $@
endef

.PHONY: synth synth-unit synth-tools

synth-tools:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow directory"; exit 1; }

ifeq ($(TOP),sdw_top)

# One Yosys run of the whole block needs more memory than a 23 GB machine
# has, so every unit is synthesized alone and the netlists are joined under
# the top's own netlist. Timing is then run on the joined netlist, so paths
# that cross units are timed, though synthesis did not size their drivers
# for the load beyond the unit's port.
synth: $(SYNTH_WORK)/whole/paths.log
	@syn/report.sh $(SYNTH_WORK)/whole/reports/asap7/sdw_top/base $(SYNTH_WORK)/whole/paths.log \
	  $(call STAT,glue,sdw_top) $(foreach unit,$(SYNTH_UNITS) $(SYNTH_PARTS),$(call STAT,$(unit),$(unit)))

# A unit reads only its own files, so a change elsewhere leaves its netlist
.SECONDEXPANSION:
$(SYNTH_WORK)/%/netlist.v: $$(shell syn/unit_files.sh $$*) syn/config.mk syn/constraint.sdc | synth-tools
	@mkdir -p $(@D)
	@echo "synth: unit $* (log in $(BUILD)/synth/$*/flow.log)"
	@$(FLOW_MAKE) WORK_HOME=$(@D) DESIGN_NAME=$* VERILOG_TOP_PARAMS="$(UNIT_PARAMS_$*)" \
	  SYNTH_BLACKBOXES="$(UNIT_BOXES_$*)" VERILOG_FILES="$(addprefix $(CURDIR)/,$(filter rtl/%,$^))" \
	  $(@D)/$(call NETLIST,$*) > $(@D)/flow.log 2>&1 || { \
	  tail -n 30 $(@D)/flow.log; echo "synth: unit $* failed"; exit 1; }
	@$(call STRIP_PARAMS,$(@D)/$(call NETLIST,$*),$@)

$(SYNTH_WORK)/glue/netlist.v: $(RTL_FILES) syn/config.mk syn/constraint.sdc | synth-tools
	@mkdir -p $(@D)
	@echo "synth: sdw_top with its units as black boxes (log in $(BUILD)/synth/glue/flow.log)"
	@$(FLOW_MAKE) WORK_HOME=$(@D) DESIGN_NAME=sdw_top SYNTH_BLACKBOXES="$(SYNTH_UNITS)" \
	  $(@D)/$(call NETLIST,sdw_top) > $(@D)/flow.log 2>&1 || { \
	  tail -n 30 $(@D)/flow.log; echo "synth: sdw_top failed"; exit 1; }
	@$(call STRIP_PARAMS,$(@D)/$(call NETLIST,sdw_top),$@)

$(SYNTH_WORK)/whole/paths.log: $(foreach unit,glue $(SYNTH_UNITS) $(SYNTH_PARTS),$(SYNTH_WORK)/$(unit)/netlist.v)
	$(call TIME_NETLISTS,sdw_top)

# A unit and its black boxes timed alone, against the port delays of the SDC
ifdef UNIT
synth-unit: $(SYNTH_WORK)/$(UNIT)/timing/paths.log
	@syn/report.sh $(<D)/reports/asap7/$(UNIT)/base $< \
	  $(foreach unit,$(UNIT) $(UNIT_BOXES_$(UNIT)),$(call STAT,$(unit),$(unit)))

$(SYNTH_WORK)/$(UNIT)/timing/paths.log: $(foreach unit,$(UNIT) $(UNIT_BOXES_$(UNIT)),$(SYNTH_WORK)/$(unit)/netlist.v)
	$(call TIME_NETLISTS,$(UNIT))
else
synth-unit:
	@echo "synth: UNIT must name a unit, for example UNIT=sdw_sched"; exit 1
endif

else

synth: synth-tools
	@mkdir -p $(SYNTH_WORK)
	@echo "synth: OpenROAD flow on $(TOP), ASAP7 (log in $(BUILD)/synth/flow.log)"
	@$(FLOW_MAKE) WORK_HOME=$(SYNTH_WORK) DESIGN_NAME=$(TOP) synth-report > $(SYNTH_WORK)/flow.log 2>&1 || { \
	  tail -n 30 $(SYNTH_WORK)/flow.log; echo "synth: failed"; exit 1; }
	@$(FLOW_MAKE) WORK_HOME=$(SYNTH_WORK) DESIGN_NAME=$(TOP) \
	  run RUN_SCRIPT=$(CURDIR)/syn/paths.tcl > $(SYNTH_WORK)/paths.log 2>&1 || { \
	  tail -n 30 $(SYNTH_WORK)/paths.log; echo "synth: path report failed"; exit 1; }
	@syn/report.sh $(SYNTH_WORK)/reports/asap7/$(TOP)/base $(SYNTH_WORK)/paths.log \
	  $(SYNTH_WORK)/reports/asap7/$(TOP)/base/synth_stat.txt

endif

# -----------------------------------------------------------------------------
# Gate-level checks
# -----------------------------------------------------------------------------
# The netlists of make synth, joined under the top's own netlist: reset from
# unknown state in Icarus and one top-level test in Verilator
GATE_NETLISTS := $(foreach unit,glue $(SYNTH_UNITS) $(SYNTH_PARTS),$(SYNTH_WORK)/$(unit)/netlist.v)

.PHONY: gate

gate: $(GATE_NETLISTS)
	@echo "gate: dv/gate/run.sh (logs in $(BUILD)/gate)"
	@BUILD_DIR=$(CURDIR)/$(BUILD)/gate dv/gate/run.sh $^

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

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each unit is laid out alone against the block's SDC, because sdw_top holds
# no logic of its own. Units past 40,000 cells at full size are laid out at
# the reduced size of sdw_pkg.
PNR_WORK    := $(CURDIR)/$(BUILD)/pnr
PNR_FULL    := sdw_regs sdw_ingress
PNR_REDUCED := sdw_egress sdw_ordtab sdw_ovf sdw_deep sdw_ladder sdw_sched
PNR_UNITS   := $(PNR_FULL) $(PNR_REDUCED)
PNR_CORES   ?= $(JOBS)
PNR_MAKE     = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               NUM_CORES=$(PNR_CORES) WORK_HOME=$(@D) DESIGN_NAME=$* \
               SDW_SIZE=$(if $(filter $*,$(PNR_FULL)),full,reduced) VERILOG_TOP_PARAMS="$(UNIT_PARAMS_$*)"

.PHONY: pnr

# A failed check is kept as check.failed.log, so the next run lays the unit
# out again
pnr: $(foreach unit,$(PNR_UNITS),$(PNR_WORK)/$(unit)/check.log)
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  log=$(PNR_WORK)/$$unit/check.log; \
	  echo "pnr: $$unit"; \
	  sed -n '/^summary$$/,$$p' $$log | tail -n +2 | sed 's/^/  /'; \
	  if ! grep -q '^verdict pass$$' $$log; then \
	    mv $$log $(PNR_WORK)/$$unit/check.failed.log; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "pnr: failed"; else echo "pnr: passed"; fi; \
	exit $$status

.SECONDEXPANSION:
$(PNR_WORK)/%/check.log: $$(shell syn/unit_files.sh $$*) syn/config.mk syn/constraint.sdc \
    syn/pnr_check.tcl | synth-tools
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@echo "pnr: unit $* (log in $(BUILD)/pnr/$*/flow.log)"
	@if $(PNR_MAKE) VERILOG_FILES="$(addprefix $(CURDIR)/,$(filter rtl/%,$^))" finish \
	    > $(@D)/flow.log 2>&1; then \
	  $(PNR_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl > $@.tmp 2>&1 || \
	    printf 'summary\nverdict fail: the check script stopped\n' >> $@.tmp; \
	  mv $@.tmp $@; \
	else \
	  tail -n 20 $(@D)/flow.log; \
	  printf 'summary\nverdict fail: the flow stopped before the final layout\n' > $@; \
	fi
