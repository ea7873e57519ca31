# OpenROAD flow settings for the large build on ASAP7

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export PLATFORM    = asap7
export DESIGN_NAME ?= psb_top_large
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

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
# whole flat design in one run took more than twice as long.
export SYNTH_HIERARCHICAL = 1

# The wrappers' arrays go to these macros. They are blackboxed in synthesis,
# and the models in syn/models stand in for them in `make synth-models`.
FAKERAMS = fakeram7_2048x39 fakeram7_256x32 fakeram_256x64 fakeram_512x8 \
	fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow and fast corners
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adders go through the generic Kogge-Stone carry map and not the
# platform's full-adder cells.
export ADDER_MAP_FILE :=

# floorplan
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
