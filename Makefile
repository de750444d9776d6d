BUILD ?=
TEST ?=
SEED ?= 1
JOBS ?= $(shell nproc)
COVERAGE ?=

SMALL_PARAMS := -GNUM_CHANNELS=8 -GNUM_LANES=1
LARGE_PARAMS := -GNUM_CHANNELS=32 -GNUM_LANES=2
LINT_BUILDS := $(if $(BUILD),$(BUILD),small large)
PARAMS_small := $(SMALL_PARAMS)
PARAMS_large := $(LARGE_PARAMS)

export TMPDIR := /tmp

.PHONY: all lint test elab synth pnr formal coverage mutants mutants-ci format clean

all: lint test elab

lint:
	@set -e; for b in $(LINT_BUILDS); do \
	  echo "verilator lint, $$b build"; \
	  verilator --lint-only -Wall -Irtl/include $(PARAMS_$$b) --top-module mcd_top \
	    rtl/lint/waivers.vlt -f rtl/mcd.f; \
	  echo "slang lint, $$b build"; \
	  slang -q --std 1800-2017 -Irtl/include $$(echo $(PARAMS_$$b) | sed 's/-G/-G /g') \
	    --top mcd_top -f rtl/mcd.f; \
	done
	@echo "lint clean"

test:
	python3 scripts/run_tests.py $(if $(COVERAGE),--coverage) --seed $(SEED) -j $(JOBS) \
	  $(if $(BUILD),--build $(BUILD)) $(if $(TEST),--test $(TEST))

elab:
	@mkdir -p build; set -e; for b in $(LINT_BUILDS); do \
	  echo "yosys elaboration, $$b build"; \
	  yosys -q -l build/elab_$$b.log -p "read_slang -Irtl/include $$(echo $(PARAMS_$$b) | sed 's/-G/-G /g') --top mcd_top -f rtl/mcd.f; \
	    hierarchy -check -top mcd_top; proc; flatten; opt_clean; \
	    check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	    || (mkdir -p build; echo "elab failed for $$b build"; exit 1); \
	done
	@echo "elab clean"

synth:
	$(MAKE) -C syn synth BUILD=$(if $(BUILD),$(BUILD),large)

pnr:
	$(MAKE) -C syn pnr BUILD=$(if $(BUILD),$(BUILD),small)

formal:
	$(MAKE) -C dv/formal -j 3 JOBS=2

coverage:
	$(MAKE) test COVERAGE=1

mutants:
	python3 scripts/mutants.py run -j $(JOBS)

mutants-ci:
	python3 scripts/mutants.py run --ci -j $(JOBS)

format:
	verible-verilog-format --inplace rtl/*.v rtl/sva/*.sv

clean:
	rm -rf build
