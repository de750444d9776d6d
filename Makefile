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

GATE_NETLIST ?= build/orfs/small/results/asap7/mcd_small/base/1_2_yosys.v
ASAP7_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))

export TMPDIR := /tmp

.PHONY: all lint test elab synth pnr gate-test gate-reset formal coverage mutants mutants-ci lock-sweep format clean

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

# netlist of make synth BUILD=small
gate-test:
	python3 dv/gate/run_gate.py --netlist $(GATE_NETLIST) --seed $(SEED) \
	  --test $(if $(TEST),$(TEST),bringup_8psk_lane0)

gate-reset:
	@test -s $(GATE_NETLIST) && test -n "$(ASAP7_CELLS)" \
	  || { echo "$(GATE_NETLIST) or the ASAP7 cell models not found"; exit 1; }
	@mkdir -p build/gate
	iverilog -g2012 -o build/gate/reset.vvp -s tb_reset dv/gate/tb_reset.sv $(GATE_NETLIST) \
	  $(ASAP7_CELLS) syn/models/fakeregfile.v
	vvp -n build/gate/reset.vvp | tee build/gate/reset.log
	@grep -q "^RESET CHECK PASSED" build/gate/reset.log

formal:
	$(MAKE) -C dv/formal -j 3 JOBS=2

coverage:
	$(MAKE) test COVERAGE=1

mutants:
	python3 scripts/mutants.py run -j $(JOBS)

mutants-ci:
	python3 scripts/mutants.py run --ci -j $(JOBS)

# outside CI
lock-sweep:
	$(MAKE) -C dv/model -j $(JOBS) -Otarget lock-sweep

format:
	verible-verilog-format --inplace rtl/*.v rtl/sva/*.sv

clean:
	rm -rf build
