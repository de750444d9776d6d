Known issues
============

The known-issues list of the testbench gives every missed target, weakness and
failing test of the block in one line with its figure and the run that
measured it. This document keeps the measurements behind the lines that
summarize a longer study. Runs named "on the model alone" used the reference
model with a test plan or a print added to a copy, outside the make targets.

mcd_tim
-------

Acquisition at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tim_lock_rolloff runs one channel at 2.1 and one at 5 samples per symbol at
roll-off 0.05 against a lock bound of symbol 1500 and a residual peak of 0.1
symbols. At the reset acquisition code of 7 both channels lock within the bound
at seeds 1 to 16, the 2.1-sps channel by symbol 500 to 1000 with a residual RMS
of 0.0082 to 0.0097 and a peak of at most 0.051 symbols, and the 5-sps channel
by symbol 750 to 1250 with a peak of at most 0.044 symbols (make test
TEST=tim_lock_rolloff SEED=n).

The 2.1-sps channel has 2.4 times the loop gain per symbol of the 5-sps one,
and its proportional path carries the pattern noise of roll-off 0.05 into the
strobes. With the band-edge prefilter at the full gain the test failed at seeds
3, 6 and 12 on that channel's residual peak (0.101, 0.107 and 0.103 symbols,
RMS 0.019 to 0.021), so both gains are now halved below 2.5 samples per symbol
(mcd_tim specification, section Loop codes and gear shift). The table gives the
ways tried on a stand-alone run of the unit model with the stimulus and item
count of that channel, seeds 1 to 16. Over seeds 1 to 64 of the same run the
design locks by symbol 1500 with a peak of at most 0.052 symbols. These
stand-alone runs used the integrator bound of N/1024 and have not been repeated
with 3N/4096.

.. list-table::
   :header-rows: 1

   * - Below 2.5 samples per symbol
     - Latest lock (symbol)
     - Largest RMS (symbols)
     - Largest peak (symbols)
   * - full gain
     - 1000
     - 0.0208
     - 0.107
   * - both gains halved (the design)
     - 1000
     - 0.0097
     - 0.052
   * - proportional gain halved
     - 1000
     - 0.0108
     - 0.058
   * - one more code step (proportional gain halved, integral gain quartered)
     - 1500
     - 0.0093
     - 0.051
   * - one more tracking code step
     - 1750
     - 0.0093
     - 0.050

At 2.5 samples per symbol, which keeps the full gain, the same stand-alone run
at roll-off 0.05 peaks at 0.094 symbols over seeds 1 to 16 (RMS up to 0.0173),
and no test runs that rate at roll-off 0.05. With the first-difference
prefilter the test passed at seeds 1 to 16. Before the integrator was bounded
seed 11 failed, with the 5-sps channel locked by symbol 2500. At the earlier
code of 6, also without the bound, seeds 5 and 6 missed the bound on the
2.1-sps channel, which locked by symbol 2750 after one slip and by symbol 1750.

QPSK lock at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~~

lock_sweep_qpsk_6db_ro05 runs 160 acquisitions on the fixed-point model
(seeds 1 to 16, 5 commit points, +10% and -10% of Rs) at Es/N0 6 dB with no
clock offset. With the integrator bound of 3N/4096 (733 ppm) all 160 set LOCK
by symbol 3,327 (make test TEST=lock_sweep_qpsk_6db_ro05), and so do all 1,600
over seeds 1 to 160 (model_test 1 lock_sweep_qpsk_6db_ro05 80 and model_test 81
lock_sweep_qpsk_6db_ro05 80).

The bound is set by this sweep. At roll-off 0.05 the timing loop is
underdamped, and its integrator swings while mcd_car takes its power sums for
the first frequency estimate. With the earlier bound of N/1024 (977 ppm) 1,597
of the 1,600 set LOCK by symbol 4,000, and three set it at symbol 5,375 after a
restart: seed 33 from -10% with its commit at sample 6050, and seed 47 from
+10% with commits at samples 3019 and 5038. In each of these three the first
estimate fell on a wrong candidate, 0.126 Rs (seed 33), 0.125 Rs and 0.064 Rs
(seed 47) from the offset, while its lag-one angle was within 0.016 Rs of it.
The mcd_tim integrator was 756 to 936 ppm from nominal when the sums opened at
count 512 and reached 952 to 964 ppm within the window. The estimate after the
restart was within 0.001 Rs of the offset in all three, and the loop locked on
it. Without any integrator bound, 2 of the 160 acquisitions of seeds 1 to 16
set LOCK after symbol 4,000 at the reset acquisition code of 7 and 15 at code
6, each of those 15 with the integrator 200 ppm or more off when the sums
closed, which is why the reset code is 7.

The table sorts the first estimates of all 1,600 acquisitions with the bound of
N/1024 by the largest integrator offset read at the starts of the eight
128-symbol blocks of the power window, on the model alone. A close step is one
whose angle disagrees with the estimate before it by more than 0.35 of the
candidate spacing, where 0.5 picks a wrong candidate.

.. list-table::
   :header-rows: 1

   * - Largest integrator offset in the window
     - Acquisitions
     - First estimate on a wrong candidate
     - With a close step, wrong ones included
   * - below 800 ppm
     - 1,483
     - 0
     - 3
   * - 800 to 950 ppm
     - 84
     - 0
     - 5
   * - 950 ppm or more
     - 33
     - 3
     - 8

The acquisition design of mcd_mf is not the cause. With the roll-off 0.20,
0.25, 0.30 or 0.35 design during acquisition all three first estimates fall on
a wrong candidate, and with the channel's own 0.05 design two of them do.

The table gives the acquisitions of each sweep over seeds 1 to 160 that set
LOCK by symbol 4,000 (model_test 1 name 80 and model_test 81 name 80) with
both bounds, on the present design otherwise.

.. list-table::
   :header-rows: 1

   * - Sweep
     - Bound N/1024 (977 ppm)
     - Bound 3N/4096 (733 ppm)
   * - lock_sweep_qpsk_6db_ro05
     - 1,597, latest 3,583
     - 1,600, latest 3,327
   * - lock_sweep_qpsk_6db
     - 1,600, latest 3,327
     - 1,600, latest 3,583
   * - lock_sweep_qpsk_6db_sps2p5
     - 1,600, latest 3,327
     - 1,600, latest 3,327
   * - lock_sweep_qpsk_6db_sps2p25
     - 1,600, latest 3,583
     - 1,600, latest 3,583
   * - lock_sweep_bpsk
     - 1,600, latest 3,327
     - 1,600, latest 3,327
   * - lock_sweep_8psk_12db_10 (by symbol 4,700)
     - 1,576
     - 1,576

The bound still lies 233 ppm above the specified clock tolerance of 500 ppm.
With it every test of the mcd_tim testbench passes at seeds 1 to 16, and in
tim_clamp the two channels at +500 and -500 ppm make no integrator write at the
bound from symbol 1500. In a copy of the tree before both loop gains were
halved below 2.5 samples per symbol, keeping the acquisition code until on-time
strobe 1023 with the bound of N/1024 also set LOCK in all 1,600 acquisitions of
lock_sweep_qpsk_6db_ro05, but it delayed the timing lock of the 2.1-sps channel
of tim_lock_rolloff at seed 16 from symbol 750 to 1,750, past the bound of
1,500.

Timing beside a strong neighbour
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In band_edge_neighbour and band_edge_slip a QPSK channel at 5 samples per
symbol has a neighbour 20 dB stronger 1.25 Rs away (see Band-edge neighbour
below). The anti-alias filter of mcd_chflt passes the near part of that
neighbour with the wanted carrier, so it reaches mcd_tim about 11 dB above the
wanted carrier, between about 0.65 Rs and Rs at the output rate.

Before the present prefilter and power estimate, the detector used a first
difference z[i] - z[i - 2], which takes only 3 dB off the neighbour at 0.75 Rs,
and W was the power of y. With the neighbours removed from a copy of the plan,
10 log10 W of this channel read about 43 dB at seed 4, and with them 52.5 to
56 dB, so the loop gain fell by about 11 dB while the neighbour added pattern
noise to the error, and the loop acquired slowly and underdamped.

Each half of the present design is needed. The prefilter alone, with W still
taken on y, left band_edge_slip failing at 3 of seeds 1 to 100 (50, 74 and 93)
with the timing slipping just after the first LOCK. In a trace of that design
at seed 93 the integrator swung to 630 ppm below nominal by symbol 300 against
no clock offset and the symbol phase moved by half a symbol over 1,200
symbols, while the same channel without the neighbour held its phase within
0.02 symbols from symbol 300 on. A power estimate on the low-passed stream
(around the mid strobe, over 32 symbols) with the first difference restored
the loop gain with the neighbour's pattern noise still in the error, and every
one of seeds 1 to 60 slipped.

The tables compare the first-difference design of 42bdcb8 and the present one
on the model alone in fixed point. band_edge_slip draws its carrier and
neighbour per seed here, through a copy of the plan with the pinned draw
lifted.

.. list-table::
   :header-rows: 1

   * - band_edge_slip, seeds 1 to 100
     - First difference
     - Present
   * - runs with wrong symbols under LOCK or with LOCK dropped
     - 8 (seeds 8, 26, 75, 77, 82, 93, 95, 97)
     - 0
   * - the pinned draw of the test, on the model alone
     - LOCK at symbol 3,071, symbol error rate 0.044 under LOCK over symbols
       3,271 to 4,071
     - LOCK at symbol 3,071, no error under LOCK

The pinned draw of band_edge_slip at the top level (make test
TEST=band_edge_slip, with mcd_tim and the model of 42bdcb8 in a copy) sets LOCK
at symbol 3,839 and holds it to the end of the run, while the symbol error
rate under LOCK is 0.31 from symbol 4,039 and 0.72 to 0.74 in each of the 19
later windows of 800 symbols. With the present design the same run sets LOCK
at symbol 3,071 and delivers every locked symbol without an error. Of the
draws 0 to 14 that the plan can pin, the copy of 42bdcb8 failed at the top
level on 0 and 11 and the present design on none.

.. list-table::
   :header-rows: 1

   * - band_edge_neighbour
     - First difference, seeds 1 to 100
     - Present, seeds 1 to 100
     - Present, seeds 101 to 200
   * - channel 2 below 12 dB of MER, fixed point / double
     - 5 / 4 (4, 7, 37, 40, 77)
     - 0 / 0
     - 0 / 0
   * - mean MER of channel 1 (8PSK, 2.5 sps), fixed point / double
     - 10.80 / 10.85 dB
     - 12.21 / 12.22 dB
     - 12.21 / 12.23 dB
   * - mean MER of channel 2 (QPSK, 5 sps), fixed point / double
     - 15.98 / 16.23 dB
     - 17.27 / 17.44 dB
     - 17.28 / 17.43 dB
   * - largest integrator offset at the end, channel 1 / channel 2
     - 883 / 718 ppm
     - 274 / 385 ppm
     - 347 / 404 ppm
   * - fixed point more than 0.3 dB from double, channel 1 / channel 2
     - 15 / 36
     - 0 / 17
     - 0 / 21

Channel 2 reads on average 0.16 dB lower in fixed point than in double
precision (0.25 dB with the first difference), and that offset, not the
timing, makes most of its misses of the 0.3 dB check. Its cause has not been
traced.

The prefilter puts the error of symbol k on symbol k - 2, one symbol later
than the first difference, and at 2.1 samples per symbol, where the loop
gain per symbol is highest, that delay raises the timing jitter at roll-off
0.05. The table of the present design was measured with the reciprocal table
scaled by 7/8. At the full scale (the shift E - 5 alone) tim_lock_rolloff
failed at 10 of seeds 1 to 16 on the residual peak of its 2.1-sps channel, and
at 3/4 of it the 5-sps channel at roll-off 0.05 locked at symbol 1500, the
bound itself, on 16 seeds of a stand-alone run of the unit model. With 7/8 the
2.1-sps channel still needs its gains halved (see Acquisition at roll-off
0.05).

mcd_car
-------

8PSK outside pull-in below 4 samples per symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel with hb = 0 below 4 samples per symbol takes its first estimate,
and every estimate after one that the range rule returned, behind the
droop-compensated design of mcd_mf (mcd_mf specification, section
Acquisition design). After the load the channel's own design leaves the droop
of the CIC in the stream, and rule 2 of the lock detector reads the lag-one
angle A scaled by G/64 and less the droop term (mcd_car specification, section
Droop correction).

The sweeps run 160 acquisitions each on the fixed-point model (seeds 1 to 16,
5 commit points, plus and minus the offset) of 8PSK at Es/N0 12 dB, roll-off
0.20, hb = 0 and sync word off. An acquisition without LOCK runs to 8,700
symbols. The runs are ``model_test 1 name 16`` from 10% of Rs and
``model_test 1 name 160 12.5`` from 12.5% (seeds 1 to 160, 1,600
acquisitions) in the model build.

.. list-table::
   :header-rows: 1

   * - Sweep
     - Samples per symbol, R
     - LOCK from 10% of Rs
     - LOCK from 12.5% of Rs
     - Estimates from 12.5% inside the range on another candidate
   * - lock_sweep_8psk_12db_10_sps2p06
     - 2.06 (the lowest admitted), 6
     - 155 at symbol 4,100, 5 at 4,351
     - none
     - 276 of 4,866
   * - lock_sweep_8psk_12db_10_sps2p25
     - 2.25, 5
     - 159 at symbol 4,100, 1 at 6,916
     - none
     - 271 of 4,994
   * - lock_sweep_8psk_12db_10_sps2p5
     - 2.5, 8
     - 159 at symbol 4,100, 1 at 6,148
     - none
     - 200 of 5,183
   * - lock_sweep_8psk_12db_10_sps3
     - 3, 5
     - 159 at symbol 4,100, 1 at 4,351
     - none
     - 148 of 5,700
   * - lock_sweep_8psk_12db_10
     - 5, 4
     - 159 at symbol 4,100, 1 at 4,351
     - none
     - 32 of 6,175

From 10% of Rs every first estimate lies on the carrier's candidate, 0.026%
to 0.029% of Rs off (rms) below 4 samples per symbol. lock_sweep_8psk_12db_10_sps2p5 fails on its one
acquisition at symbol 6,148, past the 4,700 of the mcd_car specification. One
acquisition at 2.25 samples per symbol (seed 14 from +10% of Rs, commit at
sample 2001) sets LOCK only at symbol 6,916, after a restart.

From 12.5% of Rs nearly every first estimate lies past the range, and the
acquisition restarts at count E + 17 without running its loop (mcd_car
specification, section Restarts). The returned estimate keeps mcd_mf on its
acquisition design, so the later acquisitions measure the whole offset as
the first one does. Some of the estimates land inside the range k Rs/8 from
the carrier (k = -2 to 2, not 0), on which the loop holds still. Only rule 2
keeps the carrier lock off there, and in none of the five sweeps did any of
those estimates set it. The last column counts them among all estimates of
each sweep, as a copy of the fixed-point model that printed every estimate
read them. They were counted with mcd_mf on the channel's own design after a
returned estimate and have not been counted again. From 15% of Rs none of 160
acquisitions sets LOCK at any of the five rates (``model_test 1 name 16
15``).

no_false_lock_8psk_hb0 places the four rates in one white-noise band at Es/N0
12 dB, each carrier at +12.5% or -12.5% of Rs as drawn, commits them in one
write and runs 11,889 to 21,135 symbols per channel. Over ``model_test n
no_false_lock_8psk_hb0``, n = 1 to 1,000, none of the 4,000 acquisitions
sets the carrier lock or LOCK. From +15% and -15% of Rs (``model_test n
no_false_lock_8psk_hb0_15``, n = 1 to 600) none of 2,400 acquisitions sets
either. When every applied load ended the acquisition design of mcd_mf, 3 of
the 4,000 and 2 of the 2,400 set both, each in an acquisition after a
returned estimate. no_false_lock_8psk_hb0_return runs the draw of n = 187,
in which channel 3 (3 samples per symbol, +12.5% of Rs) then set LOCK at
symbol 12,853 on the block. At seed 1 the three plans pass on the block and
the model (make test TEST=no_false_lock_8psk_hb0, TEST=no_false_lock_8psk_hb0_15
and TEST=no_false_lock_8psk_hb0_return).

The range rule does not return every first estimate to zero. Over n = 1 to
1,000 and 1 to 600 of the two plans, 71 of the 4,000 first estimates from
12.5% lay inside the bound, at 5.46% to 11.72% of Rs, and 95 of the 2,400 from
15%, at 2.39% to 11.72%.


Lock floor
~~~~~~~~~~

The search is described in the mcd_car specification, section Lock
threshold. One step below the lowest passing Es/N0 the failures were these.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Es/N0
     - Failing acquisitions of 80
   * - BPSK
     - -2.0 dB
     - 2 set no carrier lock, 1 turned and dropped LOCK
   * - QPSK
     - 4.5 dB
     - 4 turned and dropped LOCK
   * - 8PSK
     - 10.5 dB
     - 5 turned and dropped LOCK

Carrier step past the hold-in range
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While a carrier step of 0.4/M % of Rs turns an 8PSK constellation at 25 dB by
about a sector per long window, abs(C) + abs(S) can fall below 64 in two long
windows in a row before the slip detector counts a slip. The first of them
stops the detector, because it skips every window while the low count is not
0, and the second restarts the channel on the low-count rule. The block and
the model agree bit for bit. Over seeds 1 to 16 of the car unit bench the
failures were these.

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel
     - Step at symbol 9000
     - Failing tests
   * - 6
     - 7
     - -0.05% of Rs
     - car_slip_sync, car_sync_seen, car_slip_once
   * - 16
     - 1
     - +0.05% of Rs
     - car_slip, car_slip_sync, car_sync_seen, car_slip_once

In both the long windows that close at symbols 9215 and 9471 read below 64,
the carrier lock dropped at symbol 9471 with no slip counted, and the channel
had not locked again by symbol 13,000.

Whole channel
-------------

Band-edge neighbour
~~~~~~~~~~~~~~~~~~~

band_edge_neighbour places 40 Msym/s carriers at +175 MHz (8PSK, 2.5 samples
per symbol) and -175 MHz (QPSK, 5 samples per symbol) at Es/N0 20 dB, each
with a neighbour 20 dB stronger 1.25 Rs towards the centre, and compares the
MER of one 1,024-symbol block with both forms of the model. Beside such a
neighbour the figure of one block is chaotic. The two forms run the same
algorithm stage by stage and differ only in widths, roundings and saturations,
and in the power-of-two error quantizer of mcd_eq, which the double form
leaves out and which moves the figures by less than 0.1 dB when added to it.
Switching the arithmetic of any single stage, from the tuner to the carrier
loop, moves a block by up to several dB.

On the tree before the carrier-lock rules seed 1 read 10.80 against 10.14 dB
on channel 1. Over seeds 1 to 20 except 9 and 19 on that tree
(make test TEST=band_edge_neighbour SEED=n) the check failed on 12 of 18
seeds, on either side of the double-precision model. The block minus the
double model had a median of +0.03 dB on channel 1 and -0.10 dB on channel 2,
and the means were 8.96 against 8.80 dB and 12.07 against 11.84 dB. On the
model alone over seeds 1 to 200 the fixed-point block is on average +0.01 dB
from the double one on channel 1 (standard deviation 0.61 dB) and -0.06 dB on
channel 2 (1.91 dB).

On 46202bf, before the timing acquisition code became 7, seeds 1 and 2 passed
and seeds 3 and 4 failed.

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel
     - Block and fixed-point model
     - Double precision
     - Check
   * - 3
     - 1
     - 8.71 dB
     - 8.69 dB
     - pass
   * - 3
     - 2
     - 7.01 dB (0x0702)
     - 6.49 dB
     - fail, 0.52 dB apart
   * - 4
     - 1
     - 10.43 dB (0x0A6F)
     - 7.91 dB
     - fail
   * - 4
     - 2
     - 7.12 dB
     - 7.01 dB
     - pass

At seed 3 both channels were bit-exact with the fixed-point model on every
symbol (8,587 and 8,566), and channel 2 had lost 13.5 dB to the neighbour. At
seed 4 the run was again bit-exact, on all 8,573 symbols.

On d33494a, with the integrator of mcd_tim bounded, seeds 1 to 3 pass and
seed 4 fails. The integrator is read from both forms of the model at the end
of the run. Before the bound (c2e1c2d) seed 4 failed on channel 2 with 6.84
against 6.51 dB, both forms off the symbol clock.

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel 1, block / double
     - Channel 2, block / double
     - Channel 2 integrator, fixed-point / double
     - Check
   * - 1
     - 11.09 / 11.14 dB
     - 16.84 / 17.10 dB
     - +15 / +14 ppm
     - pass
   * - 2
     - 10.14 / 10.34 dB
     - 16.57 / 16.65 dB
     - -1 / -4 ppm
     - pass
   * - 3
     - 8.85 / 8.83 dB
     - 16.65 / 16.82 dB
     - -103 / -102 ppm
     - pass
   * - 4
     - 10.76 / 11.31 dB
     - 4.48 / 16.83 dB
     - +712 / +269 ppm
     - fail

Over seeds 5 to 12 except 9 (make test TEST=band_edge_neighbour SEED=n on
d860e71, whose arithmetic is that of d33494a) seeds 6, 8 and 11 pass. Seeds 5
and 7 fail on channel 1 (9.68 against 10.97 dB and 9.64 against 10.31 dB),
and seeds 10 and 12 on channel 2 (16.35 against 16.65 dB and 12.43 against
14.65 dB). On c2e1c2d the same seeds failed at 5, 10 and 12 and passed at 7.
Seed 9 stopped at the first clock edge on the reset weakness described in
section "Reset from random initial state".

With the band-edge prefilter and the low-passed power estimate of mcd_tim every
one of seeds 1 to 12 passes, bit-exact, including seed 9
(make test TEST=band_edge_neighbour SEED=n).

.. list-table::
   :header-rows: 1

   * - Seed
     - Channel 1, block / double
     - Channel 2, block / double
     - Channel 2 integrator, fixed-point / double
   * - 1
     - 11.82 / 11.82 dB
     - 17.16 / 17.35 dB
     - +58 / +54 ppm
   * - 2
     - 12.16 / 12.14 dB
     - 17.44 / 17.60 dB
     - +76 / +70 ppm
   * - 3
     - 12.36 / 12.35 dB
     - 17.32 / 17.25 dB
     - -103 / -100 ppm
   * - 4
     - 12.24 / 12.27 dB
     - 17.59 / 17.61 dB
     - +149 / +150 ppm
   * - 5
     - 12.28 / 12.28 dB
     - 17.25 / 17.23 dB
     - +64 / +64 ppm
   * - 6
     - 12.04 / 12.07 dB
     - 17.05 / 17.25 dB
     - +80 / +83 ppm
   * - 7
     - 12.08 / 12.08 dB
     - 17.02 / 17.07 dB
     - -71 / -65 ppm
   * - 8
     - 11.82 / 11.86 dB
     - 17.45 / 17.72 dB
     - +71 / +73 ppm
   * - 9
     - 12.40 / 12.39 dB
     - 17.04 / 17.32 dB
     - +112 / +114 ppm
   * - 10
     - 12.00 / 12.00 dB
     - 17.88 / 17.91 dB
     - -72 / -71 ppm
   * - 11
     - 11.89 / 11.86 dB
     - 17.10 / 17.16 dB
     - -21 / -20 ppm
   * - 12
     - 11.93 / 11.94 dB
     - 17.04 / 17.32 dB
     - -69 / -70 ppm

band_edge_neighbour_wide moves the neighbours to 1.5 Rs and also requires the
double-precision model within 1 dB of Es/N0. On the model alone with the
first-difference prefilter of mcd_tim the double-precision figure of channel 1
was below 19.0 dB on 38 of seeds 1 to 100 (mean 19.07 dB), and the test failed
at seed 1 with 18.80 dB. With the present prefilter it is below 19.0 dB on none
of seeds 1 to 100 (mean 19.30 dB), the fixed-point block is 0.05 dB below it
on average (standard deviation 0.03 dB), and the test passes at seed 1 with
19.09 dB in the block and 19.15 dB in double precision
(make test TEST=band_edge_neighbour_wide).

8PSK BER at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~

The Gardner detector of mcd_tim runs before the matched filter, behind the
band-edge prefilter, and at roll-off 0.05 it passes the white noise outside
the narrow excess band of the signal. The timing jitter that this leaves is
the largest loss of 8PSK at BER 1e-3, so an 8PSK channel below roll-off 0.20
tracks in the third gear of the loop (mcd_tim specification, section Loop
codes and gear shift). The tests below run 8PSK with a carrier offset of 5%
of Rs and a clock offset of 200 ppm at Es/N0 15.28 dB, 0.5 dB above the
theoretical 14.78 dB for BER 1e-3. ber_8psk adds the noise before its pulse
of +-10 symbols, so the noise has the spectrum of the signal. The others add
white noise over the band, except ber_8psk_ro05, which shapes it with a pulse
of +-64 symbols.

.. list-table::
   :header-rows: 1

   * - Test, channel
     - Symbols counted
     - Seed 1 (make test TEST=name)
     - Fixed-point model, seeds 1 to 8 (model_test n name)
   * - ber_8psk_white
     - 22,000 from symbol 8,000
     - 8.49e-4
     - 6.7e-4 to 1.17e-3, mean 8.0e-4, seed 6 above 1e-3
   * - ber_8psk_white_sync
     - 60,000 from LOCK
     - 7.33e-4
     - 7.1e-4 to 8.5e-4
   * - ber_8psk_white_rolloff, roll-off 0.05
     - 20,000 from LOCK
     - 1.02e-3
     - 6.3e-4 to 1.08e-3, mean 8.6e-4, seed 7 above 1e-3
   * - ber_8psk_white_rolloff, roll-off 0.10, 0.20 and 0.35
     - 20,000 from LOCK
     - 5.83e-4, 7.33e-4 and 5.67e-4
     - at or below 1e-3 on every seed
   * - ber_8psk, roll-off 0.05
     - 22,000 from symbol 8,000
     - 8.19e-4
     - 7.6e-4 to 1.05e-3, mean 9.4e-4, seeds 5, 7 and 8 above 1e-3
   * - ber_8psk_ro05, 40 and 20 Msym/s
     - 22,000 from LOCK
     - 8.48e-4 and 7.12e-4
     - mean 7.4e-4 and 7.5e-4, at most 8.9e-4
   * - ber_8psk_band_from_lock, 2.1 and 2.5 samples per symbol with hb = 0
     - 20,000 from LOCK
     - 8.0e-4 and 9.0e-4, 8.3e-4 and 8.3e-4
     - n = 1 to 16: mean 8.2e-4 with 2 of 31 above 1e-3, and mean 8.3e-4
       with 4 of 32 above; one channel at 2.1 without carrier lock (n = 6)

At seed 6 of ber_8psk_white the same draw with the timing loop frozen in a
copy of the model reads 1.15e-3, so the excess there is the spread of a count
over 22,000 symbols and not the timing loop.

The third gear starts from the mean of the integrator over the second gear
(mcd_tim specification, section Loop codes and gear shift), so a count from
LOCK does not carry the pull-in of a wrong integrator. The roll-off 0.05
channel of ber_8psk_white_rolloff makes 61 errors in 60,000 bits at seed 1, at
the target, because the channel reads 8.6e-4 on average and a count over
20,000 symbols about such a mean exceeds 1e-3 on some draws.

The 33 taps of the matched filter cost about 0.09 dB at roll-off 0.05. On the
model alone with white noise, no clock offset and the timing loop frozen from
on-time strobe 6,000 (seeds 1 to 8, 176,000 symbols from symbol 8,000), the
channel of ber_8psk_white reads 7.22e-4 (a loss of 0.21 dB) with the 33-tap
design and 6.42e-4 (0.12 dB) with the root-raised-cosine design over +-40
symbols with unrounded taps.

Synthesis
---------

The small build comes to 382,762 cells and 140 register files on e8aa388
(make synth BUILD=small). After three rounds of cuts it had come to 368,003
cells on 80709da, before which it had come to 838,043 and then 547,549 cells.
The units of the present netlist are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
   * - mcd_ddc, each of eight tuners
     - 12,020 to 12,027 (about 5,500 budgeted)
   * - mcd_tim
     - 51,310
   * - mcd_chflt
     - 43,515
   * - mcd_mf
     - 39,987
   * - mcd_car
     - 38,637
   * - mcd_eq
     - 38,067
   * - mcd_ctl
     - 37,377
   * - mcd_demap
     - 19,563
   * - mcd_sched
     - 8,883
   * - mcd_ddc_gain
     - 4,542
   * - mcd_in
     - 3,494
   * - mcd_out
     - 1,209

Later changes were synthesized unit by unit (make synth BUILD=small
UNIT=name), with setup slack at the slow corner before placement.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Change
     - Cells
     - Slack
   * - mcd_car
     - 963cac5
     - correlator threshold, doubled estimator lags, overlap check
     - 51,449, with 7,830 flops and 14 register files
     - +545.4 ps
   * - mcd_car
     - 09eb7ac
     - loop, set, status and correlator contexts in register files, fewer
       pipeline registers
     - 35,181, with 4,250 flops and 21 register files
     - +565.3 ps
   * - mcd_tim
     - d33494a
     - integrator bound (41,189 cells and 5,766 flops, +811.9 ps, on c2e1c2d
       before it)
     - 41,341, with 5,809 flops
     - +846.9 ps
   * - mcd_tim
     - d860e71
     - integrator context kept as its 23-bit offset from the nominal step
     - 40,983, with 5,685 flops
     - +790.7 ps
   * - mcd_sched
     - b9a9260
     - every offer after a drop dropped up to the restart item, which takes
       over a dropped tok (8,777 cells and 1,418 flops, +929.4 ps, on c2e1c2d
       before it)
     - 8,703, with 1,434 flops and 8 register files
     - +944.7 ps
   * - mcd_mf
     - 4a6a968
     - droop-compensated acquisition designs, kept through an estimate that
       the range rule returned
     - 38,740, with 4,184 flops and 29 register files
     - +841.7 ps
   * - mcd_car
     - feebe80
     - range-rule restart, coherent rule of the phasor length, second QPSK
       estimate, reject flag sent with the estimate
     - 39,535, with 4,746 flops and 22 register files
     - +457.5 ps

The changes of the first row took mcd_ctl to 37,153 cells (make synth
BUILD=small UNIT=mcd_ctl, +849.5 ps). At 32 channels and two lanes mcd_sched
takes 70,921 cells, with 11,128 flops and 32 register files, and +478.1 ps on
b9a9260 (make synth BUILD=large UNIT=mcd_sched).

Layout
------

A layout of about 40,000 to 55,000 cells takes one to two hours and up to
21.2 GB (mcd_chflt, 54,409 cells), most of it in detailed routing, so only
one such layout runs at a time on a 24 GB machine. These attempts did not
finish.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Reached
     - Stopped
   * - mcd_ctl
     - 16405d6
     - clock tree synthesis with hold repaired (567 buffers), global routing
     - in detailed routing, unfinished after about two and a half hours
       beside the other builds of the machine
   * - mcd_sched
     - 80709da
     - clock tree synthesis
     - hold repair reached its buffer limit (2,118 buffers, -40.8 ps left) on
       inputs timed from the ideal clock edge
   * - mcd_car
     - 8824e3e
     - clock tree synthesis, global routing with no overflow
     - at 60% of the first detailed routing pass with 2,445 violations, past
       12 GB and an hour
   * - mcd_chflt
     - 910c6d2
     - every step, routed with no DRC violation
     - hold at the fast corner failed by 63.7 ps on the write data of the
       half-band line register files, whose write clocks the extracted clock
       tree reached up to 350 ps after the flops feeding them, from leaves of
       four macro clock pins up to 50 um apart

The mcd_sched attempt is the reason why the port delays of a unit now follow
the clock tree. mcd_car has since moved its sync-word logic and contexts into
register files, and mcd_chflt is laid out with clock leaves of at most two
macro pins 20 um apart and a hold margin of 50 ps (syn/config.mk).

Reset from random initial state
-------------------------------

From random initial state the reset synchronizer can power up asserted
(bringup_8psk_lane0 at 9 of seeds 1 to 24, among them 1, 9 and 19), and its
output then has no falling edge before the first clock edge. The seeds at
which this happens change when the RTL changes. Verilator's --x-initial-edge
gives such a reset a falling edge at time zero, as a four-state simulator does,
but it changes time zero for every process of the testbenches, and it has been
tried only on a two-flop example.
