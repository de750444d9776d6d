export DESIGN_NAME = mcd_top
export PLATFORM = asap7
export DESIGN_NICKNAME = mcd_$(BUILD)

MCD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(MCD_ROOT)/syn/builds.mk

# The source list is the set of files that the top reaches, written by the
# sources step of syn/Makefile, because rtl/mcd.f can lag behind new modules.
MCD_SOURCES := $(WORK_HOME)/mcd_sources.txt
ifeq ($(wildcard $(MCD_SOURCES)),)
$(error $(MCD_SOURCES) not found, run make -C syn sources BUILD=$(BUILD))
endif

export VERILOG_FILES = $(addprefix $(MCD_ROOT)/,$(shell cat $(MCD_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(MCD_ROOT)/rtl/include
export VERILOG_DEFINES = -DMCD_ASAP7_MACROS
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(MCD_NUM_CHANNELS) NUM_LANES $(MCD_NUM_LANES)
export SDC_FILE = $(MCD_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
