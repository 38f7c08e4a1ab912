# OpenROAD flow configuration for Menorca-UWB on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= mnr_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

MNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MNR_FILE_LIST ?= $(MNR_ROOT)/rtl/mnr_top.f

export VERILOG_FILES = $(addprefix $(MNR_ROOT)/,$(shell grep -v '^\s*[#+/-]' $(MNR_FILE_LIST) | grep -v '^\s*$$'))
export VERILOG_DEFINES = -DMNR_ASAP7_MACROS
export SDC_FILE = $(MNR_ROOT)/syn/constraint.sdc

# Front end and synthesis
# The correlator adder trees unroll past the default slang loop limit. Without
# instance caching, slang writes a module of its own for every instance, and
# ABC maps the six correlator lanes, six engine updates and four notches once
# per copy. With it, identical instances share one module that is mapped once.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit 100000 --disable-instance-caching=false
export SYNTH_ARGS = -noabc

# Map each module above 5,000 gate equivalents on its own. ABC on the whole
# flattened design did not finish within 70 minutes.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 5000
export ADDER_MAP_FILE :=

# Allow the correlator delay line (1,011 slots of 16 bits) past the default
# 4,096-bit memory guard. It is read at every slot, so it must stay in flops.
export SYNTH_MEMORY_MAX_BITS = 16384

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

# Layout repair
# Repair hold to 20 ps above zero at both corners. Detailed-route parasitics
# take a few picoseconds from paths that met hold exactly on the global route.
export HOLD_SLACK_MARGIN ?= 20
