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

# the crossbar's 3,506 pins do not fit round a die sized for its cells at
# 40%, where pin placement gives up
ifeq ($(DESIGN_NAME),tmg_xt)
export CORE_UTILIZATION = 8
endif

# repair before routing leaves room for the slew, load and hold time that
# routed wires change. with 20% and no hold margin the lane ended with 3 slew
# and 76 hold violations, with these settings with none and 7, which the
# repair after detailed routing below is there to clear.
export SLEW_MARGIN = 35
export CAP_MARGIN = 20
export HOLD_SLACK_MARGIN = 40

# lane and readout lane as blocks of the small build. they route up to M5
# and bring their supply out on M5, where the top's M6 straps cross them.
# the top's signal wires go round them, because M6 and M7 are blocked over
# the blocks (POST_PDN_TCL of the top). the four layers left route about
# three quarters of what six do, so the blocks are placed at 30% instead of
# 40%.
ifneq ($(filter tmg_lane tmg_ro,$(DESIGN_NAME)),)
export CORE_UTILIZATION = 30
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(TMG_ROOT)/syn/pdn_block.tcl
export IO_PLACER_H = M4
export IO_PLACER_V = M5

# every branch behind a clock gate is balanced against the ungated registers,
# so that the block ports, timed from an ungated register, hold for the gated
# ones too. the list replaces the flow's own, whose two options it repeats.
# CTS_TOOL_ARGS adds the router's own options for the blocks' trees.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -balance_levels $(CTS_TOOL_ARGS)
endif

# the readout lane keeps 10 ps of hold in hand. with 40 ps the repair after
# the clock tree padded 26,853 of its endpoints with 27,836 hold buffers,
# although the worst of them that failed hold missed by 6 ps.
ifeq ($(DESIGN_NAME),tmg_ro)
export HOLD_SLACK_MARGIN = 10
endif

# the small build's top places two lanes and one readout lane from the
# abstracts and timing models of their own layouts, found in BLOCK_DIR
ifeq ($(DESIGN_NAME),tmg_top)
BLOCKS_LAID_OUT = tmg_lane tmg_ro
ifeq ($(BLOCK_DIR),)
$(error BLOCK_DIR must name the folder of the abstracts of $(BLOCKS_LAID_OUT))
endif
export ADDITIONAL_LEFS += $(foreach block,$(BLOCKS_LAID_OUT),$(BLOCK_DIR)/$(block).lef)
export ADDITIONAL_GDS = $(foreach block,$(BLOCKS_LAID_OUT),$(BLOCK_DIR)/$(block).gds)
export WC_LIB_FILES += $(foreach block,$(BLOCKS_LAID_OUT),$(BLOCK_DIR)/$(block)_WC.lib)
export BC_LIB_FILES += $(foreach block,$(BLOCKS_LAID_OUT),$(BLOCK_DIR)/$(block)_BC.lib)
export PDN_TCL = $(TMG_ROOT)/syn/pdn_top.tcl
export POST_PDN_TCL = $(TMG_ROOT)/syn/top_obstructions.tcl
export MACRO_PLACE_HALO = 10 10
export CORE_UTILIZATION = 55

# the blocks stand in three quadrants of the core with channels of about
# 55 um between them and along the core edges, turned so that the edges with
# their ports to the top's logic face the channels into the fourth quadrant,
# where that logic stands (syn/top_macros.tcl). with the macro placer's own arrangement, global
# routing ended in congestion beside the readout lane, where 97 nets had an
# edge of 102 tracks to cross. a row of the blocks along the bottom of a die
# twice as wide as tall routed globally, but missed setup by 359 ps on the
# ports of the lane farthest from the logic.
export MACRO_PLACEMENT_TCL = $(TMG_ROOT)/syn/top_macros.tcl

# the top's clock tree is balanced against the latency inside the blocks,
# which their timing models give at the block clock pins, so that a register
# of the top and one of a block take the clock together. with the blocks'
# latency ignored, the repairs put 24,241 hold buffers on the paths into the
# blocks. override, so that no CTS_ARGS from the command line or the
# environment reaches the top's tree. CTS_TOOL_ARGS adds the router's own
# options, as for the blocks.
override export CTS_ARGS = -sink_clustering_enable -repair_clock_nets $(CTS_TOOL_ARGS)
endif

# hold, setup and limits repaired once more on the routed, extracted design
export POST_DETAIL_ROUTE_TCL = $(TMG_ROOT)/tools/post_route.tcl
