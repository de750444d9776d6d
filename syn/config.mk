MCD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(MCD_ROOT)/syn/builds.mk

export DESIGN_NAME = $(MCD_DESIGN)
export PLATFORM = asap7
export DESIGN_NICKNAME = $(MCD_NICKNAME)

# The source list is the set of files that the top reaches, written by the
# sources step of syn/Makefile, because rtl/mcd.f can lag behind new modules.
MCD_SOURCES := $(WORK_HOME)/mcd_sources.txt
ifeq ($(wildcard $(MCD_SOURCES)),)
$(error $(MCD_SOURCES) not found, run make -C syn sources BUILD=$(BUILD) UNIT=$(UNIT))
endif

export VERILOG_FILES = $(addprefix $(MCD_ROOT)/,$(shell cat $(MCD_SOURCES)))
export VERILOG_INCLUDE_DIRS = $(MCD_ROOT)/rtl/include
export VERILOG_DEFINES = -DMCD_ASAP7_MACROS
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(MCD_NUM_CHANNELS) NUM_LANES $(MCD_NUM_LANES) \
  $(subst =, ,$(UNIT_PARAMS))
export SDC_FILE = $(MCD_ROOT)/syn/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# Yosys runs its generic ABC pass ahead of the cell mapping (no -noabc in
# SYNTH_ARGS), and cells are mapped for area, because the pipelined paths leave
# slack at the slow corner. On one tuner the generic pass took the count from
# 20,500 to 14,000 cells.
export SYNTH_ARGS =
export ABC_AREA = 1

# The flow adds a Kogge-Stone carry map unless operation arguments are named,
# and Brent-Kung adders meet the clock in a fifth fewer cells, so -booth is
# named. In the hierarchical flow the multipliers are already macc cells when
# the Booth pass runs, so it maps none of them. Booth recoding applied earlier,
# in the canonicalize step, made the tuner mixer larger (5,500 cells against
# 4,850), so the macc mapping is kept.
export SYNTH_OPERATIONS_ARGS = -booth

# The largest constant table is the matched-filter coefficient ROM
# (mcd_mf_coef_rom, 64 words of 280 bits, 17,920 bits), which is built from
# logic and has no macro form, so the memory limit is its size. Every RAM above
# 4,096 bits is mapped to macros by mcd_ram_1r1w before this check. In the large
# build the limit also passes the arrival-time array of mcd_sched (8,192 bits,
# one write port per channel), which is a register array.
export SYNTH_MEMORY_MAX_BITS = 17920

# macros
# The register file shapes that mcd_ram_1r1w picks depend on the array depths,
# which grow with the channel count, so builds.mk lists every shape.
export ADDITIONAL_LEFS = $(foreach macro,$(MCD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MCD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
# The core of mcd_out at 35% is lower than its 128x64 register file with the
# halo, so that unit is placed at 25%. At 35% the power grid of mcd_eq left an
# unrepaired M2 channel beside a register file at the core edge, so that unit
# is placed at 33%.
export CORE_UTILIZATION = $(if $(filter mcd_out,$(UNIT)),25,$(if $(filter mcd_eq,$(UNIT)),33,35))
export PLACE_DENSITY = 0.55

# Hold is repaired on estimated parasitics and signed off on extracted ones,
# which left flop-to-flop paths a few picoseconds short at the fast corner, so
# hold repair aims 20 ps past zero.
export HOLD_SLACK_MARGIN = $(if $(filter mcd_chflt,$(UNIT)),50,20)

# The half-band lines of mcd_chflt place 57 register files in rows, and with
# four macro clock pins per leaf up to 50 um apart the extracted clock reached
# some write clocks 350 ps after the flops feeding them, which failed hold at
# the fast corner. Leaves of two pins at most 20 um apart, and a wider hold
# margin for the extraction error, are used for that unit.
ifeq ($(UNIT),mcd_chflt)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 20
endif
