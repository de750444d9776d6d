8PSK pull-in at 2.5 samples per symbol
======================================

The lag-one estimate A of mcd_car is the angle of the lag-one sum of the
unit-magnitude matched-filter stream (the mcd_car specification, section
Frequency estimator). It follows the centre of the spectrum of that stream.
Every stage ahead of the coarse derotator of mcd_mf is centred on the tuned
frequency, so a gain that falls across the band of an offset carrier tilts the
spectrum that reaches mcd_car and pulls A towards the tuned frequency. A is
used twice. At count E it starts the frequency estimate, which needs A within
Rs/16 of the offset for 8PSK. At every lock check it is compared with the loop
frequency (rule 2 of the lock detector, V = Rs/16 for 8PSK), and by then the
coarse word has moved the carrier to zero while the tilt stays where the
stages put it.

A channel without halfband stages (hb = 0) leaves the five-stage CIC of
mcd_ddc at the input rate of mcd_tim, so the CIC droop lies across the signal
band. Nothing in the chain compensates it. At 2.5 samples per symbol this
droop is the whole cause of the late and missing locks from 9.5% and 10% of
Rs, and of false locks from 12.5% and 15% of Rs.

Gain over the band of an offset carrier
---------------------------------------

The table gives the gain of each stage ahead of the coarse derotator at the
two band edges of a carrier at roll-off 0.20 that lies 9.5% of Rs above the
tuned frequency, at -0.505 Rs and +0.695 Rs. The CIC figures are those of the
five-stage CIC at its output rate, the anti-alias figures those of the
quantized set that ``ctl_sps`` selects, and the interpolator figures the mean
response of the cubic Farrow over mu.

.. list-table::
   :header-rows: 1

   * - Stage
     - 2.5 sps, R 8, hb 0
     - 5 sps, R 4, hb 0
   * - CIC
     - -2.91 dB, -5.58 dB
     - -0.69 dB, -1.30 dB
   * - anti-alias filter
     - 0.00 dB, -0.03 dB (set 1)
     - +0.07 dB, +0.02 dB (set 6)
   * - cubic Farrow, mean over mu
     - -0.25 dB, -0.80 dB
     - -0.02 dB, -0.06 dB

At 2.5 samples per symbol the upper band edge lies 2.7 dB below the lower one
after the CIC, against 0.6 dB at 5 samples per symbol. The anti-alias sets are
flat over the band. The matched filter is centred on the carrier once the
coarse word is loaded and adds no tilt. mcd_eq hands the matched-filter sample
to mcd_car after the AGC gain alone, so the equalizer cannot move A.

A with each stage replaced
--------------------------

The double-precision model was run with a print of A, first as it is, then
with the CIC replaced by a windowed-sinc decimator (16 R + 1 taps, Kaiser
window with beta 6, flat over the signal band), then with the cubic Farrow
replaced by an 18-tap windowed-sinc interpolator, and then with both. These
replacements exist only for this study and are not part of the model. Each
run has one 8PSK carrier at Es/N0 20 dB, roll-off 0.20 and hb = 0, at seeds 1
to 8. A is given in units of Rs (4 A / 4096) as the mean over the seeds. Each
cell holds A at count E (carrier still offset) and then A at the first lock
check (symbol 4100, carrier at zero after the coarse derotator).

.. list-table::
   :header-rows: 1

   * - Samples per symbol, offset
     - As modelled
     - Flat decimator
     - Ideal interpolator
     - Both
   * - 2.5, 0
     - +0.001, +0.004
     - +0.002, +0.004
     - +0.002, +0.003
     - +0.003, +0.004
   * - 2.5, 5% of Rs
     - +0.038, -0.029
     - +0.054, +0.002
     - +0.040, -0.027
     - +0.056, +0.005
   * - 2.5, 9.5% of Rs
     - +0.073, -0.058
     - +0.100, -0.001
     - +0.076, -0.054
     - +0.103, +0.005
   * - 5, 9.5% of Rs
     - +0.095, -0.010
     - +0.101, +0.006
     - +0.095, -0.009
     - +0.102, +0.006

At 2.5 samples per symbol the CIC droop pulls A at the lock check by 0.6
times the carrier offset towards the tuned frequency, and at count E by a
quarter of it. The interpolator accounts for 0.004 of Rs. Its mu pattern at
the rate ratio of 1.25 repeats every 2 symbols, and the ideal interpolator,
which has no such pattern, moved A by no more than that. Seed by seed, the
fixed-point model reads A within 0.003 of Rs of the double-precision model.

Effect on acquisition
---------------------

The spread of A at a lock check is about 0.012 of Rs (one standard deviation,
fixed-point model, 16 seeds, 12 and 20 dB), so a pull of 0.06 of Rs leaves
rule 2 close to its limit of Rs/16. The table gives the fixed-point model at
20 dB, 16 seeds, as mean and standard deviation.

.. list-table::
   :header-rows: 1

   * - Samples per symbol, offset
     - A at count E
     - A at the first lock check
   * - 5, +9.5% of Rs
     - +0.093 (0.014)
     - -0.012 (0.011)
   * - 5, -9.5% of Rs
     - -0.082 (0.018)
     - +0.017 (0.012)
   * - 2.5, +9.5% of Rs
     - +0.071 (0.013)
     - -0.060 (0.010)
   * - 2.5, -9.5% of Rs
     - -0.062 (0.016)
     - +0.054 (0.041)

The larger spread at -9.5% comes from one acquisition (seed 14) whose A read
-0.026 of Rs at count E, so that its first estimate landed on the next
candidate and A at the check read the residual of Rs/8.

In pullin_8psk_9p5 the two 2.5-sps channels (channel 1 at -9.5% of Rs and
12 dB with the sync word, channel 3 at +9.5% and 20 dB without it) set LOCK
before the 6,148-symbol bound in 17 of 40 runs over seeds 1 to 20, at symbol
6148 to 6191 in 8 and not within the 6,995 symbols of the plan in 15. The
5-sps channels locked by symbol 4,140 in every run.

The 8PSK sweeps at 2.5 samples per symbol (R 8, 20 Msym/s, otherwise as the
5-sps sweeps) show both effects at 12 dB. With A a quarter low at count E,
some first estimates land on the next candidate, Rs/8 from the carrier, and
the channel starts over. With the right estimate, A at the lock check is
pulled by 0.6 times the offset, so rule 2 fails at the first check and often
at the next ones. Outside the pull-in range the same pull lets rule 2 pass a
residual of Rs/8, and about one acquisition in eight sets LOCK on a turning
constellation (symbol error rate 0.86).

.. list-table::
   :header-rows: 1

   * - Sweep
     - LOCK at symbol (acquisitions)
     - First estimate on another candidate
   * - 8PSK 12 dB, 9.5% of Rs, 5 sps
     - 4100 (160)
     - 0
   * - 8PSK 12 dB, 10% of Rs, 5 sps
     - 4100 (160)
     - 0
   * - 8PSK 12 dB, 9.5% of Rs, 2.5 sps
     - 4100 (62), 6148 (25), 6916 (17), 8196 (10), none (46)
     - 17
   * - 8PSK 12 dB, 10% of Rs, 2.5 sps
     - 4100 (42), 6148 (20), 6916 (23), 7172 (2), 8196 (9), none (64)
     - 26
   * - 8PSK 12 dB, 12.5% of Rs, 2.5 sps
     - 4351 to 8196 (19, all turning), none (141)
     - 30
   * - 8PSK 12 dB, 15% of Rs, 2.5 sps
     - 4351 to 8196 (20, all turning), none (140)
     - 60
   * - QPSK 6 dB, 10% of Rs, 5 sps
     - 3071 (154), 3327 (6)
     - 0
   * - QPSK 6 dB, 10% of Rs, 2.5 sps
     - 3071 (145), 3076 (9), 3327 (5), 4100 (1)
     - 0
   * - BPSK 1 dB, 10% of Rs, 2.5 sps
     - 3071 (139), 3076 (16), 4100 (5)
     - 0

QPSK at 6 dB and BPSK at 1 dB at 2.5 samples per symbol miss the lock target of
4,000 symbols in 1 and 5 of 160 acquisitions, which set LOCK at the second lock
check (symbol 4100). In the 5 BPSK acquisitions (seed 12, -10% of Rs) A read
0.17 to 0.18 of Rs at the first check, past the Rs/8 of rule 2 for BPSK. Note
that A of BPSK does not stay near zero on this model. At 1 dB, 5 samples per
symbol and 10% of Rs it read 0.065 to 0.072 of Rs at count E (fixed point,
seeds 1 to 8).

Each sweep has 160 acquisitions (seeds 1 to 16, 5 commit points, plus and minus
the offset), and an acquisition without LOCK runs to 8,700 symbols (8,000 for
QPSK and BPSK). The runs are ``model_test 1 lock_sweep_8psk_12db_9p5``,
``lock_sweep_8psk_12db_10``, ``lock_sweep_8psk_12db_9p5_sps2p5``,
``lock_sweep_8psk_12db_10_sps2p5``, ``lock_sweep_8psk_12db_10_sps2p5 16 12.5``
(and ``15``), ``lock_sweep_qpsk_6db``, ``lock_sweep_qpsk_6db_sps2p5`` and
``lock_sweep_bpsk_sps2p5`` in the model build, and
``model_test N pullin_8psk_9p5`` for N from 1 to 20. The 8PSK sweeps at 2.5
samples per symbol also count 6 (9.5%) and 7 (10%) acquisitions as turning
after LOCK. These locked late, and their last block of symbols before the
8,700-symbol limit is 4 or 52 symbols long, so a few errors exceed the symbol
error rate limit there.

Proposed change
---------------

The anti-alias filter of mcd_chflt runs at the CIC output rate when hb = 0,
and its set is already chosen per channel at commit, so the droop can be
removed there with a change of coefficients. Seven sets are added, 7 to 13,
and a channel with hb = 0 uses set s + 7 where it now uses set s:

.. code-block:: text

   set = (number of thresholds <= ctl_sps) + (hb == 0 ? 7 : 0)

Set s + 7 has the band edges of set s, and its pass band follows
1/D(f), with

.. code-block:: text

   D(f) = (sin(pi f) / (pi f))^5,   f in cycles per sample

the droop of a five-stage CIC at its output rate for large R. Set 7 is the
compensator alone, with its pass band to 0.775 Rs at 64/31 samples per
symbol. The sets below were designed by weighted least squares with Lawson
reweighting, with the pass-band error weighted by D(f), and then rounded half
up with the residue on the centre tap, as the present sets are. The pass-band
error is that of the product with D(f).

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
     - -51.6 dB
     - +7.1 dB
   * - 9
     - 5992, 2697, -1570, -873, 1009, 191, -661, 104, 374, -192, -165, 171,
       43, -112, 7, 68, 9
     - 0.2516, 0.0221
     - -50.2 dB
     - +4.4 dB
   * - 10
     - 4960, 2886, -531, -1270, 159, 719, -67, -440, 31, 272, -13, -163, 3,
       91, 3, -52, -12
     - 0.2117, 0.0146
     - -50.1 dB
     - +3.3 dB
   * - 11
     - 4284, 2804, 62, -1133, -360, 534, 351, -235, -273, 76, 184, -1, -105,
       -25, 51, 32, -8
     - 0.1872, 0.0126
     - -50.9 dB
     - +2.4 dB
   * - 12
     - 3904, 2747, 431, -935, -629, 256, 482, 41, -287, -146, 116, 135, -17,
       -88, -28, 34, 32
     - 0.1726, 0.0079
     - -52.5 dB
     - +2.1 dB
   * - 13
     - 3696, 2698, 622, -774, -713, 67, 457, 190, -187, -210, 10, 130, 56,
       -48, -57, -10, 17
     - 0.1611, 0.0129
     - -50.3 dB
     - +1.9 dB

Every set sums to 8192. The pass-band error of set 8 is 0.037 where the
present sets keep 0.01, because the 33 taps must rise by 7 dB at 0.316 cycles
per sample and stop from 0.398. The coefficient widths from a[0] to the centre
become 7, 8, 8, 8, 9, 10, 11, 11, 11, 10, 11, 12, 13, 13, 13, 13 and 15 bits
(now 6, 7, 7, 7, 8, 8, 8, 9, 9, 10, 10, 10, 11, 11, 12, 13 and 15), and the
set index needs 4 bits. The droop of the CIC depends slightly on R. With the
new set the gain over plus and minus 0.775 Rs stays within 0.4 dB for R of 4
or more at every admitted rate. R = 2 with hb = 0 is admitted only at 5
samples per symbol, where the band edges are 0.5 dB high.

Effect of the change
--------------------

The change was made in both forms of the model, outside the tree, and the
runs above were repeated. In the fixed-point model at 20 dB (16 seeds) the
mean of A at the first lock check went from -0.060 to -0.003 of Rs at +9.5%
and 2.5 samples per symbol, and from +0.054 to +0.007 at -9.5%. At 3 and
4 samples per symbol (R 8, 8 seeds) it went from -0.040 and -0.020 to +0.003
and +0.005 at +9.5%, and at 2.2 samples per symbol (set 7) from -0.074 to
-0.001.

.. list-table::
   :header-rows: 1

   * - Run
     - LOCK at symbol (acquisitions), before
     - After
   * - pullin_8psk_9p5, seeds 1 to 20, channel 1
     - 4143 to 4399 (4), 6190 to 6191 (3), none (13)
     - 4142 to 4144 (16), 4398 to 4400 (4)
   * - pullin_8psk_9p5, seeds 1 to 20, channel 3
     - 4100 (13), 6148 (5), none (2)
     - 4100 (20)
   * - 8PSK 12 dB, 9.5% of Rs, 2.5 sps
     - as above
     - 4100 (158), 4351 (2)
   * - 8PSK 12 dB, 10% of Rs, 2.5 sps
     - as above
     - 4100 (158), 4351 (2)
   * - 8PSK 12 dB, 12.5% and 15% of Rs, 2.5 sps
     - 19 and 20 false locks
     - none (160) at each offset
   * - 8PSK 12 dB, 9.5% of Rs, 5 sps
     - 4100 (160)
     - 4100 (160)
   * - 8PSK 12 dB, 10% of Rs, 5 sps
     - 4100 (160)
     - 4100 (159), 4351 (1)
   * - QPSK 6 dB, 10% of Rs, 5 sps
     - 3071 (154), 3327 (6)
     - 3071 (155), 3327 (5)
   * - QPSK 6 dB, 10% of Rs, 2.5 sps
     - as above
     - 3071 (155), 3327 (5)
   * - BPSK 1 dB, 10% of Rs, 2.5 sps
     - as above
     - 3071 (160)

Every first estimate of the 2.5-sps sweeps at 9.5% and 10% landed on the
carrier's candidate, with an error of 0.034% and 0.037% of Rs (rms). Where
channel 1 set LOCK at 4398 to 4400, the carrier lock was set at symbol 4100
and LOCK waited for the next sync word, 256 symbols on. The 5-sps channels of
the plan locked at the same symbols as before.

The default model tests (``model_test 1``) passed with the change. Only
channels with hb = 0 moved.

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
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

Alternatives
------------

A wider V for 8PSK would accept the pulled A, but it would also accept the
residual of Rs/8 that rule 2 exists to reject. A correction of A in mcd_car
would depend on R, hb, samples per symbol and roll-off. Configuring such
channels with hb = 1 removes most of the droop (A at the lock check 0.017 to
0.023 of Rs at 2.5 samples per symbol with R 4 and hb = 1, 12 dB) but doubles
their lane load, and a channel at R = 2 has no such configuration. A
compensating filter after the CIC in mcd_ddc would work for every hb but is
needed once per tuner.

Not examined
------------

The change was not made or run in the RTL, and no top-level test ran with it.
Channels with hb of 1 or more keep the present sets and a tilt of up to about
1 dB, and the mean droop of the cubic Farrow (0.004 of Rs in A) is left in
place. The gain of up to +10.9 dB that the new sets have near the band edge
was not checked against saturation of the anti-alias output with a strong
neighbour. Every run used roll-off 0.20 and no clock offset.
