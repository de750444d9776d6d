SBY_FILES := $(wildcard */*.sby)

# sby exits non-zero unless every task of a file passes, so an undecided
# proof fails the target
.PHONY: all
all:
	@test -n "$(SBY_FILES)" || { echo "no proofs found"; exit 1; }
	@set -e; for f in $(SBY_FILES); do \
	  echo "sby $$f"; \
	  (cd $$(dirname $$f) && TMPDIR=/tmp sby -f $$(basename $$f)); \
	done
