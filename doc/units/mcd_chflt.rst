mcd_chflt
=========

mcd_chflt is the channel filter of a lane. It takes the items of every channel
on the lane at the CIC output rate, decimates each channel by 2^hb in a cascade
of halfband stages (hb from 0 to 4) and ends in a non-decimating anti-alias
low-pass. A channel leaves the unit at 2 to 5 samples per symbol, the rate of
the mcd_tim input.

.. code-block:: text

   gain_* -> entry -> HB0 -> HB1 -> HB2 -> HB3 -> AA -> chflt_*
               ^       |      |      |      |      |
     ctl_hb, ctl_sps   one context RAM per stage (delay line)

The cascade has four physical halfband stages, HB0 to HB3, with HB3 the
sharpest. A channel with halfband count hb uses stages 4 - hb to 3, so its last
stage is always HB3. Every item passes all four stage slots, each with its own
fixed latency. In a slot that its channel does not use, the item is delayed and not
changed. Each stage and the anti-alias filter keep the delay line of every
channel in their own mcd_ram_1r1w, read by the item in its first cycle and
written back in its second. Because a channel never has items in two
consecutive cycles at any point of the lane, no read meets a write of the same
channel and no bypass is needed.

Ports
-----

The unit has the parameter NUM_CHANNELS.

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
   * - gain_vld, gain_hdr, gain_i, gain_q
     - in
     - 1, 13, 18, 18
     - input item from mcd_ddc_gain
   * - ctl_hb
     - in
     - 3 per channel
     - committed halfband count
   * - ctl_sps
     - in
     - 20 per channel
     - committed samples per symbol at the mcd_tim input, Q4.16
   * - chflt_vld, chflt_hdr, chflt_i, chflt_q
     - out
     - 1, 13, 18, 18
     - output item to mcd_tim

Samples are 18-bit two's complement fractions, full scale 1.0 at 2^17.

Active parameters
-----------------

When an item with tok enters the unit, the halfband count and the anti-alias
set of its channel are taken from ``ctl_hb`` and ``ctl_sps`` and become the
channel's active parameters. Every other item uses the active parameters of its
channel. Each item carries its parameters through the cascade, so the items of
the old epoch that are still inside the unit finish with the old set. A
halfband count above 4 is treated as 4. After reset the active parameters are
hb = 0 and anti-alias set 0.

The anti-alias set is the number of thresholds below that are less than or
equal to ``ctl_sps``.

.. list-table::
   :header-rows: 1

   * - Set
     - Samples per symbol
     - ctl_sps from
     - Pass band to (cycles per sample)
     - Stop band from (cycles per sample)
     - Measured ripple
     - Measured stop band
   * - 0
     - below 2.45
     - 0
     - n/a
     - none (pass-through)
     - 0
     - n/a
   * - 1
     - 2.45 to 3.08
     - 160563
     - 0.3163
     - 0.3977
     - 0.0070
     - -51.4 dB
   * - 2
     - 3.08 to 3.66
     - 201851
     - 0.2516
     - 0.3347
     - 0.0087
     - -52.0 dB
   * - 3
     - 3.66 to 4.14
     - 239862
     - 0.2117
     - 0.2959
     - 0.0092
     - -51.8 dB
   * - 4
     - 4.14 to 4.49
     - 271319
     - 0.1872
     - 0.2728
     - 0.0082
     - -52.2 dB
   * - 5
     - 4.49 to 4.81
     - 294257
     - 0.1726
     - 0.2547
     - 0.0093
     - -51.2 dB
   * - 6
     - 4.81 to 5.00
     - 315228
     - 0.1611
     - 0.2450
     - 0.0085
     - -51.9 dB

Set s passes up to 0.775 / sps_low(s) cycles per sample and stops from
1.225 / sps_high(s), where sps_low and sps_high are the bounds of its row. In
symbol-rate terms every set passes 0.775 Rs and stops from 1.225 Rs for every
sps of its row. The pass band is the widest signal, (1 + 0.35)/2 Rs at roll-off
0.35, moved by a carrier offset of 10% of Rs, because the carrier offset is
removed only after this unit, in mcd_mf. The stop band starts at 2 Rs - 0.775
Rs, because mcd_tim folds a frequency f above Rs at its output rate of 2 sps
onto 2 Rs - f. Below 2.45 sps the band above 1.225 Rs lies beyond half the
sample rate, so set 0 is a pure delay. The measured figures are those of the
quantized sets, computed by ``scripts/gen_chflt_tables.py`` and measured again
by the test chflt_aa_response.

Halfband stages
---------------

A halfband stage keeps a decimation phase and a delay line for each channel.
For the n-th item of a channel since its last flush (n = 0 at the flushing
item) the stage shifts the sample into the delay line, and it produces an
output when n is even and absorbs the item when n is odd. The output for item n
is

.. code-block:: text

   acc = sum over k of c[k] x[n - k] + P,   k = 0 to taps - 1
   y   = sat18((acc + 2^(F - 1)) >> F)

where x[n - k] is zero for samples before the flush, ``>>`` is an arithmetic
shift, F is the stage's number of fraction bits and sat18 saturates to -131072
to 131071. P is the small correction of the pruned rows (Pruned rows below),
and the sum is otherwise exact. The coefficients are integers in units of 2^-F.
They are symmetric, so c[taps - 1 - k] = c[k]. The centre tap is 2^(F - 1) and
every other tap at an even distance from the centre is zero.

Because of these zero taps an output uses only the samples of even index and
the one odd sample at the centre. The delay line therefore holds the last
(taps - 1)/2 even samples, shifted by outputs, and the last (taps + 1)/4 odd
samples, shifted by absorbed items, which are still to reach the centre. That is
5 of the 6 past samples in HB0 and HB1, 8 of 10 in HB2 and 20 of 26 in HB3.

.. list-table::
   :header-rows: 1

   * - Stage
     - Taps
     - F
     - c[0] to the centre tap
     - Pass band to (of input rate)
     - Measured stop band
   * - HB0
     - 7
     - 9
     - -16, 0, 144, 256
     - 0.02346
     - -81.1 dB
   * - HB1
     - 7
     - 9
     - -17, 0, 145, 256
     - 0.04692
     - -70.2 dB
   * - HB2
     - 11
     - 10
     - 9, 0, -58, 0, 305, 512
     - 0.09385
     - -63.3 dB
   * - HB3
     - 27
     - 14
     - 30, 0, -86, 0, 198, 0, -400, 0, 766, 0, -1559, 0, 5153, 8192
     - 0.18769
     - -61.2 dB

Every stage stops from 0.5 less its pass-band edge, and its pass-band ripple is
below 0.001. HB3 passes 0.775 Rs at the lowest admitted 64/31 samples per
symbol of its output (0.775 / (2 x 64/31) of its input rate) and stops what
would fold onto that band. Each earlier stage passes the band of the next stage
at half the rate, so the cascade passes 0.775 Rs for every halfband count. The
coefficients are Parks-McClellan designs on the half-length subfilter, rounded
half up, and then each outer coefficient is moved by up to 3 units where that
saves a canonical signed digit while the stop band stays at least 61 dB down
(``scripts/gen_chflt_tables.py``). Every coefficient product is built from the
signed powers of two of its canonical signed-digit form, so the stages contain
no multiplier. Each digit gives one row, the pair sum shifted to the digit's
weight. A row of a negative digit is the one's complement of the pair sum, and
the sign bit of every row is inverted so that no row needs sign extension. The
ones and offsets that this leaves out, together with the rounding constant
2^(F - 1), form one constant row. The rows are reduced in 3:2 carry-save levels
and end in one carry-propagate add.

Anti-alias filter
-----------------

The anti-alias filter has 33 taps and produces one output for every item.

.. code-block:: text

   acc = sum over k of a[s][k] x[n - k] + P,   k = 0 to 32
   y   = sat18((acc + 2^12) >> 13)

with x[n - k] zero before the flush, s the item's anti-alias set and P the
correction of the pruned rows. The coefficients are signed integers in units of
2^-13, symmetric (a[s][32 - k] = a[s][k]), and sum to exactly 8192 in every set,
so set 0 passes every sample unchanged. The table below gives a[s][16] (centre)
down to a[s][0].


.. list-table::
   :header-rows: 1

   * - Set
     - a[16], a[15], ..., a[0]
   * - 0
     - 8192, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
   * - 1
     - 5816, 2029, -1232, 341, 269, -436, 261, 13, -175, 164, -49, -51, 81,
       -40, 0, 33, -20
   * - 2
     - 4756, 2492, -630, -579, 504, 117, -340, 66, 183, -114, -67, 95, 3, -53,
       21, 29, -9
   * - 3
     - 4146, 2602, -31, -821, 28, 441, -24, -265, 19, 162, -13, -96, 8, 53, -5,
       -32, -3
   * - 4
     - 3726, 2556, 339, -747, -301, 339, 245, -151, -182, 53, 121, -5, -70,
       -11, 37, 19, -9
   * - 5
     - 3452, 2506, 585, -614, -480, 159, 340, 31, -199, -94, 87, 91, -19, -57,
       -13, 31, 16
   * - 6
     - 3316, 2481, 730, -501, -553, 20, 330, 144, -135, -153, 10, 95, 37, -39,
       -41, -3, 16

The sets are Parks-McClellan designs with a stop-band weight of 1.5 (set 1) or
2 (sets 2 to 6), scaled to unity DC gain and rounded half up, with the rounding
residue on the centre tap. The table is generated into
``rtl/include/mcd_chflt_aa_coef.vh`` by ``scripts/gen_chflt_tables.py``.

The filter folds the symmetric taps and recodes the coefficient of each pair
into radix-4 Booth digits, one row of the pair sum for every digit. The
coefficient of a pair is recoded in B bits, the width of its largest
coefficient over all sets, which gives (B + 1)/2 rows, rounded down, and 85
rows in all for each part.

.. list-table::
   :header-rows: 1

   * - Pair
     - a[0]
     - a[1] to a[3]
     - a[4] to a[6]
     - a[7], a[8]
     - a[9] to a[11]
     - a[12], a[13]
     - a[14]
     - a[15]
     - a[16]
   * - B
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 15

Row i of a pair has the digit d = b[2i - 1] + b[2i] - 2 b[2i + 1] at weight 4^i,
where b[j] is bit j of the coefficient in B-bit two's complement, b[-1] is 0 and
b[j] is the sign bit for j of B or more. Rows are built and inverted as in the
halfband stages, and the digit controls of every row are decoded from the
registered set. The sign offsets, the ones of the negative digits, the means of
the pruned bits and the rounding constant depend on the set alone, so they are
summed into one constant per set when the RTL is elaborated, and that constant
enters as one more row. All rows of a part are reduced in one carry-save tree,
with no carry-propagate add before the last one.


Widths and budget
-----------------

The demodulator may lose 0.3 dB of MER at Es/N0 = 20 dB to its implementation,
so all implementation noise and distortion together must stay 31.4 dB below the
signal. The unit takes the following share of it:

* A pass-band ripple of d leaves echoes of about d^2 / 2 of the signal power.
  Every anti-alias set keeps d at or below 0.01 over its pass band, which gives
  -46 dB, and the ripple of the halfband cascade stays below 0.003.
* A neighbouring carrier 10 dB above the wanted one, folded through an
  anti-alias stop band 50 dB down, lands 40 dB below the wanted carrier. The
  halfband stages stop at least 60 dB, so a neighbour up to 20 dB above the
  carrier lands at the same level.
* Every shift-and-add row keeps three guard bits below the output LSB (Pruned
  rows below), which adds about 0.11 LSB^2 in the anti-alias filter and less
  in each halfband stage.
* Every stage rounds its output to the 18-bit lane format, which adds noise of
  1/12 of an LSB squared per stage, far below the tuner's own output noise.

The tests check these limits. chflt_aa_response requires, for every anti-alias
set, a ripple of at most 0.01 over [0, 0.775 / sps_low] and a stop band at least
50 dB down over [1.225 / sps_high, 0.5]. chflt_hb_response requires, for every
halfband count, a cascade ripple of at most 0.003 over the pass band of HB3 and
at least 60 dB of rejection in every band that folds onto it.

The sums are held without loss in two's complement of the widths below. Each
width holds the largest sum of its stage (the sum of the coefficient magnitudes
times a full-scale input) together with the rounding constant and the pruning
correction, so the saturation of the output is decided on the full value. The
carry-save levels work modulo 2^Sum, which gives the same result because the
sum fits.

.. list-table::
   :header-rows: 1

   * - Stage
     - Pre-added pair
     - Coefficient
     - Sum
   * - HB0, HB1
     - 19
     - CSD, 2^-9
     - 28
   * - HB2
     - 19
     - CSD, 2^-10
     - 29
   * - HB3
     - 19
     - CSD, 2^-14
     - 33
   * - anti-alias
     - 19
     - 6 to 15 bits, 2^-13
     - 32

Pruned rows
~~~~~~~~~~~

Every row of a halfband stage or of the anti-alias filter keeps only its bits
of weight 2^T and above, with T = F - 3, so three guard bits stay below the
output LSB. T is 6 in HB0 and HB1, 7 in HB2, 11 in HB3 and 10 in the
anti-alias filter. Take a row of digit d at weight 2^p (p = 2i for Booth row
i), u the pair sum of its pair (the centre sample for the centre tap) and
m = abs(d) u. The row stands for r 2^p with r = m for a positive digit and
r = -m - 1 for a negative one, the missing one of the negative digit being
added exactly. A row with p below T and a nonzero digit drops
L = (r 2^p) mod 2^T, and the constant of its filter adds back the mean E of
what it drops.

.. list-table::
   :header-rows: 1

   * - Digit
     - E
   * - 1 or -1
     - (2^T - 2^p)/2, rounded down
   * - 2
     - 2^(T - 1) - 2^p
   * - -2
     - 2^(T - 1)

The correction is P = sum of (E - L) over these rows. The canonical signed
digits of a halfband coefficient are its non-adjacent form, taken from the
least significant digit up. For the anti-alias filter the rows and E depend on
the item's set.

When the low bits of the pair sums are evenly spread, the pruning adds noise of
at most 2^-6/12 LSB^2 per row, 0.11 LSB^2 for the 85 anti-alias rows, with a
mean of zero. A pair sum of exactly zero is the exception, because its
positive rows drop nothing while E is still added. An all-zero delay line
therefore leaves anti-alias set 1 as +1 LSB and set 3 as -1 LSB (P = 4173 and
-6161 in units of 2^-13), and every other set and every halfband stage as 0.

Flags and flushes
-----------------

An item with flush clears the delay lines of its channel in every stage that
it passes, before it is processed, and resets the decimation phase of those
stages, so the flushing item itself is an output of every halfband stage. A
flushing item is therefore never absorbed, and it leaves the unit with all its
flags.

When a halfband stage absorbs an item, its tok, flush and restart bits are kept
for the channel and ORed into the header of the next output of that channel at
that stage, which is the channel's next item there. In practice only a hitless
token (tok without flush) can be absorbed. The output of a halfband stage
carries the channel and epoch of the item that produced it. Items without tok
or flush pass with their flags.

Reset
-----

Reset clears the active parameters (hb = 0, set 0), the decimation phases and
the held flags of every channel. The context RAMs are not reset, because the
first item of every channel after reset is a flushing token.

Latency and group delay
-----------------------

The unit has a fixed latency of 26 cycles from an item on ``gain_*`` to its
output on ``chflt_*``, whatever the channel's halfband count. An absorbed item
leaves a cycle without ``chflt_vld`` 26 cycles later. The latency is made of 2
entry cycles, 4 cycles in each of HB0 and HB1, 5 in each of HB2 and HB3 and 6
in the anti-alias filter.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
     - Work
   * - entry
     - 2
     - input register, active parameters
   * - HB0, HB1
     - 4
     - context read, pair sums, carry-save levels and add, rounding
   * - HB2, HB3
     - 5
     - context read, pair sums, carry-save levels, add, rounding
   * - anti-alias
     - 6
     - context read, pair sums, Booth rows and six carry-save levels, four
       carry-save levels, add, rounding

No cycle holds more than one carry-propagate add of the sum width. A
carry-save level is one full adder deep, and the deepest cycle (Booth rows and
six levels in the anti-alias filter) is shallower than one multiplication.

The group delay is (taps - 1)/2 input samples for every stage. For a channel
with halfband count hb it is, in samples at the unit input,

.. code-block:: text

   D_in = sum over used stages j of g[j] 2^(j - 4 + hb) + 16 x 2^hb
   g = 3, 3, 5, 13 for HB0 to HB3

.. list-table::
   :header-rows: 1

   * - hb
     - Group delay at the input (samples)
     - Group delay at the output (samples)
   * - 0
     - 16
     - 16
   * - 1
     - 45
     - 22.5
   * - 2
     - 95
     - 23.75
   * - 3
     - 193
     - 24.125
   * - 4
     - 389
     - 24.3125

The output samples of a channel are the input samples at indices 0, 2^hb,
2 x 2^hb and so on, counted from the last flush, filtered as above.

Area and timing
---------------

The figures below are from ``make synth BUILD=small UNIT=mcd_chflt`` for
ASAP7. The context RAMs of HB0 to HB2 are still built from flops there, and
those of HB3 and the anti-alias filter are register-file macros.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Cells without mcd_ram_1r1w
   * - entry and active parameters
     - 778
     - 778
   * - HB0
     - 10,307
     - 2,316
   * - HB1
     - 10,857
     - 2,866
   * - HB2
     - 16,861
     - 4,082
   * - HB3
     - 8,678
     - 8,660
   * - anti-alias filter
     - 24,726
     - 24,698
   * - mcd_chflt
     - 72,207
     - 43,400

The unit has 9,319 flops, and its setup WNS at the slow corner before placement
is +1,143 ps (``synth_timing_wc.rpt``).

Verification
------------

``rtl/sva/mcd_chflt_chk.sv`` is bound to every instance. It checks that the
epoch of each input item equals the active epoch of its channel or that the
item carries tok, the same for each output item, that no channel enters twice
in consecutive cycles, that a flushing item leaves after the fixed latency with
its flush bit, that no context RAM read meets a write of the same word, and
that every context word read without flush has been written since reset.

The testbench in ``dv/unit/chflt`` compares every output, header and cycle
included, with a C model written from this section.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion
   * - chflt_random
     - every channel at a random halfband count, samples per symbol and rate,
       flushing and hitless tokens and restarts with the committed vectors
       changed up to four items before the token, medium, full-scale and
       saturating samples
     - bit-exact, at least one saturated output, a pruning correction with a
       mean below 0.1 LSB and a power below 0.2 LSB^2 in every filter (the
       zero and saturating samples spread the low bits less than noise)
   * - chflt_hb4_b2b
     - channel 0 at hb = 4 in every second cycle and the other channels in the
       cycles between, so that all stages are busy at once
     - bit-exact
   * - chflt_hitless
     - hitless tokens on hb = 4 and hb = 3 channels at every decimation phase
     - bit-exact, tokens absorbed and carried on
   * - chflt_aa_response
     - an impulse through every anti-alias set at hb = 0
     - bit-exact, ripple and stop band of every set as in Widths and budget
   * - chflt_hb_response
     - for every halfband count from 1 to 4, one impulse at each input phase of
       the decimation through set 0, which together give the cascade's response
       at the input rate
     - bit-exact, cascade ripple and alias rejection as in Widths and budget
   * - chflt_reset
     - chflt_random with a reset in mid-traffic, items again from the first
       cycle after reset
     - no output during reset, bit-exact after it
   * - chflt_aa_edges
     - channels committed with a flushing token at exactly the threshold of
       each anti-alias set from 1 to 6 and at one LSB below it, with halfband
       counts 0 to 4
     - bit-exact

Every test keeps at least 8 cycles between symbols of a channel (R x w of at
least 8 with the item spacing as R) and never sends one channel in two
consecutive cycles.
