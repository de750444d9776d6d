mcd_mf
======

mcd_mf removes the coarse carrier offset of every channel on its lane and then
filters it with the root-raised-cosine matched filter. It takes the 2-sps items
from mcd_tim and produces one output item for every input item, with no stall.

.. code-block:: text

   tim_* -> coarse derotator -> delay line -> fold -> 17 multiplies -> adder tree -> mf_*
                 ^    ^                                   ^
     car_est_* --+    +-- ctl_mf_fstep, ctl_mf_gdelay     +-- coefficient banks <- ctl_mf_load_*

The coarse derotator turns each item by a per-channel phase that advances by a
per-channel frequency word. The word starts at zero after a flush, takes the
estimate of mcd_car once per acquisition and follows every hitless frequency
step of the tuner, so the matched filter stays centred on the carrier. It is
distinct from the carrier derotator of mcd_car, which tracks the residual.

The filter has 33 taps for the channel's roll-off, from 0.05 to 0.35 in steps
of 0.01. Each channel has two coefficient banks and a bank select that chooses
the active one. The bank select is not part of the flushed context. It flips on
every item with tok, and only then. Before each token mcd_ctl loads the idle
bank with the design of the committed roll-off, so the item with tok and every
later item of the new epoch use the new design. A channel whose roll-off is
below 0.20 acquires with the roll-off 0.35 design instead, and a channel with
hb = 0 below 4 samples per symbol acquires with a roll-off 0.35 design
compensated for the droop of the CIC. Both change to their own design at the
item that loads an estimate that mcd_car keeps (see `Acquisition design`_).

Ports
-----

The unit has the parameters NUM_CHANNELS and LANE, the number of its lane.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - clk, rst_n
     - in
     - 1, 1
     - clock and asynchronous reset, active low
   * - tim_vld, tim_hdr, tim_i, tim_q
     - in
     - 1, 13, 18, 18
     - input item from mcd_tim at 2 samples per symbol
   * - ctl_mf_load_vld
     - in
     - 1
     - coefficient load request
   * - ctl_mf_load_ch
     - in
     - 5
     - channel to load
   * - ctl_mf_load_rolloff
     - in
     - 6
     - roll-off in percent, 5 to 35
   * - ctl_mf_load_lane
     - in
     - 1
     - lane of the request; other lanes ignore it
   * - ctl_mf_fstep
     - in
     - 32 per channel
     - hitless step, signed, in 2^-32 cycles per item
   * - ctl_mf_gdelay
     - in
     - 8 per channel
     - G, the group delay in items from the mixer to mcd_mf, unsigned
   * - ctl_hb, ctl_sps
     - in
     - 3, 20 per channel
     - committed DECIM.HB and DECIM.SPS, read on items with tok
   * - car_est_vld, car_est_ch
     - in
     - 1, 5
     - coarse frequency estimate and its channel
   * - car_est_rcnt, car_est_sym
     - in
     - 2, 8
     - tag of the estimate: restart count and symbol index k modulo 256
   * - car_est_freq
     - in
     - 32
     - estimate, signed, in 2^-32 cycles per item
   * - car_est_acq
     - in
     - 1
     - the estimate was returned to zero by the range rule of mcd_car, and
       its load keeps the acquisition design
   * - mf_vld, mf_hdr, mf_i, mf_q
     - out
     - 1, 13, 18, 18
     - output item to mcd_eq

An item enters mcd_mf in the cycle in which it is on ``tim_*`` with
``tim_vld`` high. Items of one channel must be at least 2 cycles apart.
ctl_mf_fstep and ctl_mf_gdelay must hold their values from before a hitless
token enters until the cycle after it. ctl_hb and ctl_sps of a channel must
hold their values from the cycle in which an item with tok of the channel
enters until 6 cycles later, when the unit reads them. mcd_ctl meets both
rules because the committed set of a channel does not change while its commit
is in flight.

Coarse derotator
----------------

Per channel the derotator keeps the state below. P, W and the step value are
held in a context RAM, the load value in a second RAM and the rest in
registers.

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - P
     - 32
     - phase, unsigned, in 2^-32 cycles
   * - W
     - 32
     - frequency word, two's complement, in 2^-32 cycles per item
   * - S
     - 8
     - symbol count, the number of on-time items since the last flush, modulo 256
   * - R
     - 2
     - restart count
   * - step armed, step count, step value
     - 1, 8, 32
     - pending hitless step
   * - load pending, load symbol, load tag, load value, load returned
     - 1, 8, 2, 32, 1
     - pending estimate
   * - A
     - 1
     - acquisition flag

Every item of channel c that enters mcd_mf is processed in order as follows.
All sums are modulo 2^32 (modulo 256 for S and the load symbol, 4 for R).

.. code-block:: text

   if flush:  P = 0; W = 0; S = 0; R = R + 1;
              step armed = 0; load pending = 0; A = 1
   theta = P                                     phase of this item
   D = 0
   if tok and not flush:
       step armed = 1; step count = ctl_mf_gdelay[c]; step value = ctl_mf_fstep[c]
   if step armed:
       if step count == 0:  D = D + step value; step armed = 0
       else:                step count = step count - 1
   if ontime:
       if load pending and load symbol == S:
           if load tag == R:
               D = D + load value
               if not load returned:  A = 0
           load pending = 0
       S = S + 1
   W = W + D
   P = P + W

The item is rotated with theta, so an update changes W at its item, and the new
word first advances the phase after that item. The phase is never reset except
by a flush.

The sine table holds one quarter wave at half-step offsets:

.. code-block:: text

   T[i] = floor(1023 sin(pi (2i + 1) / 512) + 0.5),   i = 0 to 127

With q = theta[31:30], i = theta[29:23], A = T[i] and B = T[127 - i]:

.. list-table::
   :header-rows: 1

   * - q
     - c
     - s
   * - 0
     - B
     - A
   * - 1
     - -A
     - B
   * - 2
     - -B
     - -A
   * - 3
     - A
     - -B

For the input x = a + jb (tim_i, tim_q) the rotation y = x (c + js) / 2^10 is
formed with three multipliers:

.. code-block:: text

   k1 = c (a + b),   k2 = a (s - c),   k3 = b (c + s)
   y_i = sat18((k1 - k3 + 2^9) >> 10)
   y_q = sat18((k1 + k2 + 2^9) >> 10)

where ``>>`` is an arithmetic shift and sat18 saturates to -131072 to 131071.
The rotation is by +theta, so W settles at minus the carrier offset of the
channel in cycles per item, and a tuner step that moves the carrier down by
ctl_mf_fstep per item is followed by adding the step. The derotator has no
group delay.

The table resolves the phase to 2^-9 cycles, which puts its phase error within
plus or minus 0.35 degrees (about -49 dBc). The 10-bit table values add an
amplitude error of about -71 dBc, which is far below the phase error, and they
keep the three multipliers at 6 Booth rows each. Together with the 10-bit taps
of the filter below, the unit loses 0.033 dB of MER at roll-off 0.05 and
0.011 dB at roll-off 0.35 against a double-precision derotator and filter at
Es/N0 20 dB (``make test TEST=mf_crot_mer``, seed 1). The unit's share of the
0.3 dB budget is set at 0.05 dB, the limit of that test. Most of the loss comes
from the tap rounding at small roll-off, so a narrower tap would exceed the
share.

Estimate loads
--------------

An estimate is presented in a cycle with ``car_est_vld`` high. It is taken into
the pending load of channel ``car_est_ch`` with

.. code-block:: text

   load symbol = car_est_sym + MCD_EST_DELAY     (MCD_EST_DELAY = 8)
   load tag    = car_est_rcnt
   load value  = car_est_freq
   load returned = car_est_acq

and load pending set, replacing any estimate still pending for the channel.
Because the value is added to W, mcd_car sends minus the offset it measured,
in 2^-32 cycles per item. In every cycle the estimate presented in that cycle
is taken before the item that enters in the same cycle is processed. So an estimate is seen by the item that
enters in its own cycle and by later items, and a flush item that enters in the
same cycle or later discards it.

The tag is compared at the load item, the on-time item whose symbol count
equals the load symbol. A mismatch means that a flushing commit or a restart
passed mcd_mf after symbol k, and the estimate is dropped. The pending load is
cleared at the load item whether it is applied or dropped, and the checker
counts every drop.

The epoch is not part of the tag. A hitless commit advances the epoch while
the loops keep their state, so an estimate in flight across a hitless token
still lands. It is added to W, and a hitless step applied to W between the
estimate's symbol and its load item, or on the load item itself, is kept
beside it. The 2-bit count cannot alias. An estimate that reaches mcd_mf after
a flush has passed carries the count from before that flush, and the next flush
discards it.

An estimate always comes from the mcd_car of the lane on which symbol k passed,
and its tag is the restart count that symbol had there. When the channel moves
to the other lane after symbol k, the estimate can arrive after the move token,
and it stays pending on the old lane until the next flushing token of the
channel on that lane discards it. The old lane keeps R and S of the channel in
the meantime.

mcd_car must present the estimate of symbol k no later than the cycle in which
the on-time item of symbol k + 8 enters mcd_mf. With symbols of a channel at
least 8 cycles apart this allows 64 cycles from the entry of symbol k into
mcd_mf, of which mcd_mf takes 12. The checker flags an estimate whose load
symbol has already passed.

Hitless steps
-------------

A token with flush clear arms a step. ``ctl_mf_fstep`` and ``ctl_mf_gdelay`` of
its channel are sampled in the cycle after the token enters. Counting the token
item as item 0 of the channel, the step is added to W at item G, so G = 0 adds
it at the token item. A second hitless token that meets an armed step replaces
it, and the first step is never added. mcd_ctl keeps a channel busy until its
step has passed, so this happens only when that rule is broken. A flush
discards an armed step. A load and a step that fall on the same item are both
added.

Coefficient loads
-----------------

A request with ``ctl_mf_load_vld`` high in cycle t and ``ctl_mf_load_lane``
equal to LANE writes the design for ``ctl_mf_load_rolloff`` into the idle bank
of channel ``ctl_mf_load_ch``, the one that the bank select does not point to in
cycle t + 1. The write completes at the end of cycle t + 2, and an item that
enters in cycle t + 3 or later can use it. One request per cycle is accepted,
with no limit on consecutive cycles. A roll-off outside 5 to 35 writes zeros.
A request must not be made for a channel whose token is within the unit or
enters it before cycle t + 3. mcd_ctl meets this because every accepted commit
places its token at least 64 cycles after the COMMIT write, and the token
passes mcd_ddc, mcd_sched, mcd_chflt and mcd_tim before it reaches mcd_mf.

A bank that has never been loaded reads as X in simulation.

Filter
------

Let x[n] be the n-th derotated sample (y above) of a channel since its last
flush (n = 0 at the flushing item), with x[n] = 0 for n < 0, and h the design
that the item uses (the design of its bank, or the acquisition design). Each
part (I and Q) is computed as

.. code-block:: text

   acc = 2^8 + sum over k of h[k] x[n - k],   k = 0 to 32
   y   = sat18(acc >> 9)

The taps are 10-bit two's complement in units of 2^-9. The filter folds the
symmetric taps (h[32 - k] = h[k]), so 17 multipliers per part form 19-bit
folded samples times the taps. The banks keep each tap pair only as wide as
every design needs, the acquisition designs included (MF_COEF_BITS in
``rtl/include/mcd_mf_defs.vh``, 3 to 9 bits for the outer pairs and 10 bits
for the centre, 99 bits in place of 170), and each multiplier is as wide as
its field. One more bit of the bank word marks a design below roll-off 0.20.
The generator and the checker both verify that every design fits these
widths. The multipliers, and the three of
the derotator, recode the tap or the table value into radix-4 Booth digits
(``rtl/mcd_mul_booth.v``). The taps of every design add up to at most 1,072
in magnitude, so the magnitude of the sum stays below 2^28 and is kept in 29
bits, with the rounding constant entered as an 18th term of the adder tree.

The design for roll-off p percent (beta = p / 100) samples the
root-raised-cosine pulse at t = (k - 16)/2 symbols:

.. code-block:: text

   g(0)                = 1 - beta + 4 beta / pi
   g(+-1/(4 beta))     = beta/sqrt(2) ((1 + 2/pi) sin(pi/(4 beta)) + (1 - 2/pi) cos(pi/(4 beta)))
   g(t)                = (sin(pi t (1 - beta)) + 4 beta t cos(pi t (1 + beta)))
                         / (pi t (1 - (4 beta t)^2))
   h[k] = floor(2^9 g(t_k) / sum of g(t_j) + 0.5)   for k != 16
   h[16] = 2^9 - sum of h[k] for k != 16

so each design has unity gain at DC and its taps sum to exactly 2^9. The 31
designs are generated into ``rtl/mcd_mf_coef_rom.v``, the sine table into
``rtl/mcd_mf_sin_rom.v`` and the acquisition designs below into
``rtl/include/mcd_mf_acq_coef.vh`` as constants, all by
``scripts/gen_rrc_table.py``. The design
table is a one-hot decode of the roll-off with one OR term per output bit,
because synthesis turns a case table of this size into a memory, and it
refuses a memory above 4,096 bits. The sine table is a case table of 1,280
bits.

The 33 taps cover +-8 symbols. Against a long root-raised-cosine transmit
pulse the rounded designs leave intersymbol interference of -29.3 dB at
roll-off 0.05, -41.0 dB at 0.10 and -48.6 dB at 0.20 (a numerical check of the
formulas above). At roll-off 0.05 and Es/N0 15.28 dB this costs 8PSK about
0.09 dB at BER 1e-3 against a 161-tap design, measured with the timing loop of
mcd_tim frozen on the model alone (Known issues, section "8PSK BER at roll-off
0.05"). The designs are kept as truncated pulses, because a design fitted to
the span was measured to leave the jitter of the timing loop, which costs
more at this roll-off, as it is.

Acquisition design
------------------

While mcd_car sums the fourth power of the symbols for its estimate, the
coarse word is still zero and the filter is centred on zero, not on the
carrier. A carrier 10% of the symbol rate off reaches 0.625 Rs at roll-off
0.05, and the design for 0.05 stops at 0.525 Rs. The cut band edge leaves
intersymbol interference on the on-time symbols, which the fourth power turns
into phase noise on the lag angles of the estimator. The roll-off 0.35 design
passes up to 0.675 Rs, which keeps all of a signal 10% off up to roll-off 0.15
and nearly all of it up to 0.19.

A channel with hb = 0 leaves the five-stage CIC of mcd_ddc at the input rate
of mcd_tim, and no later stage compensates the droop. Below 4 samples per
symbol the droop tilts the band of an offset carrier, which spreads the lag
angles of the fourth-power sums and pulls the lag-one angle of mcd_car. Such a
channel is called a droop channel here. It has hb = 0 and 2 <= SPS < 4 (bits
19 to 17 of the SPS field equal to 1), and its bin b is bits 16 to 13 of the
SPS field.

An item is filtered with an acquisition design when A is set after the item
has been processed (the code above). The design is

* the compensated design of bin b for a droop channel, at every roll-off,
* the roll-off 0.35 design (MF_ACQ_ROLLOFF) for any other channel whose bank
  was loaded with a roll-off from 0.05 to 0.19 (below MF_ACQ_BELOW, 20
  percent).

Every other item uses its bank. A flush sets A, and the load item of an
estimate with a matching tag and load returned clear clears it, so the load
item is the first item filtered with the channel's own design. A dropped
estimate and a hitless token leave A unchanged. Every output item from the
load item on is filtered with the channel's own design, so the symbols with
which mcd_car starts its loop, 22 symbols after the load item, are filtered
with it as well as derotated with the new word.

An estimate that the range rule of mcd_car returned (car_est_acq set) is
added to W but leaves A set. It brings the word back to zero to within
2^(15 - m), and mcd_car restarts on its load symbol and measures the whole
offset again, so the next acquisition runs exactly as the first one after a
flush. Without the flag that acquisition would measure behind the channel's
own design, where A reads short below 4 samples per symbol and a wrong
candidate k Rs/8 from an 8PSK carrier is held off by rule 2 alone (mcd_car
specification, section Pull-in range).

Other channels from roll-off 0.20 up keep their own design throughout,
because their estimate already holds its margin at a 10% offset (make
lock-sweep). A restart inside mcd_car on a failed lock check or a lost
carrier does not pass mcd_mf, so the estimate that follows it is taken behind
the channel's own design.

The table gives the angle error of the fourth-power lags of the estimator and
the margin of its steps (pi over the spread of the step, as in the mcd_car
specification, section Margins in simulation) for QPSK at Es/N0 6 dB. The
acquisitions are those of lock_sweep_qpsk_6db_ro05 (seeds 1 to 16, 5 commit
points, plus and minus the offset) on the fixed-point model, with the roll-off
and offset of each row and the angles read from the model outside the make
targets. Only acquisitions whose symbol clock in mcd_tim was within 200 ppm of
nominal when the sums closed are counted, because a symbol clock further off
spreads the angles whatever the filter.

.. list-table::
   :header-rows: 1

   * - Roll-off, offset
     - Design while acquiring
     - Acquisitions counted
     - Angle error, lags 1 to 16 (rms)
     - Margin per step
   * - 0.05, 0
     - 0.05
     - 121
     - 0.15 to 0.19 rad
     - 7.5 to 9.1
   * - 0.05, 10% of Rs
     - 0.05
     - 117
     - 0.30 to 0.47 rad
     - 3.0 to 4.4
   * - 0.05, 10% of Rs
     - 0.35
     - 117
     - 0.19 to 0.24 rad
     - 5.9 to 6.7
   * - 0.20, 10% of Rs
     - 0.20
     - 160
     - 0.15 to 0.20 rad
     - 7.2 to 8.4

Over seeds 1 to 160 of lock_sweep_qpsk_6db_ro05 (model_test 1
lock_sweep_qpsk_6db_ro05 80 and model_test 81 lock_sweep_qpsk_6db_ro05 80),
all 1,600 acquisitions set LOCK by symbol 3,327 with the acquisition design
and the integrator bound of mcd_tim (3N/4096). With the bound of N/1024, 1,597
set LOCK by symbol 4,000 with the acquisition design, against 1,524 with the
channel's own design throughout (on the model alone). The acquisition design
cannot rescue an estimate whose power sums are taken while mcd_tim is still
pulling in. The three late acquisitions of that bound keep their first
estimate on a wrong candidate with every design from roll-off 0.20 to 0.35
(Known issues, section "QPSK lock at roll-off 0.05").

Droop-compensated design
~~~~~~~~~~~~~~~~~~~~~~~~

The droop flag and the bin are taken from ctl_hb and ctl_sps by every item
with tok and kept per channel until the next one. The compensated design of
bin b divides the spectrum of the roll-off 0.35 design by the response of the
CIC at R = 5 and at the centre of the bin, q = 2 + (2b + 1)/16 samples per
symbol, with frequencies nu in units of the symbol rate:

.. code-block:: text

   beta  = 0.35
   S(nu) = 1                                                   |nu| <= (1 - beta)/2
           sqrt((1 + cos(pi/beta (|nu| - (1 - beta)/2))) / 2)  (1 - beta)/2 < |nu| < (1 + beta)/2
           0                                                   |nu| >= (1 + beta)/2
   C(nu) = (sin(pi nu / q) / (5 sin(pi nu / (5 q))))^5,   C(0) = 1
   nu_i  = 0.7 i / 2000,   i = -2000 to 2000
   g(t)  = sum over i of S(nu_i) / C(nu_i) cos(2 pi nu_i t)

g is sampled at t = (k - 16)/2 and rounded to h[k] as in `Filter`_, so the
taps of each design sum to 2^9. No rounded value lies within 10^-6 of a half,
which the generator asserts, so a model in double precision gets the same
taps. The compensated designs need two more bits than the channel designs in
the tap pairs two and four taps from the centre (taps 12 and 20, 14 and 18).
The designs ignore R. At the band edge of the design (0.675 Rs) the droop
changes by at most 0.85 dB between R = 3 and R = 64 at one SPS (a numerical
check of C).

The droop stays in the stream once the channel's own design takes over, and
mcd_car corrects what it does to the lag-one angle in tracking (mcd_car
specification, section Droop correction).

The table gives the results of the fixed-point model for droop channels at
Es/N0 6 dB (QPSK) and 12 dB (8PSK), roll-off 0.20, from plus and minus 10% of
Rs. The figures in parentheses are those of the same QPSK runs with the
channel's own design while it acquires.

.. list-table::
   :header-rows: 1

   * - Run
     - Acquisitions
     - LOCK
     - First estimate error (rms)
   * - ``model_test n lock_qpsk_band``, n = 1 to 100, channel 4 (2.25
       samples per symbol, R = 5)
     - 800
     - all by symbol 3,583
     -
   * - ``model_test n lock_sweep_qpsk_6db_sps2p25 20`` for n = 1, 21, ...,
       141 (seeds 1 to 160)
     - 1,600
     - all by symbol 3,583
     - 0.043% of Rs
   * - ``model_test n lock_sweep_qpsk_6db_sps2p5 20`` for n = 1, 21, ...,
       141 (seeds 1 to 160)
     - 1,600
     - all by symbol 3,327
     - 0.042% of Rs
   * - ``model_test 1 lock_sweep_8psk_12db_10_sps2p5 16``
     - 160
     - 159 by symbol 4,100, one at 6,148
     - 0.029% of Rs

Flags and flushes
-----------------

An item with flush clears the channel's delay line and its derotator state
(P, W, S, the armed step and the pending load), sets A and advances R before it
is processed. An item with tok flips the channel's bank select and takes the
droop flag and bin before it reads the coefficients, and sets E. A restart
without tok (flush and restart set, tok clear) clears the same state and keeps
the bank select, the droop flag and the bin. Every item leaves with its own
header unchanged, ontime included.

Reset
-----

Reset clears every bank select, droop flag and bin, S, E, R, A, the armed
steps and the pending loads.
The coefficient, delay-line and derotator RAMs are not reset, so after a reset
every channel needs a load and a flushing token before its first item, as after
enabling.

Latency and group delay
-----------------------

The unit has a fixed latency of 12 cycles from an item on ``tim_*`` to its
output on ``mf_*`` (MF_LATENCY). The group delay is 16 items, which is 8
symbols, all of it in the filter.

For an estimate of symbol k the load item is the on-time item of symbol
k + 8. With on-time items on every second item, the output on-time item of
symbol k + 17 is the first whose centre tap was rotated with the new word, and
that of symbol k + 25 the first whose 33 taps all were. A hitless step added at
item m likewise reaches the centre tap of output item m + 17 and every tap of
output item m + 33.

Area
----

The table gives the cells of the unit in the small build, synthesized for
ASAP7 with ``make synth BUILD=small UNIT=mcd_mf`` on 4a6a968, per instance.
Setup slack at the slow corner before placement is +841.7 ps, on the bin
select of the acquisition design. The unit has 4,184 flops.

.. list-table::
   :header-rows: 1

   * - Instance
     - Part
     - Cells
     - Register-file macros
   * - (top)
     - fold, 34 multipliers, bank select, loads, the acquisition select and
       the 16 droop-compensated designs
     - 26,282
     - 0
   * - u_crot
     - coarse derotator with its context and estimate RAMs in flops, sine
       tables
     - 11,549
     - 0
   * - u_rom
     - coefficient table
     - 476
     - 0
   * - u_tree_i, u_tree_q
     - adder trees
     - 400
     - 0
   * - u_coef
     - coefficient banks
     - 5
     - 3
   * - u_line
     - delay lines
     - 28
     - 26
   * - total
     -
     - 38,740
     - 29

The multipliers of the filter are sized by the 10-bit taps and the 19-bit
folded samples, and they take most of the area. The droop-compensated designs
add 5 flops per channel, 10 pipeline flops, 4 bits to each bank word and 2
bits to the taps of two multipliers per part, and they select one of 16
constant designs. The layout of the same commit (``make pnr BUILD=small
UNIT=mcd_mf``) has 42,106 cells and is clean at both corners, with +520.5 ps
of setup slack at the slow corner (README, section Layout).

Verification
------------

``rtl/sva/mcd_mf_chk.sv`` is bound to every instance. It checks that the epoch
of each input and output item equals the active epoch of its channel or that
the item carries tok, that no channel enters twice in consecutive cycles, that
every item leaves after 12 cycles with its header, that a load request of the
lane is written two cycles later and a request of the other lane never, that
no RAM read meets a write of the same word, that every coefficient read and
every delay-line or derotator read without flush hits a word written since
reset, that no load lands on the bank in use and that every loaded design and
every acquisition design fit the bank widths. It also checks that ctl_hb and
ctl_sps of a channel hold from the entry of an item with tok until the unit
reads them, that an item with A clear is filtered with its bank, and that an
acquiring droop channel is filtered with the compensated design of its bin.
For the derotator it checks that every estimate with the current restart count
of its channel arrives before its load symbol has passed. It counts the
estimates dropped for their tag (``drops``) and the armed steps replaced by a
second token (``replaced``), which mcd_ctl never causes. It covers an estimate
load that ends the acquisition flag, a returned one that keeps it, one that
ends it on a droop channel, and an acquiring droop channel whose bank is below
roll-off 0.20.

The testbench in ``dv/unit/mf`` runs one instance per lane on a shared load
port and compares every output, header and cycle included, with a C model
written from this document. The model computes the designs and the sine table
from the formulas above, not from the generated tables. Every commit that
flushes draws hb and SPS for its channel unless the test fixes them. hb is 0
in half of the draws. SPS is 64/31 (the lowest admitted), 4 - 2^-16, 4 or 5
in half of the draws and uniform between the limits in the others.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion
   * - mf_random
     - every channel with random roll-off, flushing commits with and without a
       roll-off change, hitless commits with random steps and delays, lane
       moves and restarts, random estimates with right and wrong tags (a
       fifth of them returned), tokens 3 to 80 cycles after their load,
       full-scale samples
     - bit-exact, at least one saturated output, at least one output with the
       acquisition design, one load that ends it and one returned load that
       keeps it
   * - mf_bank_sequence
     - channel 0: roll-off change, a commit without a roll-off change, a lane
       move, a hitless commit, a restart without tok and a move back
     - bit-exact in every step, no read of an unloaded bank
   * - mf_load_b2b
     - all channels commit at once, loads on consecutive cycles, every token 3
       cycles after its load
     - bit-exact
   * - mf_reset
     - mf_random with a reset in mid-traffic, loads and tokens again from the
       first cycle after reset
     - no output during reset, bit-exact after it
   * - mf_crot_mer
     - QPSK at Es/N0 20 dB through a root-raised-cosine transmit filter with a
       carrier offset of 5% of the symbol rate, roll-off 0.05 and 0.35, the
       estimate set to the exact offset
     - bit-exact, MER within 0.05 dB of a double-precision derotator and filter
   * - mf_est_load
     - estimates on several channels presented in the cycle of their load
       item, one cycle before and well before, and a second estimate
       replacing a pending one
     - bit-exact, no estimate with its own tag dropped
   * - mf_est_tag
     - estimates with a wrong restart count, and hitless tokens between symbol
       k and the load item
     - bit-exact, drop count of the checker equal to the model's, at least one
       estimate applied behind a hitless token and one dropped while the
       acquisition design is in use
   * - mf_est_hitless
     - hitless commits only, with estimates in flight across their tokens, the
       step still armed at the load item or already added to W
     - bit-exact, no estimate dropped, at least 50 estimates applied behind a
       hitless token, 5 of them with the step pending and 5 after it
   * - mf_est_flush
     - a flushing commit and a restart each entering between the estimate and
       its load item, and in the cycle of the estimate
     - bit-exact, at least 20 estimates discarded
   * - mf_step
     - hitless steps with G of 0, 1 and up to 255, a second token and a flush
       meeting an armed step, a step and a load on one item
     - bit-exact, every case reached, replaced count of the checker equal to
       the model's
   * - mf_b2b
     - items of one channel every 2 cycles, with loads, steps and flushes
     - bit-exact
   * - mf_est_move
     - items of one channel every 2 cycles, every commit a lane move, and
       an estimate of the last symbol on the old lane sent on that lane in
       the cycle in which the move token enters the new lane or the cycle after
     - bit-exact, at least 20 such estimates and 20 discards, no estimate with
       its own tag dropped
   * - mf_acq_rolloff
     - channels at roll-off 0.19, 0.20, 0.05 and 0.35 with flushing commits
       and restarts that keep the roll-off, random estimates with right and
       wrong tags
     - bit-exact, at least 20 loads that end the acquisition design
   * - mf_acq_returned
     - channels at roll-off 0.19, 0.20, 0.05 and 0.35 as in mf_acq_rolloff,
       half of the estimates marked as returned (car_est_acq)
     - bit-exact, at least 20 returned loads that keep the acquisition design
       and 20 later loads without the mark that end it
   * - mf_acq_droop
     - channel 0 with hb = 0 and SPS in the next bin from 2 to 4 at every
       flushing commit, at random roll-offs, beside droop channels at
       SPS 2.25 (roll-off 0.20), 2.5 (0.05) and 4 - 2^-16 (0.35) and
       channels outside at SPS 4 with hb = 0 and SPS 2.25 with hb = 1;
       flushing, hitless and restarting commits, random estimates with right
       and wrong tags, a fifth of them returned
     - bit-exact, at least 20 loads that end a compensated design, an output
       with the compensated design of every bin

Every test except mf_b2b and mf_est_move sends a channel at most every 4
cycles with ontime on every second item, so its symbols are at least 8 cycles
apart. Apart from the wrong tags that a test asks for, the testbench tags every
estimate as mcd_car would, with the restart count of the lane that counted its
symbol.
