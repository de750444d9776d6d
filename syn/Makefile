BUILD ?= small
NUM_CORES ?= $(shell nproc)

MCD_ROOT := $(abspath ..)

include builds.mk

WORK ?= $(MCD_ROOT)/build/orfs/$(BUILD)$(if $(UNIT),/$(MCD_VARIANT))
REPORTS := $(WORK)/reports/asap7/$(MCD_NICKNAME)/base
RESULTS := $(WORK)/results/asap7/$(MCD_NICKNAME)/base

SOURCES := $(WORK)/mcd_sources.txt

ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(MCD_ROOT)/syn/config.mk BUILD=$(BUILD) UNIT=$(UNIT) \
  UNIT_PARAMS='$(UNIT_PARAMS)' WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)

export TMPDIR := /tmp

.SHELLFLAGS := -e -o pipefail -c
SHELL := /bin/bash

.PHONY: synth synth-netlist synth-timing pnr check-flow sources

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; }
	@command -v openroad >/dev/null && command -v yosys >/dev/null || { echo "openroad or yosys not on PATH"; exit 1; }

# The file list is what slang reaches from the top (mcd_top or the unit),
# searching rtl/ for modules that rtl/mcd.f does not name yet. The macro models
# only stand in for the Liberty views and are dropped from the list. Only the
# whole build is compared with rtl/mcd.f.
sources: check-flow
	@mkdir -p $(WORK) $(REPORTS)
	git -C $(MCD_ROOT) describe --always --dirty > $(WORK)/commit.txt
	cd $(MCD_ROOT) && slang -q --std 1800-2017 -Irtl/include -D SYNTHESIS -DMCD_ASAP7_MACROS \
	  -G NUM_CHANNELS=$(MCD_NUM_CHANNELS) -G NUM_LANES=$(MCD_NUM_LANES) \
	  $(addprefix -G ,$(UNIT_PARAMS)) --top $(MCD_DESIGN) \
	  -y rtl -f rtl/mcd.f syn/models/fakeregfile.v \
	  --Mmodule $(SOURCES).deps --depfile-trim
	tr ' ' '\n' < $(SOURCES).deps | grep '^rtl/' > $(SOURCES)
	@echo "$$(wc -l < $(SOURCES)) source files reached from $(MCD_DESIGN)"
ifeq ($(UNIT),)
	@grep -v '^ *$$' $(MCD_ROOT)/rtl/mcd.f | sort > $(SOURCES).listed
	@sort $(SOURCES) | comm -23 - $(SOURCES).listed > $(REPORTS)/synth_sources_missing.txt
	@sort $(SOURCES) | comm -13 - $(SOURCES).listed > $(REPORTS)/synth_sources_unused.txt
	@if [ -s $(REPORTS)/synth_sources_missing.txt ]; then \
	  echo "missing from rtl/mcd.f:"; sed 's/^/  /' $(REPORTS)/synth_sources_missing.txt; fi
	@if [ -s $(REPORTS)/synth_sources_unused.txt ]; then \
	  echo "in rtl/mcd.f but not reached:"; sed 's/^/  /' $(REPORTS)/synth_sources_unused.txt; fi
endif

synth-netlist: check-flow sources
	$(ORFS) synth
	@test -s $(RESULTS)/1_2_yosys.v || { echo "netlist missing"; exit 1; }
	@test -s $(REPORTS)/synth_stat.txt || { echo "synth_stat.txt missing"; exit 1; }

# Every section must be present, so a report cut short by an error fails.
synth-timing: synth-netlist
	rm -f $(REPORTS)/synth_timing_wc.rpt
	$(ORFS) run RUN_SCRIPT=$(MCD_ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_timing_wc
	@for s in "cells" "flops" "macros" "latches" "units" "setup wns" "setup tns" "hold wns" "failing endpoints" "worst paths" "setup checks" "end of report"; do \
	  grep -q "^$$s" $(REPORTS)/synth_timing_wc.rpt || { echo "synth_timing_wc.rpt has no '$$s' section"; exit 1; }; \
	done

synth: synth-timing
	@sed -n '/^cells/,/^worst paths/p' $(REPORTS)/synth_timing_wc.rpt
	@sed -n '/^worst paths/,/^$$/p' $(REPORTS)/synth_timing_wc.rpt | tail -n +2

# The whole small build and the large build at 8 channels are far past what
# routes in the memory of a 24 GB machine, so the blocks are laid out unit by
# unit from this config and SDC, smallest first. UNIT names one of them.
ifeq ($(UNIT),)
pnr:
	status=0; for unit in $(MCD_UNITS); do $(MAKE) pnr BUILD=$(BUILD) UNIT=$$unit || status=1; done; exit $$status
else
pnr: check-flow sources
	$(ORFS) finish
	rm -f $(REPORTS)/signoff.rpt
	$(ORFS) run RUN_SCRIPT=$(MCD_ROOT)/syn/signoff.tcl RUN_LOG_NAME_STEM=6_signoff
	@for s in "unrouted nets" "drc violations" "WC setup wns" "WC hold wns" "BC setup wns" "BC hold wns"; do \
	  grep -Eq "^(pass|fail) $$s" $(REPORTS)/signoff.rpt || { echo "signoff.rpt has no '$$s' line"; exit 1; }; \
	done
	@grep -q "^end of report" $(REPORTS)/signoff.rpt || { echo "signoff.rpt is cut short"; exit 1; }
	@$(ORFS) elapsed | tail -n +2
	@sed -n '/^cells/,/^$$/p' $(REPORTS)/signoff.rpt
	@! grep -q "^fail" $(REPORTS)/signoff.rpt
endif
