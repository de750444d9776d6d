# mcd

mcd is a multi-carrier demodulator for one 400 MS/s complex baseband input. It
tunes up to 32 BPSK, QPSK or 8PSK carriers anywhere in the band at 0.1 to
40 Msym/s, recovers symbol timing and carrier, and delivers 6-bit soft decisions
per bit on an AXI4-Stream output tagged with the channel. Firmware configures
and retunes channels over APB4 while the others keep running.

```
          +--------+   +-----------------+   +-------------------------------+
s_axis -->| mcd_in |-->| mcd_ddc per ch  |-->| mcd_sched                     |
          +--------+   | NCO, mixer, CIC |   | elastic buffer per channel,   |
                       +-----------------+   | oldest-first arbiter per lane |
                                             +-------------------------------+
                                                 | one item per cycle per lane
  +-----------+  +---------+  +--------+  +--------+  +---------+  +-----------+
->| mcd_chflt |->| mcd_tim |->| mcd_mf |->| mcd_eq |->| mcd_car |->| mcd_demap |-+
  +-----------+  +---------+  +--------+  +--------+  +---------+  +-----------+ |
                                                                               v
apb <-> mcd_ctl (registers, shadow banks, admission, tokens, irq, statistics)  mcd_out --> m_axis
```

## Features

- One clock equal to the input sample rate, one complex 16-bit sample per cycle.
- Per-channel tuner: 32-bit NCO, quarter-wave sine table with Taylor
  correction, complex mixer, five-stage CIC with R from 2 to 64.
- Elastic buffer per channel and an oldest-first arbiter per lane over a
  pipelined max tree, with holdoff rules that keep every symbol-rate loop
  closed.
- Per lane: up to four halfband stages and an anti-alias low-pass that pass a
  10% carrier offset, cubic Farrow interpolator with Gardner timing loop (a
  third, narrower gear for 8PSK below roll-off 0.20), coarse derotator and
  33-tap RRC matched filter with run-time roll-off and its own acquisition
  designs, AGC and 11-tap fractionally spaced equalizer (started from the
  inverse of the CIC droop on an 8PSK channel with hb = 0 below 4 samples per
  symbol), carrier recovery, LLR demapper with MER estimate.
- Carrier recovery per channel: M-th power frequency estimator on the 2-sps
  stream with its lag doubled at every step from 1 to 16 symbols (pull-in of
  10% of Rs for every modulation), taken behind a droop-compensated matched
  filter for hb = 0 below 4 samples per symbol and loaded into the coarse
  derotator ahead of the matched filter, decision-directed PLL that steps to
  its tracking gain as its integrator settles, a carrier lock on the coherent
  average of the M-th power (set against a modulation-independent estimate
  corrected for the CIC droop below 4 samples per symbol, dropped only when
  the carrier is lost or slips keep one sign), slips counted
  with their sign on the turn of the constellation, and a 32-symbol sync-word
  correlator with a programmable match threshold that resolves the phase
  ambiguity. The correlator learns the frame period from two finds of the
  word and turns the channel or sets LOCK only when the word is found again
  where that period predicts it, and a missing word never restarts
  acquisition. STATUS reports the carrier lock apart from
  LOCK.
- Admission refuses a sync word and threshold whose overlap with itself at
  some shift reaches the threshold.
- Shadow and committed register sets, commit tokens that switch every stage on
  a symbol boundary, admission control on lane load and symbol spacing.
- Per-channel output FIFOs. A full FIFO drops and restarts that channel alone.

Two builds share one source: small (8 channels, 1 lane) and large (32 channels,
2 lanes). The register map and port timing are in `doc/interface.rst`, the unit
arithmetic in `doc/units/`, and `sw/mcd_regs.h` is the register header.

## Use

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on both builds |
| `make test` | every unit, top-level and model test; `BUILD=small\|large TEST=name SEED=n` pick one, `COVERAGE=1` builds with coverage and checks it as `make coverage` does |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` against the tests |
| `make -C dv/mutants/equiv` | SymbiYosys proofs that the surviving mutants listed there are equivalent |
| `make formal` | SymbiYosys proofs of the scheduler at 4 channels, every file at once; fails on any failed or undecided task |
| `make coverage` | every test of `make test`, built with coverage, then line, branch and cover-point coverage of each build and of both merged, the merged figures against 90% |
| `make synth BUILD=large` | ASAP7 synthesis with OpenROAD-flow-scripts |
| `make pnr BUILD=small` | ASAP7 place and route, unit by unit; `UNIT=name` picks one, `BUILD=large8` lays out the units that change with the lane count |
| `make gate-test UNIT=name` | one top-level test (bringup_8psk_lane0, seed 1) with that unit's synthesized netlist in place of its RTL, in Verilator; `TEST=name SEED=n` pick another |
| `make gate-units` | `make gate-test` for every unit in turn |
| `make gate-reset` | the netlist of `make synth BUILD=small` started from X in Icarus, through reset and an ID read |
| `make lock-sweep` | the QPSK lock sweep of the fixed-point model over seeds 1 to 160 (1,600 acquisitions) |

The test command is `make test`. CI (`.ci/run`) starts `make lint`, `make
elab`, `make formal`, the mutants (at low priority) and the test command as
`make test COVERAGE=1` (the same as `make coverage`) at once. The last builds
every bench with coverage, runs every test, fails as `make test` does and then
checks coverage. CI prints the time of each step. The flow needs
Verilator 5.052, slang, Yosys with `read_slang` and SymbiYosys on PATH, and
OpenROAD-flow-scripts in `FLOW_HOME` for synthesis and layout.

## Measured results

Each figure names the make target that measured it, at seed 1. Targets are the
requirements' figures.

| figure | target | measured | run |
|---|---|---|---|
| NCO spurs, 9 frequencies | -90 dBc or lower | -99.6 dBc worst | `make test TEST=ddc_nco_spur` |
| MER against the double-precision model, 8PSK at Es/N0 20 dB | within 0.3 dB | 19.65 dB against 19.63 dB | `make test TEST=mer_8psk_20db` |
| double-precision MER, 8PSK at Es/N0 20 dB, roll-off 0.20, at both ends of every anti-alias set from 2.06 (64/31) to 5.0 samples per symbol, each with hb = 0 and 1 at the highest admitted symbol rate and with R = 8, hb = 1, the eighth block of 1,024 symbols at seeds 1 to 16 | none stated, the reference of the 0.3 dB target | mean 19.66 to 19.90 dB from 2.06 to 2.45 samples per symbol (lowest block 19.28 dB), 19.87 to 19.93 dB from 3.08 to 4.49 (lowest 19.53 dB) and 19.92 to 19.94 dB from 4.81 to 5.0 (lowest 19.63 dB). The lowest mean, 19.66 dB, is at 2.06 with R = 8, hb = 1 (12.11 Msym/s), and the lowest with hb = 0 is 19.77 dB at 2.06 with R = 5 (38.75 Msym/s) | `model_test 1 mer_sps_8psk_20db 16` in the model build |
| 8PSK BER with 5% carrier and 200 ppm clock offset, 20,000 symbols or more | within 0.5 dB of theory at 1e-3 (14.78 dB, SciPy) | 4.1e-4 (roll-off 0.20) and 8.2e-4 (roll-off 0.05) at 15.28 dB at seed 1; on the model alone the roll-off 0.05 channel reads 9.4e-4 on average over seeds 1 to 8 and above 1e-3 at seeds 5, 7 and 8 (listed) | `make test TEST=ber_8psk` |
| the same at roll-off 0.05 and 40 Msym/s, with white noise over the band and a transmit pulse of +-64 symbols | within 0.5 dB of theory at 1e-3 | 8.5e-4 at 15.28 dB; on the model alone 8.0e-4 on average over seeds 1 to 8 and above 1e-3 at seed 6 (listed) | `make test TEST=ber_8psk_white` |
| the same at +49.2 MHz, +5% of Rs and +200 ppm, with the sync word on and a pulse of +-40 symbols, 60,000 symbols from LOCK | within 0.5 dB of theory at 1e-3 | 7.3e-4 (132 errors in 180,000 bits) at 15.28 dB; on the model alone 7.1e-4 to 8.5e-4 over seeds 1 to 8 | `make test TEST=ber_8psk_white_sync` |
| the same at 40 Msym/s, 20,000 symbols from LOCK | BER 1e-3 or less, LOCK by symbol 5,468 (carrier lock bound plus three frames at T = 22) | 8.0e-4 (48 errors in 60,000 bits, 9 in the first 4,000 symbols), LOCK at 4,651; on the model alone 1 of 16 draws reads 1.08e-3 (missed, listed) | `make test TEST=ber_8psk_sync_from_lock`; `model_test n ber_8psk_sync_from_lock`, n = 1 to 16, in the model build |
| the same with four carriers in one band, two at 2.1 samples per symbol (R = 5, 38.1 Msym/s) and two at 2.5 (R = 8, 20 Msym/s), +-5% of Rs and +-200 ppm in mixed signs | BER 1e-3 or less on every channel, LOCK by symbol 5,468 | 8.0e-4, 9.0e-4, 8.3e-4 and 8.3e-4, every LOCK by 4,656; on the model alone 7 of 16 draws fail, 8.2e-4 on average at 2.1 samples per symbol (2 of 31 channels above 1e-3, one without carrier lock) and 8.3e-4 at 2.5 (4 of 32 above) (missed, listed) | `make test TEST=ber_8psk_band_from_lock`; `model_test n ber_8psk_band_from_lock`, n = 1 to 16, in the model build |
| the same at roll-off 0.05, 0.10, 0.20 and 0.35 in one white-noise band, 20,000 symbols from LOCK on each channel | within 0.5 dB of theory at 1e-3 | 1.02e-3, 5.8e-4, 7.3e-4 and 5.7e-4 at 15.28 dB, so the test fails on its roll-off 0.05 channel (listed); on the model alone that channel reads 8.6e-4 on average and fails at seed 7 of 1 to 8 | `make test TEST=ber_8psk_white_rolloff` |
| the same with the noise shaped with the pulse, at 40 and 20 Msym/s, +5% and -5% of Rs, +200 and -200 ppm | within 0.5 dB of theory at 1e-3 | 8.5e-4 and 7.1e-4 at 15.28 dB; on the model alone at most 8.9e-4 over seeds 1 to 8 | `make test TEST=ber_8psk_ro05` |
| QPSK lock at Es/N0 6 dB from +10% and -10% of Rs | 4,000 symbols or fewer | carrier lock at symbol 3,071 in all 24 acquisitions of seeds 1 to 4, from the model and from STATUS.CARLOCK, bit-exact; with the sync word on (T = 30, frame 256) LOCK at 3,587 to 4,650 against the stated 10,144 | `make test TEST=lock_qpsk_6db` (seeds 1 to 4) |
| QPSK lock on the fixed-point model, 160 acquisitions at Es/N0 6 dB from +10% and -10% of Rs, roll-off 0.20, judged over 4,000 symbols after LOCK | LOCK by symbol 4,000, no turn after it | 160 of 160 by symbol 3,327, no false lock, no turn, no slip, LOCK held | `make test TEST=lock_sweep_qpsk_6db` |
| the same over seeds 1 to 160 (1,600 acquisitions) | LOCK by symbol 4,000, no turn after it | 1,600 of 1,600 by symbol 3,583, no turn, no slip, no drop (106 s of CPU) | `make lock-sweep` |
| the same with the sync word every 256 symbols at T = 30 | carrier lock by 4,000, LOCK by 10,144 (unit specification) | carrier lock 160 of 160 by 3,327, LOCK 160 of 160 by 4,812, no turn by the word after LOCK | `make test TEST=lock_sweep_qpsk_6db_sync` |
| the same at roll-off 0.05 | LOCK by symbol 4,000 | 160 of 160 by symbol 3,327, no false lock, no turn, no slip, LOCK held; over seeds 1 to 160 1,600 of 1,600 by symbol 3,327 | `make test TEST=lock_sweep_qpsk_6db_ro05`; `model_test 1 lock_sweep_qpsk_6db_ro05 80` and `model_test 81 lock_sweep_qpsk_6db_ro05 80` in the model build |
| the same at roll-off 0.20, 2.5 samples per symbol (R = 8) and 2.25 (R = 5), hb = 0 | LOCK by symbol 4,000 | 160 of 160 by symbol 3,327 at each rate, no false lock, no turn, no slip, LOCK held | `make test TEST=lock_sweep_qpsk_6db_sps2p5`, `TEST=lock_sweep_qpsk_6db_sps2p25` |
| sync-word LOCK on the fixed-point model at every T from 21 to 32: BPSK at Es/N0 1 dB and QPSK at 6 dB from +10% and -10% of Rs, 8PSK at 12 dB from +8% and -8%, frames of 256 and 4,096, 20 and 10 acquisitions per T, judged over 4,000 symbols or eight frames after LOCK | LOCK within the carrier lock target plus the frames past which LOCK comes later with a probability below 1e-4 at the theoretical symbol error rate (the unit specification allows 0.25 dB more), no turn, slip or drop after it | 620 of 620 pass in the five plans below (BPSK from T = 28 with frames of 256 and from 29 with 4,096); at T = 30 the latest LOCK is at 5,068, 36,812, 20,428, 4,866 and 20,428 against 11,168, 118,688, 81,824, 7,516 and 49,756. lock_sweep_sync_bpsk_256_low, lock_sweep_sync_bpsk_4096_low and lock_sweep_sync_qpsk_256 fail as listed | `make test TEST=lock_sweep_sync_bpsk_256`, `TEST=lock_sweep_sync_bpsk_4096`, `TEST=lock_sweep_sync_qpsk_4096`, `TEST=lock_sweep_sync_8psk_256`, `TEST=lock_sweep_sync_8psk_4096` |
| BPSK lock on the fixed-point model, 160 acquisitions at Es/N0 1 dB from +10% and -10% of Rs | LOCK by symbol 4,000 (unit specification), no turn after it | 160 of 160 by symbol 3,076, no false lock, no turn, no slip, LOCK held | `make test TEST=lock_sweep_bpsk` |
| 8PSK lock on the fixed-point model, 160 acquisitions at Es/N0 12 dB from +8% and -8% of Rs | LOCK by symbol 4,700 (unit specification), no turn after it | 160 of 160 by symbol 4,100, no false lock, no turn, no slip, LOCK held | `make test TEST=lock_sweep_8psk_12db` |
| the same from +9.5% and -9.5% of Rs, and from +10% and -10% (5 samples per symbol) | pull-in of 10% of Rs, LOCK by symbol 4,700 (unit specification) | 160 of 160 by symbol 4,100 at 9.5% and at 10%, no false lock, no turn, no slip, LOCK held; every first estimate on the carrier's candidate, 0.039% of Rs off (rms) at 10%; over seeds 1 to 160 of the model 1,576 of 1,600 by 4,700 from 10%, missed and listed (`model_test 1 lock_sweep_8psk_12db_10 80`, `model_test 81 lock_sweep_8psk_12db_10 80`) | `make test TEST=lock_sweep_8psk_12db_9p5`, `TEST=lock_sweep_8psk_12db_10` |
| the same from +12.5% and -12.5% of Rs, and from +15% and -15% | no LOCK | none of 1,600 from 12.5% (seeds 1 to 160) and none of 160 from 15% set LOCK in 8,700 symbols | `model_test 1 lock_sweep_8psk_12db_10 160 12.5` and `model_test 1 lock_sweep_8psk_12db_10 16 15` in the model build |
| 8PSK lock on the fixed-point model with hb = 0 at 2.06 (64/31, R = 6), 2.25 (R = 5), 2.5 (R = 8) and 3 (R = 5) samples per symbol, 160 acquisitions each at Es/N0 12 dB from +10% and -10% of Rs | pull-in of 10% of Rs, LOCK by symbol 4,700 (unit specification) | every first estimate on the carrier's candidate; 160 of 160 by symbol 4,351 at 2.06 and at 3; 159 of 160 by 4,100 at 2.25 and one at 6,916; 159 of 160 by 4,100 at 2.5 and one at 6,148, so lock_sweep_8psk_12db_10_sps2p5 fails (listed) | `make test TEST=lock_sweep_8psk_12db_10_sps2p5`; `model_test 1 lock_sweep_8psk_12db_10_sps2p06 16` (and `_sps2p25`, `_sps3`) in the model build |
| the same from +12.5% and -12.5% of Rs, and from +15% and -15% | no LOCK | at each of the four rates none of 1,600 from 12.5% (seeds 1 to 160) and none of 160 from 15% set LOCK in 8,700 symbols | `model_test 1 lock_sweep_8psk_12db_10_sps2p5 160 12.5` and `model_test 1 lock_sweep_8psk_12db_10_sps2p5 16 15`, and the same for the other three sweeps, in the model build |
| the same four rates from +12.5% and -12.5% of Rs in one white-noise band, one commit, 11,889 to 21,135 symbols per channel | no LOCK, no carrier lock | none of 4,000 acquisitions (1,000 draws) sets either; seed 1 sets neither on the block and the model, nor does the draw of no_false_lock_8psk_hb0_return, which set both at symbol 12,853 when the returned load ended the acquisition design of mcd_mf | `make test TEST=no_false_lock_8psk_hb0`, `TEST=no_false_lock_8psk_hb0_return`; `model_test n no_false_lock_8psk_hb0`, n = 1 to 1,000, in the model build |
| the same from +15% and -15% of Rs | no LOCK, no carrier lock | none of 2,400 acquisitions (600 draws) sets either; seed 1 sets neither on the block and the model | `make test TEST=no_false_lock_8psk_hb0_15`; `model_test n no_false_lock_8psk_hb0_15`, n = 1 to 600, in the model build |
| 8PSK at 2.5 samples per symbol (R = 8, hb = 0) with the sync word every 256 symbols at T = 30, 160 acquisitions at Es/N0 12 dB from +10% and -10% of Rs | no carrier lock kept on another candidate, LOCK by symbol 30,000 (unit specification) | 160 of 160 by symbol 6,814, every first estimate on the carrier's candidate and every carrier lock by symbol 6,148, no false lock, no turn, no slip | `make test TEST=lock_sweep_sync_8psk_12db_10_sps2p5` |
| 8PSK block against the model at +9.5% and -9.5% of Rs, 12 and 20 dB, 5 and 2.5 samples per symbol | bit-exact, LOCK within 6,148 symbols | bit-exact on all four channels; LOCK at 4,100 on the two channels with the sync word off (one at 2.5 samples per symbol) and at 4,650 and 4,657 on the two with it on | `make test TEST=pullin_8psk_9p5` |
| lowest Es/N0 at which LOCK is set and held, double-precision model, 80 acquisitions per 0.5 dB step from +10% and -10% of Rs (8PSK 8%) | none stated | BPSK -1.5 dB, QPSK 5.0 dB, 8PSK 11.0 dB (LOCK within 16,000 symbols); with LOCK by symbol 4,000 (8PSK 4,700) BPSK -1.0 dB, QPSK 5.5 dB, 8PSK 11.5 dB | `model_test 1 lock_floor_bpsk` (and `_qpsk`, `_8psk`) in the model build |
| false finds of the sync word on a locked BPSK channel at 20 dB (92 planted inverted words at T = 30, random data at T = 27), then a carrier phase jump of pi | no turn, slip or inverted LLR from a false find; the jump corrected within two frames with one slip | every false find ignored; the jump corrected 156 and 161 symbols later with one slip each | `make test TEST=sync_false_find` |
| a sync word that overlaps itself (0x0F0F0F0F at T = 28) | refused with reason 5 | refused with reason 5, STATUS, EVENT and irq as specified; accepted and locked at T = 32 | `make test TEST=sync_overlap` |
| 8PSK outside pull-in (12.5%, 15%, 20% of Rs, sync word on and off) | no LOCK | no LOCK in 9,000 symbols | `make test TEST=car_8psk_false_lock` |
| 8PSK at 15% and 20% of Rs, and at 5 dB with the first estimate on the wrong candidate | no LOCK | no LOCK in 10,000 symbols | `make test TEST=no_false_lock_8psk` |
| untouched channels across a commit | bit-identical | bit-identical beat for beat | `make test TEST=untouched_identical` |
| a restart that meets a commit decided before it but placed after it, R from 44 to 11 and back and from 5 to 2 and back, ten rounds | the restart segment made with the active set and epoch, no overflow | bit-exact in every round, ERRS[31:16] zero | `make test TEST=restart_commit_race` (seeds 1 to 3) |
| 80 flushing commits of each of two channels at random moments, QPSK at 2.25 samples per symbol | every checker holds, bit-exact | pass | `make test TEST=flush_commits_random` (seeds 1 to 3) |
| QPSK at 40 Msym/s and 5 samples per symbol beside an 8PSK carrier 20 dB stronger 1.25 Rs away, 40,000 symbols | no wrong decision with LOCK set | 0 of 36,922 decisions with LOCK set wrong, no timing slip | `make test TEST=neighbour_slip`, `TEST=band_edge_slip` |
| QPSK at 6 dB from +10% and -10% of Rs, 2.25 and 5 samples per symbol, four carriers committed in one write, 16 acquisitions of each admitted channel | LOCK by symbol 4,000 | 48 of 48 by symbol 3,327 | `make test TEST=lock_qpsk_sps2p25` |
| the same in a white-noise band, with the amplitude of each carrier scaled with its symbol rate, 8 acquisitions of each of three channels at 2.25 and 5 samples per symbol | LOCK by symbol 4,000 | 24 of 24 by symbol 3,327 at seed 1; on the model alone over seeds 1 to 300 7,195 of 7,200 by symbol 3,839, one at 4,095, one at 4,881, two at 5,375 and one without LOCK (missed, listed) | `make test TEST=lock_qpsk_band`; `model_test n lock_qpsk_band`, n = 1 to 300, in the model build |
| the same with one acquisition of four carriers at 5 (two, hb = 1), 2.25 and 2.5 samples per symbol, each at +10% or -10% of Rs and roll-off 0.20 or 0.35 as drawn, all four committed in one write | LOCK by symbol 4,000 | on the model alone over stimulus seeds 1 to 400, 1,600 of 1,600 by symbol 3,583; the pinned draw of lock_qpsk_band_white sets LOCK at 4,625 after the range rule returned its first estimate (missed, listed) and that of lock_qpsk_band_white_late at 3,583, on the block as on the model | `model_test n lock_qpsk_band_white`, n = 1 to 400, with LOCK_WHITE_SEED at 1 in the model build; `make test TEST=lock_qpsk_band_white`, `TEST=lock_qpsk_band_white_late` |
| two commits racing for the last lane capacity | lower channel, then earlier write wins | as specified, with reason, STATUS and irq | `make test TEST=commit_race`, `TEST=commit_race_queued` |
| one 40 Msym/s channel and sixteen 0.1 Msym/s channels on one lane | bit-exact, no elastic growth past the bound | bit-exact, at most 17 items held, longest wait 31 cycles against 64 | `make test BUILD=large TEST=mix_40m_16x100k` |
| bit-exact output against the fixed-point model | every test | every top-level test that reaches its end (see known issues) | `make test` (dv/top) |
| timing loop at +500 and -500 ppm, 2.1 to 5 samples per symbol | locked | locked | `make test TEST=tim_lock_sps4` and the other tim_lock tests |
| carrier loop, derotator input to NCO update | 8 cycles or fewer | 8 cycles, asserted in every test | `make test TEST=car_loop8` |
| R = 2 channel alone for 10,000 cycles | no elastic growth | occupancy 1 | `make test TEST=sched_r2_alone` |
| scheduler at 4 channels: every sample once and in order, one epoch per symbol, holdoff | proved | proved by k-induction (sched_lane); grant within a bound bounded to depth 12 | `make formal` |
| ASAP7 cells, small build | 130,000 or fewer | 382,762 and 140 register-file macros (missed, listed) | `make synth BUILD=small` on e8aa388 |
| setup slack at the slow corner before placement, data pins | 0 or more at 2.5 ns | +406.5 ps, no failing endpoint | `make synth BUILD=small` on e8aa388 |
| ASAP7 cells, large build | none stated | 1,012,391 and 333 register-file macros, setup slack +424.0 ps, no failing endpoint | `make synth BUILD=large` on 73055fd |
| synthesized netlist, top-level test, one unit at a time | bit-exact, checked output | each of the 12 units' netlists passes bringup_8psk_lane0 at seed 1 in place of its RTL, LOCK and every symbol of channel 5 bit-exact (4,689 on 15fb5c9 and e8aa388, 4,133 on the older commits), on the present RTL: mcd_car (39,535 cells) on f314383, mcd_eq (39,256 cells) on 5cec0bf, mcd_tim (53,312) on c06432f, mcd_mf (38,740) on feebe80, mcd_ddc (8 tuners of 12,073) on be82582, mcd_sched with 8,703, mcd_out with 1,206 and mcd_ctl with 37,411 on bf30963, mcd_demap on 3fbe9df, the others on 5cf89d4 | `make gate-test UNIT=name` for every unit |
| synthesized small-build netlist from X in Icarus | every control output known out of reset | known in all 212 cycles checked (8 in reset, 204 after it, with an ID read), pass | `make gate-reset` on the netlist of e8aa388 |
| layout, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | see Layout | `make pnr BUILD=small`, `make pnr BUILD=large8` |
| coverage of both builds merged | 90% of lines and branches, every cover point | 99.4% of lines (4,154 of 4,177), 98.8% of branches (1,932 of 1,955), 37 of 37 cover points, 210 lines of 19 constant functions excluded by name with reasons (each build alone: small 99.3%, 98.6%, 36 of 36, large 97.0%, 93.8%, 24 of 37) | `make coverage` on eaa3de8 |
| CI, every check on a clean clone with an empty HOME | 30 minutes or less on 8 cores | 1,672 s wall, 11,927 CPU-s (tests with coverage 1,672 s, formal 1,065 s, mutants 751 s, lint 155 s, elab 115 s, run partly in parallel). Every check passed, the tests with 339 passing and 8 failing as listed. The same checks took 911 s and 6,643 CPU-s on eaa3de8 on the same machine type | `.ci/run` on 6ffa97b |

Synthesis maps each RAM to the platform's 1R1W register files wherever the
tiles, with their placement halo, take less area than flops, and smaller RAMs
stay in flops. The whole small-build netlist did not finish its Verilator
build within 80 minutes, so the netlist test runs the top-level testbench with
one unit's synthesized netlist in place of its RTL, one unit per run, for
every unit (`dv/gate/README.rst`). The mutant table is `dv/mutants/mutants.tsv`
(deliberate test bugs, applied to a copy of the tree), and `make mutants` runs
each row against the test it names. `make synth`, `make pnr`, `make gate-test`
and `make gate-reset` run outside CI.

### Layout

The whole small build (382,762 cells) and the large build at 8 channels are
far past the about 60,000 cells that ASAP7 routes in 24 GB, so `make pnr` lays
out every unit alone from one config and SDC. At 8 channels only mcd_sched,
mcd_out and mcd_ctl differ between the builds, so `make pnr BUILD=large8`
lays out those three, and the other units of the small build stand for both.
The port delays of a unit are taken from the clock arrival at one of its own
flops, because its neighbours sit on the same clock tree.

The rows below are printed by `python3 syn/layout_table.py` from the sign-off
reports. They are signed off with the port environment of the interface
specification (section Port timing): every data input driven by
BUFx2_ASAP7_75t_R and every output loaded with 4 fF. The RTL of each unit on
the commit named is the present one. mcd_eq is placed at a core utilization
of 33% and mcd_out at 25%, the others at 35% (syn/config.mk).

| unit | build | cells | WC setup ps | WC hold ps | BC setup ps | BC hold ps | unrouted | DRC | peak memory | commit | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| mcd_in | small | 3,700 | +972.6 | +26.4 | +1551.7 | +18.9 | 0 | 0 | 3.4 GB | 42bdcb8 | clean |
| mcd_ddc | small | 12,424 | +660.6 | +18.3 | +1363.3 | +18.3 | 0 | 0 | 4.4 GB | 179a37f | clean |
| mcd_ddc_gain | small | 4,403 | +915.0 | +20.2 | +1717.5 | +21.8 | 0 | 0 | 2.5 GB | 42bdcb8 | clean |
| mcd_sched | small | 11,112 | +480.5 | +21.5 | +1533.8 | +17.9 | 0 | 0 | 4.7 GB | 42bdcb8 | clean |
| mcd_demap | small | 20,107 | +781.2 | +25.4 | +1679.6 | +18.2 | 0 | 0 | 6.9 GB | 26bf98d | clean |
| mcd_out | small | 1,517 | +1370.9 | +43.6 | +1676.6 | +6.8 | 0 | 0 | 2.0 GB | 42bdcb8 | clean |
| mcd_ctl | small | 42,315 | +437.8 | +39.7 | +942.1 | +15.2 | 0 | 0 | 14.8 GB | 42bdcb8 | clean |
| mcd_car | small | 44,367 | +142.0 | +45.1 | +1259.9 | +14.3 | 0 | 0 | 15.9 GB | feebe80 | clean |
| mcd_mf | small | 42,106 | +520.5 | +19.2 | +1412.8 | +14.7 | 0 | 0 | 17.6 GB | 4a6a968 | clean |
| mcd_chflt | small | 54,409 | +664.2 | +81.3 | +1577.5 | +38.8 | 0 | 0 | 21.2 GB | 3c20b74 | clean |
| mcd_eq | small | 44,610 | +400.8 | +16.3 | +1477.6 | +13.8 | 0 | 0 | 15.2 GB | 5cec0bf | clean |
| mcd_tim | small | 53,284 | +405.7 | +32.7 | +1508.4 | +15.0 | 0 | 0 | 17.0 GB | c06432f | clean |
| mcd_sched | large8 | 14,468 | +473.6 | +26.8 | +1541.3 | +16.5 | 0 | 0 | 5.5 GB | 42bdcb8 | clean |
| mcd_out | large8 | 2,751 | +1032.2 | +43.7 | +1585.6 | +21.7 | 0 | 0 | 3.8 GB | 42bdcb8 | clean |
| mcd_ctl | large8 | 43,117 | +420.4 | +32.6 | +940.6 | +18.0 | 0 | 0 | 15.0 GB | 42bdcb8 | clean |

## Known issues

Failing tests, missed targets and features not yet built are listed in
`dv/known_issues.txt`, one line each with the reason. The main ones:

- The small build is about 2.9 times its 130,000-cell budget, so neither
  build is laid out whole. Every unit, and mcd_sched, mcd_out and mcd_ctl at
  large8, is routed clean alone on its present RTL with the port environment
  of the interface specification.
- The netlist test runs one unit's netlist at a time, because the whole
  small-build netlist does not build in Verilator within an hour.
- Beside a neighbour 20 dB stronger 1.25 Rs away the fixed-point form of a
  5-sps QPSK channel reads on average 0.16 dB less MER than the
  double-precision form, more than the 0.3 dB allowed on about one seed in
  five of the model alone, though band_edge_neighbour passes at seeds 1 to
  12. The timing of such a channel holds on every seed tried, but the
  carrier lock does not see a timing slip, so LOCK can stay set over one.
- 8PSK BER at roll-off 0.05 and 15.28 dB is below 1e-3 on average and over
  60,000 symbols, but a count over the 20,000 symbols from LOCK exceeds it on
  some draws: ber_8psk_white_rolloff at seed 1 (61 errors against at most
  60, listed), ber_8psk_sync_from_lock on 1 of 16 draws of the model and
  ber_8psk_band_from_lock on 7 of 16.
- An 8PSK carrier 12.5% or 15% of Rs off still sets LOCK in about 1 of 1,000
  acquisitions on a channel with hb = 0 below 4 samples per symbol, in an
  acquisition after a returned estimate, where the requirements ask for no
  LOCK outside the pull-in range (no_false_lock_8psk_hb0 on the model). From
  10% of Rs one acquisition of 160 at 2.5 samples per symbol sets LOCK at
  symbol 6,148, after the 4,700 of the unit specification
  (lock_sweep_8psk_12db_10_sps2p5 fails). At 5 samples per symbol 1,576 of
  1,600 acquisitions from 10% of Rs lock by symbol 4,700 on the model, 21
  later and 3 not within 8,700 symbols.
- QPSK at 6 dB from 10% of Rs in a white-noise band beside other carriers
  sets no LOCK within 4,000 symbols in 5 of 7,200 acquisitions of the model
  (lock_qpsk_band over seeds 1 to 300). In one the range rule returned a
  first estimate that a step of the fourth-power estimate took on the
  neighbouring candidate, and in the others the loop failed its settle
  checks on a right estimate. With four carriers at 2.25 to 5 samples per
  symbol (lock_qpsk_band_white) a first estimate returned by the range rule
  delays LOCK to symbol 4,625.
- The sync threshold T must suit the modulation and frame length. With the
  reset word use T = 22 for 8PSK and for QPSK with frames of up to 4,096
  symbols (23 beyond), and for BPSK T = 28 with frames of up to 256
  symbols, 29 up to 16,384 and 30 beyond. A BPSK channel below
  T = 26 can set LOCK on inverted data (lock_sweep_sync_bpsk_256_low,
  lock_sweep_sync_bpsk_4096_low and sync_frame_random fail there). At T = 26
  and 27 it still does so in 1e-4 to 3e-3 of acquisitions and is slow to
  set LOCK, because false finds on random data give tentative frame locks
  with wrong periods (sync_frame_planted). At T = 21 the reset word is found
  one symbol early in a quarter of the QPSK frames, which delays LOCK
  (lock_sweep_sync_qpsk_256). Near the BPSK lock floor (-1 dB) a locked
  channel at T = 30 whose words are often missed can still be turned by
  false finds, about once in 15 hours at 40 Msym/s (a first-order
  estimate).
- The scheduler's lag and wait bounds are proved only to a bounded depth.
