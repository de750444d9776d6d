mcd_car
=======

mcd_car recovers the carrier of every channel on its lane. It takes the 2-sps
items from mcd_eq, absorbs the items between symbols and emits one item per
symbol (the on-time item) carrying the derotated symbol and the lock, carrier
lock, tracking and slip flags. Each channel passes through a fixed acquisition sequence after
every flush. A frequency estimator measures the carrier offset on the
matched-filter stream and sends a coarse frequency word to the coarse
derotator in mcd_mf. A second-order decision-directed phase-locked loop then
removes the residual, steps from the acquisition gain to the tracking gain as
its frequency integrator settles and returns the decision error of every
symbol to mcd_eq. A lock detector on the coherent average of the M-th power of
the derotated symbols decides the carrier lock, a slip detector follows the
turn of the constellation itself, and a 32-symbol sync-word correlator
resolves the M-fold phase ambiguity. The channel reports the carrier lock
alone and the lock, which with the sync word enabled also requires that the
correlator has found the word where its frame predicts it since the carrier
lock was set.

The unit contains two pipelines with fixed latencies. The symbol pipeline runs
on on-time items and holds the loop, the acquisition sequence, the lock
detector, the slip detector and the correlator. The estimator pipeline runs
on every item and holds the angle computation and the estimator sums. Both are
pipelined for one item per cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - eq_vld, eq_hdr
     - in
     - 1, 13
     - lane item from mcd_eq
   * - eq_i, eq_q
     - in
     - 18, 18
     - equalized sample, the symbol on on-time items
   * - eq_mf_i, eq_mf_q
     - in
     - 18, 18
     - matched-filter sample of the same item, taken after the coarse
       derotator, for the estimator
   * - ctl_mod, ctl_loop
     - in
     - 2, 32 per channel
     - committed set, latched on items with tok
   * - ctl_sync, ctl_sync_en
     - in
     - 32, 1 per channel
     - sync word and MODE.SYNC_EN, latched on items with tok
   * - ctl_sync_t
     - in
     - 6 per channel
     - sync threshold T (MODE.T), latched on items with tok
   * - ctl_mf_fstep
     - in
     - 32 per channel
     - hitless step of the coarse word in 2^-32 cycles per item, read at the
       on-time item that takes a tok without flush
   * - ctl_hb, ctl_sps
     - in
     - 3, 20 per channel
     - committed DECIM.HB and DECIM.SPS, read on items with tok for the droop
       correction
   * - car_vld, car_hdr, car_i, car_q
     - out
     - 1, 13, 18, 18
     - on-time item with the derotated symbol
   * - car_lock, car_carlock, car_track, car_slip
     - out
     - 1, 1, 1, 1
     - flags of the symbol, valid with car_vld
   * - car_fb_vld, car_fb_ch, car_fb_sym
     - out
     - 1, 5, 8
     - feedback strobe, channel and symbol index modulo 256
   * - car_fb_rcnt
     - out
     - 2
     - restart count of the symbol
   * - car_fb_err_i, car_fb_err_q
     - out
     - 18, 18
     - decision error in the equalizer frame
   * - car_fb_track
     - out
     - 1
     - mode for mcd_eq, 1 selects decision-directed LMS
   * - car_est_vld, car_est_ch
     - out
     - 1, 5
     - coarse estimate strobe and channel
   * - car_est_rcnt, car_est_sym
     - out
     - 2, 8
     - tag of the estimate: restart count and symbol index modulo 256 of the
       symbol that sent it
   * - car_est_freq
     - out
     - 32
     - coarse estimate in 2^-32 cycles per 2-sps item, two's complement
   * - car_est_acq
     - out
     - 1
     - the reject flag of the estimate: the range rule returned it, and
       mcd_mf keeps its acquisition design

Items and parameters
--------------------

Every item with tok loads the channel's active set from the committed set as
it enters (modulation, CAR_ACQ, CAR_TRK and GEAR of LOOP, the sync word, its
enable and T, and the droop gain G and term H of `Droop correction`_) and sets the channel's active epoch to the epoch of the item. The
item itself is processed with the new set. Every other item must carry the
active epoch of its channel, which the checker asserts.

The symbol pipeline absorbs an item without ontime. Its tok, flush and restart
flags are kept per channel and are ORed into the header of the channel's next
on-time item, which then acts as if it carried them (the effective flags). A
flush, on the item or pending, clears the symbol contexts of the channel
before the on-time item reads them, so the item is processed from the zero
state and is symbol 0 of the channel. The estimator pipeline uses only the
flags an item carries itself.

Each channel has a restart count of 2 bits, reset to 0 by rst_n, that advances
by one (modulo 4) on every item that carries flush, on time or not, as the
item enters. The restart count of a symbol is the count after its on-time
item has entered. The epoch of a symbol is the epoch field of its on-time
item. The symbol index k counts on-time items from 0 at the last effective
flush, modulo 256.

The parameter M is 2, 4 or 8 for BPSK, QPSK and 8PSK, and m = log2 M.

Acquisition sequence
--------------------

Each channel has an acquisition count a of 12 bits and a run flag. An
effective flush sets both to 0 before the on-time item is processed. The count
of a symbol is a after the restart rules of this section have been applied to
it, and the next symbol gets a + 1 modulo 4096, or 0 after a restart. The
estimate closes at count E, which is 1536 for BPSK and QPSK and 2048 for 8PSK,
and the lock checks come every B symbols, with B = 1024 for BPSK and QPSK and
2048 for 8PSK. The events below happen at the on-time item whose count has
the value shown.

.. list-table::
   :header-rows: 1

   * - Count a
     - Run
     - Event
   * - 0
     - 0
     - the lag-one sum is cleared, timing pull-in with the coarse word at zero
   * - E - 1025
     - 0
     - the power sums are cleared
   * - E - 1024 to E - 1
     - 0
     - the power sums take the on-time items
   * - E
     - 0
     - the lag-one sum is closed, its angle A is computed
   * - E + 3 to E + 7
     - 0
     - Q1, Q2, Q4, Q8 and Q16 are closed in this order, one per symbol, and
       their angles P1, P2, P4, P8 and P16 are computed
   * - E + 4
     - 0
     - A is read and the estimate is started
   * - E + 5 to E + 9
     - 0
     - P1, P2, P4, P8 and P16 are read, one per symbol, and the estimate is
       refined in five steps
   * - E + 9
     - 0
     - the estimate W is sent on car_est_*, and the reject flag is set when
       the range rule of `Estimate word`_ returned it and sent on car_est_acq
   * - E + 17
     - 0
     - W is added to the coarse copy (mcd_mf applies it at this symbol), and
       the channel restarts on this symbol when the reject flag is set
   * - E + 38
     - 0
     - run is set for the next symbol
   * - from E + 39
     - 1
     - the loop runs, starting with the gain code CAR_ACQ
   * - E + 39 to E + 550
     - 1
     - QPSK with the tracking flag clear: the power sums take the on-time
       items (`Second estimate`_)
   * - E + 551 to E + 555
     - 1
     - QPSK with the tracking flag clear: Q1 to Q16 are closed in this
       order and their angles computed
   * - E + 553 to E + 557
     - 1
     - QPSK with the tracking flag clear: P1 to P16 are read and the
       second estimate r is refined from zero
   * - E + 560
     - 1
     - QPSK with the tracking flag clear: the loop takes r when it is
       incoherent and far from it
   * - a mod 64 = 63
     - 1
     - a short window closes (slip detector)
   * - a mod 256 = 255
     - 1
     - a long window closes (gear shift, coherent measure)
   * - a mod B = 0
     - 1
     - the lag-one sum is closed, its angle A is computed
   * - a mod B = 4
     - 1
     - lock check with the latest A

While run is 0 the loop is held: every symbol writes phase 0 and F = 0 into
the loop context and clears the gear and lock state of the next sections, so
every symbol after the first one with run = 0 passes the derotator at phase 0.
The loop starts at count E + 39 because mcd_mf loads the word at the on-time
item of symbol E + 17 (MCD_EST_DELAY = 8 after the send) and the symbol at
mcd_car depends on the mcd_mf input items of the last 21 symbols (33
matched-filter taps and 11 equalizer taps). The symbol of count E + 39 is the
first one made only of items derotated with the new word. Every angle is read
at least 2 symbols after the symbol that closed its sum (see `Schedule`_).

Estimate in flight
~~~~~~~~~~~~~~~~~~

The estimate sent at count E + 9 is in flight until mcd_mf applies it at the
on-time item of symbol E + 17. mcd_mf matches its tag on the restart count
alone and adds W to its coarse word, so a hitless token that passes mcd_mf in
between changes nothing (its step and the estimate are both kept), and mcd_car
adds W to the coarse copy at E + 17 whatever tokens it has seen. A flush, on a
token or an overflow restart, advances the restart count, so mcd_mf drops the
estimate, and in mcd_car the effective flush restarts everything anyway.

Restarts
~~~~~~~~

A restart sets the count of the next symbol to 0 and clears run, the carrier
lock flag, the agree flag, the miss count, the gear state, the coherent
measure, the word flag, the frame lock, the previous find, the correlator
fill, the seen flag and the owed note. The short sums and the slip detector
are written unchanged by the restarting symbol and cleared by the next one,
which has run and the carrier lock flag clear. The correlator history keeps
shifting, and the cleared fill keeps it out of every window until 31 new
entries have come. The reject flag and the incoherent flag of `Second
estimate`_ are cleared as well. A restart keeps the
coarse copy, because mcd_mf keeps its word, and the next estimate measures
the residual after it.

A restart happens on a symbol that meets a rule of `Loss of lock`_, at a
lock check (run = 1, a mod B = 4) that leaves the carrier lock clear while the
miss count is 2, and at count E + 17 of an acquisition whose estimate the
range rule returned (reject flag set). Before the carrier lock every lock
check sets the miss count to 0 when the channel is in carrier lock after the
symbol and increments it otherwise, so a channel whose carrier has not locked
by its third lock check starts over (count 4100 for BPSK and QPSK, 8196 for
8PSK). The rising symbol of the carrier lock sets the miss count to 0, and in
carrier lock the count follows the hold rule of `Lock detector`_. Nothing else
restarts a channel. In particular a sync word that is not found never fails a
lock check and never restarts acquisition, so a channel in carrier lock waits
for the word for as long as the carrier lock holds.

The restart of a returned estimate comes on the symbol at which mcd_mf
applies the returned word and the copy takes it, so the two words agree when
the next acquisition starts. The restart count is not advanced, so the
estimate in flight still lands. The estimate carries the reject flag on
car_est_acq, so mcd_mf leaves its acquisition design on. Such an acquisition
never runs its loop and never sets the carrier lock, and its successor
measures the whole offset from count 0 on, E + 18 symbols after the previous
count 0, exactly as the first acquisition after a flush.

Frequency estimator
-------------------

The estimator takes eq_mf_i and eq_mf_q of every item. Its angles come from a
CORDIC and its sums are of unit-magnitude phasors, so no multiplier is used.

Angle
~~~~~

The angle of a vector (x, y) of W-bit parts is computed in two steps. The
vector is first scaled to 12 bits: s is the smallest value from 0 to W - 12
for which both x >>> s and y >>> s lie in -2048 to 2047, and the scaled parts
are u = x >>> s and v = y >>> s (>>> is an arithmetic shift). A vectoring
CORDIC with 14-bit parts then gives the angle z in units of 2^-12 cycles:

.. code-block:: text

   if u < 0:  x0 = -u, y0 = -v, z0 = 2048
   else:      x0 = u,  y0 = v,  z0 = 0
   for i = 0 to 9:
       d = +1 if y_i >= 0 else -1
       x_{i+1} = x_i + d (y_i >>> i)
       y_{i+1} = y_i - d (x_i >>> i)
       z_{i+1} = z_i + d C_i
   angle = z_10 modulo 4096, as a 12-bit two's complement value

with C_i = floor(4096 atan(2^-i) / (2 pi) + 0.5), which is 512, 302, 160, 81,
41, 20, 10, 5, 3, 1. The vector (0, 0) gives 1135.

Sums
~~~~

The phasor of an angle t (12 bits) is (cos t, sin t) from the table

   U[i] = floor(511 sin(pi (2i + 1) / 256) + 0.5), i = 0 to 63,

with q = t[11:10] and i = t[9:4], by the same quadrant rule as the carrier
table below (T[i] becomes U[i] and T[255 - i] becomes U[63 - i]). Each part is
a value from -511 to 511.

Per channel the estimator keeps the angle of the last item, h, the angles of
the last 16 on-time items, g1 (the latest) to g16 (12 bits each), and six
complex sums of 22-bit parts: the lag-one sum L and the power sums Q1, Q2, Q4,
Q8 and Q16. An item that carries flush sets all of them to 0 before it is processed.
For an item with angle phi (W = 18, from eq_mf_i and eq_mf_q):

.. code-block:: text

   delta = (phi - h) mod 4096
   L     = L + phasor(delta)
   h     = phi
   on-time items with run = 0 and E - 1024 <= a <= E - 1, or with run = 1,
   QPSK, the tracking flag clear and E + 39 <= a <= E + 550,
   for D = 1, 2, 4, 8, 16:
       QD = QD + phasor((M (phi - gD)) mod 4096)
   on-time items:
       g16 = g15, ..., g2 = g1, g1 = phi

The sums wrap modulo 2^22 in each part (they cannot reach it). The events of
the acquisition table act on the sums of an on-time item after its own term is
added: clearing writes 0 in place of the new sum (the item's own term is
discarded), and closing passes the new sum to the angle computation (W = 22)
and writes 0. The clear of L at a = 0 with run = 0 takes precedence over a
close. The power sums get no term at their closing counts, which lie
outside the window, so each closes with the sum of the window.

The power sums use the on-time items only, because the items between symbols
carry intersymbol interference that the M-th power does not remove. With them
the squaring estimate of BPSK came out about 11% above the true offset in a
floating-point study. At a lag of D symbols the angle of QD is M D times the
offset in cycles per symbol, modulo one cycle. Lag 1 is unambiguous to
Rs/(2M), and every further lag doubles the one before and refines the
estimate within the range the step before leaves, so the spread of the
estimate is about that of a lag of 16 symbols.

The lag-one sum L is the autocorrelation of the unit-magnitude 2-sps stream at
one item. Behind a matched filter centred on zero the spectrum of the signal
is symmetric about half the offset, so the angle A of L is half the offset in
cycles per item and 4 A / 4096 is the offset in cycles per symbol. Noise, whose
spectrum is centred on zero, pulls A towards zero (by about 20% at 6 dB Es/N0).
For BPSK the lag-one angle turns against the offset instead, because the
phase of the items near the zero crossings carries no information. At 1 dB
Es/N0 and 9.8% of Rs the fixed-point model reads A at 1.0 to 1.1 times the
offset on the wrong side, with a spread of about 0.2 times the offset. The
first refinement step below needs its starting value within Rs/(2M) of the
offset. QPSK and 8PSK start from A, and BPSK starts from zero, which lies
within Rs/4 of every offset inside the pull-in range.

Droop correction
~~~~~~~~~~~~~~~~

A channel with hb = 0 leaves the five-stage CIC of mcd_ddc at the input rate
of mcd_tim, and no later stage compensates its droop. Below 4 samples per
symbol the droop tilts the band of an offset carrier and pulls A towards the
tuned frequency. Until an estimate that the range rule keeps is loaded mcd_mf
filters such a channel with a droop-compensated design (the mcd_mf
specification, section Acquisition design), so the A of every estimate up to
that one is taken as it is. After the load mcd_mf uses the channel's own
design. A then reads short, and the
coarse word has moved the carrier to zero while the tilt stays, so A also
reads a part of the coarse frequency with the opposite sign. For the lock
checks the unit therefore scales A by a gain G/64 and subtracts a term of
H/128 times the coarse frequency, both constants of the modulation and of
DECIM, set in the active set by every token.

For hb = 0 and 2 <= SPS < 4 (bits 19 to 17 of the SPS field equal to 1), the
bin b is bits 16 to 13 of the SPS field, q = 2 + (2 b + 1)/16 is the centre
of the bin in samples per symbol at the CIC output, and

.. code-block:: text

   p = 2.3 / q^2 - 0.104      for 8PSK,  p = 0 for BPSK and QPSK
   G = floor(64 / (1 - p) + 0.5)
   H = floor(2 G kappa / q^2 + 0.5),   kappa = 5.8, 4.3, 3.8 for BPSK, QPSK, 8PSK

computed in double precision. Every other channel has G = 64 and H = 0,
which leaves A and the estimate unchanged, and a channel without a token since
rst_n has G = 0 and H = 0. The values are held in mcd_car_droop_rom, which is
generated by ``scripts/gen_car_demap_tables.py``. G runs from 64 to 114 and H
from 0 to 204.

The angle written for a lag-one sum closed with run = 1 (a lock check) is

.. code-block:: text

   A = sat12((G A_L + 32) >>> 6)

where A_L is the angle of L (W = 22) and sat12 clamps to -2048 to 2047. The
sum closed at count E with run = 0 writes A = A_L. Every
symbol forms the droop term

.. code-block:: text

   D = (copy H) >>> 6          (34 bits, two's complement)

from the coarse copy read from the status context, before the symbol's
hitless step. D is H/128 of the coarse frequency 2 copy in 2^-32 cycles per
symbol. The estimate at count E + 4 and rule 2 of the lock detector subtract
it, so that (A << 22) - D stands for the residual after the coarse
derotator.

The constants were fitted to the mean of A at the lock checks, and p to A
before the first estimate behind the channel's own design, in a copy of the
fixed-point model that printed A, running the sweeps of `Lock threshold`_ at
2.25, 2.5, 3 and 4 samples per symbol (R = 5, 8, 7 and 5, hb = 0). The pull at the checks follows kappa / q^2 of
the coarse frequency, with kappa at 5.7 to 5.8 for BPSK at 1 dB, 4.3 for QPSK
at 6 dB and 3.8 for 8PSK at 12 dB. p is the fraction by which A read short
before the first estimate at QPSK 6 dB, which 8PSK at 12 dB matched to within
0.04. In lock_sweep_qpsk_6db_sps2p25 the mean distance of A from the residual
at the lock checks fell from 8.5% to 0.4% of Rs with the term. The droop
depends slightly on R as well, which the table ignores. An estimate taken
after a restart on a failed lock check or a lost carrier runs behind the
channel's own design, because mcd_mf keeps the compensated design only from a
flush through returned estimates, so its A reads short by about p.

The gain is applied to 8PSK alone, whose rule 2 needs A within Rs/16 of the
residual. With the compensated design and the lock-check gain,
lock_sweep_8psk_12db_10_sps2p5 sets LOCK by symbol 4,100 in 159 of 160
acquisitions from 10% of Rs and at 6,148 in the last, against 111 of 160 by
4,700 without the compensated design.

Estimate word
~~~~~~~~~~~~~

The estimate f is kept in the status context as 22 bits in units of
2^-(16 + m) cycles per symbol. Each step picks the candidate of the next angle
that is nearest the estimate so far:

.. code-block:: text

   count E + 4:  f = (A << (m + 6)) - (D >>> (16 - m))    QPSK and 8PSK
                 f = -(D >>> (16 - m))                   BPSK
   count E + 5:  f = step(f, P1, 4)
   count E + 6:  f = step(f, P2, 3)
   count E + 7:  f = step(f, P4, 2)
   count E + 8:  f = step(f, P8, 1)
   count E + 9:  f = step(f, P16, 0)

   step(f, P, s):  k = ((f >>> s) - P + 2048) >>> 12
                   return (P + (k << 12)) << s

   W = -(f << (15 - m))  modulo 2^32

The angles are 12-bit two's complement values and the arithmetic is on signed
integers wide enough not to overflow. W is the coarse word in 2^-32 cycles per
item, minus the measured offset, so the coarse derotator turns each item by +W
(a higher word moves the residual carrier up, as a higher FREQ moves it down).
car_est_freq carries W of count E + 9.

A channel that acquires on noise measures a random estimate, and each one
would move the coarse word further. At count E + 9, after the last step, the
unit therefore replaces f by copy' >>> (15 - m) when
abs(2 (copy' + W)) > R_M, formed in 34 bits with copy' the coarse copy after
the symbol's hitless step and R_M the range of the lock detector, and sends W
of the new f. The word then returns to zero
(to within 2^(15 - m)), the reject flag is set, and the acquisition restarts
at count E + 17 (see `Restarts`_), so the next estimate measures the whole
offset. A wrong candidate of the fourth-power estimate lands 25% of Rs from
the offset, which is always outside the range for an offset inside the
pull-in range, so it is corrected by the next acquisition instead of being
kept.

The coarse copy is a 32-bit word per channel, cleared by a flush, to which W
is added at count E + 17 (from f, which is unchanged then) and ctl_mf_fstep is
added at every on-time item with an effective tok without flush (the step that
mcd_mf adds to its word). The step is read from ctl_mf_fstep at that item,
which mcd_ctl holds at the committed value until the token has left the lane.
The copy follows the coarse word of mcd_mf except for the few symbols around a
step.

Margin of the steps
~~~~~~~~~~~~~~~~~~~

Let e_D be the error of the angle P_D in radians. After the step at lag D the
estimate carries an error of e_D / (2 pi M D) cycles per symbol, which the
next lag 2D sees as an angle error of 2 e_D. The step at lag 2D therefore
picks the right candidate when abs(2 e_D - e_2D) < pi. Every power sum has
1,024 terms of the same kind, so the errors have about the same standard
deviation sigma at every lag, and the errors of two lags are nearly
uncorrelated. The difference then has a standard deviation of sqrt(5) sigma,
and the margin of each of the four steps from P1 to P16 is
pi / (sqrt(5) sigma) standard deviations. A lag ratio of 4 would give
pi / (sqrt(17) sigma), a margin 1.84 times smaller.

At QPSK Es/N0 6 dB and an offset of 10% of Rs, a floating-point simulation
of the matched-filter stream (roll-off 0.20, 300 acquisitions per point,
outside the make targets) gives sigma = 0.21 rad, against 0.15 rad at zero
offset, because the matched filter is still centred on zero while the sums
are taken and cuts the band edge of the offset signal. For the fixed-point
chain sigma is taken as 0.28 rad (1.1% of Rs at lag 1), the spread at which
the lag-1 estimate lands 3.4% of Rs off in about one acquisition in 400.
Each step then has a margin of 5.0 standard deviations (6.4 in the
simulation below). The angle errors have heavier tails than a normal
distribution, so a margin in standard deviations overstates how rarely a step
fails.

The first step, from A to P1, needs A within Rs/(2M) of the offset (12.5% of
Rs for QPSK). In the same simulation (800 acquisitions at plus and minus 10%
of Rs) A read 8.3% of Rs with a standard deviation of 1.9% of Rs, so that
step has a margin of about 5.7 standard deviations.

Margins in simulation
~~~~~~~~~~~~~~~~~~~~~

The margins below come from a floating-point simulation of the hard-limited
fourth-power sums at QPSK Es/N0 6 dB over 1,024 on-time symbols. It uses
symbol-spaced samples with AWGN at exact symbol timing, first without
intersymbol interference and then behind root-raised-cosine shaping and a
matched filter centred on zero with the carrier 10% of Rs off. It leaves out
the timing loop, the fixed-point angles and the first step from A. The margin
of the step from lag D to lag D' is pi over the standard deviation of
(D'/D) e_D - e_D', where e_D is the angle error of P_D.

.. list-table::
   :header-rows: 1

   * - Signal at the estimator
     - Acquisitions
     - Angle error of each lag (rms)
     - Margin per step, lags 1, 2, 4, 8, 16
     - Margin per step, lags 1, 4, 16
     - Wrong picks per 10,000, lags 1, 2, 4, 8, 16
     - Wrong picks per 10,000, lags 1, 4, 16
   * - no intersymbol interference
     - 100,000
     - 0.156 rad
     - 9.0
     - 4.9
     - 0
     - 1.0
   * - roll-off 0.35, 10% offset
     - 10,000
     - 0.184 rad
     - 7.6
     - 4.1
     - 0
     - 13
   * - roll-off 0.20, 10% offset
     - 60,000
     - 0.217 rad
     - 6.4 to 6.5
     - 3.5
     - 1.7
     - 40
   * - roll-off 0.05, 10% offset
     - 10,000
     - 0.42 rad (lag 1) to 0.48 rad (lag 16)
     - 3.0 to 3.3
     - 1.8
     - 365
     - 1,394

The angle error is about the same at every lag and nearly uncorrelated between
lags, so doubling the lag raises the margin of every step by a factor of
sqrt(17/5) = 1.84. The errors have heavier tails than a normal distribution,
and a margin in standard deviations overstates how rarely a step fails. At
roll-off 0.20 one of the lag angles was more than 80 degrees off (over 6
standard deviations) in 16 of 60,000 acquisitions, and 10 of these ended on a
wrong candidate with the doubled lags, where a normal distribution predicts
fewer than 10^-9 per step. The steps of four picked wrong in about one
acquisition in 250 there, close to the 4 in 1,600 that make lock-sweep found
with those lags on the fixed-point model. At roll-off 0.05 a matched filter
centred on zero cuts so much of the offset signal that even the doubled lags
pick a wrong candidate in about 3.7% of the acquisitions at a 10% offset.
Below roll-off 0.20 mcd_mf therefore filters with its roll-off 0.35 design
until the estimate is loaded (the mcd_mf specification, section Acquisition
design), which takes the angle error at roll-off 0.05 and a 10% offset from
0.30 to 0.47 rad down to 0.19 to 0.24 rad on the fixed-point model, counted
over the acquisitions whose symbol clock had settled.

On the fixed-point model every one of 1,600 acquisitions at roll-off 0.20
(make lock-sweep, seeds 1 to 160) has LOCK by symbol 3,583 at the reset LOOP
value, and every one of 1,600 at roll-off 0.05 (lock_sweep_qpsk_6db_ro05,
seeds 1 to 160) has it by symbol 3,327. At roll-off 0.05 the estimate also
needs the symbol clock near nominal while the power sums are taken, which the
reset acquisition code of 7 and the integrator bound of mcd_tim provide (the
mcd_tim specification, section Loop codes and gear shift, gives the reasons).

Time table
~~~~~~~~~~

The time table of a QPSK acquisition at Es/N0 6 dB with the reset LOOP value
(CAR_ACQ 4, CAR_TRK 8, GEAR 64) follows. The counts are those of the
acquisition sequence, and the gear shift and the lock rules are those of the
sections below.

.. list-table::
   :header-rows: 1

   * - Count a
     - Stage
   * - 0 to 511
     - timing pull-in, lag-one sum
   * - 512 to 1535
     - power sums Q1 to Q16
   * - 1536 to 1543
     - sums closed, angles A, P1, P2, P4, P8 and P16
   * - 1540 to 1545
     - estimate started and refined, W sent at 1545
   * - 1553
     - W applied in mcd_mf
   * - 1575
     - loop starts at code 4
   * - 1791
     - first long close, F_ref set
   * - 2047, 2303, 2559, 2815
     - settle checks, codes 5, 6, 7 and 8, tracking from 2816
   * - 2052
     - first lock check, agree flag set
   * - 2087 to 2093
     - power sums of counts 1575 to 2086 closed, second estimate r refined
   * - 2096
     - F loaded with r when the loop is incoherent and far from it (QPSK)
   * - 3071
     - first long window in tracking closes, carrier lock set
   * - 3327, 3583, 3839
     - carrier lock with one, two or three settle checks or windows failed
   * - 4100
     - third lock check, restart when the carrier lock is still clear

The spread of the estimate is that of P16 alone. On the fixed-point model it
was 0.039% of Rs with a largest error of 0.114% in 160 acquisitions (seeds 1
to 16, 5 commit points, offsets of plus and minus 10% of Rs). Code 4 pulls in
an error of 3 standard deviations (0.12% of Rs) within the first two long
windows. By the schedule the carrier lock is set at the long close 3071, 3327,
3583 or 3839, within the 4,000-symbol target, when at most three settle
checks or tracking windows fail. A fourth failure moves it to the close at
4095, past the target but before the third lock check at 4100, so the channel
does not restart. For 8PSK (E = 2048, B = 2048) the same stages
end with the first lock check at 4100, so the carrier lock is set from count
4100 on, and at 12 dB the 8PSK rows of `Lock threshold`_ give the
share of acquisitions that set it by count 4700. The lock time with the sync word
enabled is given in `Sync-word correlator`_.

Second estimate
~~~~~~~~~~~~~~~

A first estimate that lands past the hold-in range of code 4 (0.87% of Rs for
QPSK) leaves a loop that turns instead of pulling in. It reads low windows
and restarts at count 2,303, too late to lock by symbol
4,000. On the fixed-point model such estimates came from a step that took the
neighbouring candidate by a small margin, in a window where the power sums
were short (magnitudes of 12.6k to 41k against 40k to 85k in other
acquisitions). Behind the coarse word the carrier is centred, the matched
filter passes all of it and the same sums read 55k to 78k, so the unit
measures the residual a second time while the loop pulls in.

For QPSK, while run is 1 and the tracking flag is clear, the on-time items of
counts E + 39 to E + 550 add their terms to Q1 to Q16 by the rule of `Sums`_.
The sums are closed at E + 551 to E + 555, and the estimate word f, which is
free once W has entered the coarse copy at E + 17, is refined from zero:

.. code-block:: text

   count E + 553:  f = step(0, P1, 4)
   count E + 554:  f = step(f, P2, 3)
   count E + 555:  f = step(f, P4, 2)
   count E + 556:  f = step(f, P8, 1)
   count E + 557:  f = step(f, P16, 0)

The result r is the residual after the coarse word in 2^-(16 + m) cycles per
symbol, unambiguous to Rs/(2M) about zero. The incoherent flag I is written at
every long window close with run = 1 as C < 48, with C including the symbol's
term, and is cleared while run is 0 and on a restart.

At count E + 560 of a QPSK channel, with run = 1, the tracking flag clear and
I set, the symbol compares abs(F[47:16] + (r << (16 - m))) with 3 x 2^22
(0.29% of Rs), formed in 34 bits with F before the symbol's update. When it is
larger, the symbol writes

.. code-block:: text

   F'    = -(r << (16 - m)) << 16    modulo 2^48
   F_ref = F'[47:16]

in place of its own update of F, and clears the low count. The phase update,
the gain code and v are those of any other symbol. The load comes at count
2,096, between the low window of 2,047 and the restart of 2,303, and the loop
then pulls in from a residual that lies within the hold-in range of its code.
A channel whose estimate was returned by the range rule never has run set, so
the rule does not apply to it.

BPSK and 8PSK take no second estimate. The wrong candidates of 8PSK lie Rs/8
apart, inside the range R_M, and r would read the residual modulo Rs/8, so a
loop on a wrong candidate would be loaded to hold the constellation still,
leaving rule 2 as the only guard against a false lock. With the rule applied
to 8PSK, channel 1 of no_false_lock_8psk_hb0_15 (2.25 samples per symbol, -15%
of Rs) sets LOCK at symbol 20,008 on the model (model_test 1
no_false_lock_8psk_hb0_15). For BPSK, rule 2 of `Lock detector`_ reads A
against the residual after the coarse word, which a load of F leaves in place,
so a BPSK channel loaded with a residual above about 2% of Rs fails rule 2
(unit testbench, 20 dB). With the rule applied to BPSK, lock_floor_bpsk sets
LOCK by symbol 4,000 in every acquisition only down to -0.5 dB instead of -1.0
dB. BPSK needs no second estimate, because P1 alone is unambiguous to Rs/4 and
its estimate has no wrong candidate within the pull-in range.

On channels with hb = 0 below 4 samples per symbol r is taken behind the
channel's own design of mcd_mf, where the CIC droop tilts the band, and no
droop term is subtracted from it. lock_sweep_qpsk_6db_sps2p25 keeps 1,600 of
1,600 acquisitions by symbol 3,583 with the second estimate, and two of the
five acquisitions that it mends in lock_qpsk_band are on the channel at 2.25
samples per symbol (n = 131 and 188).

Over model_test n lock_qpsk_band, n = 1 to 300, 5 of the 7,200 acquisitions
miss LOCK by symbol 4,000 with the second estimate, against 10 without it. It
mends four draws whose first estimate lay 0.67% to 7.6% of Rs off (n = 40,
103, 131 and 204) and one whose estimate lay on the carrier's candidate while
the loop still turned (n = 188). Of the five left, one estimate was returned
by the range rule (n = 197), three lay on the carrier's candidate with a loop
that read low windows (n = 135, 144 and 147), and one locked at 4,095 after
failed settle checks (n = 261).

Derotator and NCO
-----------------

The NCO phase is 32 bits in units of 2^-32 cycles. The frequency integrator F
is 48 bits, two's complement, with F[47:16] in 2^-32 cycles per symbol and
16 further fraction bits. The sine table holds 11-bit values

   T[i] = round(2047 sin(pi (2i + 1) / 1024)), i = 0 to 255,

so one quarter wave is sampled at half-step offsets and both sine and cosine
come from the same table. It is stored as 128 words that each hold T[k] and
T[255 - k]. With q = phase[31:30] and i = phase[29:22]:

.. list-table::
   :header-rows: 1

   * - q
     - s
     - c
   * - 0
     - T[i]
     - T[255 - i]
   * - 1
     - T[255 - i]
     - -T[i]
   * - 2
     - -T[i]
     - -T[255 - i]
   * - 3
     - -T[255 - i]
     - T[i]

For the input symbol x = a + jb (18 bits per part) the derotator forms the
rotation y = x (c + js) / 2^11 with three multipliers:

   k1 = c (a + b), k2 = a (s - c), k3 = b (c + s),

   y_i = sat18((k1 - k3) >>> 11), y_q = sat18((k1 + k2) >>> 11),

where sat18 clamps to -131072 to 131071. The coefficients c, s - c and c + s
are 13-bit values, which sets the width of the three multipliers. With this
table the fixed-point model reads an MER of 35.4 dB on the noiseless 8PSK
channel of bringup_8psk_clean (36.6 dB in double precision) and 19.60 dB
against 19.64 dB on the 20 dB channel of mer_8psk_20db (make -C dv/model
test).

Decisions and phase detector
----------------------------

sgn(v) is +1 for v >= 0 and -1 otherwise. The decision is one of the unit
points below, and the reference point P = d at the radius 8192, which is the
AGC target of mcd_eq at its reset value. The 8PSK sector test uses 53/128 for
the tangent of 22.5 degrees.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Condition
     - Reference point
     - Phase error e
   * - BPSK
     - always
     - (8192 sgn(y_i), 0)
     - sgn(y_i) y_q
   * - QPSK
     - always
     - (5793 sgn(y_i), 5793 sgn(y_q))
     - (45 v) >>> 6
   * - 8PSK
     - 128 abs(y_q) <= 53 abs(y_i)
     - (8192 sgn(y_i), 0)
     - sgn(y_i) y_q
   * - 8PSK
     - otherwise, 128 abs(y_i) <= 53 abs(y_q)
     - (0, 8192 sgn(y_q))
     - -sgn(y_q) y_i
   * - 8PSK
     - otherwise
     - (5793 sgn(y_i), 5793 sgn(y_q))
     - (45 v) >>> 6

with v = sgn(y_i) y_q - sgn(y_q) y_i. The factor 45/64 stands for 1/sqrt(2) in
the detector only, where it sets the gain. e is about 8192 sin(phi) for a
symbol at the reference radius turned by phi from its decision.

The decision index d numbers the decided point by its angle in steps of
2 pi/M, for the correlator:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Decision
     - d
   * - BPSK
     - y_i >= 0, y_i < 0
     - 0, 1
   * - QPSK
     - (y_i >= 0, y_q >= 0), (< 0, >= 0), (< 0, < 0), (>= 0, < 0)
     - 0, 1, 2, 3
   * - 8PSK
     - I axis, y_i >= 0 or < 0
     - 0 or 4
   * - 8PSK
     - Q axis, y_q >= 0 or < 0
     - 2 or 6
   * - 8PSK
     - diagonal, quadrants as for QPSK
     - 1, 3, 5, 7

Loop filter
-----------

While run is 1 the loop updates on every symbol, except for the load of
F in `Second estimate`_. Let n be the gain code of
the channel before the symbol (see `Gear shift`_). With e sign-extended and
the rotation term J of the correlator:

   phase' = phase + F[47:16] - (e << (16 - n)) + J  modulo 2^32

   F' = F - (e << (30 - 2n))  modulo 2^48

While run is 0, phase' = 0 and F' = 0. The proportional gain is 0.785 x 2^-n
and the integral gain 0.196 x 2^-2n in radians per radian, for a damping of
0.89 and a natural frequency of 0.443 x 2^-n radians per symbol. Code 4 (the
reset value of CAR_ACQ) gives a loop noise bandwidth of about 0.016 of the
symbol rate, code 8 (CAR_TRK at reset) about 0.001. Larger codes are
narrower. The derotator turns the symbol by +phi, so F settles at
minus the residual carrier frequency in cycles per symbol. Hitless frequency
steps do not enter the loop, because mcd_mf adds them to the coarse word.

Coherent measure
----------------

Every symbol with run = 1 contributes the M-th power of its derotated value,
hard-limited to one of four phases. Let r be the radial part of y along the
decided point: abs(y_i) for BPSK and on the 8PSK I axis, abs(y_q) on the 8PSK
Q axis, and (45 (abs(y_i) + abs(y_q))) >>> 6 on a diagonal (QPSK and 8PSK).
The angle phi of y from its decision lies within plus or minus pi/M, and

.. code-block:: text

   c = +1 if 256 abs(e) < K r, else -1     (the sign of cos(M phi))
   s = +1 if e >= 0, else -1               (the sign of sin(M phi))

with K = 256, 106 and 51 for BPSK, QPSK and 8PSK (tan(pi/2M) in 1/256 units).
The comparison is of unsigned integers wide enough not to overflow. Per
channel the unit keeps three sums, each cleared while run is 0:

* C and S, 10 bits each, the sums of c and s over the long window (256
  symbols),
* Sc and Ss, 8 bits each, the same sums over the short window (64 symbols).

A symbol adds its terms first, and a window that closes at the symbol then
reads the new sums and writes 0 in their place. (C, S) / 256 is the coherent
average of the hard-limited M-th power over the window, C its part along the
decisions, and (Sc, Ss) is the same phasor over the short window. A constellation held still
on its decisions gives C near 256 (2p - 1), where p is the probability that a
symbol lies within pi/2M of its decision (about 0.73 for QPSK at Es/N0 6 dB
and for 8PSK at 12 dB), and S near 0. Noise alone gives 0 plus or minus 16 in
each part. A constellation that turns relative to its decisions gives a
phasor that turns with it, M times as fast, so the window sums fall towards
0, and a constellation held half a sector off its decisions gives a negative
C. A constellation held still a few degrees off its decisions keeps
a long phasor that is turned by M times the offset, so C falls while S grows.

Gear shift
----------

Each channel keeps a gain code n (4 bits), a reference F_ref (32 bits), a
reference valid flag v and a tracking flag. While run is 0, n = CAR_ACQ
(LOOP[3:0]), F_ref = 0, v = 0 and the tracking flag is 0. The loop takes the
tracking gain only when its frequency integrator has settled to within a
fraction of the hold-in range of the next gain code, and it approaches
CAR_TRK (LOOP[7:4]) one code at a time. At every long window close with
run = 1 and the tracking flag clear, with n' = n + 1 if n < CAR_TRK, n - 1 if
n > CAR_TRK and n otherwise:

.. code-block:: text

   D      = F'[47:16] - F_ref                      (33 bits, signed)
   T      = GEAR << (23 - m - n')                  (GEAR = LOOP[23:16])
   settle = v and C >= 64 and abs(D) < T
   n      = settle ? n' : n
   track  = settle and n' = CAR_TRK

and at every long window close with run = 1, F_ref = F'[47:16] and v = 1. F'
is the integrator after the symbol's own update, and C includes the symbol's
term. The new code and flag apply from the next symbol on. Once set, the
tracking flag and the code stay until a restart. car_track and car_fb_track
carry the tracking flag after the symbol, which is 0 on a symbol that
restarts the channel.

The tolerance follows from the hold-in range of the loop. For a frequency
step of dw radians per symbol the second-order loop with a damping of 0.886
peaks at a phase error of 0.398 dw / w_n, and the decision-directed detector
keeps the symbols on their decisions while that peak stays below pi/M. With
w_n = 0.443 x 2^-n the hold-in range of code n is

   dw_H = (pi/M) w_n / 0.398,  or  0.556 x 2^-n / M cycles per symbol,

which is 1.11 x 2^(31 - m - n) in units of 2^-32 cycles per symbol. T is
GEAR/256 of 2^(31 - m - n'), so the reset value GEAR = 64 asks for a drift of
F over one window below a quarter of the hold-in range of the next code (for
QPSK into code 8, 2^19, 0.012% of Rs). A loop still pulling in moves F by
most of its remaining error in a window at codes 4 to 6, so a passing check
leaves an error well inside the next code's hold-in range, and each step
halves the loop bandwidth without a phase transient. A loop that slips with a
steady integrator passes the drift test but fails C >= 64, so it stays at its
code. The first close after the loop starts only sets F_ref.

Lock detector
-------------

The coherent flag is written at every long window close with run = 1:

.. code-block:: text

   coh = track and (C >= 80 or (C >= 48 and L >= 96))
   L   = max(abs(C), abs(S)) + (min(abs(C), abs(S)) >> 1)

where track is the tracking flag before the symbol, so only a window spent
wholly in tracking can set it, and C and S include the symbol's own terms.
L is the length of the window phasor. The flag is cleared while run is 0 and
on a restart. A still constellation gives C near 256 (2p - 1), which is about
118 for QPSK at Es/N0 6 dB with a spread of about 14 over a window, and noise
alone gives 0 plus or minus 16 in each part.

The second term passes a constellation that is held still but turned off its
decisions. The gear check bounds the drift of F over a window, not its error,
so a loop can take code 8 with F 0.012% of Rs off. Code 8 then holds a steady
phase offset of about 8 to 16 degrees for about 1,000 symbols, in which C
reads 40 to 60 at QPSK 6 dB while L stays near 115. On noise alone, with C
and S independent sums of 256 terms of plus or minus 1, a window passes the
rule with a probability of 3.85e-7, against 3.24e-7 for C >= 80 alone. A
locked QPSK window at 6 dB held 8, 10 or 12 degrees off passes with a
probability of 0.98, 0.98 or 0.96, against 0.91, 0.76 and 0.48 for C >= 80
alone.
A channel that is not in carrier lock before a symbol is in carrier lock after
it when all of these hold:

1. run is 1, the tracking flag after the symbol is 1 and coh after the symbol
   is 1.
2. The agree flag is set. At every lock check (run = 1, a mod B = 4) the flag
   is set to abs(F[47:16] + (A << 22) - D) < V and kept until the next check,
   where A is the angle of the latest closed lag-one sum, D the droop term
   of the symbol (see `Droop correction`_), F is the integrator before the
   symbol's update, and the sum is formed in 34 bits. (A << 22) - D is the
   residual seen after the coarse derotator in 2^-32 cycles per symbol.
   V is 2^29 (Rs/8) for BPSK and QPSK and 2^28 (Rs/16) for 8PSK.
   For BPSK A turns against the residual (see `Sums`_), so with F at minus
   the residual the sum is about 2 to 3.3 times the residual with its sign
   reversed. The rule is computed as written and then checks that the loop
   has not moved more than Rs/16 to Rs/26 from the coarse word. BPSK needs no
   more, because its estimate starts from zero and P1 alone is unambiguous
   to Rs/4, so the estimate has no wrong candidate within the pull-in range.
3. The total frequency lies inside the range: abs(2 copy' + F[47:16]) <= R_M,
   formed in 34 bits, with F as in rule 2 and copy' the coarse copy after the
   symbol's updates.
   R_M is 15 x 2^25 (11.7% of Rs) for every modulation.

Rules 1 to 3 set the carrier lock. In carrier lock only rule 2 is checked
again, against a wider bound (see `Hold rule`_), so a channel in carrier lock
stays in it through hitless steps, drift and a total frequency past the range
until the hold rule or a rule of `Loss of lock`_ drops it.
car_carlock is the carrier lock flag after the symbol. The symbol at which
the carrier lock is set (carrier lock clear before it and set after it) is the
rising symbol. The lock of the symbol is

   car_lock = carlock' and (word or not sync_en)

where carlock' is the carrier lock flag after the symbol, word is the word
flag of the correlator before the symbol (see `Frame flywheel`_), taken as
clear on the rising symbol, and sync_en is the active MODE.SYNC_EN. The
symbol that completes the find which sets the frame lock is derotated before
its turn takes effect, so it still shows car_lock clear and the next symbol
is the first one with car_lock. The lock checks, the miss count, the slip detector and
the rules of `Loss of lock`_ use the carrier lock alone. mcd_demap forwards
car_lock to STATUS.LOCK and TUSER, and car_carlock to STATUS.CARLOCK.

A wrong 8PSK candidate leaves a residual of a multiple of Rs/8 that maps the
constellation onto itself, so the loop tracks coherently with F near zero
while A shows the residual, and rule 2 fails in most checks. An offset outside
the range is estimated correctly (or on a wrong candidate, which rule 2
rejects), so rule 3 fails. A loop that holds a turning or offset
constellation fails rule 1.

Hold rule
~~~~~~~~~

At every lock check with the carrier lock set before the symbol, the check
passes when

   abs(F[47:16] + (A << 22) - D) < 5V/4

with the terms and the 34-bit sum of rule 2 (5V/4 is 5 x 2^26 for 8PSK and
5 x 2^27 for BPSK and QPSK). A passing check sets the miss count to 0 and a
failing one increments it. The fourth failing check in a row drops the carrier
lock and restarts the channel on that symbol, as a rule of `Loss of lock`_
does. The agree flag plays no part in carrier lock.

Rule 2 alone cannot keep a wrong candidate out, because A spreads by about
Rs/42 rms over one block and V lies only Rs/16 from both the carrier's
candidate and the next one. The sync word adds a bias. Its symbols take two
points M/2 apart, and for such a BPSK-valued stream the lag-one angle turns
against the offset (the fixed-point model reads -1.3 to -2.3 times the offset
for BPSK at 20 dB at 5 and 2.5 samples per symbol). With frames of 256
symbols this pulls A of an 8PSK channel at 2.5 samples per symbol towards
zero, on average by 0.9% of Rs at count E from an offset of 2% of Rs (20 dB)
and by 1.4% from 10% (12 dB), 320 acquisitions each, and by 2.1% at the lock
checks on the next candidate (20 dB). The table gives the residual of rule 2
at the checks of a coherent loop on the next candidate (the first estimate
moved by Rs/8 in a copy of the fixed-point model that printed the residual,
R = 8, hb = 0, 160 acquisitions at 20 dB and 80 at 12 dB) and of true locks
in the same copy (200,000 symbols after LOCK, 80 acquisitions for each
Es/N0 and rate).

.. list-table::
   :header-rows: 1

   * - Lock point, 8PSK
     - Checks
     - Mean abs residual
     - Below V
     - Below 5V/4
   * - next candidate, 20 dB, +2% and -2% of Rs, word every 256 symbols
     - 1,590
     - 0.094 of Rs
     - 7.4%
     - 24%
   * - next candidate, 20 dB, +2% and -2% of Rs, word off
     - 1,536
     - 0.115 of Rs
     - 0.85%
     - 4.6%
   * - next candidate, 12 dB, +10% and -10% of Rs, word every 256 symbols
     - 2,693
     - 0.101 of Rs
     - 1.9%
     - 11%
   * - carrier's candidate, 11 and 12 dB, 2.5 and 5 samples per symbol
     - 30,857
     - 0.019 of Rs
     - 99.5%
     - 99.96%

Rule 2 is kept at V, because 0.7% of the checks of a true lock at 12 dB and
2.5 samples per symbol already fail it, and the lock times of `Lock
threshold`_ depend on the first check passing. In carrier lock four checks in
a row past 5V/4 are needed, which a wrong candidate gives after 4.5 to 8.3
checks on average by the rates above. Of the 30,857 checks of true 8PSK
locks 11 failed 5V/4, never two in a row, and the largest residual was 0.086
of Rs. QPSK at 5 dB (5 and 2.25 samples per symbol) and BPSK at -1 dB (5 and
2.5 samples per symbol), 15,600 to 15,670 checks each, and 8PSK at 20 dB with
the word (7,776 checks, one past 5V/4) dropped no lock either. At one failure
in 1,000 checks, four in a row come once in 10^12 checks, about once in 1.6
years for an 8PSK channel at 40 Msym/s, if the checks are independent. The
mean residual of an acquisition varies by 0.013 of Rs rms, which raises the
rate for some acquisitions. These runs were made outside the make targets.
lock_sweep_sync_8psk_12db_10_sps2p5 and the unit test car_hold check the
rule (see `Verification`_ and `Lock threshold`_).

Pull-in range
~~~~~~~~~~~~~

The pull-in range is plus or minus 10% of Rs for every modulation. R_M is
applied to the estimate at count E + 9 and to the total frequency in rule 3,
and it must lie between two limits:

* above 10% of Rs by more than the error of the estimate, so that a carrier
  at the edge of the pull-in range keeps its estimate and passes rule 3,
* below Rs/8 by more than that error, because the eighth-power estimate of
  8PSK is unambiguous only up to Rs/8 and a carrier from there on must not set
  the carrier lock.

15 x 2^25 lies 1.7% of Rs above the pull-in range and 0.8% of Rs below Rs/8.
On the fixed-point model the first 8PSK estimates at 12 dB from plus and minus
10% of Rs were 0.039% of Rs off (rms) and at most 0.107%
(lock_sweep_8psk_12db_10), so each margin is at least 7 times the largest
error and about 20 times the rms error.

An 8PSK carrier at Rs/8 or further out never sets the carrier lock. The loop
can hold its constellation still only when the coarse word and F together
leave a residual of k Rs/8, which maps the constellation onto itself:

* For k = 0 the coarse word must hold the carrier offset. An estimate on the
  carrier's own candidate lies past R_M at count E + 9, so its word returns
  to zero and the acquisition restarts at count E + 17 without running its
  loop (see `Restarts`_). No lock check of that acquisition is made, so its
  carrier lock stays clear whatever A reads. A loop that reached k = 0 in
  any other way would see a total frequency at least 0.8% of Rs past R_M,
  and rule 3 would fail.
* For k not 0 the estimate lies inside the range on a wrong candidate. A
  follows the residual after the coarse word while F leaves k Rs/8 of it, so
  F + A is k Rs/8 plus the error of A. That lies outside V = Rs/16 as long
  as A reads within Rs/16 of the residual, which the first step of the
  estimate needs as well, and rule 2 fails. mcd_mf keeps its acquisition
  design through a returned estimate (car_est_acq), so every acquisition
  that follows one reads A as the first acquisition after a flush does,
  and below 4 samples per symbol with hb = 0 not short by p.

Lock threshold
~~~~~~~~~~~~~~

The acquisitions below are the design points of the lock rules. Each is run
as a sweep of 160 acquisitions on the reference model (16 seeds, 5 commit
points, offsets of plus and minus the stated offset), and every acquisition
must set LOCK by the stated symbol (in the stated share of acquisitions where
one is given), count no slip and keep a fixed rotation
with a symbol error rate within twice the theoretical rate plus 0.01 over the
4,000 symbols after LOCK.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Es/N0
     - Offset
     - LOCK by symbol
     - Sweep
   * - BPSK
     - 1 dB
     - 10% of Rs
     - 4,000
     - lock_sweep_bpsk
   * - QPSK
     - 6 dB
     - 10% of Rs
     - 4,000
     - lock_sweep_qpsk_6db
   * - QPSK, 2.5 samples per symbol (R = 8)
     - 6 dB
     - 10% of Rs
     - 4,000
     - lock_sweep_qpsk_6db_sps2p5
   * - QPSK, 2.25 samples per symbol (R = 5)
     - 6 dB
     - 10% of Rs
     - 4,000
     - lock_sweep_qpsk_6db_sps2p25
   * - 8PSK
     - 12 dB
     - 8% of Rs
     - 4,700
     - lock_sweep_8psk_12db
   * - 8PSK
     - 12 dB
     - 9.5% of Rs
     - 4,700
     - lock_sweep_8psk_12db_9p5
   * - 8PSK
     - 12 dB
     - 10% of Rs
     - 4,700, missed: 1,576 of 1,600 by 4,700, 9 at 6,148, 5 at 6,166 and
       7 at 6,916 after one restart, 3 with no LOCK within 8,700
     - lock_sweep_8psk_12db_10
   * - 8PSK, 2.5 samples per symbol (R = 8), the word every 256 symbols at
       T = 30
     - 12 dB
     - 10% of Rs
     - 30,000
     - lock_sweep_sync_8psk_12db_10_sps2p5

The sweeps run at 5 samples per symbol (R = 4, hb = 0) where no rate is
given. The shares of the 8PSK row at 10% of Rs are taken over seeds 1 to 160
(``model_test 1 lock_sweep_8psk_12db_10 80`` and ``model_test 81
lock_sweep_8psk_12db_10 80`` in the model build), where
``make test TEST=lock_sweep_8psk_12db_10`` runs seeds 1 to 16. An acquisition
locks at symbol 6,148 when its carrier lock comes at the second lock check. It
locks at 6,916 when the loop's coherent measure stays below 64 of 256 for two
windows after the first estimate, so that acquisition restarts at count 2,815,
and at 6,166 when its first estimate lies past the range, so that it restarts
at count E + 17.
The requirements give no 8PSK lock time.

The sweep with the word at 2.5 samples per symbol checks that no acquisition
stays on another candidate. Its bound leaves room for a carrier lock on the
next candidate, four failing checks of the hold rule and a new acquisition.
Over seeds 1 to 64 (640 acquisitions, ``model_test 1
lock_sweep_sync_8psk_12db_10_sps2p5 64``) every first estimate lands on the
carrier's candidate and the latest LOCK comes at symbol 7,276.

The lowest Es/N0 at which LOCK is set and held was searched on the
double-precision model in steps of 0.5 dB (80 acquisitions per step, 8 seeds,
5 commit points, offsets of plus and minus 10% of Rs, 8% for 8PSK, roll-off
0.20, sync word off). An acquisition passed when LOCK was set within 16,000
symbols of the commit, restarts allowed, and was held with no slip and a fixed
rotation at the symbol error rate above over the 4,000 symbols after it.

.. list-table::
   :header-rows: 1

   * - Modulation
     - LOCK set and held down to
     - Every acquisition locked by symbol 4,000 (8PSK 4,700) down to
     - Run
   * - BPSK
     - -1.5 dB
     - -1.0 dB
     - model_test 1 lock_floor_bpsk
   * - QPSK
     - 5.0 dB
     - 5.5 dB
     - model_test 1 lock_floor_qpsk
   * - 8PSK
     - 11.0 dB
     - 11.5 dB
     - model_test 1 lock_floor_8psk

Loss of lock
~~~~~~~~~~~~

Each channel keeps a low count (2 bits), written at every long window close
with run = 1: to low + 1 when v was set before the symbol and
abs(C) + abs(S) < 64, and to 0 otherwise. The count is cleared while run is
0. Its threshold is on the magnitude of the phasor, so the carrier being gone
or buried counts, while a hang or a slip, in which the constellation stays
coherent but off its decisions, is left to the slip detector. A channel
restarts on a symbol when

* the low count after the symbol is 2 (two long windows in a row below the
  lower threshold), or
* the slip detector counts the fourth slip of a run of one sign (a residual
  frequency that the loop does not hold), and the channel is in carrier lock,
  or
* the hold rule of `Lock detector`_ fails at the fourth lock check in a row.

The first rule applies whether or not the channel is in carrier lock, so an
acquisition on noise, or on a coarse word that the loop cannot pull in,
starts over after two windows of the loop instead of waiting for the third
lock check. A channel in carrier lock that restarts drops the carrier lock
and the lock on that symbol, which is the first symbol with car_carlock and
car_lock clear. Nothing else clears the carrier lock. After
the carrier is lost at symbol k, the long window that contains k may still
pass and the next two fail, so the lock is dropped by symbol k + 767. On
noise alone abs(C) + abs(S) stays below 64 with a probability of about 0.99
per window, so a drop one or two windows later is possible but rare. When
the carrier returns, the next acquisition that starts after it locks as in
the time table.

Sync-word correlator
--------------------

The sync word S sends bit value 0 as the point of index 0 and bit value 1 as
the point of index M/2, bit 31 first. The correlator keeps the decision
indices of the last 32 symbols per channel (entry 0 is the current decision,
entry 31 the oldest) and a fill count from 0 to 31. The history shifts on
every symbol. While run is 1 and the active sync enable is set, the fill count
advances by one per symbol, saturating at 31, and otherwise it is cleared.

A window is full on a symbol with run = 1 and the sync enable set whose fill
count was 31 before it. For a full window the correlator counts the matching
entries under every rotation r from 0 to M - 1:

   c_r = number of j in 0 to 31 with entry_j = (r + S[j] M/2) mod M

r* is the rotation with the largest count, the lower r on a tie. A compared
window with c_r* >= T is a find, where T is the active threshold (MODE.T, 17
to 32). Which full windows are compared is decided by the frame flywheel
below. A find clears the fill count, so the 31 windows after it are never
full and two finds lie at least 32 symbols apart.

Frame flywheel
~~~~~~~~~~~~~~

The correlator learns the frame period from the word itself and trusts a
period only after the word has been found at its expected place once more.
Each channel keeps the state below in its status context.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - frame lock
     - 1
     - the flywheel runs
   * - P
     - 16
     - frame period in symbols
   * - d
     - 16
     - symbols from the reference symbol to the present one, written as 1
       on the reference symbol and advanced by one on every other symbol
       (modulo 2^16)
   * - miss count
     - 2
     - misses in a row at the expected window
   * - previous find
     - 1 + 3
     - valid flag and rotation of the last find without frame lock
   * - word
     - 1
     - a hit since the rising symbol of the carrier lock (P is trusted)

The reference symbol is the previous find without frame lock and the last
expected window in frame lock. Without frame lock the channel is in search.
On every symbol with run = 1 and the sync enable set, these rules apply:

1. In search every full window is compared. A find under r* whose previous
   find is valid with the rotation r* sets the frame lock with P = d, clears
   the previous find and the miss count and sets d to 1. It turns the
   channel by r* only when the word flag is set and d equals the P held
   before the symbol. Any other find turns nothing and becomes the previous
   find (valid, rotation r*, d = 1). A symbol without a find that reads
   d = 65,535 clears the previous find, so d runs up to 65,535.
2. In frame lock only the window with d = P is compared (the expected
   window), and d is set to 1 on it. A find there is a hit. It turns the
   channel by r*, clears the miss count and sets the word flag. An
   expected window without a find is a miss and increments the miss count,
   and the fourth miss in a row (CAR_FRAME_MISSES) clears the frame lock and
   the previous find, so the channel returns to search. P and the word flag
   are kept. No other window is compared.
3. A turn by a nonzero rotation counts a slip when LOCK was set before the
   symbol and the seen flag of the slip detector is clear.

A frame lock set in search without the word flag is tentative. It turns
nothing when it is set, and its first hit sets LOCK. With the word flag set,
a search that pairs two finds exactly P apart restores the frame lock and
turns the channel at once, while a pair at any other distance gives a frame
lock that turns nothing until its first hit, which then trusts the new P.

The frame lock, the previous find and the word flag are cleared on a
restart, while run is 0 and by a flush, and the rising symbol of the carrier
lock reads them as clear. A find on the rising symbol therefore becomes the
previous find, and a frame lock or word flag found before the carrier lock,
while the loop still turned the constellation, is forgotten. A hitless token leaves
the state unchanged. Because two finds lie at least 32 symbols apart, P is at
least 32 and the expected window is always full.

A turn by r adds

   J = -(r << (32 - m))  modulo 2^32

to the phase written in the same update, so every symbol from the next one
on, its LLRs and the decisions behind the equalizer error are turned by
-r 2 pi/M. Without a turn J = 0. The history is not turned, because turns
come only with finds, and the fill count of 0 after a find keeps a window
with decisions from before the turn from being compared.

A channel is turned only by a find at the place that a trusted or tentative
period predicts, so a single false or early find never turns it. Once the
frame lock sits on the word, no window of random data and no early window is
compared at all. A tentative frame lock with a wrong period compares windows
of data and ends after four misses (see `False finds on random data`_). A
real turn of the constellation that the slip detector misses is corrected at
the next expected window and counted as one slip. Up to three missed words
in a row leave the flywheel in place, and after four the second word found
restores it. If words are missed in search, the period becomes a multiple of
the frame. The flywheel then stays on the word and compares every k-th word
only.

Admission refuses a word and T whose overlap with itself at some shift
reaches T (refusal reason 5 in the Interface specification, section Channel
registers), because the word would then be found early under a wrong
rotation in most frames. A T just above the overlap is accepted but still
finds the word early in many frames (see `Early finds`_).

Find probability per frame
~~~~~~~~~~~~~~~~~~~~~~~~~~

Under its own rotation the count at the end of the word is 32 minus the
number of decision errors among the 32 word symbols, so the word is found in
its place with probability

   P = sum over k = 0 to 32 - T of C(32, k) Ps^k (1 - Ps)^(32 - k)

where Ps is the symbol error rate.

The theoretical symbol error rate of coherent M-PSK in AWGN overstates P. In
the sync-word lock sweeps of the fixed-point model the word was found in
0.793 of the frames at QPSK 6 dB and T = 30, where the theoretical rate gives
0.823 (lock_sweep_sync_qpsk_256), and in 0.324 at 8PSK 12 dB and T = 32
against 0.363 (lock_sweep_sync_8psk_4096). These are the theoretical rates
0.15 dB and 0.17 dB lower in Es/N0. The phase jitter of the loop and the
equalizer raise the error rate and correlate the errors. Every find
probability and LOCK bound below is therefore computed at the theoretical
symbol error rate of Es/N0 less 0.25 dB (the implementation margin), with
errors independent from symbol to symbol. The table gives P near the lowest
Es/N0 at which LOCK is set and held (see `Lock threshold`_) and at the Es/N0
of the lock sweeps. It is computed by ``sync_rates bound``. Early finds of
the reset word hide the word in a further fraction of the frames that is
below 0.001 at every T recommended in `Choosing T`_.

.. list-table:: Find probability per frame, implementation margin included
   :header-rows: 1

   * - Modulation
     - Es/N0
     - Ps at Es/N0 less 0.25 dB
     - T = 22
     - T = 26
     - T = 28
     - T = 29
     - T = 30
     - T = 31
     - T = 32
   * - BPSK
     - -1.0 dB
     - 0.1104
     - 0.9996
     - 0.944
     - 0.725
     - 0.523
     - 0.299
     - 0.118
     - 0.024
   * - BPSK
     - 1.0 dB
     - 0.0616
     - 1.0000
     - 0.997
     - 0.956
     - 0.868
     - 0.685
     - 0.406
     - 0.131
   * - QPSK
     - 5.0 dB
     - 0.0823
     - 1.0000
     - 0.986
     - 0.882
     - 0.733
     - 0.504
     - 0.248
     - 0.064
   * - QPSK
     - 6.0 dB
     - 0.0519
     - 1.0000
     - 0.999
     - 0.977
     - 0.918
     - 0.770
     - 0.500
     - 0.182
   * - 8PSK
     - 11.0 dB
     - 0.0621
     - 1.0000
     - 0.997
     - 0.954
     - 0.866
     - 0.681
     - 0.401
     - 0.129
   * - 8PSK
     - 12.0 dB
     - 0.0363
     - 1.0000
     - 0.9999
     - 0.994
     - 0.972
     - 0.891
     - 0.675
     - 0.306

LOCK with the word
~~~~~~~~~~~~~~~~~~

With the sync word enabled LOCK rises on the symbol after the first hit on
or after the rising symbol of the carrier lock, and holds for as long as the
carrier lock holds. A frame lock lost by misses leaves LOCK set. The first
hit needs three finds after the rising symbol (two that set the frame lock
and one in its expected window), so the lock time is the carrier lock time
plus the frames up to the third word found, longer when a missed word
between the first two finds makes P a multiple of the frame or a tentative
frame lock on such a period misses.

With words found independently with probability P per frame and no false or
early finds, the probability that LOCK comes more than n frames after the
rising symbol follows from a Markov chain over the search, the previous find
(dropped after 65,535 symbols) and the tentative frame lock. The study
program ``dv/unit/car/sync_rates.c`` (built with ``cc -O2`` and ``-lm``)
evaluates the chain exactly. ``sync_rates bound mod Es/N0 T L 0.25`` gives
the frames n at which that probability falls below 10^-4 with the
implementation margin, and the LOCK bound, which is the carrier lock bound
(4,000 symbols, 4,700 for 8PSK) plus n L.

At QPSK 6 dB, T = 30 and L = 256, P is 0.770 and n is 24, which gives the
bound of LOCK by symbol 10,144 (4,000 plus 24 frames of 256 symbols). At the
find rate of the sweeps (0.793) the chain gives n = 21, so the bound keeps
three frames in hand. A bound taken at the theoretical rate, 8,864 (19
frames), would be exceeded with a probability of 2.2e-4 at the find rate of
the sweeps and 4.2e-4 with the margin. More than eight frames have a
probability of 0.037. In the sweep lock_sweep_qpsk_6db_sync (fixed-point
model) all 160 acquisitions set LOCK by symbol 4,812, at most 1,741 symbols
after the carrier lock. The table gives n for L = 256. With L = 4,096 it is
the same except where it exceeds 15, because a previous find is dropped
after 65,535 symbols (BPSK -1 dB at T = 30 needs 173 frames, for example).

.. list-table:: Frames from the rising symbol to LOCK, probability 10^-4 left, implementation margin included
   :header-rows: 1

   * - Modulation
     - Es/N0
     - T = 22
     - T = 26
     - T = 28
     - T = 29
     - T = 30
     - T = 31
     - T = 32
   * - BPSK
     - -1.0 dB
     - 5
     - 10
     - 29
     - 62
     - 186
     - over 1,000
     - over 1,000
   * - BPSK
     - 1.0 dB
     - 3
     - 5
     - 10
     - 16
     - 33
     - 104
     - 892
   * - QPSK
     - 5.0 dB
     - 3
     - 7
     - 14
     - 27
     - 67
     - 265
     - over 1,000
   * - QPSK
     - 6.0 dB
     - 3
     - 5
     - 7
     - 12
     - 24
     - 68
     - 476
   * - 8PSK
     - 11.0 dB
     - 3
     - 5
     - 10
     - 16
     - 34
     - 106
     - 922
   * - 8PSK
     - 12.0 dB
     - 3
     - 5
     - 5
     - 8
     - 13
     - 35
     - 178

In frame lock four misses in a row end the frame lock, and the search sets it
again two words later. With the word found in a frame with probability P,
the expected window ends the frame lock with probability P (1 - P)^4 /
(1 - (1 - P)^4). At QPSK 6 dB that is 4.2e-5 at T = 29 and 2.1e-3 at T = 30,
at BPSK 1 dB 6.8e-3 at T = 30, and at BPSK -1 dB 0.095 at T = 30.

False finds on random data
~~~~~~~~~~~~~~~~~~~~~~~~~~

On random data every entry matches exactly one rotation, so the counts c_0 to
c_(M-1) of a window follow a multinomial distribution over 32 entries with
probability 1/M each. Because T is at least 17, no two rotations can reach T
in the same window, and a window reaches T under a given rotation with
probability

   p_T = sum over k = T to 32 of C(32, k) (1/M)^k (1 - 1/M)^(32 - k)

In frame lock the expected window holds the word, so random data can turn a
locked channel only if decision errors make the 32 word symbols match a
nonzero rotation in T places, which needs at least T errors of one kind in
one word. No single false turn therefore comes from random data.

In search a false find next to a found word, or two false finds of one
rotation, set a tentative frame lock with a wrong period. It turns nothing
and leaves LOCK as it was. Its expected windows hold data, so it ends after
four misses, 4 P symbols later, and the search starts again. One of those
windows is a find with probability M p_T (a false hit). A false hit trusts
the wrong period and turns the channel by r*, which leaves it turned unless
r* is the rotation the channel needed. Before LOCK it sets LOCK on the turned
decisions (a false LOCK), and with LOCK set it turns a locked channel and
counts a slip (a false turn). A false find under the word's own rotation
that pairs with a found word gives a tentative frame lock with the right
rotation, and a false hit with that rotation sets LOCK with a wrong period
but the right decisions. That frame lock ends after four misses, and the
next three words found restore the frame lock on the word with a hit that
turns nothing.

With LOCK set, a search starts only after a frame lock is lost by misses.
Two finds under one nonzero rotation exactly P apart then turn the channel
at once, and a pair at any other distance needs a false hit as well. With
every word found, the first search sets a frame lock at the second word
after it starts, so a wrong tentative frame lock needs at least one find off
the word end among about 2L windows. This gives the first-order bounds

.. code-block:: text

   wrong tentative frame lock per search  <=  w = 2 L M p_T + 2 (e_0 + e_x)
   false LOCK per first search            <=  4 w ((M - 1) p_T + e_x)
   false turn per later search            <=  (2 L (M - 1) p_T + 2 e_x) (p_T + e_x)
                                               + 4 w ((M - 1) p_T + e_x)

where e_0 and e_x are the early-find probabilities per frame under the true
rotation and under the other rotations (see `Early finds`_, reset word).
They hold while w is small against 1.

.. list-table:: Closed-form bounds, reset word, every word found
   :header-rows: 1

   * - T
     - BPSK, per symbol, any rotation
     - BPSK, w, L = 4,096
     - BPSK, false LOCK, L = 256
     - BPSK, false LOCK, L = 4,096
     - BPSK, false turn per later search, L = 4,096
     - QPSK, false turn per later search, L = 4,096
     - 8PSK, false turn per later search, L = 4,096
   * - 26
     - 5.4e-4
     - 1
     - 2.7e-3
     - 9.5e-3
     - 0.015
     - 1.7e-14
     - 8.6e-27
   * - 27
     - 1.1e-4
     - 0.93
     - 1.1e-4
     - 1.7e-3
     - 1.9e-3
     - 6.7e-17
     - 2.3e-30
   * - 28
     - 1.9e-5
     - 0.16
     - 2.9e-6
     - 4.4e-5
     - 5.0e-5
     - 1.8e-19
     - 3.5e-34
   * - 29
     - 2.6e-6
     - 0.021
     - 4.4e-8
     - 6.9e-7
     - 7.7e-7
     - 3.1e-22
     - 1.0e-37
   * - 30 (reset)
     - 2.5e-7
     - 2.0e-3
     - 3.4e-10
     - 5.4e-9
     - 6.0e-9
     - 2.7e-25
     - 1.3e-41
   * - 31
     - 1.5e-8
     - 1.3e-4
     - 1.0e-12
     - 1.6e-11
     - 1.9e-11
     - 7.9e-29
     - 5.1e-46
   * - 32
     - 4.7e-10
     - 3.8e-6
     - 6.7e-16
     - 1.1e-14
     - 1.2e-14
     - 3.1e-33
     - 7.0e-52

A w of 1 carries no information, and the bounds in its row are first-order
estimates only. The QPSK and 8PSK windows reach T on random data with
probability below 2.5e-7 per rotation and symbol from T = 22 and below
1.5e-10 from T = 26. With the early finds of the reset word, the false LOCK
per acquisition and the false turn per search stay below 5.1e-6 for QPSK
and 2.5e-12 for 8PSK from T = 22 with frames of up to 4,096 symbols, and
below 1e-13 from T = 26. At T = 21 the early finds of the reset word raise
them to 4e-3 for QPSK and 2.4e-5 for 8PSK (see `Early finds`_). Once the
frame lock sits on the word, a channel with every word found does not search
again, and random data cannot turn it.

The rules were simulated for BPSK on decisions free of errors, with the
search starting at a random place in the frame and 12 frames (L = 256,
20,000 runs) or 6 frames (L = 4,096, 2,000 runs) per run. The study program
``dv/unit/car/sync_rates.c`` ran them (``sync_rates 0 T L 0 runs frames``).
The last column counts the symbols from LOCK to the end of the run that were
delivered turned, by a false LOCK or by a false turn in a later search.

.. list-table:: Simulated, BPSK, reset word, every word found
   :header-rows: 1

   * - T
     - L
     - LOCK with a wrong period
     - False LOCK
     - No LOCK in the run
     - LOCK within three frames of the rising symbol
     - Symbols delivered turned after LOCK
   * - 26
     - 256
     - 1.4e-3
     - 1.5e-4
     - 4.5e-4
     - 0.868
     - 9.0e-5
   * - 27
     - 256
     - 2e-4
     - none in 20,000
     - none
     - 0.972
     - none
   * - 28
     - 256
     - none in 20,000
     - none in 20,000
     - none
     - 0.995
     - none
   * - 29
     - 256
     - none in 20,000
     - none in 20,000
     - none
     - 0.9993
     - none
   * - 26
     - 4,096
     - 5e-3
     - 4e-3
     - 0.81
     - 0.084
     - 0.012
   * - 27
     - 4,096
     - 1.5e-3
     - none in 2,000
     - 0.16
     - 0.58
     - none
   * - 28
     - 4,096
     - none in 2,000
     - none in 2,000
     - 0.021
     - 0.907
     - none
   * - 29
     - 4,096
     - none in 2,000
     - none in 2,000
     - 3e-3
     - 0.987
     - none

At T = 26 and 27 with L = 4,096 random data reaches T about twice and half a
time per frame, so tentative frame locks with wrong periods keep the search
busy and LOCK is often not set within six frames. In 20,000 runs at L =
4,096 the false LOCK came in 2.6e-3 of the runs at T = 26 and in 1e-4 at
T = 27 (``sync_rates 0 T 4096 0 20000 6 1ACFFC1D 11``).

The same rules with decision errors at the theoretical rate of BPSK at 1 dB
(``sync_rates 0 T L 0.0563 runs frames 1ACFFC1D 1``) cover every T that
admission accepts for the reset word. Below T = 26 early finds and finds on
random data next to the word set LOCK on turned decisions in a large share
of the runs, and wrong tentative frame locks keep turning the channel after
it. T = 22 and 23 were not run at L = 4,096.

.. list-table:: Simulated, BPSK at 1 dB, reset word
   :header-rows: 1

   * - T
     - L
     - Runs
     - LOCK with a wrong period
     - False LOCK
     - No LOCK in the run
     - LOCK within three frames of the rising symbol
     - Symbols delivered turned after LOCK
   * - 21
     - 256
     - 20,000
     - 0.995
     - 0.467
     - 0.0049
     - 0.703
     - 0.472
   * - 22
     - 256
     - 20,000
     - 0.853
     - 0.389
     - 0.147
     - 0.356
     - 0.452
   * - 23
     - 256
     - 20,000
     - 0.424
     - 0.170
     - 0.554
     - 0.130
     - 0.372
   * - 24
     - 256
     - 20,000
     - 0.093
     - 0.028
     - 0.361
     - 0.175
     - 0.041
   * - 25
     - 256
     - 20,000
     - 1.0e-2
     - 1.7e-3
     - 0.021
     - 0.573
     - 1.1e-3
   * - 26
     - 256
     - 20,000
     - 1.2e-3
     - none
     - 8e-4
     - 0.862
     - none
   * - 27
     - 256
     - 20,000
     - 2.5e-4
     - none
     - 1e-4
     - 0.946
     - none
   * - 28
     - 256
     - 20,000
     - 5e-5
     - none
     - none
     - 0.903
     - none
   * - 29
     - 256
     - 20,000
     - none
     - none
     - 2e-4
     - 0.721
     - none
   * - 30
     - 256
     - 20,000
     - none
     - none
     - 0.012
     - 0.393
     - none
   * - 21
     - 4,096
     - 20,000
     - 1
     - 0.496
     - none
     - 1.000
     - 0.500
   * - 24
     - 4,096
     - 5,000
     - 0.467
     - 0.231
     - 0.533
     - 0.264
     - 0.494
   * - 25
     - 4,096
     - 5,000
     - 0.074
     - 0.036
     - 0.925
     - 0.037
     - 0.502
   * - 26
     - 4,096
     - 5,000
     - 6.6e-3
     - 2.8e-3
     - 0.814
     - 0.077
     - 0.015
   * - 27
     - 4,096
     - 5,000
     - 8e-4
     - 2e-4
     - 0.176
     - 0.552
     - 3.4e-4
   * - 28
     - 4,096
     - 5,000
     - none
     - none
     - 0.027
     - 0.824
     - none
   * - 29
     - 4,096
     - 5,000
     - none
     - none
     - 0.023
     - 0.714
     - none
   * - 30
     - 4,096
     - 5,000
     - none
     - none
     - 0.157
     - 0.381
     - none

The fixed-point model agrees. In the sweeps at 1 dB
(lock_sweep_sync_bpsk_256_low, 160 acquisitions per T, and
lock_sweep_sync_bpsk_4096_low, 40 per T) turned decisions after LOCK came
in 160, 133, 50 and 14 acquisitions at T = 21 to 24 with L = 256, in every
acquisition at T = 21 to 23 with L = 4,096, and in none from T = 26. None in
a sweep does not make T = 26 or 27 safe, because their false LOCK rates of
1e-4 to 2.8e-3 per acquisition lie below what 160 or 40 acquisitions can
show.

When words are missed, a locked channel loses its frame lock and searches
again. A search then lasts about 2/P frames, which raises w by about 1/P,
and each search can end in a false turn with the probability of the
closed-form bounds. The frame lock ends at the rate given in `LOCK with the
word`_. The product of the two, which to first order does not depend on L,
gives the mean time between false turns of a locked BPSK channel at
40 Msym/s in the table. It is computed with P at the implementation margin
and the early finds of decisions free of errors, and not simulated.

.. list-table:: Mean time between false turns of a locked BPSK channel at 40 Msym/s, first order
   :header-rows: 1

   * - Es/N0
     - T = 28
     - T = 29
     - T = 30
     - T = 31
   * - 1.0 dB
     - 140 hours
     - 120 hours
     - 470 hours
     - 11,000 hours
   * - -1.0 dB
     - 6 minutes
     - 40 minutes
     - 15 hours
     - 1,000 hours

Early finds
~~~~~~~~~~~

The window that ends s symbols before the end of the word contains 32 - s word
entries and s random ones. Under the rotation of the word its word entries
give a_s matches, and under the rotation by M/2 they give n_s, with a_s and
n_s as in the overlap of refusal reason 5 (Interface specification, section
"Channel registers"). Without decision errors any other rotation is matched
by random entries alone. Admission refuses a word whose overlap reaches T,
because without decision errors that word reaches T at the shift of its
overlap in every frame, whatever the random entries.

Early windows are compared only in search. An early find under the true
rotation hides the word of its frame and, next to a found word, gives a
wrong period of L - s or L + s. An early find under another rotation acts as
a false find. The table gives the expected early finds per frame of the
reset word 0x1ACFFC1D (overlap 20 at s = 1, accepted for T from 21 to 32),
summed over the 31 early windows. They are computed by ``sync_rates early``
with decisions free of errors, and for BPSK also with the theoretical error
rate at 1 dB (Ps = 0.0563).

.. list-table:: Early finds per frame, reset word
   :header-rows: 1

   * - T
     - BPSK, true rotation
     - BPSK, rotation by pi
     - BPSK at 1 dB, true rotation
     - BPSK at 1 dB, rotation by pi
     - QPSK, true rotation
     - QPSK, other rotations
     - 8PSK, true rotation
     - 8PSK, other rotations
   * - 21
     - 1.3
     - 0.92
     - 1.3
     - 1.1
     - 0.25
     - 1.9e-3
     - 0.125
     - 2.4e-5
   * - 22
     - 0.36
     - 0.35
     - 0.52
     - 0.42
     - 1.2e-4
     - 1.3e-4
     - 1.4e-8
     - 4.9e-7
   * - 23
     - 0.14
     - 0.12
     - 0.18
     - 0.14
     - 1.8e-5
     - 7.6e-6
     - 7.1e-10
     - 5.7e-10
   * - 24
     - 0.051
     - 0.036
     - 0.056
     - 0.044
     - 2.3e-6
     - 6.7e-7
     - 3.5e-11
     - 2.0e-11
   * - 25
     - 0.015
     - 9.4e-3
     - 0.016
     - 0.011
     - 2.6e-7
     - 4.7e-8
     - 1.6e-12
     - 5.1e-13
   * - 26
     - 3.9e-3
     - 2.1e-3
     - 3.9e-3
     - 2.6e-3
     - 2.4e-8
     - 2.7e-9
     - 6.2e-14
     - 8.4e-15
   * - 27
     - 7.9e-4
     - 4.0e-4
     - 8.1e-4
     - 4.8e-4
     - 1.7e-9
     - 1.4e-10
     - 1.9e-15
     - 7.8e-17
   * - 28
     - 1.2e-4
     - 6.0e-5
     - 1.3e-4
     - 7.3e-5
     - 9.1e-11
     - 6.4e-12
     - 4.3e-17
     - 4.9e-19
   * - 29
     - 1.3e-5
     - 6.9e-6
     - 1.6e-5
     - 8.6e-6
     - 3.5e-12
     - 2.4e-13
     - 6.7e-19
     - 8.1e-21
   * - 30 (reset)
     - 9.4e-7
     - 5.4e-7
     - 1.4e-6
     - 7.3e-7
     - 8.2e-14
     - 6.1e-15
     - 6.4e-21
     - 8.6e-23
   * - 31
     - 3.1e-8
     - 2.5e-8
     - 7.1e-8
     - 3.9e-8
     - 8.9e-16
     - 8.1e-17
     - 2.7e-23
     - 4.4e-25
   * - 32
     - 0
     - 4.7e-10
     - 1.5e-9
     - 9.7e-10
     - 0
     - 2.2e-19
     - 0
     - 1.0e-28

The overlap k counts only the matches of the word entries of an early
window. Each of its s random entries adds a match with probability 1/M, and
a decision error in a word entry adds one when it falls on the point that
the shifted word expects there. For BPSK every error does. For QPSK and 8PSK
only an error onto the opposite point does, which is rare at the Es/N0 where
they lock, so their columns are free of errors. At T = k + 1 the window at
the shift of the overlap reaches T as soon as one random entry matches. The
reset word has k = 20 at s = 1, so at T = 21 it is found one symbol early
under its own rotation in 1/M of the frames. The early find hides the word
of its frame and pairs with a found word into a tentative frame lock of
period L - 1 or L + 1, which misses four times before the search starts
again. In lock_sweep_sync_qpsk_256 at T = 21, 41 of 160 acquisitions set
LOCK on the right rotation but after the sweep's bound of 4,768 symbols (the
latest at 8,139), and 8PSK was late in 13 of 160 (lock_sweep_sync_8psk_256).

T must therefore exceed the overlap by a margin, not just by one. At
T = k + 2 the window at the shift of the overlap also needs a decision
error, and the early finds of the reset word fall to 2.5e-4 per frame for
QPSK and 5e-7 for 8PSK. For BPSK the margin must also cover the errors in
the word: at 1 dB the reset word still gives 0.94 early finds per frame at
T = 22, and 2e-4 at T = 28, which is the lowest BPSK T against false finds
on random data anyway (see `Choosing T`_).

The margin grows with the shift of the overlap, because the early window at
shift s holds s random entries. A word is fit for a modulation at a T where
its early finds stay within those of the reset word at the T of `Choosing
T`_, about 2.5e-4 per frame. ``sync_rates early mod T Ps word`` computes them
for any word, with errors spread evenly over the other points. Admission
refuses only a T at or below the overlap, so the margin is left to the user.

The word 0x0F0F0F0F (n_4 = 28) is accepted from T = 29. At T = 32 it is
found under the rotation by pi 4 symbols early with probability q = 1/16 for
BPSK, 1/256 for QPSK and 1/4096 for 8PSK per frame, and the early find hides
the word of that frame. In frame lock on the word these windows are not
compared. A search sets a tentative frame lock on two true finds or on two
early finds in a row, and on the early finds with probability

   a = q^2 (2 - q) / (1 - q + q^2)

which is 8.0e-3 for BPSK, 3.0e-5 for QPSK and 1.2e-7 for 8PSK. The tentative
frame lock on the early finds expects the early window, which is a find
again with probability q. Its first hit, within four frames with probability
h = 1 - (1 - q)^4, turns the channel by pi and sets LOCK on the turned
decisions, and otherwise the search starts again. The acquisition therefore
ends in a false LOCK with probability a h / (1 - a (1 - h)), which is
1.8e-3 for BPSK (0.228 of the tentative frame locks on early finds hit),
4.7e-7 for QPSK and 1.2e-10 for 8PSK. The simulated BPSK figure is
1.6e-3 (``sync_rates 0 32 256 0 200000 12 0F0F0F0F 7``). After the turn the
flywheel runs 4 symbols early, where the window matches in 28 entries plus
its 4 random ones. It hits in 1/16 of the frames and ends after about five
frames, and the next search turns the channel back with one slip at the
second word, exactly P after the first, so such an acquisition delivers
about seven frames turned by pi with LOCK set. By the limit above the word
suits 8PSK at T = 32 only (2.4e-4 early finds per frame).

Choosing T
~~~~~~~~~~

T trades the find probability against false finds. A lower T finds the word
in more frames, so LOCK comes sooner and a locked channel loses its frame
lock less often, which matters most near the lock floor. A higher T makes
early finds and finds on random data rarer, and with them wrong tentative
frame locks, false LOCK and false turns. Two limits bound T from below. It
must exceed the overlap of the word by the margin of `Early finds`_, and for
BPSK it must keep finds on random data rare over the whole frame.

The table gives, per modulation and frame length, the lowest T at which no
turned decision after LOCK is expected. There the computed false LOCK per
acquisition and false turn per later search (the closed-form bounds of
`False finds on random data`_, with the early finds of the reset word) both
lie below 1e-5. That is ten times below what the LOCK bound leaves, because
a false LOCK delivers inverted or turned data until the channel searches
again. The simulated column is from ``sync_rates`` with decision errors at
the theoretical rate (BPSK 1 dB, QPSK 6 dB, 8PSK 12 dB), and the LOCK bound
is that of `LOCK with the word`_ at the same Es/N0. Another word must also
meet the early-find limit of `Early finds`_ at the chosen T. The simulation
spreads decision errors evenly over the other points, which overstates the
early finds of QPSK and 8PSK (an error onto the opposite point is far rarer
than one onto a neighbour). At T = 22 it left 3.6% of the QPSK runs with
L = 4,096 without LOCK in six frames, while lock_sweep_sync_qpsk_256 set
LOCK within its bound in all 160 acquisitions at T = 22.

.. list-table:: Lowest T without turned decisions after LOCK, reset word
   :header-rows: 1

   * - Modulation
     - Frame L
     - Lowest T
     - False LOCK per acquisition, computed
     - False LOCK, simulated
     - LOCK bound
   * - BPSK
     - up to 256
     - 28
     - 2.9e-6
     - none in 20,000
     - 6,560 (1 dB)
   * - BPSK
     - up to 4,096
     - 29
     - 6.9e-7
     - none in 5,000
     - 69,536 (1 dB)
   * - BPSK
     - up to 16,384
     - 29
     - 2.7e-6
     - not simulated
     - 233,376 (1 dB)
   * - BPSK
     - up to 65,535
     - 30
     - 8.6e-8
     - not simulated
     - 1,707,910 (1 dB)
   * - QPSK
     - up to 4,096
     - 22
     - 4.3e-6
     - none in 21,000
     - 4,768 (L = 256), 16,288 (L = 4,096)
   * - QPSK
     - up to 65,535
     - 23
     - 5.5e-7
     - not simulated
     - 200,605 (6 dB)
   * - 8PSK
     - up to 65,535
     - 22
     - 2.5e-12
     - none in 21,000 (L = 256 and 4,096)
     - 5,468 (L = 256), 16,988 (L = 4,096)

For QPSK and 8PSK the lowest T is also the fastest. The word is found in
nearly every frame at T = 22 and 23 down to the lock floor (P of at least
0.9998 at QPSK 5 dB and 8PSK 11 dB), so LOCK comes three words after the
rising symbol. QPSK with frames longer than 4,096 symbols needs T = 23, because
the early finds of the reset word under the other rotations (1.3e-4 per
frame at T = 22) pair with finds on random data. The reset value of 30
needs 24 frames at QPSK 6 dB instead of 3.

For BPSK the lowest T of the table is also the one to use from 1 dB up.
Nearer the lock floor the word is missed often at that T, and a locked
channel that misses four words in a row searches again, and every search
risks a false turn. The rate of false turns of a locked channel is therefore
lowest at a higher T, at the cost of the lock time (table in `False finds
on random data`_). At -1 dB, T = 30 turns a locked channel about once in
15 hours at 40 Msym/s and needs up to 186 frames to LOCK, where T = 28
needs 29 frames and turns it about every 6 minutes. Below T = 26 a BPSK
channel sets LOCK on inverted decisions in a large share of acquisitions at
any frame length. At T = 26 and 27 it does so in 1e-4 to 2.8e-3 of them
with frames of 256 and 4,096 symbols, too rarely for a sweep of 160
acquisitions to show, and more often with longer frames.

Slip detector
-------------

A slip is a turn of the constellation by 2 pi/M relative to the decisions,
which turns the hard-limited M-th power phasor by one full cycle. The
detector follows that phasor over the short windows, so it sees a fast jump
of the loop and a slow turn alike, and it is blind to the rotations J of the
correlator, which are whole multiples of 2 pi/M. Per channel it keeps the
last octant o_p (3 bits), a valid flag u, a turn position P (5 bits, signed),
a run count (3 bits), a run sign and a window count w (5 bits).

On every symbol with the carrier lock flag clear before it, u = 0, P = 0, the
run count is 0 and w = 31. At every short window close of a symbol with the
carrier lock flag set before it, with Sc and Ss including the symbol's terms:

.. code-block:: text

   o = 0 or 4   if 128 abs(Ss) <= 53 abs(Sc), by the sign of Sc
   o = 2 or 6   else if 128 abs(Sc) <= 53 abs(Ss), by the sign of Ss
   o = 1, 3, 5, 7 otherwise, for (Sc >= 0, Ss >= 0), (< 0, >= 0),
                (< 0, < 0), (>= 0, < 0)
   if abs(Sc) + abs(Ss) >= 24 and low = 0 before the symbol:
       if u = 0:             o_p = o, u = 1, P = o taken as -4 to 3
       else:
           d = (o - o_p) mod 8, taken as -4 to 3
           if d != -4:       P = P + d, o_p = o
   slip = +1 if P >= 6,  -1 if P <= -6,  0 otherwise
   P    = P - 8 slip

A window whose phasor is too small, or which moved by half a cycle, is
skipped, and so is every window while the low count before the symbol is not
0, so a carrier that is gone until the carrier lock drops turns nothing. On noise
alone a short window reaches 24 with a probability of about 0.03. The first
window after lock places P at its own octant, so P is the turn of the phasor
from the decisions and not from wherever it stood at lock (under strong phase
noise it can sit three octants off while the decisions hold). The slip is
counted when the turn has passed three quarters of a sector. P is then near
-2, so noise around the threshold would have to move the phasor by another
half cycle to count a slip back. With a slip the run count becomes run + 1
when run > 0, the run sign equals the slip and w < 31, and 1 otherwise (the
run sign is then set to the slip), and w becomes 0. Without a slip w is
incremented, saturating at 31. Four slips of one sign, each within 31 short
windows (1,984 symbols) of the one before, drop the carrier lock.

Isolated slips of either sign, which phase noise causes, keep the lock, and
the sync word re-resolves the phase. A hitless step of 1% of Rs reaches the
loop through the coarse derotator as a short transient, far below a sector.
The loop at code 8 cannot turn the constellation faster than about a sector
in 250 symbols, so a turn moves the phasor by less than three octants per
short window.

car_slip is set for a symbol at which the detector or the correlator counts a
slip, which is the symbol that closes the short window in which the turn
passed three quarters of a sector, or the symbol of a find that counts a slip.
A slip counted by the correlator does not enter the run count, because its
sign is ambiguous for r = M/2.

One carrier jump must give exactly one car_slip, although both the detector
and the correlator can see it. The decisions turn once the constellation has
passed half a sector, and the detector counts at three quarters, so either can
come first. A word that ends before the detector has counted is found under
the new rotation and turns the channel back, and a word that ends after it
turns back a slip the detector has already flagged. Each channel therefore
keeps two notes in its status context. The seen flag (with its aged bit)
records a slip that the detector counted, and the next turn of the correlator
counts nothing. The owed note records a slip that a turn counted, with the
direction of its rotation r (up for 1 <= r <= M/2, down for
M/2 <= r <= M - 1) and a count of short windows, and the next detector slip in
that direction within the count counts nothing. On every symbol, with det the
slip of the detector (+1, -1 or 0), word the slip of a turn (rule 3 of
`Frame flywheel`_), turn a turn by a nonzero rotation and hit0 a hit under
r* = 0:

.. code-block:: text

   owned   = det != 0 and owed > 0 and the direction of det is owed
   counted = det != 0 and not owned
   car_slip = counted or word

   on a restart:              seen = 0, aged = 0, owed = 0
   otherwise
     counted and not word:    seen = 1, aged = 0
     else turn:               seen = 0, aged = 0
     else hit0 and seen:      seen = not aged, aged = not aged
     word and not counted:    owed = 31, directions of r
     else word or owned:      owed = 0
     else short close:        owed = owed - 1 if owed > 0

where an owed count of 0 clears both directions. An owned slip still enters
the run count, because the constellation did turn.

Both notes are bounded. The seen flag survives one hit under r* = 0, because
the detector can flag a slow ramp some symbols before the rotation shows in a
whole word, and the second such hit clears it, because two words found in
place show that the decisions are not turned. A detector slip that the
decisions never showed, or a pair of slips that cancel, therefore hides no
later jump for more than two frames in frame lock. The owed note lasts 31
short windows (1,984 symbols), after which a turn that the detector never
follows, such as a carrier phase step, leaves nothing behind. A second jump
in the same direction within that time that only the detector sees is
counted by the next turn instead, because an owned slip leaves seen clear.

Double-precision form
~~~~~~~~~~~~~~~~~~~~~

The double-precision model applies the gear shift, the coherent measure, the
lock detector and the slip detector as written, with F / 2^16 in place of
F[47:16], tan(pi/2M) in place of K/256 in the hit test and tan(pi/8) in place
of 53/128 in the octant test. The sums, counts, windows and thresholds are
integers in both forms. The frequency estimator is computed with exact angles
and unit phasors, with no floor in f >>> s and no wrap of the sums. The droop
correction uses the same G and H, with no rounding, floor or saturation.

Feedback to mcd_eq
------------------

mcd_eq needs the tracking error in the frame of its own output, the decided
point turned back by the carrier phase minus the equalizer output x. The
turned-back point needs no multiplier, because the decided point has one of
two magnitudes on fixed angles. With c and s the table values of the symbol,
the unit forms

   tc = 4 c, ts = 4 s, tp = (5793 (c + s)) >>> 11, tm = (5793 (s - c)) >>> 11

and selects the turned-back point with the decision and the signs of y:

.. list-table::
   :header-rows: 1

   * - Decision
     - Q_i
     - Q_q
   * - I axis
     - sgn(y_i) tc
     - -sgn(y_i) ts
   * - Q axis
     - sgn(y_q) ts
     - sgn(y_q) tc
   * - diagonal, y_i >= 0, y_q >= 0
     - tp
     - -tm
   * - diagonal, y_i >= 0, y_q < 0
     - -tm
     - -tp
   * - diagonal, y_i < 0, y_q >= 0
     - tm
     - tp
   * - diagonal, y_i < 0, y_q < 0
     - -tp
     - tm

The error is f = (sat18(Q_i - x_i), sat18(Q_q - x_q)), which is P (c - js) /
2^11 - x. car_fb_err_i and car_fb_err_q carry f, car_fb_sym the symbol index,
car_fb_rcnt the restart count of the symbol, and car_fb_track the flag
track'. A rotation by the correlator turns the decision and the phase
together, so the error stays in the equalizer frame. mcd_eq applies the error
of symbol k at the on-time item of symbol k + MCD_FB_DELAY (4).

Schedule
--------

Cycle 0 is the cycle in which the item is on the eq ports. Every stage ends in
a register, and the contexts are read in the cycle the address is presented
and return data in the next.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Symbol pipeline (on-time items)
     - Estimator pipeline (every item)
   * - 0
     - read loop and set contexts, droop table, latch the active set on tok,
       merge pending flags, restart count
     - scaling of eq_mf to 12 bits
   * - 1
     - flush zeroing, sine table reads, phase + F[47:16], set selection,
       write of the set context on tok
     - CORDIC fold
   * - 2
     - quadrant signs, s - c, c + s
     - CORDIC iterations 0 and 1
   * - 3
     - three products
     - iterations 2 and 3
   * - 4
     - post-adds, shift, saturation to y
     - iterations 4 and 5
   * - 5
     - abs(y), sign terms, v, read status context
     - iterations 6 and 7
   * - 6
     - decision, phase error e, radial part r, count, window events,
       read angle RAM, copy and step, droop product copy H, outcome of a find
       for every rotation of entry 0, feedback terms
     - iterations 8 and 9, read history context
   * - 7
     - hit test, agree and range flags, rising symbol of the carrier lock,
       outcome selected by the decision, loop update with J, write of phase,
       F and symbol index, Q selection, matches of the correlator history
       under every rotation in two groups
     - angle differences, write history context with the correlator history
   * - 8
     - hit terms, window sums, Q - x, settle difference, counts of entries 1
       to 31 for the next symbol
     - phasor tables, read sum context
   * - 9
     - track', carrier lock, lock, slip and restart decisions, largest count
       of entries 1 to 31 and its rotation, write of the status context
     - sum update and events, write sum context
   * - 10
     - car_vld, car_fb_vld, car_est_vld
     - scaling of the closed sum
   * - 11 to 16
     -
     - CORDIC of the closed sum
   * - 17
     -
     - droop gain of a lag-one angle, write of the angle into the angle RAM

The loop is closed from the derotator input in cycle 0 to the write of the
next phase in cycle 7, and the next on-time item of the channel, at the
earliest in cycle 8, reads it. That is 8 cycles with the sine lookup included.
The status context is read in cycle 5 and written in cycle 9. The correlator
history of a symbol is read with the history context of the estimator in
cycle 6, because the on-time item is in cycle 6 of both pipelines at once,
and written back with it in cycle 7.

The correlator splits its counts to keep the find out of the loop. Each
symbol forms, from the history it writes, the counts of entries 1 to 31 of
the channel's next symbol under every rotation (cycles 7 and 8), finds the
largest count and its rotation in cycle 9 and writes all three with the
status context. The next symbol reads them in cycle 5. In cycle 6, before its
own decision is known, it forms the outcome of the correlator for each of the
eight rotations under which entry 0 can match bit 0 of the word: whether the
window reaches T, r*, whether the find sets the frame lock, the turn and the
slip, together with the expected-window test d = P. Entry 0 adds one to
exactly one rotation, so c_r* is the largest count plus one when that
rotation holds it, and the tie rule decides when it comes within one. Cycle 7
forms the rotation of the decision against bit 0, selects its outcome, gates
it with the rising symbol and adds J to the phase. The frame lock, P, d, the
miss count and the previous find after the symbol are formed in cycle 7 and
written with the status context in cycle 9.

The carrier lock is decided in cycle 9, but its rising symbol, which reads
the frame state as clear, decides whether a find turns the phase written in
cycle 7, so the rising symbol is formed in cycle 7 as well. The coherent flag can only be set while the tracking flag is already
set, and C at a long close differs from C before the symbol by the symbol's
own term, so the hit test of cycle 7 selects between C >= 79 and C >= 81 on
the value read. The agree, hold and range flags are formed in cycle 7 against
both bounds, without an absolute value. J only changes the top m bits of the
phase, so the late select reaches a 3-bit sum at the end of the update. The counts are formed with the word, T and modulation of the
symbol that writes them. A token without flush leaves all three unchanged,
because a commit that changes any of them flushes, and a flush zeroes the
counts read. The
angle and sum contexts of the estimator close their read-modify-write within
2 cycles, because items of one channel can be 2 cycles apart. The count a and
run of an on-time item reach the estimator pipeline from cycle 6 of the symbol
pipeline. An angle is written in cycle 17 and read in cycle 6 of a symbol at
least 2 symbols later (at least 5 cycles after the write). Each channel has
two angle words, A, P2 and P8 in the first and P1, P4 and P16 in the second,
and no angle is written to a word between the write and the read of the one
it holds. An angle that is read by the symbol that closes the next angle of
its word is read in cycle 6, before that angle is written in cycle 17.

An on-time item with an effective flush can follow the channel's last on-time
item by as little as 2 cycles, because a flushing token that reaches mcd_tim
just after an on-time strobe becomes the new epoch's first on-time strobe.
This is harmless. The flushing item replaces every word it reads from the
loop and status contexts and the correlator history by zeros, and it reads no
angle word (its count is 0). Each of these contexts is written at a fixed
cycle after its read, so the writes of the earlier item land first and those
of the flushing item overwrite them. The estimator contexts are not affected, because they
close their read-modify-write within the 2 cycles between any two items. The
next on-time item of the channel follows the flushing item by at least 8
cycles. The spacing rule of 8 cycles therefore binds every on-time item except
one with an effective flush, and the checker exempts exactly those.

.. list-table::
   :header-rows: 1

   * - Output
     - Latency from the on-time item at the input
   * - car_vld
     - 10 cycles
   * - car_fb_vld
     - 10 cycles
   * - car_est_vld
     - 10 cycles

The group delay is zero symbols. An absorbed item produces no output.

Cycles 1 to 5 of the symbol pipeline are mcd_car_front. The hit test, the
agree and range flags and the rising symbol of cycle 7, and cycles 8 and 9
with the output registers, are mcd_car_lock. The coarse word W of an estimate
is formed by mcd_car_word. The derotator of cycles 3 and 4 is mcd_car_rot,
whose three products are mcd_mul_booth instances, the decision and phase
detector of cycles 5 and 6 is mcd_car_pd, the estimator pipeline is
mcd_car_est with two instances of mcd_car_cordic and six of mcd_car_phasor,
and the correlator is mcd_car_sync. The quadrant rule of both sine tables is
mcd_car_quad.

Contexts
--------

.. list-table::
   :header-rows: 1

   * - RAM
     - Bits
     - Fields
     - Read, write
   * - loop
     - 88
     - phase, F, symbol index
     - cycle 0, cycle 7
   * - set
     - 41
     - modulation, sync word, its enable and T of the active set
     - cycle 0 (every item), cycle 1 (item with tok)
   * - status
     - 270
     - track, a, run, carrier lock, agree, reject flag, miss count, word flag, fill count,
       coarse copy, estimate f, seen, aged, owed note, gain code n, F_ref, v, C, S, coh, I, low
       count, previous find (valid and rotation), Sc, Ss, o_p, u, P of the
       slip detector, run count, run sign, w, counts of entries 1 to 31 of
       the next symbol under rotations 0 to 7 (5 bits each), their largest
       count and its lowest rotation, frame lock, frame period P, d and the
       miss count of the flywheel
     - cycle 5, cycle 9
   * - history
     - 300
     - h, g1 to g16, correlator history (3 bits per entry)
     - cycle 6, cycle 7
   * - sum
     - 264
     - L, Q1, Q2, Q4, Q8, Q16
     - cycle 8, cycle 9
   * - angle
     - 12, two words per channel
     - A, P2, P8 in the first word, P1, P4, P16 in the second
     - cycle 6, cycle 17

The fields of each word are placed so that mcd_ram_1r1w maps the loop, set,
status, history and sum contexts to register files. A flush replaces the data
read from the loop and status contexts and the correlator history by zeros
(on the effective flush of an on-time item) and the data read from the
history and sum contexts by zeros (on an item that carries flush). The set
context is read in cycle 0 and used from cycle 1 on. An item with tok takes
the committed set that it latches in cycle 0 and writes in cycle 1, before
the next item of its channel reads, and a channel that has not seen a token
since rst_n reads zeros through a valid flag per channel. The valid flags,
the loop fields of the active set (CAR_ACQ, CAR_TRK and GEAR), its droop gain
and term, the active epoch, the pending flags and the restart counts are
registers per channel, reset by rst_n. The symbol pipeline carries the term of
its item to cycle 6 and the estimator pipeline the gain to cycle 17, so an
item uses the values of the set it entered with.

Size
----

make synth BUILD=small UNIT=mcd_car on feebe80 gives mcd_car 39,535 ASAP7
cells, of which 4,746 are flops, and 22 register files (fakeregfile_32x46),
with a setup slack of +457.5 ps at the slow corner before placement, on a
write of the status context. make pnr BUILD=small UNIT=mcd_car on the same
commit routes it clean with 44,367 cells, +142.0 ps of setup slack at the
slow corner and +14.3 ps of hold slack at the fast corner (README, section
Layout). The instances of that synthesis are these.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Flops
     - Register files
   * - mcd_car, own logic with the droop correction
     - 9,096
     - 1,165
     - 0
   * - u_front (mcd_car_front, mcd_car_rot, sine table)
     - 5,868
     - 1,154
     - 0
   * - u_detector (mcd_car_pd)
     - 2,074
     - 225
     - 0
   * - u_sync (mcd_car_sync)
     - 4,328
     - 310
     - 0
   * - u_lock (mcd_car_lock with mcd_car_slip)
     - 5,227
     - 833
     - 0
   * - u_estimator (mcd_car_est, two CORDICs, six phasors, history and sum
       contexts)
     - 12,927
     - 1,059
     - 13
   * - loop, set and status contexts
     - 15
     - 0
     - 9

Verification
------------

The unit testbench (``dv/unit/car``) drives interleaved channels at the
minimum spacing the holdoff allows (on-time items of one channel 8 cycles
apart, never one channel in consecutive cycles) and compares every output
item, every feedback word and every estimate with a C model written from this
section, cycle by cycle. The stimulus stands in for mcd_mf and mcd_eq: it
applies each estimate to its own coarse derotator by the tag rule of mcd_mf and
drives eq_mf and eq from the same 2-sps stream. The tracking checks compare
the derotated symbols with the sent points.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - car_bitexact
     - all channels, random modulation, gains, Es/N0 from 8 to 32 dB, offsets
       within 10% of Rs, sync word on or off, hitless tokens with random
       steps and restarts on on-time and absorbed items, flushing recommits,
       hb and SPS spread over the admitted range by channel and recommit
       (droop correction on for about a third)
     - bit-exact output, feedback and estimates at the stated latencies
   * - car_loop8
     - four channels at offsets of 2% to 8% of Rs, each on-time item exactly
       8 cycles after the last
     - bit-exact, no wrong decision and RMS phase error under 3.5 degrees over
       symbols 4000 to 4999
   * - car_track_bpsk, car_track_qpsk, car_track_8psk
     - 25 dB, offsets of 0.01% to 0.045% of Rs, a phase step of 0.6 pi/M at
       symbol 6000
     - no wrong decision, RMS phase error under 3.5 degrees (2.3 degrees of it
       is the noise) over symbols 5000 to 5999 and 8000 to 8999, tracking held
   * - car_gear
     - all modulations at 25 dB, then noise alone from symbol 5000
     - tracking before the noise, none from 1000 symbols after it
   * - car_hitless
     - QPSK and 8PSK at 20 dB and 3% of Rs, a hitless step of 1% of Rs at
       symbol 5000
     - bit-exact, no slip, lock over the last 500 symbols, RMS phase error
       under 5.3 degrees over symbols 4900 to 5399
   * - car_reset
     - as car_bitexact, with rst_n asserted in mid-traffic and an item in
       the first cycle after it
     - no output valid in reset, bit-exact before and after
   * - car_pullin_bpsk, car_pullin_qpsk
     - offsets of +10% and -10% of Rs (less up to 0.1%) at 10 dB
     - lock over the last 500 of 5000 symbols, at most 5 symbol errors and an
       RMS phase error under 20 degrees there
   * - car_pullin_8psk
     - offsets of +10% and -10% of Rs (within 0.1%) and +5% at 20 dB
     - lock over the last 500 of 7000 symbols, no wrong decision there
   * - car_lock_qpsk_6db
     - QPSK at 6 dB, offsets of +10% and -10% of Rs, LOOP at its reset value,
       the sync word off on half of the channels and on (T = 30, a word every
       256 symbols) on the other half
     - car_carlock on every channel within 4000 symbols (the lock-time target
       of the requirements, measured at the unit), car_lock within 4000
       symbols with the word off and 8864 with it on
   * - car_coh_offset
     - QPSK at 25 dB and plus or minus 5% of Rs, from symbol 2790 every 32
       points turned by 11.54 degrees (20 of them), 30 degrees (2) and
       -30 degrees (10), which the loop holds in place, so every tracking
       window reads C = 64 and S = 96
     - bit-exact, car_carlock on every channel at the first tracking window
       (by symbol 3072)
   * - car_recheck
     - QPSK at 20 dB, plus or minus 5% of Rs, a carrier step of plus or
       minus 1.5% or 2.5% of Rs at count E + 20, past the hold-in range of
       code 4
     - bit-exact, car_carlock on every channel by symbol 4000 (a restart on
       low windows would lock later)
   * - car_8psk_false_lock
     - 8PSK at 20 dB with offsets of plus and minus 12.5%, 15% and 20% of Rs,
       sync word off and on
     - car_lock never set in 9000 symbols
   * - car_hold
     - 8PSK at 25 dB and +5% or -5% of Rs, a carrier step of exactly -Rs/8 or
       +Rs/8 at symbol 6000, which keeps the constellation coherent on the
       next candidate, over 24000 symbols
     - bit-exact, car_carlock cleared at least once after it was set, lock
       over the last 500 symbols, no wrong decision up to a rotation over
       symbols 23000 to 23999
   * - car_reject
     - QPSK at 20 dB and plus or minus 15% and 20% of Rs, 8PSK at 20 dB and
       plus or minus 13.5% and 15% of Rs, every estimate past the range
     - bit-exact, car_carlock never set in 9000 symbols, at least two
       estimates per channel that return the coarse word to zero, every
       estimate with car_est_acq among them, and after each the next
       estimate exactly E + 18 symbols later
   * - car_8psk_low_snr
     - 8PSK at 5 dB with offsets of plus and minus 7% to 7.75% of Rs, signal
       and noise scaled to the AGC power of mcd_eq
     - car_lock never set in 16000 symbols
   * - car_slip
     - QPSK and 8PSK at 25 dB, from symbol 9000 a carrier frequency step of
       0.4/M % of Rs for 600 symbols (past the hold-in range of code 8), then
       back
     - at least one slip per channel in 11000 symbols, bit-exact
   * - car_slip_sync
     - as car_slip with the sync word every 300 symbols, over 13000 symbols
     - bit-exact, at least one slip per channel, no wrong decision, the sent
       points themselves and RMS phase error under 5 degrees over symbols
       12000 to 12999
   * - car_flush_short
     - as car_bitexact, with flushing recommits on on-time items 2 cycles
       after the channel's last on-time item, at random counts
     - bit-exact, at least 8 such items in the run
   * - car_sync
     - every modulation at 20 dB, the sync word every 300 symbols, the
       carrier turned by every rotation and by 1 to M - 1 sectors at symbol
       6000
     - exactly one slip per channel, no wrong decision and the sent points
       themselves (no rotation) over symbols 7000 to 7999
   * - car_tags
     - QPSK at 20 dB and 5% of Rs, one hitless token per channel at count
       E + 8, E + 9, E + 10 to E + 13 or E + 17, and on the last channel an
       overflow restart (flush without tok) at E + 14
     - bit-exact, one estimate per acquisition whatever hitless tokens pass,
       two for the restart, each estimate added or dropped by the restart
       count rule of mcd_mf in the stimulus
   * - car_sync_t
     - QPSK at 7 dB and 5% of Rs, a word every 256 symbols, T = 26
     - bit-exact, lock over the last 500 of 12000 symbols, at least 8 words
       per channel after car_lock received with 1 to 6 wrong decisions, and
       decisions equal to the sent points in at least 95% of the symbols
       after car_lock
   * - car_sync_false
     - BPSK and QPSK at 20 dB, a word every 256 symbols, T = 32, and after
       car_lock one frame whose data carry the word under rotation M/2,
       ending 128 symbols before the next word
     - bit-exact, no slip, no wrong decision and the sent points themselves
       over symbols 4800 to 7999
   * - car_sync_sector
     - every modulation at 20 dB, a word every 256 symbols, T = 30, the
       carrier phase stepped by 1 to M - 1 sectors at symbol 6000
     - bit-exact, LOCK held, exactly one slip per channel, on the last
       symbol of the first word after the step (6191), the sent points
       themselves over symbols 7000 to 7999
   * - car_sync_seen
     - QPSK and 8PSK at 25 dB, a word every 300 symbols, T = 30, the
       frequency step of car_slip, over 13000 symbols
     - bit-exact, at least one slip per channel, on every channel at least
       one word that turns the decisions back after a slip of the detector
       without car_slip on its last symbol, the sent points themselves over
       symbols 12000 to 12999
   * - car_slip_once
     - as car_sync_seen, and the carrier phase stepped by one sector at symbol
       11500
     - bit-exact, on every channel as many slips during the ramp as the
       carrier phase made sector jumps (counted by the testbench from the
       output symbols against the sent points, with the turns of the
       correlator taken out), and one slip for the step
   * - car_sync_rise
     - BPSK and QPSK at 20 dB, a word every 256 symbols ending on the long
       closes, T = 30, the carrier phase stepped by 1 to M - 1 sectors at
       symbol 2900, after the last find before the carrier lock
     - bit-exact, car_carlock within 4000 symbols, car_lock first at symbol
       3584 (the find on the rising symbol at 3071 is a previous find, the
       word at 3327 sets a tentative frame lock, and its hit at 3583 turns)
       and held, no slip, the sent points themselves over symbols 3600 to
       5999
   * - car_sync_period
     - BPSK and QPSK at 25 dB, the words of car_sync_rise, a copy of the word
       ending at 3171, the carrier phase stepped by 1 to M - 1 sectors at
       symbol 3700
     - bit-exact, no car_lock from the tentative frame lock of period 100
       (finds at 3071 and 3171), which ends at 3571 without a turn, and
       none from the words at 3583 and 3839 (previous finds), car_lock first
       at 4352 after the frame lock set at 4095 hits at 4351 and turns,
       held, no slip, the sent points themselves over symbols 4400 to 5999
   * - car_sync_search
     - BPSK and QPSK at 25 dB, the words of car_sync_rise, a copy of the word
       under rotation M/2 ending at 3171
     - bit-exact, no slip, car_lock first at 3840 (3171 and 3327 only
       replace the previous find, 3583 sets the frame lock and 3839 hits)
       and held, the sent points themselves over symbols 3900 to 5999
   * - car_sync_misses
     - BPSK and QPSK at 25 dB, the words of car_sync_rise, no word in the
       frames ending at 4095 to 4607 and at 5375 to 6143, a hitless token at
       4800, the carrier phase stepped by one sector at 4700 and at 6250
     - bit-exact, car_lock held, exactly two slips, at 4863 (the flywheel
       survives three missed words and the token) and at 6655 (four missed
       words end the frame lock, and the second word after the step, exactly
       P after the first, sets it again and turns), the sent points themselves over symbols 6700 to 7999
   * - car_sync_t32
     - every modulation at 25 dB, the reset word at T = 32 every 256
       symbols, the 31 data symbols before each word equal to its first 31
       symbols, turned by one sector for QPSK and 8PSK, so 31 entries match
       under that rotation one symbol into the word
     - bit-exact, no slip, no wrong decision and the sent points themselves
       over symbols 4800 to 7999 (the same run at T = 31 turns the QPSK and
       8PSK channels)

The checker (``mcd_car_chk``) asserts in every test the epoch rule, the
channel spacing of on-time items without an effective flush, that such an
item reads the loop and status contexts only after the last write of
its channel, the loop write in cycle 7 to the channel read in cycle 0, the
status write in cycle 9 to the channel read in cycle 5 (which keeps the writes
of a flushing item after those of the item it follows), the phase and F of 0
written while run is 0, the
read-modify-write closure of the history and sum contexts within 2 cycles,
the output, feedback and estimate latencies, the window sum ranges and known
outputs. For the correlator it asserts that the counts written for the next
symbol add up to 31, that the largest count written with them is their
largest and its rotation the lowest that holds it, that a turn comes only with
a find under a nonzero rotation that falls on the expected window or sets the
frame lock exactly the trusted P after the previous find with the word flag
set, that no window off the expected one is found in frame lock, that the
frame lock is never set in frame lock or on the rising symbol, that a counted
slip of the correlator comes with a turn under LOCK and seen clear, that with
the word on car_lock rises only on the symbol after a hit and is clear on the
rising symbol of car_carlock, and that car_lock is never set without
car_carlock. It also asserts that a frame lock has P of at least 32, that the
expected window is full, that two finds lie at least 32 symbols apart, that
the seen flag, its aged bit and the owed note are written by the rules of
`Slip detector`_ and car_slip is the OR of the counted detector slip and the
correlator slip, that a restarting symbol writes every field that
`Restarts`_ clears as cleared (the gain code as CAR_ACQ), that the carrier
lock is cleared only on a restart, and that a symbol writing the reject flag
writes run and the carrier lock clear. For the rising symbol it asserts
that the coherent flag is never set without the tracking flag, and that a
rising symbol formed in cycle 7 comes with run set and the carrier lock clear
before it and writes the coherent, tracking, agree and carrier lock flags in
cycle 9.

On every channel with the word on, the testbench also checks that car_lock is
never set on the rising symbol of car_carlock and that at least half of the
64 symbols from the first car_lock on carry the sent points themselves.
