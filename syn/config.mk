# OpenROAD flow configuration of bf_bridge on ASAP7

export PLATFORM    = asap7
export DESIGN_NAME = bf_bridge
export DESIGN_NICKNAME = bf_bridge

BRIDGE_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# The file lists name other lists with -f, and slang wants plain files
bf_expand = $(foreach line,$(shell cat $(1)),$(if $(filter -f,$(line)),,$(if $(filter %.f,$(line)),$(call bf_expand,$(BRIDGE_HOME)/$(line)),$(BRIDGE_HOME)/$(line))))
export VERILOG_FILES = $(call bf_expand,$(BRIDGE_HOME)/rtl/bf_bridge.f) \
                      $(call bf_expand,$(BRIDGE_HOME)/rtl/common/ram_tiles.f)
export SDC_FILE      = $(BRIDGE_HOME)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export SYNTH_HIERARCHICAL ?= 0
export VERILOG_DEFINES    ?= -D BF_RAM_MACROS

# The clock-crossing FIFOs of the MACs (up to 64 x 111 bits) and the group
# registers of the cell RAM read (16 x 576 bits) are flop arrays, which the
# check of memory size would otherwise refuse.
export SYNTH_MEMORY_MAX_BITS = 9216

# ABC's delay target. The flow would take the first -period of the SDC, which
# is a Tcl variable there, so ABC ran without a target.
export ABC_CLOCK_PERIOD_IN_PS = 3200

# Slow corner for synthesis, both corners for timing
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register file tiles behind bf_ram_1r1w and bf_ram_1p
RAM_TILES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach tile,$(RAM_TILES),$(PLATFORM_DIR)/lef/$(tile).lef)
export ADDITIONAL_LIBS = $(foreach tile,$(RAM_TILES),$(PLATFORM_DIR)/lib/NLDM/$(tile).lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50
