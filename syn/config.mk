TMG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME ?= tmg_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(TMG_ROOT)/,$(shell cat $(TMG_ROOT)/rtl/tmg_common.f))
export VERILOG_DEFINES = -DTMG_SYNTH_MACROS
export SDC_FILE = $(TMG_ROOT)/syn/tmg.sdc

# memory macros behind tmg_ram_sp
MACROS = fakeram_256x128 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# the host has a port to every memory, so its pins, not its cells, set its size
ifeq ($(DESIGN_NAME),tmg_host)
export CORE_UTILIZATION = 8
endif

# the scheduler's 3,482 pins need a wider die than its cells do
ifeq ($(DESIGN_NAME),tmg_sched)
export CORE_UTILIZATION = 30
endif

# the small build is laid out whole, at about a million cells. placement
# skips its timing-driven passes and repair its last gasp, to shorten a run
# of this size. repair after placement and after the clock tree still runs.
ifeq ($(DESIGN_NAME),tmg_top)
export GPL_TIMING_DRIVEN = 0
export SKIP_LAST_GASP = 1
endif
