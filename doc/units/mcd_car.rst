mcd_car
=======

mcd_car recovers the carrier of every channel on its lane. It takes the 2-sps
items from mcd_eq, absorbs the items between symbols and emits one item per
symbol (the on-time item) carrying the derotated symbol, the lock and tracking
flags and the slip flag. A second-order decision-directed phase-locked loop
per channel derotates the symbol, measures its phase error against the nearest
constellation point and updates the loop. The decision error of every symbol
is rotated back into the equalizer frame and returned to mcd_eq.

The unit is one pipeline with a fixed latency. Symbol-rate state lives in two
context RAMs per lane, each written once per on-time item. Because on-time
items of one channel are at least 8 cycles apart (holdoff rule 2), the loop
closes in 8 cycles and every read sees the update of the previous symbol
without a bypass.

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
     - matched-filter sample of the same item, for the frequency estimator
   * - ctl_mod, ctl_loop
     - in
     - 2, 32 per channel
     - committed set, latched on items with tok
   * - ctl_sync, ctl_sync_en
     - in
     - 32, 1 per channel
     - sync word and its enable, for the sync-word correlator (not yet used)
   * - ctl_car_fstep, ctl_car_gdelay
     - in
     - 32, 8 per channel
     - hitless frequency step and its delay in symbols, latched on items with tok
   * - car_vld, car_hdr, car_i, car_q
     - out
     - 1, 13, 18, 18
     - on-time item with the derotated symbol
   * - car_lock, car_track, car_slip
     - out
     - 1, 1, 1
     - flags of the symbol, valid with car_vld
   * - car_fb_vld, car_fb_ch, car_fb_sym
     - out
     - 1, 5, 8
     - feedback strobe, channel and symbol index modulo 256
   * - car_fb_err_i, car_fb_err_q
     - out
     - 18, 18
     - decision error in the equalizer frame
   * - car_fb_track
     - out
     - 1
     - mode for mcd_eq, 1 selects decision-directed LMS

Items and parameters
--------------------

Every item with tok loads the channel's active set from the committed set as
it enters (modulation, CAR_ACQ, CAR_TRK and GEAR of LOOP, step and step delay)
and sets the channel's active epoch to the epoch of the item. The item
itself is processed with the new set. Every other item must carry the active
epoch of its channel, which the checker asserts.

An item without ontime is absorbed. Its tok, flush and restart flags are kept
per channel and are ORed into the header of the channel's next on-time item,
which then acts as if it carried them. A flush, on the item or pending, clears
both contexts of the channel before the on-time item reads them, so the item
is processed from the zero state and is symbol 0 of the channel.

Derotator and NCO
-----------------

The NCO phase is 32 bits in units of 2^-32 cycles. The frequency integrator F
is 48 bits, two's complement, with F[47:16] in 2^-32 cycles per symbol and
16 further fraction bits. The sine table holds

   T[i] = round(32767 sin(pi (2i + 1) / 1024)), i = 0 to 255,

so one quarter wave is sampled at half-step offsets and both sine and cosine
come from the same table. With q = phase[31:30] and i = phase[29:22]:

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
rotation y = x (c + js) / 2^15 with three multipliers:

   k1 = c (a + b), k2 = a (s - c), k3 = b (c + s),

   y_i = sat18((k1 - k3) >>> 15), y_q = sat18((k1 + k2) >>> 15),

where >>> is an arithmetic shift (floor) and sat18 clamps to -131072 to 131071.

Decisions and phase detector
----------------------------

sgn(v) is +1 for v >= 0 and -1 otherwise. The decision d is one of the unit
points below, and the reference point is P = d at the radius 8192, which is
the AGC target of mcd_eq at its reset value. The 8PSK sector test uses 53/128
for the tangent of 22.5 degrees.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Condition
     - Reference point P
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

Loop filter
-----------

Let n be the active gain code, LOOP[3:0] (CAR_ACQ) while the channel acquires
and LOOP[7:4] (CAR_TRK) while it tracks, as the tracking flag stood before the
symbol. With e sign-extended and the step term D described under
`Hitless frequency step`_:

   phase' = phase + F[47:16] - (e << (16 - n))  modulo 2^32

   F' = F + D - (e << (30 - 2n))  modulo 2^48

The proportional gain is 0.785 x 2^-n and the integral gain 0.196 x 2^-2n in
radians per radian, for a damping of 0.89. Code 6 (the reset value of CAR_ACQ)
gives a loop noise bandwidth of about 0.004 of the symbol rate, code 8 (CAR_TRK
at reset) about 0.001. Larger codes are narrower. The derotator turns the
symbol by +phi, so F settles at minus the residual carrier frequency in cycles
per symbol.

Lock metric and gear shift
--------------------------

A symbol is a hit when abs(e) < H, with H = 5793 for BPSK, 3135 for QPSK and
1598 for 8PSK, which is 8192 sin(pi/2M), half of the half-sector. The lock
metric m is 16 bits, two's complement, and stays within -16384 to 16384:

   m' = m - (m >>> 8) + (hit ? 64 : -64)

It settles at 16384 (2p - 1) for a hit rate p, with a time constant of 256
symbols. That is 0 for a loop that has not locked (p = 1/2) and approaches
16384 once it has. Let G be LOOP[23:16]
(GEAR), unsigned. The tracking flag shifts gear with hysteresis:

   track' = track ? (m' >= 32 G) : (m' >= 64 G)

The reset value G = 64 enters tracking at a hit rate of 0.625 and leaves it
below 0.5625. The new flag selects the gain from the next symbol on.

car_track is track'. car_lock is also track' in this release. The conditions
that the lock detector adds (see `Later parts`_) are not built, so car_lock
does not yet reject a false lock on a residual of a multiple of Rs/M. car_slip
is 0 and takes the slip flag when the slip counter is built.

Hitless frequency step
----------------------

A token with flush = 0 arms the step. Let the token symbol be the on-time item
that carries the token or takes it from a pending absorbed item. The step is
added in the loop update of the symbol G_s symbols after the token symbol,
where G_s is ctl_car_gdelay latched by the token (G_s = 0 adds it in the update
of the token symbol itself). For that update

   D = ctl_car_fstep << 16  (sign-extended to 48 bits),

and D = 0 for every other symbol. ctl_car_fstep is dFREQ R 2^hb sps / 2^16. A
higher FREQ moves the residual carrier down by that much per symbol and F is
minus the residual, so the step is added. The counter is kept in the context,
so a channel that waits between symbols keeps its count. A flush disarms it.

Feedback to mcd_eq
------------------

mcd_eq needs the tracking error in the frame of its own output, the decided
point turned back by the carrier phase minus the equalizer output x. The
turned-back point needs no multiplier, because the decided point has one of
two magnitudes on fixed angles. With c and s the table values of the symbol,
the unit forms in cycle 3

   tc = c >>> 2, ts = s >>> 2, tp = (5793 (c + s)) >>> 15, tm = (5793 (s - c)) >>> 15

and selects the turned-back point Q with the decision and the signs of y:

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
2^15 - x. car_fb_err_i and car_fb_err_q carry f, car_fb_sym the symbol index
modulo 256 (0 at the flush), and car_fb_track the flag track'. mcd_eq updates
its taps with the error of symbol k at the on-time item of symbol k + 4 by
adding the step times f times the conjugate of its delay line.

Schedule
--------

Cycle 0 is the cycle in which the on-time item is on the eq ports. Every stage
ends in a register, and the contexts are read in the cycle the address is
presented and return data in the next.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - read loop context (phase, F), a + b, latch the active set on tok, merge pending flags
   * - 1
     - flush zeroing, sine table reads at i and 255 - i, phase + F[47:16]
   * - 2
     - quadrant signs to c and s, s - c, c + s
   * - 3
     - three products k1, k2, k3, feedback terms tc, ts, tp, tm
   * - 4
     - post-adds, shift, saturation to y
   * - 5
     - abs(y), sign terms, v, partial sums of 53 abs(y), read status context
   * - 6
     - 53 abs(y), 45 v, decision, phase error e, flush zeroing of status, step count and D, F + D
   * - 7
     - loop update, write of phase and F, selection of Q, abs(e) against H
   * - 8
     - lock metric m', Q - x with saturation
   * - 9
     - track', write of the status context
   * - 10
     - car_vld with the symbol and flags, car_fb_vld with the error

The loop is closed from the derotator input in cycle 0 to the write of the
next phase in cycle 7, and the next on-time item of the channel, at the
earliest in cycle 8, reads it. That is 8 cycles with the sine lookup included.
The status context is read in cycle 5 and written in cycle 9 of the same item,
and the gain and step count it holds are used by the next symbol, which reads
it in its own cycle 5.

.. list-table::
   :header-rows: 1

   * - Output
     - Latency from the on-time item at the input
   * - car_vld
     - 10 cycles
   * - car_fb_vld
     - 10 cycles

The group delay is zero symbols. An absorbed item produces no output.

The derotator of cycles 3 and 4 is mcd_car_rot, and the decision and phase
detector of cycles 5 and 6 is mcd_car_pd.

Contexts
--------

.. list-table::
   :header-rows: 1

   * - RAM
     - Bits
     - Fields
     - Read, write
   * - loop
     - 80
     - phase [31:0], F [79:32]
     - cycle 0, cycle 7
   * - status
     - 34
     - m [15:0], track [16], symbol index [24:17], step armed [25], step count [33:26]
     - cycle 5, cycle 9

A flush replaces the data read from both by zeros, so the channel starts from
the zero state and the words are written with the updated state as usual. The
active set, the active epoch and the pending flags are registers per channel,
reset by rst_n.

Later parts
-----------

The frequency estimator, the lag-one autocorrelation check, the slip counter
and the sync-word correlator join this pipeline without changing the stages
above. The estimators take every item (eq_mf_i, eq_mf_q) in a third context
RAM read in cycle 0 and written in cycle 1, so the read-modify-write of
per-item state closes before the channel's next item, which can follow two
cycles later. Their frequency enters F through the
adder of cycle 6 as a second term beside D. The slip counter and the sync-word
history extend the status context and work from the decision of cycle 6 in
cycles 7 to 9. They must follow these rules.

1. The M-th power line at 2 sps (squaring for BPSK, fourth power for QPSK,
   eighth for 8PSK) is unambiguous to plus or minus Rs/M. For 8PSK the line
   and its neighbour Rs/8 away differ by less than 1 dB, so the peak alone
   cannot be trusted. The estimate is a set of candidates Rs/8 apart, and the
   one nearest an unbiased coarse estimate is taken.
2. The lag-one autocorrelation after a matched filter centred on zero reports
   half the true offset. Its angle is doubled and bias-corrected before it is
   compared with the loop frequency.
3. LOCK is declared only when the loop frequency agrees with the
   autocorrelation estimate, and the sync word matches when it is enabled. An
   8PSK offset outside pull-in must give no lock.

Verification
------------

The unit testbench (``dv/unit/car``) drives interleaved channels at the
minimum spacing the holdoff allows (on-time items of one channel 8 cycles
apart, never one channel in consecutive cycles) and compares every output item
and every feedback word with a C model written from this section, cycle by
cycle. The tracking checks compare the derotated symbols with the sent points.
In every test the on-time input plus the returned error must also lie on the
radius 8192, within 6 LSB plus 2e-4 of the input modulus (inputs below 60000
per part), which checks the sign and frame of the feedback independently of the
model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - car_bitexact
     - all channels, random modulation, gains, Es/N0 from 8 to 32 dB, offsets
       within 0.2% of Rs, hitless tokens and restarts on on-time and absorbed
       items, flushing recommits
     - bit-exact output and feedback at the stated latencies
   * - car_loop8
     - four channels, each on-time item exactly 8 cycles after the last
     - bit-exact, and the tracking condition below
   * - car_track_bpsk, car_track_qpsk, car_track_8psk
     - 25 dB, offsets of 0.01% to 0.045% of Rs, a phase step of 0.6 pi/M at
       symbol 4000
     - no decision off the sent point after lock, RMS phase error under 3
       degrees over symbols 3000 to 3999 and 7000 to 7999, tracking held
   * - car_gear
     - all modulations at 25 dB, then noise alone (-20 dB) from symbol 2000
     - tracking before the noise, and no tracking from 1000 symbols after it
   * - car_hitless
     - QPSK and 8PSK at 20 dB, a hitless step of 1% of Rs at symbol 3000 with
       the carrier moved at the step symbol
     - bit-exact, no slip, RMS phase error under 5.3 degrees around the step
   * - car_reset
     - as car_bitexact, with rst_n asserted for 2 to 9 cycles in mid-traffic
       and an item in the first cycle after it
     - no output valid in reset, bit-exact before and after, every channel
       restarting with a flushing token
   * - car_8psk_false_lock
     - 8PSK at 20 dB with a residual of Rs/8 plus up to 0.15% of Rs
     - car_lock never set. This test fails until the lock detector is built.

The checker (``mcd_car_chk``) asserts in every test the epoch rule, the
channel spacing, the loop write in cycle 7 to the channel read in cycle 0, the
output and feedback latencies, the lock metric range and known outputs.
