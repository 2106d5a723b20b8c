# Protocol and pipeline models (rumur)

BUILD ?= ../build/models
RUMUR ?= rumur
ifeq ($(origin CC),default)
CC := gcc
endif
CFLAGS ?= -O2 -mcx16
# One thread, because the machine is shared. Unpacked states and no scalarset
# schedules make the search about a quarter faster.
RUMURFLAGS ?= --threads 1 --pack-state off --scalarset-schedules off
LIMIT ?= 300
SHELL := /bin/bash

MODELS := msg_demand msg_cross msg_swap msg_wbrace msg_presence msg_quarantine mig pipe cases equeue equeue_lanes
PLAN_CASES := msg_dbe_plan msg_quarantine_local msg_quarantine_record msg_quarantine_fill mig_victim_plan \
  mig_homing_plan mig_empty_plan mig_no_pair_rule pipe_bypass_plan cases_fill_plan cases_record_plan \
  equeue_index_plan equeue_stale_plan equeue_lanes_sub_plan equeue_lanes_ports_plan

# Each model is one source with its constants set here.
SRC_msg_demand := zl2_msg.m
SET_msg_demand := SWAP_ENABLE=false DBE_ENABLE=true ACTIVE_PAGES=1 START_MAP=1 DROP_ENABLE=false
SRC_msg_cross := zl2_msg.m
SET_msg_cross := SWAP_ENABLE=false DBE_ENABLE=false ACTIVE_PAGES=2 START_MAP=1 WB_ENABLE=false EVICT_ENABLE=false DROP_ENABLE=false UPGRADE_ENABLE=false SHARED_ENABLE=false
SRC_msg_swap := zl2_msg.m
SET_msg_swap := SWAP_ENABLE=true DBE_ENABLE=false ACTIVE_PAGES=1 START_MAP=0 EVICT_ENABLE=false DROP_ENABLE=false UPGRADE_ENABLE=false WB_ENABLE=false
SRC_msg_wbrace := zl2_msg.m
SET_msg_wbrace := SWAP_ENABLE=true DBE_ENABLE=false ACTIVE_PAGES=1 START_MAP=0 EVICT_ENABLE=false DROP_ENABLE=false UPGRADE_ENABLE=false SHARED_ENABLE=false
SRC_msg_presence := zl2_msg.m
SET_msg_presence := SWAP_ENABLE=true PRESENCE_ENABLE=true DBE_ENABLE=false ACTIVE_PAGES=1 START_MAP=0 WB_ENABLE=false EVICT_ENABLE=false DROP_ENABLE=false UPGRADE_ENABLE=false WAYS=1
SRC_msg_quarantine := zl2_msg.m
SET_msg_quarantine := SWAP_ENABLE=true QUARANTINE_ENABLE=true DBE_ENABLE=false ACTIVE_PAGES=1 START_MAP=0 EVICT_ENABLE=false DROP_ENABLE=false UPGRADE_ENABLE=false WB_ENABLE=false
SRC_msg_quarantine_local := zl2_msg.m
SET_msg_quarantine_local := $(SET_msg_quarantine) PLAN_LOCAL_QUARANTINE=true
EXPECT_msg_quarantine_local := invariant "no line in two banks" failed
SRC_msg_quarantine_record := zl2_msg.m
SET_msg_quarantine_record := $(SET_msg_quarantine) PLAN_QUARANTINE_RECORD=true
EXPECT_msg_quarantine_record := a fill is refused by the unlocked frame that holds its page
SRC_msg_quarantine_fill := zl2_msg.m
SET_msg_quarantine_fill := $(SET_msg_quarantine) PLAN_QUARANTINE_FILL=true
EXPECT_msg_quarantine_fill := a fill is refused by the unlocked frame that holds its page
SRC_mig := zl2_mig.m
SET_mig := FRAMES_PER_BANK=3 PHANTOMS_PER_BANK=1 FWD_WAYS=2 INV_WAYS=2 MAX_MOVES=3 MAX_PINS=1
SRC_mig_victim_plan := zl2_mig.m
SET_mig_victim_plan := PLAN_VICTIM=true
EXPECT_mig_victim_plan := a swap moves a pinned page
SRC_mig_homing_plan := zl2_mig.m
SET_mig_homing_plan := PLAN_HOMING_EARLY=true
EXPECT_mig_homing_plan := a homing swap needs table space
SRC_mig_empty_plan := zl2_mig.m
SET_mig_empty_plan := PLAN_EMPTY_REMOVAL=true
EXPECT_mig_empty_plan := invariant "forward and inverse tables agree with the frames" failed
SRC_mig_no_pair_rule := zl2_mig.m
SET_mig_no_pair_rule := PAIR_RULE=false
EXPECT_mig_no_pair_rule := a frame is in two swaps
SRC_msg_dbe_plan := zl2_msg.m
SET_msg_dbe_plan := SWAP_ENABLE=false DBE_ENABLE=true ACTIVE_PAGES=1 START_MAP=2 PLAN_DBE_DROP=true
EXPECT_msg_dbe_plan := invariant "inclusion" failed
SRC_pipe := zl2_pipe.m
SET_pipe := ATOMIC=false MERGE_ENABLE=false SWAP_ENABLE=false
SRC_pipe_bypass_plan := zl2_pipe.m
SET_pipe_bypass_plan := ATOMIC=false MERGE_ENABLE=false SWAP_ENABLE=false PLAN_BYPASS=true
EXPECT_pipe_bypass_plan := read after write sees an old tag or directory state
SRC_cases := zl2_pipe.m
SET_cases := ATOMIC=true NUM_WAYS=1 VERSIONS=1 MERGE_ENABLE=true SWAP_ENABLE=true
SRC_cases_fill_plan := zl2_pipe.m
SET_cases_fill_plan := ATOMIC=true NUM_WAYS=1 VERSIONS=1 MERGE_ENABLE=true SWAP_ENABLE=true PLAN_FILL_ENTRY=true
EXPECT_cases_fill_plan := deadlock
SRC_cases_record_plan := zl2_pipe.m
SET_cases_record_plan := ATOMIC=true NUM_WAYS=1 VERSIONS=1 MERGE_ENABLE=true SWAP_ENABLE=true PLAN_RECORD_MOVE=true
EXPECT_cases_record_plan := swap stream waits under lock for a tracker entry
SRC_equeue := zl2_equeue.m
SET_equeue :=
SRC_equeue_index_plan := zl2_equeue.m
SET_equeue_index_plan := PLAN_INDEX_ONLY=true
EXPECT_equeue_index_plan := a barrier leaves past an older entry
SRC_equeue_stale_plan := zl2_equeue.m
SET_equeue_stale_plan := PLAN_KEEP_STALE=true
EXPECT_equeue_stale_plan := invariant "age bits follow the push order" failed
SRC_equeue_lanes := zl2_equeue.m
SET_equeue_lanes := LANE_D_INSTALLS=true INSTALL_CHOICES=1
SRC_equeue_lanes_sub_plan := zl2_equeue.m
SET_equeue_lanes_sub_plan := LANE_D_INSTALLS=true INSTALL_CHOICES=1 PLAN_INSTALL_SAME_SUB=true
EXPECT_equeue_lanes_sub_plan := a cycle without demand leaves the oldest entry waiting
SRC_equeue_lanes_ports_plan := zl2_equeue.m
SET_equeue_lanes_ports_plan := LANE_D_INSTALLS=true INSTALL_CHOICES=1 PLAN_INSTALL_PORTS=true
EXPECT_equeue_lanes_ports_plan := a cycle without demand leaves the oldest entry waiting

.PHONY: all plan-cases clean
.SECONDARY:
.SECONDEXPANSION:

# Models are compiled in parallel but run one at a time, so that each run gets
# the whole machine within its time limit.
all: $(MODELS:%=$(BUILD)/%.bin) .WAIT $(foreach model,$(MODELS),$(BUILD)/$(model).pass .WAIT)

plan-cases: $(PLAN_CASES:%=$(BUILD)/%.bin) .WAIT $(foreach model,$(PLAN_CASES),$(BUILD)/$(model).fail .WAIT)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.m: $$(SRC_$$*) Makefile | $(BUILD)
	cp $< $@
	for setting in $(SET_$*); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $@; \
	  grep -q "^  $$name: $$value;" $@ || { echo "$@: no constant $$name"; exit 1; }; \
	done

# The state printers are only used for error traces and make up most of the
# generated code, so they are built without optimization to keep gcc fast.
$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMURFLAGS) --output $@ $<
	sed -i -e 's/^static void state_print(/__attribute__((optimize("O0"))) &/' \
	  -e 's/^static void print_transition(/__attribute__((optimize("O0"))) &/' $@

$(BUILD)/%.bin: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A model passes when it finishes within the limit and reports no error. The
# limit counts the checker's CPU time, because wall time on the shared machine
# depends on the load.
$(BUILD)/%.pass: $(BUILD)/%.bin
	@rm -f $@
	@start=$$(date +%s); TIMEFORMAT=%U; \
	{ time { ( ulimit -t $(LIMIT); exec $< ) > $(BUILD)/$*.log 2>&1; }; } 2> $(BUILD)/$*.cpu; status=$$?; \
	end=$$(date +%s); \
	states=$$(grep -o '[0-9]* states' $(BUILD)/$*.log | tail -1); \
	echo "$*: exit $$status, $$states, $$(tail -1 $(BUILD)/$*.cpu | cut -d. -f1) s CPU, $$((end - start)) s"; \
	if [ $$status -gt 128 ]; then echo "$*: did not finish in $(LIMIT) s"; exit 1; fi; \
	grep -q 'No error found' $(BUILD)/$*.log || { tail -60 $(BUILD)/$*.log; exit 1; }; \
	[ $$status -eq 0 ] || exit 1; \
	touch $@

# A plan case passes when the model finds the error it is expected to find.
$(BUILD)/%.fail: $(BUILD)/%.bin
	@rm -f $@
	@( ulimit -t $(LIMIT); exec $< ) > $(BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -gt 128 ]; then echo "$*: did not finish in $(LIMIT) s"; exit 1; fi; \
	if grep -q 'No error found' $(BUILD)/$*.log; then echo "$*: no counterexample"; exit 1; fi; \
	grep -A2 'error trace for the error:' $(BUILD)/$*.log | grep -qF '$(EXPECT_$*)' \
	  || { echo "$*: not the expected error ($(EXPECT_$*))"; exit 1; }; \
	states=$$(grep -o '[0-9]* states' $(BUILD)/$*.log | tail -1); \
	echo "$*: $$(sed -n '/error trace for the error:/{n;n;p;q}' $(BUILD)/$*.log | tr -d '\t'), $$states"; \
	touch $@

clean:
	rm -rf $(BUILD)
