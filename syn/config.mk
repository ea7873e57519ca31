# OpenROAD flow settings for the large build on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM    = asap7

# `make pnr` names one block in PNR_UNIT and takes its settings from the
# table in syn/blocks.mk. Without it, this is the whole large build.
include $(SYN_DIR)/blocks.mk
# The project Makefile includes this file too and exports the whole build's
# names, so a block sets its own unconditionally.
ifneq ($(PNR_UNIT),)
export DESIGN_NAME        = $(or $(PNR_MODULE_$(PNR_UNIT)),$(PNR_UNIT))
export DESIGN_NICKNAME    = $(PNR_UNIT)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS_$(PNR_UNIT))
else
export DESIGN_NAME ?= psb_top_large
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
endif

# sources, in the order of the large build's file list and the common list
# it includes
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -hv -e '^[[:space:]]*//' -e '^-F' \
	$(RTL_DIR)/psb_common.f $(RTL_DIR)/psb_large.f))
export SDC_FILE      = $(abspath $(SYN_DIR)/constraint.sdc)

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_DEFINES    = -D PSB_FAKERAM
export SYNTH_SLANG_ARGS   = --max-constexpr-steps 10000000

# Each unit above the platform's keep size is mapped in its own ABC run. The
# whole flat design in one run took more than twice as long. A layout block is
# small enough to map flat.
ifneq ($(PNR_UNIT),)
export SYNTH_HIERARCHICAL = 0
else
export SYNTH_HIERARCHICAL = 1
endif

# The wrappers' arrays go to these macros. They are blackboxed in synthesis,
# and the models in syn/models stand in for them in `make synth-models`.
FAKERAMS = fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram_512x8 \
	fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
WC_BLOCK_LIBS =
BC_BLOCK_LIBS =

# A block that contains other laid-out blocks takes them as macros, from the
# abstracts that their own runs wrote into the same work folder. Their
# instances pass parameters, which a cell read from a timing library does not
# have, so synthesis blackboxes them by name and only timing reads their
# libraries.
ifneq ($(PNR_MACROS_$(PNR_UNIT)),)
PNR_RESULTS = $(WORK_HOME)/results/$(PLATFORM)
export ADDITIONAL_LEFS += $(foreach block,$(PNR_MACROS_$(PNR_UNIT)),$(PNR_RESULTS)/$(block)/base/$(block).lef)
export ADDITIONAL_GDS  += $(foreach block,$(PNR_MACROS_$(PNR_UNIT)),$(PNR_RESULTS)/$(block)/base/6_final.gds)
WC_BLOCK_LIBS = $(foreach block,$(PNR_MACROS_$(PNR_UNIT)),$(PNR_RESULTS)/$(block)/base/$(block)_WC.lib)
BC_BLOCK_LIBS = $(foreach block,$(PNR_MACROS_$(PNR_UNIT)),$(PNR_RESULTS)/$(block)/base/$(block)_BC.lib)
export SYNTH_BLACKBOXES = $(PNR_MACROS_$(PNR_UNIT))
export SYNTH_CANONICALIZE_TCL = $(abspath $(SYN_DIR)/macro_params.tcl)
# The flow clears SYNTH_BLACKBOXES outside synthesis, so the power grid
# script gets the names of the macro blocks under a name of our own.
export PNR_MACRO_BLOCKS = $(PNR_MACROS_$(PNR_UNIT))
export PDN_TCL = $(abspath $(SYN_DIR)/pdn_blocks.tcl)
# room between core and die for the ring of that grid, 1.66 µm wide
export CORE_MARGIN = 2
endif

# A block that another one places as a macro takes the platform's grid for a
# block, with its ring and pins on M4 and M5, and routes below M6, which is
# left to its parent's straps.
# Two fewer routing layers leave about a third less room for wires, so such
# a block is spread to 30% unless its row says otherwise.
PNR_MACRO_UNIT = $(filter $(PNR_UNIT),$(foreach block,$(PNR_BLOCKS),$(PNR_MACROS_$(block))))
ifneq ($(PNR_MACRO_UNIT),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Hold is repaired to 20 ps above zero, or a block's own margin. The repair
# after global routing works from estimated wire loads, and the routed
# psb_bchdec_syn and psb_bchenc lost up to 16 ps of hold slack at their
# outputs against it.
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),20)
export PNR_GRT_HOLD_MARGIN = $(or $(PNR_GRT_HOLD_MARGIN_$(PNR_UNIT)),$(HOLD_SLACK_MARGIN))

# slow and fast corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(WC_BLOCK_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BC_BLOCK_LIBS)

# Adders go through the generic Kogge-Stone carry map and not the
# platform's full-adder cells.
export ADDER_MAP_FILE :=

# floorplan, from the block's row of syn/blocks.mk where it has one
export MACRO_PLACE_HALO = $(or $(PNR_HALO_$(PNR_UNIT)),2 2)
ifneq ($(PNR_ROWS_HALO_$(PNR_UNIT)),)
export MACRO_ROWS_HALO_X = $(word 1,$(PNR_ROWS_HALO_$(PNR_UNIT)))
export MACRO_ROWS_HALO_Y = $(word 2,$(PNR_ROWS_HALO_$(PNR_UNIT)))
endif
ifneq ($(PNR_DIE_$(PNR_UNIT)),)
export DIE_AREA  = $(PNR_DIE_$(PNR_UNIT))
export CORE_AREA = $(PNR_CORE_$(PNR_UNIT))
export CORE_UTILIZATION =
else
export CORE_UTILIZATION = $(or $(PNR_UTIL_$(PNR_UNIT)),$(if $(PNR_MACRO_UNIT),30,40))
endif
ifneq ($(PNR_UNIT),)
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)/pnr_report.tcl)
export PNR_LATENCY = $(or $(PNR_LATENCY_$(PNR_UNIT)),60 123)
# Repair in clock tree synthesis runs from the step's hook, once the unit
# clock has taken the insertion delays of the tree just built, and global
# routing updates them again and repairs once more.
ifneq ($(PNR_TREE_UPDATE_$(PNR_UNIT)),0)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(abspath $(SYN_DIR)/cts_post.tcl)
export POST_GLOBAL_ROUTE_TCL = $(abspath $(SYN_DIR)/grt_post.tcl)
# The hook then does the repair of global routing alone (PNR_GRT_REROUTE).
ifeq ($(PNR_GRT_REROUTE_$(PNR_UNIT)),1)
export SKIP_INCREMENTAL_REPAIR = 1
endif
endif
endif
ifneq ($(PNR_CTS_ARGS_$(PNR_UNIT)),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets $(PNR_CTS_ARGS_$(PNR_UNIT))
endif
ifneq ($(PNR_MACRO_PLACEMENT_$(PNR_UNIT)),)
export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR)/$(PNR_MACRO_PLACEMENT_$(PNR_UNIT)))
endif
ifneq ($(PNR_DENSITY_$(PNR_UNIT)),)
export PLACE_DENSITY = $(PNR_DENSITY_$(PNR_UNIT))
endif
