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
