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
     - 274 / 384 ppm
     - 347 / 403 ppm
   * - fixed point more than 0.3 dB from double, channel 1 / channel 2
     - 15 / 36
     - 0 / 17
     - 0 / 24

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

8PSK pull-in at 2.5 samples per symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lag-one estimate A of mcd_car is the angle of the lag-one sum of the
unit-magnitude matched-filter stream (mcd_car specification, section Frequency
estimator), so it follows the centre of the spectrum of that stream. A is used
twice. At count E it starts the frequency estimate, which for 8PSK must come
within Rs/16 of the carrier offset. At every lock check rule 2 compares it
with the loop frequency against V = Rs/16 (mcd_car specification, section Lock
detector), and by then the coarse word has moved the carrier to zero.

Every stage ahead of the coarse derotator of mcd_mf is centred on the tuned
frequency. A channel with hb = 0 leaves the five-stage CIC of mcd_ddc at the
input rate of mcd_tim, and no later stage compensates its droop, so an offset
carrier reaches mcd_car with one band edge lower than the other. This tilt
pulls A towards the tuned frequency. mcd_car now scales A and subtracts a
part of the coarse frequency for such a channel below 4 samples per symbol
(mcd_car specification, section Droop correction). Without that correction
the tilt caused the late and missing locks from 9.5% and 10% of Rs and the
false locks from 12.5% and 15% of Rs at 2.5 samples per symbol given in the
tables of this section, which were all measured without it.

With the correction the sweeps below give these results (model build,
seeds 1 to 16, 160 acquisitions each).

.. list-table::
   :header-rows: 1

   * - Sweep
     - LOCK at symbol (acquisitions), droop correction
   * - 1 lock_sweep_8psk_12db_9p5_sps2p5
     - 4100 (124), 4351 (1), 6916 (32), 7428 (1), none (2), with 13 first
       estimates on another candidate or returned to zero
   * - 1 lock_sweep_8psk_12db_10_sps2p5
     - 4100 (111), 6148 (1), 6916 (38), 7172 (2), 7428 (2), none (6), with
       24 first estimates on another candidate or returned to zero
   * - 1 lock_sweep_8psk_12db_10_sps2p5 16 12.5
     - none (160)
   * - 1 lock_sweep_8psk_12db_10_sps2p5 16 15
     - none (160)
   * - 1 lock_sweep_qpsk_6db_sps2p5
     - 3071 (155), 3327 (5)
   * - 1 lock_sweep_qpsk_6db_sps2p25
     - 3071 (156), 3327 (4)
   * - 1 lock_sweep_bpsk_sps2p5
     - 3071 (160)

The lock checks now pass, and an 8PSK acquisition at 2.5 samples per symbol
that locks late has a first estimate on another candidate or one that a
later lag moved by up to 6.2% of Rs. The loop does not pull that in, its
coherent measure stays low for two windows and acquisition restarts at count
2,815. The first estimates on the carrier's candidate at 10% are 1.3% of Rs
off (rms) against 0.039% at 5 samples per symbol.

The gains below are at the band edges of a carrier at roll-off 0.20 that lies
9.5% of Rs above the tuned frequency (-0.505 Rs and +0.695 Rs). They are
computed from the CIC response at its output rate and from the quantized
anti-alias coefficients.

.. list-table::
   :header-rows: 1

   * - Stage
     - 2.5 samples per symbol, R 8, hb 0
     - 5 samples per symbol, R 4, hb 0
   * - CIC
     - -2.91 dB, -5.58 dB
     - -0.69 dB, -1.30 dB
   * - anti-alias filter, present set
     - 0.00 dB, -0.03 dB (set 1)
     - +0.07 dB, +0.02 dB (set 6)
   * - CIC and proposed anti-alias set
     - -0.11 dB, -0.24 dB (set 8)
     - +0.16 dB, +0.12 dB (set 13)

The matched filter is centred on the carrier once the coarse word is loaded
and adds no tilt. mcd_eq passes the matched-filter sample to mcd_car after the
AGC gain alone, so the equalizer cannot move A.

Proposed anti-alias sets
^^^^^^^^^^^^^^^^^^^^^^^^

The anti-alias filter of mcd_chflt runs at the CIC output rate when hb = 0,
and its set is already chosen per channel at commit, so the droop can be
removed there by coefficients alone. Seven sets, 7 to 13, are added, and a
channel with hb = 0 uses set s + 7 where it now uses set s:

.. code-block:: text

   set = (number of thresholds <= ctl_sps) + (hb == 0 ? 7 : 0)

Set s + 7 has the band edges of set s, and its pass band follows 1/D(f), with
D(f) = (sin(pi f) / (pi f))^5 the droop of a five-stage CIC at its output rate
for large R (f in cycles per sample). Set 7 is the compensator alone, with its
pass band to 0.775 Rs at 64/31 samples per symbol. The sets were designed by
weighted least squares with Lawson reweighting, the pass-band error weighted
by D(f), and rounded as the present sets are, with the residue on the centre
tap. Every set sums to 8192. The pass-band error in the table is that of the
product with D(f).

.. list-table::
   :header-rows: 1

   * - Set
     - a[16], a[15], ..., a[0]
     - Pass band to, error
     - Stop band
     - Largest gain
   * - 7
     - 12824, -1573, -2300, 3053, -2531, 1571, -615, -107, 516, -636, 553,
       -373, 186, -46, -28, 48, -34
     - 0.3754, 0.0054
     - none
     - +10.9 dB
   * - 8
     - 8294, 1684, -2971, 1165, 625, -1172, 638, 161, -544, 384, 1, -239,
       206, -27, -108, 97, 49
     - 0.3163, 0.0371
     - -51.6 dB from 0.398
     - +7.1 dB
   * - 9
     - 5992, 2697, -1570, -873, 1009, 191, -661, 104, 374, -192, -165, 171,
       43, -112, 7, 68, 9
     - 0.2516, 0.0221
     - -50.2 dB from 0.335
     - +4.4 dB
   * - 10
     - 4960, 2886, -531, -1270, 159, 719, -67, -440, 31, 272, -13, -163, 3,
       91, 3, -52, -12
     - 0.2117, 0.0146
     - -50.1 dB from 0.296
     - +3.3 dB
   * - 11
     - 4284, 2804, 62, -1133, -360, 534, 351, -235, -273, 76, 184, -1, -105,
       -25, 51, 32, -8
     - 0.1872, 0.0126
     - -50.9 dB from 0.273
     - +2.4 dB
   * - 12
     - 3904, 2747, 431, -935, -629, 256, 482, 41, -287, -146, 116, 135, -17,
       -88, -28, 34, 32
     - 0.1726, 0.0079
     - -52.5 dB from 0.255
     - +2.1 dB
   * - 13
     - 3696, 2698, 622, -774, -713, 67, 457, 190, -187, -210, 10, 130, 56,
       -48, -57, -10, 17
     - 0.1611, 0.0129
     - -50.3 dB from 0.245
     - +1.9 dB

The pass-band error of set 8 is 0.037 where the present sets keep 0.01,
because its 33 taps must rise by 7 dB at 0.316 cycles per sample and stop from
0.398. The Booth widths of the coefficient pairs from a[0] to the centre
become 7, 8, 8, 8, 9, 10, 11, 11, 11, 10, 11, 12, 13, 13, 13, 13 and 15 bits
(now 6, 7, 7, 7, 8, 8, 8, 9, 9, 10, 10, 10, 11, 11, 12, 13 and 15), and the
set index needs 4 bits. The droop of the CIC depends slightly on R. With the
new sets the gain over plus and minus 0.775 Rs stays within 0.45 dB at every
admitted rate with R of 3 or more. R = 2 with hb = 0 is admitted only at 5
samples per symbol, where the band edges are 0.53 dB high.

Results on the model
^^^^^^^^^^^^^^^^^^^^

The proposed sets were tried in a copy of the model, in both its forms, with
the sets above and the set rule added to the anti-alias filter. The present
figures come from the model build of the tree.

The pullin_8psk_9p5 plan runs four 8PSK channels at 20 Msym/s with hb = 0.
Channels 0 and 2 run at 5 samples per symbol (R 4) and channels 1 and 3 at 2.5
(R 8), and channels 1 and 2 have the sync word on. It requires LOCK within
6,148 symbols and runs 6,995. A was read with a print added to the copies
(model_test N pullin_8psk_9p5, N from 1 to 20) and is given in units of Rs
(4 A / 4096) as mean and standard deviation over the 20 seeds.

.. list-table::
   :header-rows: 1

   * - Channel
     - A at count E, A at the first lock check, present sets
     - The same, proposed sets
   * - 0, +9.5% of Rs, 12 dB, 5 sps
     - +0.094 (0.018), -0.012 (0.013)
     - +0.102 (0.017), +0.005 (0.014)
   * - 1, -9.5% of Rs, 12 dB, 2.5 sps
     - -0.054 (0.011), +0.050 (0.061)
     - -0.085 (0.013), +0.009 (0.014)
   * - 2, -9.5% of Rs, 20 dB, 5 sps
     - -0.080 (0.016), +0.021 (0.016)
     - -0.090 (0.016), +0.001 (0.016)
   * - 3, +9.5% of Rs, 20 dB, 2.5 sps
     - +0.070 (0.015), -0.060 (0.019)
     - +0.097 (0.017), -0.003 (0.022)

With the present sets A at 2.5 samples per symbol reads 26% (channel 3) and
43% (channel 1) of the offset short at count E, and at the first lock check it
is pulled by about 0.6 of the offset. Rule 2 then held at the first check in 4
of 20 runs on channel 1 and 13 of 20 on channel 3, and in every run with the
proposed sets. On channel 1 at seeds 9 to 11 A read -0.08 to -0.10 of Rs at
the check and the channel turned without LOCK (symbol error rate 0.84), as
after a first estimate on another candidate.

.. list-table::
   :header-rows: 1

   * - pullin_8psk_9p5, seeds 1 to 20
     - LOCK at symbol (runs), present sets
     - Proposed sets
   * - channel 0
     - 4100 (20)
     - 4100 (20)
   * - channel 1
     - 4143 to 4399 (4), 6190 to 6191 (3), none (13)
     - 4142 to 4144 (16), 4398 to 4400 (4)
   * - channel 2
     - 4137 to 4140 (20)
     - 4137 to 4140 (20)
   * - channel 3
     - 4100 (13), 6148 (5), none (2)
     - 4100 (20)

Channel 1 has the sync word on and sets LOCK at a word after the carrier
lock, which puts 4 of its runs one frame (256 symbols) later. The top-level
test (make test TEST=pullin_8psk_9p5) runs seed 1.

The lock sweeps run 160 acquisitions each (seeds 1 to 16, 5 commit points,
plus and minus the offset) at 20 Msym/s, roll-off 0.20, hb = 0 and sync word
off, with R 4 at 5 and R 8 at 2.5 samples per symbol. An acquisition without
LOCK runs to 8,700 symbols (8,000 for QPSK and BPSK). Each row names the
arguments of model_test in the model build.

.. list-table::
   :header-rows: 1

   * - Sweep
     - LOCK at symbol (acquisitions), present sets
     - Proposed sets
   * - 1 lock_sweep_8psk_12db_9p5 (5 sps)
     - 4100 (160)
     - 4100 (160)
   * - 1 lock_sweep_8psk_12db_10 (5 sps)
     - 4100 (160)
     - 4100 (159), 4351 (1)
   * - 1 lock_sweep_8psk_12db_9p5_sps2p5
     - 4100 (62), 6148 (25), 6916 (17), 8196 (10), none (46), with 17 first
       estimates on another candidate
     - 4100 (158), 4351 (2)
   * - 1 lock_sweep_8psk_12db_10_sps2p5
     - 4100 (42), 6148 (20), 6916 (23), 7172 (2), 8196 (9), none (64), with
       26 first estimates on another candidate
     - 4100 (158), 4351 (2)
   * - 1 lock_sweep_8psk_12db_10_sps2p5 16 12.5
     - 19 false locks at 4351 to 8196, none (141)
     - none (160)
   * - 1 lock_sweep_8psk_12db_10_sps2p5 16 15
     - 20 false locks at 4351 to 8196, none (140)
     - none (160)
   * - 1 lock_sweep_qpsk_6db (5 sps)
     - 3071 (154), 3327 (6)
     - 3071 (155), 3327 (5)
   * - 1 lock_sweep_qpsk_6db_sps2p5
     - 3071 (145), 3076 (9), 3327 (5), 4100 (1)
     - 3071 (155), 3327 (5)
   * - 1 lock_sweep_bpsk_sps2p5
     - 3071 (139), 3076 (16), 4100 (5)
     - 3071 (160)

With A short at count E, some first estimates land on the next candidate,
Rs/8 from the carrier, and the channel starts over. With the right estimate,
the pull at the lock check fails rule 2 at the first check and often at the
next ones. Outside the pull-in range the same pull lets rule 2 pass a
residual of Rs/8, so about one acquisition in eight sets LOCK on a turning
constellation. The 2.5-sps 8PSK sweeps at 9.5% and 10% also count 6 and 7
acquisitions as turning after LOCK, and none with the proposed sets, where
every first estimate landed on the carrier's candidate (0.034% and 0.037% of
Rs rms error). QPSK at 2.5 samples per symbol misses the lock target of 4,000
symbols in 1 of 160 acquisitions and BPSK in 5, each locking at symbol 4100.

model_test 1 passes with the proposed sets. The MER and BER figures that moved
are these.

.. list-table::
   :header-rows: 1

   * - Figure (model_test 1)
     - Present sets
     - Proposed sets
   * - bpsk_40m_r4, MER fixed point, double
     - 32.19 dB, 32.86 dB
     - 32.06 dB, 32.98 dB
   * - 8psk_40m_r2_sps5, MER fixed point, double
     - 37.37 dB, 40.02 dB
     - 38.30 dB, 39.83 dB
   * - ber_8psk channel 1 (roll-off 0.05), BER at 15.28 dB
     - 8.79e-4
     - 8.34e-4
   * - band_edge_offset channel 0, MER fixed point, double
     - 16.72 dB, 16.77 dB
     - 16.70 dB, 16.72 dB
   * - band_edge_offset channel 1, MER double
     - 19.18 dB
     - 19.16 dB
   * - band_edge_sps4 channel 0, MER fixed point, double
     - 19.89 dB, 19.91 dB
     - 19.90 dB, 19.93 dB

Alternatives and limits
^^^^^^^^^^^^^^^^^^^^^^^

A wider V for 8PSK would accept the pulled A, but it would also accept the
residual of Rs/8 that rule 2 is there to reject. The correction of A in
mcd_car takes hb and samples per symbol and leaves out the smaller effects of
R and roll-off. Configuring such a
channel with hb = 1 runs the CIC at twice the rate, as in the second column of
the gain table, but doubles its lane load, and a channel at R = 2 has no such
configuration. A compensator after the CIC in mcd_ddc would serve every hb but
is needed once per tuner.

Channels with hb of 1 or more keep the present sets and the smaller tilt of a
CIC at twice their rate or more. Every run used roll-off 0.20 and no clock
offset.

Results in the RTL
^^^^^^^^^^^^^^^^^^

The sets were built into the RTL, the model and the unit testbench on
defd5fe, with the specification of 97fc587, and taken out again because they
cost MER beside a strong neighbour. In that build the set rides in a 4-bit
field, the Booth rows grow from 85 to 97 per part and the anti-alias sum from
32 to 34 bits, so an adverse full-scale input (5.025 times full scale through
set 7) saturates the output instead of wrapping. The unit testbench passed all
its tests, bit-exact, and mcd_chflt synthesized to 47,995 cells with 3,658
flops and 57 register files, +1,088.8 ps at the slow corner before placement
(make synth BUILD=small UNIT=mcd_chflt). Every lock sweep and the 20 seeds of
the pullin_8psk_9p5 plan gave exactly the figures of the model copy above, and
model_test 1 passed. At the top level pullin_8psk_9p5, band_edge_offset,
band_edge_sps4, mer_8psk_20db, ber_8psk, lock_qpsk_6db (seeds 1 to 4),
bringup_8psk_lane0 and bringup_8psk_lane1 passed at seed 1. ber_8psk read
4.24e-4 and 8.94e-4 against 3.94e-4 and 8.49e-4 before.

Between their pass and stop bands the sets undo the droop that attenuated the
near side of a neighbour, by up to 7.1 dB in set 8. The product of every set
with D(f) stays below +0.13 dB, so nothing leaves the filter stronger than it
entered the CIC, and in band_edge_neighbour the anti-alias output peaked at
-15.0 dBFS with no output saturated (model alone, seeds 1 and 2, with a count
added to a copy). The MER beside the neighbour fell on both channels, and the
test failed at seed 1, where it passes without the sets.

.. list-table::
   :header-rows: 1

   * - band_edge_neighbour, seeds 1 to 20 except 9 and 19
     - Present sets (69b8cce)
     - Proposed sets (defd5fe)
   * - seeds passing
     - 9 of 18 (1, 2, 3, 6, 7, 8, 11, 15, 17)
     - 6 of 18 (2, 7, 8, 11, 15, 20)
   * - channel 1 (2.5 sps, set 8), mean MER of the block and of the
       double-precision model
     - 10.21 dB, 10.36 dB
     - 8.19 dB, 8.15 dB
   * - channel 1, seeds within 0.3 dB
     - 14 of 18
     - 14 of 18
   * - channel 2 (5 sps, set 13), mean MER of the block and of the
       double-precision model
     - 14.39 dB, 14.44 dB
     - 12.81 dB, 12.33 dB
   * - channel 2, seeds within 0.3 dB
     - 12 of 18
     - 6 of 18

At seed 1 channel 1 read 6.62 dB against 7.06 dB in double precision and
channel 2 16.25 against 16.59 dB (make test TEST=band_edge_neighbour on
defd5fe). On the model alone over seeds 1 to 49 the mean MER of channel 1 fell
from 10.57 to 8.36 dB and that of channel 2 from 14.41 to 14.03 dB.
band_edge_neighbour_wide read 18.06 dB in double precision at seed 1 against
18.81 dB. A weighted least-squares design trial that also held the
transition band of sets 8 and 13 to that of sets 1 and 6 left a pass-band
error of 0.1 to 1.3 with 33 taps. Keeping the neighbour down would need more
taps or a narrower compensated band, or else a neighbour test that admits the
loss.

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
     - 11.78 / 11.81 dB
     - 17.16 / 17.35 dB
     - +58 / +54 ppm
   * - 2
     - 12.16 / 12.15 dB
     - 17.44 / 17.60 dB
     - +76 / +70 ppm
   * - 3
     - 12.32 / 12.35 dB
     - 17.32 / 17.25 dB
     - -103 / -100 ppm
   * - 4
     - 12.24 / 12.27 dB
     - 17.59 / 17.61 dB
     - +149 / +150 ppm
   * - 5
     - 12.24 / 12.28 dB
     - 17.25 / 17.23 dB
     - +64 / +64 ppm
   * - 6
     - 12.04 / 12.07 dB
     - 17.05 / 17.25 dB
     - +80 / +83 ppm
   * - 7
     - 12.04 / 12.08 dB
     - 17.02 / 17.07 dB
     - -71 / -65 ppm
   * - 8
     - 11.82 / 11.86 dB
     - 17.45 / 17.72 dB
     - +71 / +73 ppm
   * - 9
     - 12.36 / 12.40 dB
     - 17.04 / 17.32 dB
     - +112 / +114 ppm
   * - 10
     - 12.00 / 12.00 dB
     - 17.88 / 17.91 dB
     - -72 / -71 ppm
   * - 11
     - 11.85 / 11.86 dB
     - 17.10 / 17.16 dB
     - -21 / -20 ppm
   * - 12
     - 11.96 / 11.94 dB
     - 17.04 / 17.32 dB
     - -69 / -70 ppm

band_edge_neighbour_wide moves the neighbours to 1.5 Rs and also requires the
double-precision model within 1 dB of Es/N0. On the model alone with the
first-difference prefilter of mcd_tim the double-precision figure of channel 1
was below 19.0 dB on 38 of seeds 1 to 100 (mean 19.07 dB), and the test failed
at seed 1 with 18.80 dB. With the present prefilter it is below 19.0 dB on none
of seeds 1 to 100 (mean 19.30 dB), the fixed-point block is 0.05 dB below it
on average (standard deviation 0.04 dB), and the test passes at seed 1 with
19.11 dB in the block and 19.14 dB in double precision
(make test TEST=band_edge_neighbour_wide).

8PSK BER at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~

ber_8psk_white runs one 8PSK channel at 40 Msym/s (R = 2, hb = 0, 5 samples
per symbol), roll-off 0.05, -5% of Rs and -200 ppm, with the sync word on at
T = 22 and LOOP, AGC and EQ at their reset values. The noise is white over the
band at the density that gives Es/N0 15.28 dB in the channel, 0.5 dB above the
theoretical 14.78 dB for BER 1e-3, and the transmit pulse spans +-64 symbols,
so its own intersymbol interference is -69.6 dB. The block reads 1.59e-3 at
seed 1, bit-exact with the fixed-point model (make test TEST=ber_8psk_white),
and the fixed-point model misses the target at every one of seeds 1 to 8
(model_test n ber_8psk_white).

.. list-table::
   :header-rows: 1

   * - Seed
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - BER
     - 1.59e-3
     - 1.32e-3
     - 1.49e-3
     - 1.35e-3
     - 1.11e-3
     - 1.62e-3
     - 1.38e-3
     - 2.38e-3

ber_8psk adds its noise to the symbols before the pulse, so the noise has the
spectrum of the signal, and its pulse spans +-10 symbols (intersymbol
interference -31.3 dB at roll-off 0.05). Its roll-off 0.05 channel reads
8.5e-4, 1.03e-3, 9.1e-4, 1.03e-3, 1.09e-3, 9.1e-4, 1.06e-3 and 1.08e-3 at
seeds 1 to 8 on the fixed-point model (model_test n ber_8psk), and the
roll-off 0.20 channel reads 4.2e-4 to 7.3e-4. The short pulse costs about
0.2 dB at roll-off 0.05. On the model alone, with shaped noise over seeds 1
to 6, a channel set up like that of ber_8psk_white (but at 100 MHz and
-12 dBFS) reads 1.01e-3 with a pulse of +-10 symbols and 8.2e-4 with one of
+-64.

The loss was split on the model alone, on the same channel, over seeds 1 to 8
(176,000 symbols from symbol 8,000 of each run). The timing loop can be frozen
only without a clock offset, so those rows are at 0 ppm. Frozen means that
from on-time strobe 6,000 the loop keeps its phase and the nominal step.
Jitter is the rms of the strobe phase of mcd_tim about its linear trend. The
161-tap filter is the root-raised-cosine design over +-40 symbols with
unrounded taps.

.. list-table::
   :header-rows: 1

   * - Noise, clock, variant
     - BER
     - Loss
     - Jitter (symbols)
   * - white, -200 ppm, fixed point as built
     - 2.69e-3
     - 1.48 dB
     - 0.053
   * - white, -200 ppm, double precision
     - 2.59e-3
     - 1.44 dB
     - 0.053
   * - white, -200 ppm, 161-tap matched filter
     - 2.38e-3
     - 1.35 dB
     - 0.053
   * - white, -200 ppm, equalizer frozen
     - 1.40e-2
     - 3.78 dB
     - 0.053
   * - white, 0 ppm, as built
     - 1.83e-3
     - 1.08 dB
     - 0.045
   * - white, 0 ppm, timing frozen
     - 7.22e-4
     - 0.21 dB
     - 0
   * - white, 0 ppm, timing frozen, 161-tap matched filter
     - 6.42e-4
     - 0.12 dB
     - 0
   * - shaped, -200 ppm, as built
     - 7.84e-4
     - 0.28 dB
     - 0.012
   * - white, -200 ppm, roll-off 0.20, as built
     - 7.48e-4
     - 0.24 dB
     - 0.020

The split at 0 ppm is therefore 0.87 dB for the timing jitter, 0.09 dB for the
33-tap span of the matched filter and 0.12 dB for the rest (equalizer, carrier
loop and the timing phase that the frozen loop kept). Fixed point adds 0.04 dB
to the double-precision algorithm. The clock offset adds about 0.4 dB and
raises the jitter from 0.045 to 0.053 symbols.

The jitter comes from the Gardner detector of mcd_tim. It runs before the
matched filter, behind the band-edge prefilter w[i] = z[i] - z[i - 2], whose
pass band is centred on Rs/2 and reaches from near zero to near Rs. The timing
information lies in the excess band of the signal, which at roll-off 0.05 is
only 0.05 Rs wide, while white noise fills the whole pass band of the
prefilter. With noise shaped with the pulse there is no noise outside the
signal band, which is why ber_8psk does not show this loss. A jitter of 0.05
symbols puts the intersymbol interference of the on-time samples near -21 dB.
The equalizer cannot follow it, because it changes from symbol to symbol.

Two changes were tried on the model alone. Raising the tracking code of the
timing loop by 2 from strobe 6,000 gave 8.8e-4 to 9.7e-4 at -200 ppm over
seeds 1 to 4, with a jitter of 0.024 to 0.034 symbols, inside the target with
almost no margin. A 33-tap design for roll-off 0.05 solved by least squares
for the least intersymbol interference plus noise against a long pulse brings
the interference of the span from -29.3 to -39.5 dB. Over seeds 1 to 8 it
reads 6.55e-4 with the timing frozen at 0 ppm, but 2.43e-3 with the loop
running at -200 ppm, because it leaves the jitter as it is. The mend belongs
in the timing detector of mcd_tim, which must keep its jitter at roll-off 0.05
with white noise near that with noise shaped with the pulse.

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
