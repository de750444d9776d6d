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
  10% carrier offset, cubic Farrow interpolator with Gardner timing loop, coarse
  derotator and 33-tap RRC matched filter with run-time roll-off, AGC and 11-tap
  fractionally spaced equalizer, carrier recovery, LLR demapper with MER
  estimate.
- Carrier recovery per channel: M-th power frequency estimator on the 2-sps
  stream (pull-in of 10% of Rs for BPSK and QPSK, 8% for 8PSK) loaded into the
  coarse derotator ahead of the matched filter, decision-directed PLL with a
  gear shift, lock detector against a modulation-independent estimate,
  cycle-slip counter and a 32-symbol sync-word correlator that resolves the
  phase ambiguity.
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
| `make test` | every unit and top-level test; `BUILD=small\|large TEST=name SEED=n` pick one |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutant table of `dv/mutants/mutants.tsv` against the tests |
| `make formal` | SymbiYosys proofs of the scheduler at 4 channels |
| `make formal JOBS=n` | the same with n proof tasks at a time (2 by default); fails on any failed or undecided task |
| `make synth BUILD=large` | ASAP7 synthesis with OpenROAD-flow-scripts |
| `make pnr BUILD=small` | ASAP7 place and route, unit by unit; `UNIT=name` picks one |

The test command, which CI runs after `make lint` and `make elab`, is
`make test`. It needs Verilator 5.052, slang and Yosys with `read_slang` on
PATH, and OpenROAD-flow-scripts in `FLOW_HOME` for synthesis and layout.

## Measured results

Each figure names the make target that measured it, at seed 1. Targets are the
requirements' figures.

| figure | target | measured | run |
|---|---|---|---|
| NCO spurs, 9 frequencies | -90 dBc or lower | -102.1 dBc worst | `make test TEST=ddc_nco_spur` |
| MER against the double-precision model, 8PSK at Es/N0 20 dB | within 0.3 dB | 19.54 dB against 19.50 dB | `make test TEST=mer_8psk_20db` |
| demapper MER against double precision at 20 dB | within 0.3 dB | 0.04 dB worst | `make test TEST=demap_mer` |
| bit-exact output against the fixed-point model | every test | bring-up, MER, reset, backpressure, retune, hitless step, drop and restart, input correction, rates | `make test` (dv/top) |
| timing loop at +500 and -500 ppm, 2.1 to 5 samples per symbol | locked | locked, 0.004 to 0.011 symbols RMS | `make test TEST=tim_lock_sps4` and the other tim_lock tests |
| carrier loop, derotator input to NCO update | 8 cycles or fewer | 8 cycles, asserted in every test | `make test TEST=car_loop8` |
| R = 2 channel alone for 10,000 cycles | no elastic growth | occupancy 1 | `make test TEST=sched_r2_alone` |
| ASAP7 cells, small build | 130,000 or fewer | 632,681, of which 13,585 per tuner, setup WNS -17.1 ns before placement | `make synth BUILD=small` on cac11b3 (see known issues) |
| layout, whole small build | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | not attempted, 632,681 cells against about 60,000 that route in 24 GB | `make pnr BUILD=small` |
| layout, large build at 8 channels | as above | not attempted, about 1,050,000 cells (the small build and a second lane of 416,384) | `make pnr BUILD=large8` |
| layout, mcd_ddc alone (small build) | as above | routed, 16,181 cells, 0 DRC, setup WNS +463.2 ps (WC) and +1287.9 ps (BC), hold WNS +75.3 ps (WC) and +12.8 ps (BC), peak 5.1 GB, 20 minutes on 3 cores | `make pnr BUILD=small UNIT=mcd_ddc` on 3817e52 |
| layout, mcd_ddc_gain alone (small build) | as above | routed, 6,052 cells, 0 DRC, setup WNS +850.5 ps (WC) and +1591.9 ps (BC), hold WNS +83.1 ps (WC) and +14.8 ps (BC), peak 3.5 GB, 7.5 minutes on 3 cores | `make pnr BUILD=small UNIT=mcd_ddc_gain` on 0d094ca |
| layout, mcd_in alone (small build) | as above | not routed, hold repair stops at the buffer limit during clock tree synthesis (see known issues) | `make pnr BUILD=small UNIT=mcd_in` on 0d094ca |
| layout, mcd_out alone (small build) | as above | not routed, hold repair stops at the buffer limit during clock tree synthesis (see known issues) | `make pnr BUILD=small UNIT=mcd_out` on 5d63eed |
| layout, mcd_car alone (small build) | as above | not routed, 65,108 cells after synthesis, hold repair stops at the buffer limit during clock tree synthesis (see known issues) | `make pnr BUILD=small UNIT=mcd_car` on 9694153 |
| ASAP7 cells, large build | none stated | not measured, Yosys crashes in opt_clean (see known issues) | `make synth BUILD=large` on 0d094ca, 97a01af and e854a59 |

The BER and lock-time targets are not measured yet, because the carrier
frequency estimator is not built. Both layout builds are past 40,000 cells and
far past what routes in 24 GB, so `make pnr` lays them out unit by unit from one
config and SDC, and the units not listed above were not routed. The mutant
table is `dv/mutants/mutants.tsv` (deliberate test bugs, applied to a copy of
the tree), and `make mutants` runs it.

## Known issues

Failing tests, missed targets and features not yet built are listed in
`dv/known_issues.txt`, one line each with the reason. The main ones:

- The carrier recovery lacks its frequency estimator, lock detector, cycle-slip
  counter and sync-word correlator, so LOCK follows the tracking flag.
- The design is about five times larger than planned, and mcd_ctl fails setup
  before placement on paths from the synchronized reset.
- The scheduler proofs are bounded, not complete.
