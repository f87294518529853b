# Shared OpenROAD flow settings for every unit

PKD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PKD_LANES ?= 1

# A submodule of the unit can be the top, with its own parameters and without LANES
PKD_TOP ?= pkd_$(PKD_UNIT)

export PLATFORM = asap7
export DESIGN_NAME = $(PKD_TOP)
export DESIGN_NICKNAME = $(PKD_TOP)

# Sources, with the macro path of the RAM wrappers
export VERILOG_FILES = $(sort $(wildcard $(PKD_ROOT)/rtl/$(PKD_UNIT)/*.v)) \
    $(sort $(wildcard $(PKD_ROOT)/rtl/common/*.v)) \
    $(sort $(wildcard $(PKD_ROOT)/rtl/common/macros/*.v))
export VERILOG_INCLUDE_DIRS = $(PKD_ROOT)/rtl/include
export VERILOG_DEFINES = -DPKD_SYNTH_MACROS
export VERILOG_TOP_PARAMS = $(if $(filter pkd_$(PKD_UNIT),$(PKD_TOP)),LANES $(PKD_LANES)) $(PKD_TOP_PARAMS)
export SDC_FILE = $(PKD_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# ASAP7 corners and macros
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

PKD_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
    fakeram7_2048x39 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PKD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PKD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
