# large8 is the large build cut to 8 channels for layout
ifeq ($(BUILD),large)
MCD_NUM_CHANNELS := 32
MCD_NUM_LANES := 2
else ifeq ($(BUILD),large8)
MCD_NUM_CHANNELS := 8
MCD_NUM_LANES := 2
else ifeq ($(BUILD),small)
MCD_NUM_CHANNELS := 8
MCD_NUM_LANES := 1
else
$(error BUILD must be small, large or large8)
endif

# every register file shape that mcd_ram_1r1w can pick, whichever the arrays use
MCD_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# UNIT names one unit module to lay out alone, with the build's parameters
# (slang ignores those that the module does not declare)
UNIT ?=
# UNIT_PARAMS sets further parameters of that unit as NAME=VALUE words (CH=3
# for the tuner of channel 3), and each such variant has its own work folder.
UNIT_PARAMS ?=
MCD_VARIANT := $(UNIT)$(subst =,,$(addprefix _,$(UNIT_PARAMS)))
# Only mcd_sched, mcd_out and mcd_ctl change with the lane count, so large8
# lays out those three and the lane units are taken from the small build.
ifeq ($(BUILD),large8)
MCD_UNITS := mcd_out mcd_sched mcd_ctl
else
MCD_UNITS := mcd_in mcd_ddc_gain mcd_ddc mcd_out mcd_car mcd_demap mcd_sched mcd_tim \
  mcd_ctl mcd_mf mcd_chflt mcd_eq
endif
MCD_DESIGN := $(if $(UNIT),$(UNIT),mcd_top)
MCD_NICKNAME := $(if $(UNIT),$(UNIT)_$(BUILD),mcd_$(BUILD))
