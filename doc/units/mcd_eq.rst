mcd_eq
======

mcd_eq levels each channel with an automatic gain control (AGC) and removes
intersymbol interference with an 11-tap fractionally spaced equalizer (FSE).
Both run on the 2-sps matched-filter stream from mcd_mf. The taps adapt by the
constant modulus algorithm (CMA) while the channel acquires, and by
decision-directed delayed LMS once mcd_car reports that it tracks. mcd_car
computes the decision error and returns it on the ``car_fb_*`` port, tagged with
the symbol index and the restart count, and mcd_eq applies it at a fixed symbol
offset. Every item is forwarded, so the unit has one output item per
input item and a fixed latency. Only the on-time items carry an equalized
symbol, because mcd_car uses no other.

.. code-block:: text

   mf_i, mf_q -> AGC gain -> x --+-> v --> delay line (18) --> 11-tap FSE --> eq_i, eq_q
                   ^             |              |                 ^   |
                   |             +-> eq_mf      +-> regressor --> tap update
                   +-- detector on on-time x                      ^   |
                                                                  |   +-> CMA error -> slots
   car_fb_* (decision error, mode, symbol, restart) -> slots+

All arithmetic below is on two's complement integers. floor() rounds towards
minus infinity, so floor(a / 2^s) is an arithmetic right shift.
sat_w(a) clamps a to the range of a w-bit signed number. Complex values are
handled part by part unless a complex product is written.

Ports
-----

The unit has the parameter NUM_CHANNELS. ``ctl_eq`` and ``ctl_agc`` carry the
committed EQ and AGC registers of every channel, channel n at bits
[32 n +: 32].

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - clk, rst_n
     - in
     - 1, 1
     - clock and synchronized reset, active low
   * - mf_vld, mf_hdr, mf_i, mf_q
     - in
     - 1, 13, 18, 18
     - 2-sps item from mcd_mf
   * - ctl_eq
     - in
     - 32 x NUM_CHANNELS
     - committed EQ registers
   * - ctl_agc
     - in
     - 32 x NUM_CHANNELS
     - committed AGC registers
   * - ctl_hb, ctl_sps, ctl_mod
     - in
     - 3, 20, 2 per channel
     - committed DECIM.HB, DECIM.SPS and MODE.MOD, read on items with tok
   * - car_fb_vld
     - in
     - 1
     - feedback of one symbol is present
   * - car_fb_ch
     - in
     - 5
     - channel of the feedback
   * - car_fb_sym
     - in
     - 8
     - symbol index of the feedback, modulo 256
   * - car_fb_err_i, car_fb_err_q
     - in
     - 18, 18
     - decision error of the symbol
   * - car_fb_track
     - in
     - 1
     - the symbol was made in tracking mode
   * - car_fb_rcnt
     - in
     - 2
     - restart count of the symbol in mcd_car
   * - eq_vld, eq_hdr
     - out
     - 1, 13
     - output item, header unchanged
   * - eq_i, eq_q
     - out
     - 18, 18
     - equalized symbol on on-time items, zero on other items
   * - eq_mf_i, eq_mf_q
     - out
     - 18, 18
     - matched-filter sample of the item after the AGC

Items and symbols
-----------------

The items of one channel are numbered n in arrival order. mcd_tim delivers
exactly two items per symbol, the on-time item (header ``ontime`` set) followed
by the item half a symbol later. The on-time items are numbered k from 0 at the
last flush, so the flushing item, which mcd_tim always makes an on-time item, is
symbol 0. The symbol index k is kept modulo 256 in the context and is the tag of
the feedback.

AGC
---

The AGC output x_n is the input sample scaled by a per-channel gain that is held
in the log domain. The gain word G is 19 bits, unsigned, with an exponent
E = G[18:15]. The multiply uses only the upper 8 bits of the mantissa,
M = 2^8 + G[14:7]:

   x_n = sat_16(floor((mf_n x M x 2^E + 2^11) / 2^12))

The gain is (M / 2^8) x 2^(E - 4), which covers 2^-4 to just below 2^12 in
relative steps of at most 2^-8 (0.034 dB). The loop itself keeps all 15
fraction bits of G, so small errors still accumulate. The mantissa is a linear
approximation of the exponential, which changes the loop gain by less than 1.5
times within an octave.
After a flush G = 0x20000, which is a gain of exactly one.

The detector works on the AGC output of on-time items only:

   d_k = max(abs(x_i), abs(x_q)) + floor(min(abs(x_i), abs(x_q)) / 2)

and the loop error is a_k = TARGET - d_k, an 18-bit signed number. The gain
changes once per symbol, at the on-time item, by the error of the previous
symbol:

   G_k = min(max(G_(k-1) + floor(a_(k-1) / 2^RATE), 0), 2^19 - 1)   for k >= 1

G_0 is the gain word present when symbol 0 arrives, which after a flush is
0x20000. Both items of symbol k are scaled with G_k, so an item that follows an
on-time item uses the gain that was just computed. The one-symbol delay is what
lets the detector and the update sit in separate pipeline stages.

.. list-table::
   :header-rows: 1

   * - AGC field
     - Bits
     - Reset
     - Meaning
   * - TARGET
     - [15:0]
     - 0x2000
     - mean detector output that the loop settles to, in LSBs of x
   * - RATE
     - [19:16]
     - 6
     - the loop error is divided by 2^RATE before it is added to G

For a PSK signal at the right timing the detector mean is about 1.087 times the
symbol amplitude when the carrier phase is uniformly distributed. The reset
TARGET of 8192 therefore puts the symbols at about 7,500 LSBs in the 16-bit x,
which leaves 12 dB of headroom for the peaks of a roll-off of 0.05 and for
multipath, and makes the equalizer gain close to one at the modulus used by the
adaptation (2^13). Near the settling point the loop has a gain per symbol of
about TARGET x ln 2 x 2^(-15 - RATE), which is a time constant of about 370
symbols at the reset values and 92 symbols at RATE = 4. Far from it the gain
rises by at most TARGET / 2^RATE LSBs of G per symbol (3.9 octaves per 1,000
symbols at the reset values), while a signal that is too strong is attenuated
much faster.

Equalizer
---------

The equalizer is a transversal filter with 11 complex taps spaced half a symbol
apart. It works on the AGC output rounded to 9 bits,

   v_n = sat_9(floor((x_n + 2^6) / 2^7))

which keeps the quantization noise about 43 dB below the symbol power at the
reset TARGET. The window at item n is u_n[m] = v_(n-m) for m = 0 to 10, where a
sample before the last flush counts as zero. The taps W[m] are 20-bit signed
values with 18 fractional bits, and the filter uses their upper 10 bits,
w[m] = floor(W[m] / 2^10), with 8 fractional bits. The filter is evaluated at
on-time items only:

   Y_n = sum over m of w[m] u_n[m]    (complex product, exact)

   y_n = sat_18(floor((Y_n + 1) / 2))

so y is in LSBs of x. The two widths are set from the MER budget. The rounding
of v adds noise about 43 dB below the symbol power and the rounding of the taps
about 45 dB, which together cost less than 0.05 dB of MER at Es/N0 20 dB and
about 1.5 dB at 40 dB. A flush sets W[4] = 2^18 (one) and every other tap to
zero, so that the first output is x_(n-4) within the rounding of v. Tap 4 is the
reference tap. It leaves four taps for precursors and six for postcursors.

A seeded channel starts from other taps. It is an 8PSK channel, at any
roll-off, whose SPS field marks a droop channel (hb = 0 and bits 19 to 17 of
the field equal to 1, mcd_mf specification, section Acquisition design). Its flush
sets W[m] = S[b][m] for the real part and zero for the imaginary part, where b
is bits 16 to 13 of the SPS field. S approximates the inverse of the five-stage
CIC response at R = 5 and of the mean response of the cubic interpolator of
mcd_tim at the centre of the bin, q = 2 + (2b + 1)/16 samples per symbol. It is
the weighted least-squares fit that ``scripts/gen_eq_seed.py`` describes and
writes into ``rtl/include/mcd_eq_seed.vh``. At roll-off 0.05 and 2.1 samples
per symbol the CIC droops by 4.4 dB at the band edge, and LMS at the reset
step takes more than 20,000 symbols to learn that edge, because the signal
holds little power there. By calculation with the 10-bit taps of the filter,
the seed leaves the intersymbol interference of the droop at least 35 dB below
the symbol power at roll-off 0.05 and 33 dB below at 0.19, in every bin, at
R = 3 to 64 and any SPS within the bin. The single reference tap leaves it 16
to 29 dB below. The fit is weighted for roll-off 0.05, and the band beyond
0.525 Rs that a wider roll-off adds is left to the adaptation, as is the odd
part that a carrier offset adds (24 dB below the symbol power at 5% of Rs in
bin 0).

The AGC levels x, which still carries the droop, so the seed raises the symbol
level at the equalizer output by a factor of 1.04 (bin 15) to 1.16 (bin 0), by
calculation. At the reset TARGET the symbols of a seeded channel start at 0.96
to 1.07 times the modulus 2^13, where those of an undistorted channel with the
reference tap start at 0.92, so TARGET needs no change.

The on-time item n of symbol k is filtered with the taps W_k, which are the taps
after every update made at an earlier item. Its own update, made at the same
item, first affects symbol k + 1.

Adaptation
----------

At the on-time item of every symbol k >= 4, the taps are updated with the error
and mode of symbol k - 4 (MCD_FB_DELAY = 4) and with the window that produced
symbol k - 4, which is u_(n-8) when n is the on-time item of symbol k. Here k
is the count of symbols since the last flush, not its value modulo 256. The error
e enters the update only through its quantized value Q(e), so the gradient is
made of shifts and adds:

   G_m = Q(e) x conj(u_(n-8)[m])    (complex product, exact)

   W_(k+1)[m] = sat_20(W_k[m] + floor((G_m + 2^(s-1)) / 2^s))

Q works on each part of e separately. With a = abs(e_part), the level L is the
number of thresholds in the list 48, 96, 192, 384, 768, 1536, 3072 that are at
most a. Q(e_part) is 0 when L = 0, and sgn(e_part) x 2^(L + 5) otherwise, so
every nonzero part is a power of two from 2^6 to 2^12. The thresholds lie at
0.75 of each power, which makes Q a rounding to the nearest power of two in the
log domain, with a dead zone below 48 and a clamp from 3072 up.

The mode of symbol k - 4 is ``car_fb_track`` of that symbol. In acquisition mode
(track = 0) e is the CMA error of symbol k - 4 and s = CMA + 1. In tracking mode
e = ``car_fb_err`` of symbol k - 4 (18 bits, quantized directly) and
s = LMS + 1. No update is made while FREEZE is set, none before symbol
H = 2^min(RATE + 2, 10) after a flush, and none when the feedback word is
dropped or holds the wrong symbol (see `Feedback`_). The hold H is about 0.7 of
the AGC time constant at the reset TARGET. It keeps the CMA from shaping the
taps while the AGC output is still far from its target, which can otherwise
leave the taps in a poor local minimum when a strong signal clips at the start.

The CMA error of symbol k is computed from y of its on-time item, of which it
needs only the upper 12 bits, t = floor(y / 2^6). Its modulus is 2^13 in y,
which is also the amplitude of the constellation points that mcd_car decides
on. The modulus term c_k has 11 fractional bits:

   c_k = sat_13(2^11 - floor((t_i^2 + t_q^2) / 2^3))

   e_k = sat_16(floor((t x c_k + 2^4) / 2^5))

The CMA error only steers acquisition and is quantized to a power of two, so
these widths leave it a resolution of about 1.5% of the modulus. c_k saturates
only where abs(y) exceeds 1.7 times the modulus, and there e_k is clamped by Q
in any case.

mcd_car computes the tracking error as the decision error in the frame of y, in
LSBs of y: e = D e^(j phi_k) - y_k, where phi_k is the carrier phase used to
derotate symbol k and D the decided point at amplitude 2^13. With that sign the
update adds mu e conj(u), and a code c in the CMA or LMS field corresponds to a
normalized step size mu of 2^-c at the modulus (v is x / 2^7 and the taps have
18 fractional bits, hence s = c + 1).

.. list-table::
   :header-rows: 1

   * - EQ field
     - Bits
     - Reset
     - Meaning
   * - CMA
     - [3:0]
     - 10
     - step exponent in acquisition mode, s = CMA + 1
   * - LMS
     - [7:4]
     - 10
     - step exponent in tracking mode, s = LMS + 1
   * - FREEZE
     - [8]
     - 0
     - hold the taps

Step codes below 4 can make the delayed loop of 11 taps unstable and are not
meant for operation. The reset codes adapt with time constants of about
1,000 symbols. Larger codes adapt more slowly with less tap noise. Above 12 the
tap steps of a converged equalizer come close to one LSB of W, and the rounding
of the steps limits the accuracy of the adaptation.

Feedback
--------

mcd_car returns, for every on-time item it receives, one feedback word with the
symbol index k modulo 256, the error, the mode, and the restart count of that
symbol in mcd_car. mcd_eq keeps the last four words of every channel in
slots indexed by k modulo 4, and its own CMA errors likewise, and reads slot k
modulo 4 at the on-time item of every symbol k >= 4 for the update, which then
holds the word of symbol k - 4. The feedback of symbol k must arrive with
``car_fb_vld`` at most 20 cycles after the cycle in which the on-time item of
symbol k leaves mcd_eq with ``eq_vld``. Because the on-time items of a channel
are at least 8 cycles apart, that is early enough for the on-time item of
symbol k + 4.

mcd_eq keeps a restart count R of 2 bits per channel. It is 0 after reset and
advances by one, modulo 4, on every item with flush as the item enters the
unit, before the item is processed. At the on-time item of symbol k >= 4 of a
channel, the word in slot k modulo 4 is judged against the count R after that
item has entered:

1. When the word's restart count differs, the word is dropped. A flushing
   commit or a restart passed mcd_eq after the word's symbol, so the word
   belongs to a channel state that no longer exists. The update is skipped and
   the checker counts the drop.
2. Otherwise, when the word's symbol index is not k - 4 modulo 256, because the
   word was late, lost or out of order, the update is skipped and the checker
   reports a fault.
3. Otherwise the word is applied, subject to FREEZE and the hold.

A hitless commit advances the epoch but not R, and the taps keep their state, so
the words sent before the token reached mcd_car are applied as usual. A flush
does not clear the slots. Neither slot bank is read at the flushing item or at
symbols 1 to 3 after it, because no word is judged there, and the feedback and
CMA error of the last symbols before the flush can still be written to their
slots in those cycles. By symbol 4 the slots hold the words of the new symbols
0 to 3. The AGC and the output are never affected by a drop or a fault.

Outputs
-------

Every input item leaves mcd_eq MCD_EQ_LATENCY = 13 cycles after it arrives, with
its header unchanged. On the on-time item of symbol k, ``eq_i`` and ``eq_q``
carry y of that item, the equalized symbol. On the other items they are zero.
``eq_mf_i`` and ``eq_mf_q`` carry x of every item, which is the matched-filter
sample after the AGC and before the equalizer, sign-extended to 18 bits.

The group delay from x to y is 4 items (two symbols) with the reference tap.
The on-time item of symbol k therefore carries the symbol that arrived at the
on-time item of symbol k - 2, and the first two symbols after a flush are
formed from the cleared delay line. ``eq_mf`` is not delayed.
The adaptation can move the effective delay by a fraction of a symbol, but the
item that carries a symbol does not change.

Commits and flush
-----------------

Every channel has its own active TARGET, RATE, CMA, LMS and FREEZE and its
own seed class (the seed flag and the bin b). They are loaded from ``ctl_agc``,
``ctl_eq``, ``ctl_hb``, ``ctl_sps`` and ``ctl_mod`` when an item with tok
enters the unit and are used for that item and every later item of the
channel. An item with flush clears the channel's context before it is
processed: G returns to 0x20000, the symbol count to 0, the delay line to zero
and the taps to the start taps of the active seed class, and advances the
restart count. A restart without tok therefore keeps the seed class. The
feedback and CMA slots are not cleared, as described above. A hitless token
loads the active fields and keeps every state.

``ctl_hb``, ``ctl_sps`` and ``ctl_mod`` are read in the cycle in which the
item with tok enters.

Pipeline
--------

A symbol has exactly two items, so the filter and the tap update each do half
of their work at each item and need only six complex lanes. At the item that
precedes an on-time item, the lanes form the partial sum of taps 6 to 10 over
that item's window positions 5 to 9, which are the samples that the next on-time
item sees at positions 6 to 10, and keep it per channel. At the on-time item the
lanes form taps 0 to 5 and add the kept sum. The half item updates none of taps
6 to 10, so the result equals the filter written above. In the same way the
on-time item of symbol k updates taps 5 to 10, and the item after it updates
taps 0 to 4 with the same error and shift and the same samples, which it finds
one position further down the delay line. No output observes the taps between
the two halves, so the update equals the one written above. This relies on
the items of a channel alternating between on-time and other items, which
mcd_tim guarantees and the checker asserts. A flush clears the kept sum and
the pending half update.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - item in, select the committed fields, advance the restart count, read
       gain context and AGC error
   * - 1
     - select the active fields, gain update, write gain context
   * - 2
     - gain multiply
   * - 3
     - gain shift and saturation, read error slots from symbol 4 on
   * - 4
     - rounding to v, detector magnitudes, judge the feedback word, quantize e
   * - 5
     - detector output, write AGC error
   * - 6
     - read channel context
   * - 7
     - forward a word written in the cycle of its read, start taps of a flush,
       filter operands, gradient shifts and sums
   * - 8
     - gradient rounding, tap update, write channel context, filter products
   * - 9
     - complex terms and two sums of three terms
   * - 10
     - sum of the two halves, read the kept sum
   * - 11
     - total, write the kept sum
   * - 12
     - rounding and saturation, output register
   * - 13 to 16
     - CMA error of on-time items
   * - 17
     - write CMA slot

The gain context (G, k, the count of symbols since the flush, saturating at
1,024, and the active fields with the seed class) has its own mcd_ram_1r1w bank
of depth NUM_CHANNELS, read at stage 0 and written back at stage 1. The seed
class follows the item to stage 7, where it selects the start taps from the
constant table with a 16-way select that only the flush path uses. An item with
tok takes the committed fields in place of the stored ones, so a channel must
see tok on its first item after reset, which the checker asserts. The delay
line, the taps and the pending half update (the quantized error, the shift and a
valid flag that an on-time item leaves for the item after it) share one
channel-context bank of 778 bits per channel, read at stage 6 and written at
stage 8. At 8 channels the bank holds 6,224 bits, more than the 4,096 bits above
which mcd_ram_1r1w maps an array to register-file macros in synthesis, so it
takes no flip-flops. The tap update needs the regressor from the same read, so
the word is written 2 cycles after it is read. When the next item of the channel
follows exactly 2 cycles later, its read would meet the write. That read is
suppressed and the word being written is registered and used at stage 7 in its
place. The kept-sum bank is written at stage 11 of an item that is not on time
and read at stage 10 of the next one, at least one cycle after the write because
items of a channel are at least 2 cycles apart. Each part of the complex product
of a 10-bit tap and a 9-bit sample stays below 2^18 in magnitude, so the kept
sum of five lanes fits in 22 bits per part, and the bank keeps only those. The
AGC error bank is written at stage 5 of an on-time item and read at the next
on-time item of the channel, at least 8 cycles later. The feedback and CMA slots
are banks of depth 4 x NUM_CHANNELS and hold the quantized errors. The restart
counts are registers, reset by rst_n. Complex products use three multipliers, so
a lane holds 18 multipliers in the filter (10 by 11 bits at most), 2 of 18 by 10
bits in the AGC and 4 of at most 12 by 13 bits for the CMA error, each an
instance of mcd_mul_booth. The tap update needs none, because each error part is
a power of two. Its two terms are aligned to the smaller of the two powers, so
each tap part takes one shift that applies that power and the step together, and
the rounding of the step is done by the tap adder as floor((2 W + 1 + z) / 2),
where z is the unrounded step at twice its weight, truncated to an integer.

A bank is read only for items that can use its word. With the holdoff rules and
the forwarding of the channel context, this keeps every read apart from a write
to the same word. A flushing item replaces the AGC error, the channel context
and the kept sum with reset values and reads none of them, and with tok it does
not read the gain context either. The AGC error would otherwise be read in the
cycle of a write, because a flushing item can enter exactly 5 cycles after the
last on-time item of its channel, when that item writes its AGC error.

Area
----

``make synth BUILD=small UNIT=mcd_eq`` gives 44,255 ASAP7 cells and 17
register-file macros, with a setup slack of 807 ps at the slow corner before
placement. About 11,900 of these cells are the five banks that mcd_ram_1r1w
builds from flip-flops (feedback slots, gain context, kept sums, CMA slots and
AGC errors), as counted with those banks kept as separate modules in the same
run. The seeded start taps came after that run. They add 5 bits to the gain
context word, a 5-bit pipeline from stage 4 to stage 7 and a 16-way select of
constants ahead of the flush select of the taps at stage 7. The layout of
5cec0bf, which has them, takes 44,610 cells at a core utilization of 33% and
is clean at both corners, with +400.8 ps of setup slack at the slow corner
(``make pnr BUILD=small UNIT=mcd_eq``, README, section Layout).

Assertions
----------

The checker mcd_eq_chk is bound to every mcd_eq. It asserts:

* the epoch of every item equals the channel's active epoch, or the item carries
  tok, and the first item of a channel after reset carries tok;
* no channel has items in consecutive cycles, and on-time items of one channel
  are at least 8 cycles apart;
* a flushing item is an on-time item, and otherwise the items of a channel
  alternate between on-time items and other items;
* every item leaves after 13 cycles with its header, and no output is unknown;
* every feedback word that is judged has a known symbol index and restart
  count, and one whose restart count matches holds the symbol index k - 4
  modulo 256;
* the channel of a feedback is below NUM_CHANNELS;
* no bank is read and written at the same word in one cycle.

It counts the words dropped by rule 1 of `Feedback`_ in ``fb_drops`` and the
symbol-index faults in ``fb_tag_errors``.

Verification
------------

The unit testbench (``dv/unit/eq``) drives interleaved channels that keep both
holdoff rules and plays mcd_car with a decision-directed phase tracker that
returns every feedback within the 20-cycle bound. Half of the randomly drawn channel classes of eq_bitexact, eq_flush_midrun,
eq_full_load and eq_reset_midrun are seeded. A C model written from this
section predicts every output item, and every test compares ``eq_i``, ``eq_q``,
``eq_mf_i`` and ``eq_mf_q`` of every item bit for bit, with the checker bound.
The model takes the start taps from the table that the generator writes for it
(``dv/model/mcd_eq_seed.h``), as the chain model does.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion
   * - eq_bitexact
     - six channels, random modulation, level, multipath, noise, steps and mode
       switch, a flushing and a hitless token, a restart, one channel repeating
       another's input under a different schedule
     - bit-exact, the repeated channel identical, the checker's drops equal to
       the model's
   * - eq_cma_converge
     - QPSK and 8PSK through three-tap T/2 multipath at 30 dB, CMA only
     - dispersion falls below 0.3 of its start value, MER above 18 dB
   * - eq_lms_track
     - as above with BPSK, tracking from symbol 1,500
     - MER above 25 dB, and on BPSK 10 dB above the CMA result
   * - eq_agc_levels
     - levels 26 dB apart, steps of +26 dB and -26 dB at symbol 1,500
     - detector mean within 3% of TARGET within 1,000 symbols of each start
   * - eq_flush_midrun
     - flushing token with new settings and a restart in mid-run
     - bit-exact, and equal to a second model started at the flush
   * - eq_fb_tag
     - one feedback with a wrong symbol index, one lost, two with a stale
       restart count, and a hitless commit at symbol 400
     - exactly two faults and the model's count of drops in the checker, the
       four updates skipped, and the four words of symbols 396 to 399 applied
       in the new epoch
   * - eq_corners
     - clipped, tiny and unstable settings
     - bit-exact, every saturation and gain limit reached
   * - eq_full_load
     - every channel of the build, an item in every cycle
     - bit-exact
   * - eq_reset_midrun
     - reset in mid-traffic, commits in the first cycle after it
     - no output during reset, bit-exact after it
   * - eq_mer_20db
     - 8PSK, QPSK and BPSK at Es/N0 20 dB through three-tap T/2 multipath, CMA
       then LMS from symbol 1,500, beside a double-precision equalizer of the
       same structure with unquantized errors and its own carrier stand-in
     - bit-exact, MER over symbols 3,000 to 6,000 at most 0.3 dB below the
       double-precision MER
   * - eq_flush_random
     - one QPSK channel at 11.25 cycles a symbol with 80 flushing commits,
       FREEZE 0 and 1, feedback 0 to 20 cycles after the output. Every other
       commit comes 14 to 21 cycles after a last symbol whose index is a
       multiple of 4, the rest 2 to 45 cycles after a random symbol
     - bit-exact, and at least one feedback or CMA error written to the slot
       of one of symbols 0 to 3 after a flush in the cycle in which that
       symbol is at stage 3
   * - eq_seed
     - six channels, 8PSK with hb = 0 in bins 0 and 15, 8PSK with hb = 2,
       QPSK, 8PSK with hb = 1 and 8PSK at 4 samples per symbol, most with
       FREEZE set, a restart on a seeded channel and flushing commits into
       the seeded class (hb = 2 to 0) and out of it (8PSK to QPSK)
     - bit-exact, and the model's count of flushes from the seed taps equal
       to the plan (2, 1, 1, 0, 0, 0)
