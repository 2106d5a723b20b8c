# Zarasai-L2

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build

# The OpenROAD flow of the machine image, unless the environment names another
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# Source list and top, overridable to check a partial tree
FILELIST ?= rtl/zl2.f
TOP ?= zl2_top

# Shipped builds: NUM_BANKS BANK_BYTES RING_DATA_W
BUILDS := full migration pnr narrow
full_PARAMS := 16 2097152 512
migration_PARAMS := 8 262144 512
pnr_PARAMS := 4 65536 512
narrow_PARAMS := 4 65536 256

param = $(word $(2),$($(1)_PARAMS))
verilator_params = -GNUM_BANKS=$(call param,$(1),1) -GBANK_BYTES=$(call param,$(1),2) -GRING_DATA_W=$(call param,$(1),3)
slang_params = -G NUM_BANKS=$(call param,$(1),1) -G BANK_BYTES=$(call param,$(1),2) -G RING_DATA_W=$(call param,$(1),3)

SLANG_FLAGS := -Irtl/include

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint/verilator.vlt
SLANG_LINT := $(SLANG) -q $(SLANG_FLAGS)

UNIT ?= zl2_secded_dec
SYNTH_CLOCK_PS ?= 2500

FORMAL_PROOFS := mem mshr tagdir remap

# Targets outside make formal run only the tasks listed here. Their pdr tasks
# and the line mover's quick bound stay undecided, so they run only when
# named, as in make formal-mig_xfer FORMAL_TASKS_mig_xfer=prove
FORMAL_TASKS_mig_xfer ?= bmc swap reach_swap reach_empty reach_evict reach_exchange reach_backpressure reach_late \
  reach_second reach_answer2
FORMAL_TASKS_tagdir_pipe ?= bmc cover

.PHONY: help lint test test-long coverage elab model formal mutants synth synth-unit perf-migration $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint        Verilator -Wall and slang on every shipped build"
	@echo "make test        unit and top-level tests (pytest on dv/), as run in CI"
	@echo "make test-long   the same and the long entries (ZL2_SLOW=1): more configurations, seeds and cycles"
	@echo "make coverage    line and branch coverage of rtl/ and the cover points, from the last make test"
	@echo "make elab        Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make model       protocol model checks in models/"
	@echo "make formal      SymbiYosys proofs in dv/formal/ at reduced sizes"
	@echo "make mutants     fault injection runs for the enabled units"
	@echo "make synth       synthesis and timing of every unique module of the full build"
	@echo "make pnr         layout of the make pnr build, unit by unit (UNIT=<unit> for one)"
	@echo "make pnr-timing  worst setup paths of the make pnr units before placement (UNIT=<unit> for one)"
	@echo "make netlist     reset-from-X check of the make pnr netlists in Icarus (after make pnr)"
	@echo "make perf-migration  local share of L2 hits with and without migration (migration build)"
	@echo "make synth-unit  UNIT=<module>: synthesis and timing of one module at full-build parameters"
	@echo "FILELIST and TOP choose another source list and top for lint and elab"
	@echo "Builds (NUM_BANKS BANK_BYTES RING_DATA_W):"
	@$(foreach b,$(BUILDS),echo "  $(b): $($(b)_PARAMS)";)

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR_LINT) -f $(FILELIST) --top-module $(TOP) $(call verilator_params,$*)
	$(SLANG_LINT) -f $(FILELIST) --top $(TOP) $(call slang_params,$*)

# Tests run in parallel, one worker per core, and each Verilator build
# compiles with two jobs. Workers take one entry at a time, longest first
# (dv/conftest.py), and a model already built from the same sources and
# parameters is reused. Build and run times of every model go to
# build/sim/timing.tsv.
TEST_JOBS ?= $(shell nproc)
TEST_BUILD_JOBS ?= 2
PYTEST_FLAGS := -q -rfE -n $(TEST_JOBS) --maxschedchunk 1 --durations=0 --durations-min=5

# Every model is built with Verilator line and branch coverage, and each run
# writes its own file under build/sim/coverage, which make coverage merges.
# COVERAGE=0 builds without it, and make coverage then fails.
COVERAGE ?= 1
COVERAGE_TARGET ?= 90

test:
	ZL2_COVERAGE=$(COVERAGE) ZL2_BUILD_JOBS=$(TEST_BUILD_JOBS) $(PYTHON) -m pytest $(PYTEST_FLAGS) dv

test-long:
	ZL2_COVERAGE=$(COVERAGE) ZL2_SLOW=1 ZL2_BUILD_JOBS=$(TEST_BUILD_JOBS) $(PYTHON) -m pytest $(PYTEST_FLAGS) dv

# Reads build/sim/coverage, where make test writes whatever BUILD says.
# Exclusions, each with its reason, are in dv/coverage_exclusions.txt.
coverage:
	$(PYTHON) scripts/coverage_report.py --out $(BUILD)/coverage --target $(COVERAGE_TARGET)

# read_slang defines SYNTHESIS, so the RAM wrappers take their macro path and
# the ASAP7 macros are read as black boxes
MACRO_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_*.lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_*.lib)
MACRO_READ = $(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib);)

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@test -n "$(MACRO_LIBS)" || { echo "elab: no ASAP7 macro libraries under FLOW_HOME" >&2; exit 1; }
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log \
	  -p "$(MACRO_READ) read_slang $(SLANG_FLAGS) -f $(FILELIST) --top $(TOP) $(call slang_params,$*); script syn/elab.ys"

model:
	$(MAKE) -C models

perf-migration:
	ZL2_SLOW=1 $(PYTHON) -m pytest -q -s -rxX dv/top/test_perf_migration.py

# One sby file per harness, its tasks run one at a time and the files two at
# a time. sby exits non-zero on a failed, undecided or timed-out proof and on
# an unreached cover, so any of them fails the target. The line mover and the
# tag pipeline would take make formal past its CI time, so their targets
# (formal-mig_xfer, formal-tagdir_pipe) are left out.
FORMAL_JOBS ?= 2

formal:
	$(MAKE) -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp sby -f --sequential --prefix $(BUILD)/formal/$* dv/formal/zl2_$*.sby $(FORMAL_TASKS_$*) \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 30 $(BUILD)/formal/$*.log; exit 1; }
	@grep -E 'DONE|Elapsed clock' $(BUILD)/formal/$*.log

# Mutant models are built as make test builds them, so that they compile over
# its models and objects
mutants:
	ZL2_COVERAGE=$(COVERAGE) $(PYTHON) scripts/run_mutants.py

# Units run two at a time, each in its own Yosys process
SYNTH_JOBS ?= 2

synth:
	TMPDIR=/tmp SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_UNITS="$(SYNTH_UNITS)" CLOCK_PS=$(SYNTH_CLOCK_PS) \
	  BUILD_DIR=$(BUILD)/synth/full \
	  bash syn/synth.sh

synth-unit:
	TMPDIR=/tmp UNIT=$(UNIT) CLOCK_PS=$(SYNTH_CLOCK_PS) BUILD_DIR=$(BUILD)/synth/$(UNIT) \
	  bash syn/synth_unit.sh

# Layout of the make pnr build, one unit at a time: UNIT (agent or
# zl2_agent, or a list), or all of them in the order of syn/pnr/config.mk.
# The flow's work folders go to build/pnr/<unit>, and the unit's figures to
# summary.txt there (syn/pnr/report.py reads any set of them).
PNR_DIR ?= $(abspath $(BUILD)/pnr)
PNR_CONFIG := $(abspath syn/pnr/config.mk)
PNR_ALL := $(shell sed -n '/^PNR_UNITS/,/[^\\]$$/p' syn/pnr/config.mk | sed -e 's/^PNR_UNITS *=//' -e 's/\\//')
# A unit past PNR_MAX_CELLS after synthesis stops there, because its layout
# would need more memory than a 24 GiB machine has (about 18 GB for 60,000
# cells on ASAP7).
PNR_MAX_CELLS ?= 60000
PNR_NICE ?= 10
PNR_UNIT ?= $(if $(filter command line environment,$(origin UNIT)),$(patsubst zl2_%,%,$(UNIT)),$(PNR_ALL))

.PHONY: pnr

pnr:
	@test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
	@status=0; for unit in $(PNR_UNIT); do \
	  mkdir -p $(PNR_DIR)/$$unit; \
	  echo "pnr: $$unit, log in $(PNR_DIR)/$$unit/flow.log"; \
	  flow="$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$$unit WORK_HOME=$(PNR_DIR)/$$unit"; \
	  MAKEFLAGS= TMPDIR=/tmp nice -n $(PNR_NICE) $$flow synth >$(PNR_DIR)/$$unit/flow.log 2>&1 || status=1; \
	  cells=$$(awk '/ cells$$/ {print $$1; exit}' $(PNR_DIR)/$$unit/reports/asap7/$$unit/base/synth_stat.txt 2>/dev/null); \
	  if [ "$${cells:-0}" -gt $(PNR_MAX_CELLS) ]; then \
	    echo "pnr: $$unit has $$cells cells, past PNR_MAX_CELLS ($(PNR_MAX_CELLS)), not laid out" | \
	      tee $(PNR_DIR)/$$unit/summary.txt; \
	    status=1; continue; \
	  fi; \
	  MAKEFLAGS= TMPDIR=/tmp nice -n $(PNR_NICE) $$flow >>$(PNR_DIR)/$$unit/flow.log 2>&1 && \
	  MAKEFLAGS= nice -n $(PNR_NICE) $$flow RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) RUN_LOG_NAME_STEM=zl2_corners run \
	    >$(PNR_DIR)/$$unit/corners.log 2>&1 || status=1; \
	  $(PYTHON) syn/pnr/report.py $(PNR_DIR)/$$unit >$(PNR_DIR)/$$unit/summary.txt || status=1; \
	  cat $(PNR_DIR)/$$unit/summary.txt; \
	done; exit $$status

# Worst setup paths of the make pnr units before placement, on the netlist
# of the flow's synthesis, into synth_timing.txt in each unit's folder. It
# fails on a negative slack or a report without its slack line.
.PHONY: pnr-timing

pnr-timing:
	@test -d "$(FLOW_HOME)" || { echo "pnr-timing: FLOW_HOME does not point at the OpenROAD flow" >&2; exit 1; }
	@status=0; for unit in $(PNR_UNIT); do \
	  mkdir -p $(PNR_DIR)/$$unit; \
	  flow="$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) PNR_UNIT=$$unit WORK_HOME=$(PNR_DIR)/$$unit"; \
	  report=$(PNR_DIR)/$$unit/reports/asap7/$$unit/base/zl2_synth_timing.rpt; \
	  rm -f $$report; \
	  MAKEFLAGS= TMPDIR=/tmp nice -n $(PNR_NICE) $$flow synth >$(PNR_DIR)/$$unit/flow.log 2>&1 && \
	  MAKEFLAGS= nice -n $(PNR_NICE) $$flow RUN_SCRIPT=$(abspath syn/pnr/synth_timing.tcl) \
	    RUN_LOG_NAME_STEM=zl2_synth_timing run >$(PNR_DIR)/$$unit/synth_timing.log 2>&1 || status=1; \
	  cells=$$(awk '/ cells$$/ {print $$1; exit}' $(PNR_DIR)/$$unit/reports/asap7/$$unit/base/synth_stat.txt 2>/dev/null); \
	  slack=$$(sed -n 's/^worst slack max \(-\{0,1\}[0-9.]*\)$$/\1/p' $$report 2>/dev/null); \
	  if [ -z "$$slack" ] || [ -z "$$cells" ]; then \
	    echo "$$unit: no cell count or worst slack, see $(PNR_DIR)/$$unit/synth_timing.log" | tee $(PNR_DIR)/$$unit/synth_timing.txt; \
	    status=1; continue; \
	  fi; \
	  { echo "$$unit: $$cells cells, worst setup slack $$slack ps before placement"; \
	    sed -n '/^Endpoint  *Delay  *Delay  *Slack/,/^$$/p' $$report; } | tee $(PNR_DIR)/$$unit/synth_timing.txt; \
	  case $$slack in -*) status=1;; esac; \
	done; exit $$status

# Netlist checks in Icarus on the make pnr netlists (build/pnr), outside CI,
# for the same units as make pnr
.PHONY: netlist

netlist:
	$(PYTHON) -m pytest -q -rfE $(foreach unit,$(PNR_UNIT),"dv/netlist/netlist_checks.py::test_reset_from_x[$(unit)]")
