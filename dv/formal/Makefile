SBY_FILES := $(wildcard */*.sby)
ROOT := $(abspath ../..)
WORK := $(ROOT)/build/formal
JOBS ?= 2
TIMEOUT ?= 3600
PROOFS := $(patsubst %.sby,%.proof,$(SBY_FILES))

# sby exits non-zero unless every task of a file passes, so an undecided
# proof fails the target, and so does a run cut by the time-out
.PHONY: all $(PROOFS)
all: $(PROOFS)
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@echo "formal: every task of $(SBY_FILES) passed"

$(PROOFS):
	@mkdir -p $(WORK)
	@cd $(dir $@) && TMPDIR=/tmp timeout $(TIMEOUT) sby -f -j $(JOBS) \
	  --prefix $(WORK)/$(basename $(notdir $@)) $(basename $(notdir $@)).sby \
	  > $(WORK)/$(basename $(notdir $@)).log 2>&1; \
	status=$$?; grep -h "DONE\|summary" $(WORK)/$(basename $(notdir $@)).log | sed 's/^/$(notdir $@): /'; \
	test $$status -eq 0 || { echo "sby $@ failed with status $$status, see $(WORK)/$(basename $(notdir $@)).log"; exit 1; }
