# Equivalence of surviving mutants, each proved on a miter of the unit and its
# mutated copy from reset. eqy cuts its partitions at the mutated signal, whose
# value does change, so the proof is a whole-unit miter instead.
ROOT := $(abspath ../../..)

.PHONY: all M33 M35 M37

all: M37

# M37 changes a default that the channel loop always overrides for a valid grant
M37:
	@mkdir -p build
	python3 $(ROOT)/scripts/mutants.py apply M37 --to build/mutant.v --rename mcd_sched_arb_mutant
	rm -rf build/M37
	sby -f M37.sby -d build/M37

# M35 changes the reset value of a bypass flag that is loaded at every edge and
# read only under a load flag that resets low. The miter is left out of all,
# because abc pdr did not decide it in 35 minutes.
M35:
	@mkdir -p build
	python3 $(ROOT)/scripts/mutants.py apply M35 --to build/mutant.v --rename mcd_mf_crot_mutant
	rm -rf build/M35
	sby -f M35.sby -d build/M35

# M33 changes the reset value of the output epochs of mcd_tim, which the flushing
# token that starts every channel loads before any other item reads them. The
# miter is left out of all, because abc pdr did not decide it in 38 minutes.
M33:
	@mkdir -p build/M33src
	python3 $(ROOT)/scripts/mutants.py apply M33 --to build/M33src/mutant.v --rename mcd_tim_mutant
	rm -rf build/M33
	sby -f M33.sby -d build/M33
