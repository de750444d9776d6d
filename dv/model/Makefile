OUT ?= ../../build/dv/model
CFLAGS ?= -std=gnu11 -O2 -Wall

SRC := mcd_cfg.c mcd_gen.c mcd_chain.c mcd_dpi.c model_test.c

.PHONY: test lock-sweep

$(OUT)/model_test: $(SRC) mcd_model.h mcd_chain.h mcd_eq_seed.h mcd_rng.h ../../sw/mcd_regs.h
	mkdir -p $(OUT)
	$(CC) $(CFLAGS) $(SRC) -lm -o $@

test: $(OUT)/model_test
	cd ../.. && $(abspath $(OUT))/model_test 1

# seeds 1 to 160 in chunks of 20
SWEEP_FIRST := 1 21 41 61 81 101 121 141

lock-sweep: $(addprefix lock-sweep-,$(SWEEP_FIRST))

lock-sweep-%: $(OUT)/model_test
	cd ../.. && $(abspath $(OUT))/model_test $* lock_sweep_qpsk_6db 20
