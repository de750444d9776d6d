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
roll-off 0.05 against a lock bound of symbol 1500. At the reset acquisition
code of 7 it passes at seeds 1 to 8. At the earlier code of 6 seeds 5 and 6
missed the bound on the 2.1-sps channel, which locked by symbol 2750 after one
slip and by symbol 1750. Seeds past 8 were not run.

QPSK lock at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~~

lock_sweep_qpsk_6db_ro05 runs 160 acquisitions on the fixed-point model
(seeds 1 to 16, 5 commit points, +10% and -10% of Rs) at Es/N0 6 dB. 158 set
LOCK by symbol 4,000. The two others are at seed 13 from +10%, with commits
at samples 3020 and 4037, and set LOCK after a restart by symbols 5,375 and
5,631. The mcd_tim integrator of these two, read from the model, was 820 and
1,604 ppm below nominal when the mcd_car estimator closed its sums, which
spreads the lag angles whatever the filter (mcd_car specification, section
Margins in simulation).

.. list-table::
   :header-rows: 1

   * - TIM_ACQ
     - Integrator when the sums close
     - Acquisitions locked after symbol 4,000
   * - 7 (reset)
     - within 200 ppm of nominal in 153 of 160
     - 2 of 160
   * - 6
     - 200 ppm or more off in 43 of 160
     - 15 of 160

The damping behind this is given in the mcd_tim specification, section Loop
codes and gear shift. Over seeds 17 to 48 of the same sweep
(model_test 17 lock_sweep_qpsk_6db_ro05 32) 313 of 320 acquisitions set LOCK
by symbol 4,000.

mcd_car
-------

8PSK pull-in at 2.5 samples per symbol
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At 2.5 samples per symbol the lag-one estimate A is pulled towards the tuned
frequency by about half the carrier offset, even at 20 dB. At the first lock
check (symbol 4100) the loop is locked within 0.1% of Rs of the carrier, but
it and A then disagree by more than the Rs/16 of rule 2 (mcd_car
specification, section Lock detector), and at acquisition A can miss the
offset by more than the Rs/16 that the first estimate step needs. The channel
then locks at a later check or not at all.

The pullin_8psk_9p5 plan was run on the model alone at seeds 1 to 5, with the
terms of rule 2 printed. It has two channels at 2.5 and two at 5 samples per
symbol, at +9.5% and -9.5% of Rs.

.. list-table::
   :header-rows: 1

   * - Channels
     - A at the lock checks
     - LOCK
   * - 2.5 samples per symbol (10 runs)
     - 3.8% to 9.5% of Rs
     - by the 6,148-symbol bound in 5, at 6148 or 6191 in 3, not within
       6,995 symbols in 2 (one of them after a first estimate 7.5% of Rs off)
   * - 5 samples per symbol (10 runs)
     - within 5.8% of Rs
     - by symbol 4,140 in every run

At 10% and 11% of Rs (seeds 1 to 3) the pattern was the same, with no false
lock. With the two 2.5-sps channels alone in the band (seeds 1 and 3) A read
the same, so the pull does not come from the neighbours. The 2.5-sps path into
mcd_car, the anti-alias filter and the cubic Farrow on a carrier 9.5% off the
tuned frequency, has not been examined as its cause.

In pullin_8psk_9p5 at seed 1 channel 3 (+9.5% of Rs, 20 dB, sync word off)
read A at 6.7% of Rs at the first lock check, with the loop frequency within
0.002% of Rs of the carrier, and set LOCK at the second check. The other three
channels locked by symbol 4,145.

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
     - 3 set no carrier lock
   * - QPSK
     - 4.5 dB
     - 5 turned and dropped LOCK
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
     - car_slip_sync, car_sync_seen
   * - 16
     - 1
     - +0.05% of Rs
     - car_slip, car_slip_sync, car_sync_seen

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

band_edge_neighbour_wide moves the neighbours to 1.5 Rs and also requires the
double-precision model within 1 dB of Es/N0. On the model alone the
double-precision figure of channel 1 is below 19.0 dB on 38 of seeds 1 to
100 (mean 19.07 dB), while the fixed-point block stays within 0.06 dB of it on
average (standard deviation 0.03 dB).

8PSK BER at roll-off 0.05
~~~~~~~~~~~~~~~~~~~~~~~~~

ber_8psk runs one channel at roll-off 0.05 (channel 1, 8PSK at -5% of Rs and
-200 ppm) and one at 0.20, at Es/N0 15.28 dB, 0.5 dB above the theoretical
14.78 dB for BER 1e-3. The figures below are of 46202bf, before the timing
acquisition code became 7. At seed 2 the block was bit-exact with the
fixed-point model on all 29,991 symbols, so the loss belongs to the algorithm.

.. list-table::
   :header-rows: 1

   * - Seed
     - BER at roll-off 0.05
     - Loss
     - Check
   * - 1
     - 9.1e-4
     - 0.42 dB
     - pass
   * - 2
     - 1.03e-3 (68 errors in 65,973 bits over 21,991 symbols)
     - 0.53 dB
     - fail
   * - 3
     - 8.3e-4
     - 0.34 dB
     - pass
   * - 4
     - 1.0004e-3 (66 errors in 65,973 bits)
     - one error past the limit
     - fail

The roll-off 0.20 channel read 5.5e-4 to 7.3e-4 at seeds 2 to 4. With about
66 errors expected at 1e-3 the figure of one seed varies by about 12%, so the
loss at roll-off 0.05 is close to the limit rather than known to exceed it.

Synthesis
---------

The small build came to 368,003 cells on 80709da (make synth BUILD=small)
after three rounds of cuts, before which it had come to 838,043 and then
547,549 cells. The units of that netlist are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
   * - mcd_ddc, each of eight tuners
     - 12,106 to 12,113 (about 5,500 budgeted)
   * - mcd_chflt
     - 43,506
   * - mcd_tim
     - 40,791
   * - mcd_mf
     - 39,315
   * - mcd_eq
     - 37,941
   * - mcd_car
     - 37,351
   * - mcd_ctl
     - 34,826
   * - mcd_demap
     - 19,500
   * - mcd_sched
     - 8,773
   * - mcd_ddc_gain
     - 4,430
   * - mcd_in
     - 3,451
   * - mcd_out
     - 1,222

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
   * - mcd_sched
     - c2e1c2d
     - none, the RTL before the drop rule, for comparison
     - 8,777, with 1,418 flops and 8 register files
     - +929.4 ps
   * - mcd_sched
     - b9a9260
     - every offer after a drop dropped up to the restart item, dropped tok
       taken over
     - 8,703, with 1,434 flops and 8 register files
     - +944.7 ps

The changes of the first row took mcd_ctl to 37,153 cells (make synth
BUILD=small UNIT=mcd_ctl, +849.5 ps). At 32 channels and two lanes mcd_sched
takes 70,921 cells, with 11,128 flops and 32 register files, and +478.1 ps on
b9a9260 (make synth BUILD=large UNIT=mcd_sched).

Layout
------

A layout of about 40,000 cells takes two to three hours and up to 16.5 GB
(mcd_eq, 41,555 cells, 2 hours 35 minutes). These attempts did not finish.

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

The mcd_sched attempt is the reason why the port delays of a unit now follow
the clock tree. mcd_car has since moved its sync-word logic and contexts into
register files.

Reset from random initial state
-------------------------------

From random initial state the reset synchronizer can power up asserted
(bringup_8psk_lane0 at seeds 9 and 19), and its output then has no falling
edge before the first clock edge. Verilator's --x-initial-edge gives such a
reset a falling edge at time zero, as a four-state simulator does, but it
changes time zero for every process of the testbenches, and it has been tried
only on a two-flop example.
