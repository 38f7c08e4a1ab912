# OpenROAD flow configuration for mnr_top on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= mnr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

MNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MNR_FILE_LIST ?= $(MNR_ROOT)/rtl/mnr_top.f

export VERILOG_FILES = $(addprefix $(MNR_ROOT)/,$(shell grep -v '^\s*[#+/-]' $(MNR_FILE_LIST) | grep -v '^\s*$$'))
export VERILOG_DEFINES = -DMNR_ASAP7_MACROS
export SDC_FILE = $(MNR_ROOT)/syn/constraint.sdc

# Front end and synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Register-file macros behind the RAM wrapper
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
