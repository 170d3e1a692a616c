SGN_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= sgn_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# SOURCES
# VERILOG_FILES is the list of rtl/sgn.f in order, passed in by syn/flow.mk.
ifeq ($(strip $(VERILOG_FILES)),)
  $(error VERILOG_FILES is empty: run the flow through make synth or make pnr)
endif
export SDC_FILE = $(SGN_SYN_DIR)/constraints.sdc

# SYNTHESIS
# A unit has interface ports, which slang accepts at the top only with this option.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
# Keep the unit boundaries, so that ABC maps one module at a time and every unit's cells can be
# counted. ABC on the flat top does not finish in reasonable time.
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x32.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
