SBY_FILES := $(wildcard */*.sby)
ROOT := $(abspath ../..)
WORK := $(ROOT)/build/formal
JOBS ?= 2

# sby exits non-zero unless every task of a file passes, so an undecided
# proof fails the target
.PHONY: all
all:
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@mkdir -p $(WORK)
	@set -e; for f in $(SBY_FILES); do \
	  echo "sby $$f"; \
	  (cd $$(dirname $$f) && TMPDIR=/tmp sby -f -j $(JOBS) \
	    --prefix $(WORK)/$$(basename $$f .sby) $$(basename $$f)); \
	done
