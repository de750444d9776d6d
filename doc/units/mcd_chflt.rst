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
stage is always HB3. Every item passes all four stage slots with the same
latency. In a slot that its channel does not use, the item is delayed and not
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
     - Stop band from (cycles per sample)
     - Measured stop band
   * - 0
     - below 2.65
     - 0
     - none (pass-through)
     - n/a
   * - 1
     - 2.65 to 2.90
     - 173670
     - 0.4569
     - -80.3 dB
   * - 2
     - 2.90 to 3.18
     - 190054
     - 0.4167
     - -74.7 dB
   * - 3
     - 3.18 to 3.48
     - 208404
     - 0.3807
     - -72.1 dB
   * - 4
     - 3.48 to 3.81
     - 228065
     - 0.3478
     - -65.8 dB
   * - 5
     - 3.81 to 4.17
     - 249692
     - 0.3177
     - -61.3 dB
   * - 6
     - 4.17 to 4.57
     - 273285
     - 0.2899
     - -57.6 dB
   * - 7
     - 4.57 to 5.00
     - 299500
     - 0.2650
     - -53.2 dB

Set s passes up to 0.675 / sps_low(s) cycles per sample and stops from
1.325 / sps_high(s), where sps_low and sps_high are the bounds of its row. In
symbol-rate terms every set passes (1 + 0.35)/2 Rs and stops from 1.325 Rs for
every sps of its row, because mcd_tim folds everything above Rs at its output
rate of 2 sps onto 2 Rs - f. Below 2.65 sps the band above 1.325 Rs lies beyond
half the sample rate, so set 0 is a pure delay. The measured figures are the
peak response of the quantized set over its stop band.

Halfband stages
---------------

A halfband stage keeps the last taps - 1 input samples of each channel and a
decimation phase. For the n-th item of a channel since its last flush (n = 0 at
the flushing item) the stage shifts the sample into the delay line, and it
produces an output when n is even and absorbs the item when n is odd. The output
for item n is

.. code-block:: text

   acc = sum over k of c[k] x[n - k],   k = 0 to taps - 1
   y   = sat18((acc + 2^17) >> 18)

where x[n - k] is zero for samples before the flush, ``>>`` is an arithmetic
shift and sat18 saturates to -131072 to 131071. The coefficients are integers
in units of 2^-18. Each stage has unity gain at DC within its pass-band ripple.
They are symmetric, so c[taps - 1 - k] = c[k]. The centre tap is 131072 and
every other tap at an even distance from the centre is zero.

.. list-table::
   :header-rows: 1

   * - Stage
     - Taps
     - c[0] to the centre tap
     - Pass band (of input rate)
     - Stop band from
     - Measured stop band
   * - HB0
     - 7
     - -8295, 0, 73830, 131072
     - 0.0205
     - 0.4795
     - -102.4 dB
   * - HB1
     - 7
     - -8612, 0, 74134, 131072
     - 0.041
     - 0.459
     - -79.4 dB
   * - HB2
     - 11
     - 2150, 0, -14399, 0, 77799, 131072
     - 0.082
     - 0.418
     - -79.4 dB
   * - HB3
     - 19
     - 891, 0, -3344, 0, 9081, 0, -22517, 0, 81538, 131072
     - 0.164
     - 0.336
     - -61.1 dB

HB3 passes the signal up to (1 + 0.35)/2 Rs at the lowest admitted 64/31
samples per symbol of its output, and stops what would fold onto it. The earlier
stages need only reject what folds onto the final pass band. The coefficients
were designed with the Parks-McClellan method on the half-length subfilter
(``scripts/gen_chflt_tables.py``) and rounded half up. Every coefficient product
is built from the signed powers of two of its canonical signed-digit form, so
the stages contain no multiplier.

Anti-alias filter
-----------------

The anti-alias filter has 23 taps and produces one output for every item.

.. code-block:: text

   acc = sum over k of a[s][k] x[n - k],   k = 0 to 22
   y   = sat18((acc + 2^15) >> 16)

with x[n - k] zero before the flush and s the item's anti-alias set. The
coefficients are 18-bit signed integers in units of 2^-16, symmetric, and sum
to exactly 65536 in every set. The table below gives a[s][11] (centre) down to
a[s][0].

.. list-table::
   :header-rows: 1

   * - Set
     - a[11], a[10], ..., a[0]
   * - 0
     - 65536, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
   * - 1
     - 46376, 16184, -9117, 2086, 1775, -2184, 942, 118, -382, 197, -22, -17
   * - 2
     - 42154, 18357, -7474, -1235, 3521, -1466, -634, 901, -225, -170, 122, -6
   * - 3
     - 38442, 19725, -4978, -4016, 3354, 553, -1666, 325, 548, -282, -98, 82
   * - 4
     - 34904, 20411, -1922, -5637, 1487, 2296, -947, -889, 472, 288, -166, -77
   * - 5
     - 31886, 20450, 750, -5921, -618, 2648, 440, -1172, -256, 450, 139, -85
   * - 6
     - 28904, 20148, 3455, -5194, -2709, 1745, 1765, -379, -908, -79, 350, 122
   * - 7
     - 26754, 19812, 5561, -3899, -3915, 242, 2047, 724, -706, -648, -15, 188

Every set must keep its pass-band ripple (the largest deviation of the gain from
1) at or below 0.015 and its stop band at least 50 dB down. The stop-band
figures in the first table are those of the quantized sets.

The sets are Parks-McClellan designs with a stop-band weight of 3, scaled to
unity DC gain and rounded half up, with the rounding residue on the centre tap.
The table is generated into ``rtl/mcd_chflt_aa_coef.v`` by
``scripts/gen_chflt_tables.py``. The filter folds the symmetric taps and uses
one multiplier per tap pair and part, 24 in all.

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

The unit has a fixed latency of 29 cycles from an item on ``gain_*`` to its
output on ``chflt_*``, whatever the channel's halfband count. An absorbed item
leaves a cycle without ``chflt_vld`` 29 cycles later. The latency is made of 2
entry cycles, 5 cycles in each of HB0, HB1 and HB2, 6 in HB3 and 6 in the
anti-alias filter.

The group delay is (taps - 1)/2 input samples for every stage. For a channel
with halfband count hb it is, in samples at the unit input,

.. code-block:: text

   D_in = sum over used stages j of g[j] 2^(j - 4 + hb) + 11 x 2^hb
   g = 3, 3, 5, 9 for HB0 to HB3

.. list-table::
   :header-rows: 1

   * - hb
     - Group delay at the input (samples)
     - Group delay at the output (samples)
   * - 0
     - 11
     - 11
   * - 1
     - 31
     - 15.5
   * - 2
     - 67
     - 16.75
   * - 3
     - 137
     - 17.125
   * - 4
     - 277
     - 17.3125

The output samples of a channel are the input samples at indices 0, 2^hb,
2 x 2^hb and so on, counted from the last flush, filtered as above.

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
     - bit-exact, at least one saturated output
   * - chflt_hb4_b2b
     - channel 0 at hb = 4 in every second cycle and the other channels in the
       cycles between, so that all stages are busy at once
     - bit-exact
   * - chflt_hitless
     - hitless tokens on hb = 4 and hb = 3 channels at every decimation phase
     - bit-exact, tokens absorbed and carried on
   * - chflt_aa_response
     - an impulse through every anti-alias set at hb = 0
     - bit-exact, ripple and stop band as required above
   * - chflt_reset
     - chflt_random with a reset in mid-traffic, items again from the first
       cycle after reset
     - no output during reset, bit-exact after it
   * - chflt_aa_edges
     - channels committed with a flushing token at exactly the threshold of
       each anti-alias set from 1 to 7 and at one LSB below it, with halfband
       counts 0 to 4
     - bit-exact

Every test keeps at least 8 cycles between symbols of a channel (R x w of at
least 8 with the item spacing as R) and never sends one channel in two
consecutive cycles.
