# One config for every unit of make pnr. PNR_UNIT picks the unit (see the
# table below), and every unit takes the make pnr build's parameters.

PNR_UNIT ?= csr
PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(PNR_HOME)/../..)

# make pnr build
PNR_BUILD_PARAMS = NUM_BANKS 4 BANK_BYTES 65536 RING_DATA_W 512 REMAP_ENTRIES 128

# Units: module and its own parameters
csr_MODULE = zl2_csr
mem_MODULE = zl2_mem
mem_PARAMS = BRIDGE_ID 0
ring_MODULE = zl2_ring
agent_MODULE = zl2_agent

# Agent units, as zl2_agent instantiates them, for an agent past
# PNR_MAX_CELLS
agent_remap_MODULE = zl2_agent_remap
agent_lookup_MODULE = zl2_agent_lookup
agent_lookup_PARAMS = LOOKUP_SLOTS 4
agent_table_MODULE = zl2_agent_table
agent_table_PARAMS = LOOKUP_SLOTS 4
agent_rdata_MODULE = zl2_agent_rdata
agent_snoop_MODULE = zl2_agent_snoop

# Units below the ring stop, the bridge and the agent, which are past
# PNR_MAX_CELLS whole. The ring stop's two channels take the values that
# zl2_ring gives them in the make pnr build (control flits of 118 bits,
# data flits of 678). AGE_CYCLES packs one age limit of 8 bits per
# lane: 32 cycles for each control lane, and 4 for the migration lane and 32
# for the data lane of the data ring.
RING_CHANNEL_PARAMS = ENDPOINTS 3 STOP_W 4 PORT_W 2 NUM_STOPS 4 STARVE_CYCLES 32 AGE_W 8
ring_ctrl_MODULE = zl2_ring_channel
ring_ctrl_PARAMS = FLIT_W 118 LANES 3 DST_LSB 110 AGE_CYCLES 2105376 $(RING_CHANNEL_PARAMS)
ring_data_MODULE = zl2_ring_channel
ring_data_PARAMS = FLIT_W 678 LANES 2 DST_LSB 671 AGE_CYCLES 1056 $(RING_CHANNEL_PARAMS)
mem_write_MODULE = zl2_mem_write

# The bridge's write path is past PNR_MAX_CELLS too, so its slot control and
# one of its two write buffer RAMs (8 slots of 512 bits, identical to the
# other) go in its place
mem_write_control_MODULE = zl2_mem_write_control
mem_write_ram_MODULE = zl2_ram_1r1w
mem_write_ram_PARAMS = WIDTH 512 DEPTH 8

# Bank units, as zl2_bank instantiates them
bank_ingress_MODULE = zl2_bank_ingress
bank_ingress_PARAMS = SLOT_W $(BANK_SLOT_W)
remap_MODULE = zl2_remap
data_MODULE = zl2_data
mshr_MODULE = zl2_mshr
maint_MODULE = zl2_maint
mig_xfer_MODULE = zl2_mig_xfer
heat_MODULE = zl2_heat
place_MODULE = zl2_place
mig_MODULE = zl2_mig
tagdir_array_MODULE = zl2_tagdir_array
tagdir_array_PARAMS = SET_WORD_W $(BANK_SET_WORD_W) WBUF_DEPTH $(BANK_WBUF_DEPTH)
tagdir_pipe_MODULE = zl2_tagdir_pipe
tagdir_pipe_PARAMS = SET_WORD_W $(BANK_SET_WORD_W) WBUF_DEPTH $(BANK_WBUF_DEPTH) \
  SLOT_W $(BANK_SLOT_W) LAND_W $(BANK_LAND_W) DAT_DEPTH $(BANK_DAT_DEPTH)
tracker_MODULE = zl2_tracker
evict_MODULE = zl2_evict
fill_buffer_MODULE = zl2_fill_buffer
tagdir_egress_MODULE = zl2_tagdir_egress
bank_landing_MODULE = zl2_bank_landing
bank_landing_PARAMS = ENTRIES $(BANK_LAND_ENTRIES) INDEX_W $(BANK_LAND_W)

# Local parameters of zl2_bank and zl2_tagdir at the make pnr build, which
# their submodules take as parameters. The write buffer depth is read from
# zl2_tagdir, because it does not depend on the build.
BANK_SLOT_W = 4
BANK_SET_WORD_W = 655
BANK_WBUF_DEPTH := $(shell sed -n 's/^ *localparam WBUF_DEPTH = \([0-9][0-9]*\);.*/\1/p' $(REPO_HOME)/rtl/bank/zl2_tagdir.v)
BANK_LAND_W = 5
BANK_LAND_ENTRIES = 32
BANK_DAT_DEPTH = 7

PNR_UNITS = csr mem ring ring_ctrl ring_data mem_write mem_write_control mem_write_ram \
  agent agent_lookup agent_rdata agent_snoop agent_table agent_remap \
  place bank_landing tracker fill_buffer remap maint mshr tagdir_egress evict bank_ingress \
  mig heat tagdir_pipe tagdir_array data mig_xfer

ifeq ($(BANK_WBUF_DEPTH),)
$(error no WBUF_DEPTH in rtl/bank/zl2_tagdir.v)
endif

ifeq ($($(PNR_UNIT)_MODULE),)
$(error PNR_UNIT $(PNR_UNIT) is not a make pnr unit: $(PNR_UNITS))
endif

export PLATFORM = asap7
export DESIGN_NAME = $($(PNR_UNIT)_MODULE)
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_TOP_PARAMS = $(PNR_BUILD_PARAMS) $($(PNR_UNIT)_PARAMS)

# Sources from the project's file list, in its order
export VERILOG_FILES = $(addprefix $(REPO_HOME)/,$(shell sed -e 's,//.*,,' -e '/^+/d' $(REPO_HOME)/rtl/zl2.f))
export VERILOG_INCLUDE_DIRS = $(REPO_HOME)/rtl/include
export SDC_FILE = $(PNR_HOME)/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Two flop arrays are over the flow's limit of 4,096 bits for a memory: the
# egress read-data queue (zl2_fifo, 7 entries of 598 bits) and the tag write
# buffer (WBUF_DEPTH entries of 655 bits). The buffer is searched by set on
# every read and the queue's depth fits no macro, so both stay flops, as in
# make synth. We raise the limit to their size for those two units alone.
# The flow sizes the write buffer by its whole address range, so its limit
# is WBUF_DEPTH rounded up to a power of two (16 entries for 12).
tagdir_egress_MEMORY_MAX_BITS = 4186
tagdir_array_MEMORY_MAX_BITS = $(shell rows=1; while [ $$rows -lt $(BANK_WBUF_DEPTH) ]; do rows=$$((rows * 2)); done; \
  echo $$((rows * $(BANK_SET_WORD_W))))
export SYNTH_MEMORY_MAX_BITS = $(or $($(PNR_UNIT)_MEMORY_MAX_BITS),4096)

# Both corners, with the RAM macros' Liberty files in each
MACRO_NAMES = fakeram7_128x64 fakeram7_64x28 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan. The macro placer finds no tiling for the units with RAM macros
# at 40 percent (bank_landing, MPL-0003), so those get a larger core.
# mem_write_control (2,606 port bits, 16,777 cells) is laid out at 20
# percent, where its detail routing ends clean after five passes. At 40
# percent that run was stopped with 373 violations after two passes, about
# as many as at 20 percent, so 40 percent may well route too.
MACRO_UNITS = agent agent_rdata mem mem_write bank_landing remap mshr heat data tagdir_array mig_xfer
mem_write_control_CORE_UTILIZATION = 20
export CORE_UTILIZATION ?= $(or $($(PNR_UNIT)_CORE_UTILIZATION),$(if $(filter $(PNR_UNIT),$(MACRO_UNITS)),25,40))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# The flow repairs hold on the parasitics estimated before detailed routing,
# and the routed parasitics of bank_landing took up to 3.2 ps more from its
# macro pins, so the repair keeps a margin.
export HOLD_SLACK_MARGIN ?= 10
export PRE_CTS_TCL = $(PNR_HOME)/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_HOME)/hold_buffers.tcl

# Threads per flow step, to share the machine
export NUM_CORES ?= 2
