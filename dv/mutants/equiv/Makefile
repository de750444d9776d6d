# Equivalence of surviving mutants, each proved on a miter of the unit and its
# mutated copy from reset. eqy cuts its partitions at the mutated signal, whose
# value does change, so the proof is a whole-unit miter instead.
ROOT := $(abspath ../../..)

.PHONY: all M37

all: M37

# M37 changes a default that the channel loop always overrides for a valid grant
M37:
	@mkdir -p build
	python3 $(ROOT)/scripts/mutants.py apply M37 --to build/mutant.v --rename mcd_sched_arb_mutant
	rm -rf build/M37
	sby -f M37.sby -d build/M37
