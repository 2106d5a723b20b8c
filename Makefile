# Zarasai-L2

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
BUILD ?= build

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

FORMAL_PROOFS := mem mshr

.PHONY: help lint test test-long elab model formal mutants synth synth-unit perf-migration $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint        Verilator -Wall and slang on every shipped build"
	@echo "make test        unit and top-level tests (pytest on dv/), as run in CI"
	@echo "make test-long   the same and the long entries (ZL2_SLOW=1): more configurations, seeds and cycles"
	@echo "make elab        Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make model       protocol model checks in models/"
	@echo "make formal      SymbiYosys proofs in dv/formal/ at reduced sizes"
	@echo "make mutants     fault injection runs for the enabled units"
	@echo "make synth       synthesis and timing of every unique module of the full build"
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

test:
	ZL2_BUILD_JOBS=$(TEST_BUILD_JOBS) $(PYTHON) -m pytest $(PYTEST_FLAGS) dv

test-long:
	ZL2_SLOW=1 ZL2_BUILD_JOBS=$(TEST_BUILD_JOBS) $(PYTHON) -m pytest $(PYTEST_FLAGS) dv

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
# an unreached cover, so any of them fails the target. make formal-remap runs
# the remap proof, which is not decided yet (doc/verification.rst, Formal
# proofs).
FORMAL_JOBS ?= 2

formal:
	$(MAKE) -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp sby -f --sequential --prefix $(BUILD)/formal/$* dv/formal/zl2_$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 30 $(BUILD)/formal/$*.log; exit 1; }
	@grep -E 'DONE|Elapsed clock' $(BUILD)/formal/$*.log

mutants:
	$(PYTHON) scripts/run_mutants.py

# Units run two at a time, each in its own Yosys process
SYNTH_JOBS ?= 2

synth:
	TMPDIR=/tmp SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_UNITS="$(SYNTH_UNITS)" CLOCK_PS=$(SYNTH_CLOCK_PS) \
	  BUILD_DIR=$(BUILD)/synth/full \
	  bash syn/synth.sh

synth-unit:
	TMPDIR=/tmp UNIT=$(UNIT) CLOCK_PS=$(SYNTH_CLOCK_PS) BUILD_DIR=$(BUILD)/synth/$(UNIT) \
	  bash syn/synth_unit.sh
