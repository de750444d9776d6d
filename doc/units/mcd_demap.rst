mcd_demap
=========

mcd_demap turns every symbol from mcd_car into 6-bit log-likelihood ratios and
keeps a block estimate of the modulation error ratio of each channel. The
estimate also gives the noise variance and the signal amplitude that scale the
LLRs, so the soft decisions carry the channel's own reliability. The unit has
no loop. It has a fixed latency, and its per-channel state is held in two
context RAMs per lane.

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
     - clock and synchronized reset, active low
   * - car_vld, car_hdr, car_i, car_q
     - in
     - 1, 13, 18, 18
     - symbol item from mcd_car, always on-time
   * - car_lock, car_carlock, car_track, car_slip
     - in
     - 1, 1, 1, 1
     - flags of the symbol
   * - ctl_mod
     - in
     - 2 per channel
     - committed modulation, latched on items with tok
   * - demap_vld, demap_hdr
     - out
     - 1, 13
     - the item, header unchanged
   * - demap_llr
     - out
     - 18
     - LLR of label bit k in [6k+5:6k], unused bits zero
   * - demap_lock, demap_carlock, demap_track, demap_slip
     - out
     - 1, 1, 1, 1
     - the flags of the item, passed through
   * - demap_mer_vld, demap_mer_ch, demap_mer
     - out
     - 1, 5, 16
     - MER of the block just completed, Q8.8 dB

Items carry the active epoch of their channel or tok, as in mcd_car. An item
with tok latches the channel's modulation and epoch and is processed with
them. An item with flush clears the channel's contexts first.

Symbol width
------------

The unit works on the symbol rounded to 14 bits,

   z = sat_14(floor((y + 2^3) / 2^4))    (each part)

where sat_14 clamps to the range of a 14-bit signed number. At the radius of
8192 used by mcd_car the points lie at 512 in z, so the rounding noise is about
62 dB below the symbol power, far under the 35 dB that the MER estimate has to
resolve. Every formula below uses z in place of y, and all its sums, distances
and scales are in units of z. A narrower z is not used, because Perr is the
difference of two sums that agree to within the noise power, and with z in 12
bits the rounding of r moves Psig enough that the MER reads far too high from
about 38 dB.

Block estimate
--------------

A block is 1024 symbols, counted from the flush. For each symbol z the
decision d is the nearest point of the modulation, chosen as in mcd_car
(sgn(0) = +1, 8PSK sectors by the tangent 53/128), and the projection on it is

.. list-table::
   :header-rows: 1

   * - Decision
     - Projection r
   * - BPSK, or 8PSK on the I axis
     - abs(z_i)
   * - 8PSK on the Q axis
     - abs(z_q)
   * - QPSK, or 8PSK on a diagonal
     - ((abs(z_i) + abs(z_q)) 11585 + 8192) >> 14

The block sums SR = sum of r (24 bits) and SP = sum of z_i^2 + z_q^2 (38 bits)
run over the block. At the last symbol of the block, sums including it:

   Psig = floor(SR^2 / 1024), Perr = max(SP - Psig, 1)

The amplitude is SR/1024 and the noise variance per complex symbol Perr/1024,
so the MER is 10 log10(Psig / Perr) and the LLR scale 2 SR / Perr. The sums
then restart from zero.

Logarithm and reciprocal
------------------------

A positive value x of W bits is normalized by its leading zero count lz, with
n = x << lz. Two 64-entry tables are indexed by the six bits below the leading
one of a 38-bit value, f = n[36:31]:

   LT[f] = round(1024 log2(1 + (f + 0.5)/64))

   RT[f] = round(65536 / (64 + f + 0.5))

With L(x) = 1024 (37 - lz) + LT[f] for x of 38 bits, the MER is

   delta = L(Psig) - L(Perr)

   MER = min(max((delta 3083 + 2048) >>> 12, 0), 65535)

in Q8.8 dB, and 0 when Psig is 0. The constant 3083/4096 converts 1/1024 of an
octave to 1/256 dB.

For the scale, SR is normalized in 24 bits with mantissa q = n[23:14] and zero
count zr, and Perr in 38 bits with index fe and zero count ze. With
p = q RT[fe], which lies in [2^18, 2^20):

.. list-table::
   :header-rows: 1

   * - Case
     - Mantissa sm
     - Shift se
   * - p[19] = 1
     - p[19:10]
     - 22 - ze + zr
   * - p[19] = 0
     - p[18:9]
     - 23 - ze + zr

so that 2 SR / Perr = sm 2^-se. A shift below 0 is replaced by sm = 1023,
se = 0, and one above 63 by 63. SR = 0 gives sm = 0, se = 0. After a flush,
and until the channel's first block ends, the scale is sm = 512, se = 14
(2^-5, which is 10 dB Es/N0 at the radius 512 of z). A block's scale applies
from the first symbol of the next block.

LLRs
----

Every LLR is computed as Dq, a distance difference in units of 2^-14 LSB of z,
then D = (Dq + 8192) >>> 14, w = D sm, rounded by the shift

   LLR = clamp(se = 0 ? w : (w + 2^(se-1)) >>> se, -31, 31)

A positive LLR favours a 0 bit. For QPSK and BPSK:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Bit
     - Dq
   * - BPSK
     - 0
     - 32768 z_i
   * - QPSK
     - 0
     - 23170 z_i
   * - QPSK
     - 1
     - 23170 z_q

For 8PSK the symbol is first turned by pi/8, which puts the three label
boundaries of the Gray map on the axes and the diagonals:

   u_i = (15137 z_i - 6270 z_q + 8192) >>> 14

   u_q = (6270 z_i + 15137 z_q + 8192) >>> 14

and the max-log distance differences are

.. list-table::
   :header-rows: 1

   * - Bit
     - Dq
   * - 0
     - 8867 (abs(u_i) - abs(u_q))
   * - 1
     - abs(u_q) >= abs(u_i) ? 12540 u_i : 21407 u_i - sgn(u_i) 8867 abs(u_q)
   * - 2
     - abs(u_i) >= abs(u_q) ? 12540 u_q : 21407 u_q - sgn(u_q) 8867 abs(u_i)

The constants are 2^14 times 2, sqrt(2), cos(pi/8), sin(pi/8),
2 sin(pi/8), cos(pi/8) + sin(pi/8) and cos(pi/8) - sin(pi/8), rounded. With
D in units of z, D sm 2^-se is 2 A D / sigma^2, the max-log LLR in nats.

Schedule
--------

Cycle 0 is the cycle in which the item is on the car ports.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - latch the modulation on tok, rounding to z
   * - 1
     - abs(z), products of the pi/8 turn
   * - 2
     - squares, u, abs(z_i) + abs(z_q)
   * - 3
     - z_i^2 + z_q^2, 53 abs(z), sector, diagonal projection, abs(u), read of
       the block sums
   * - 4
     - flush zeroing of the sums, r, new sums and count, write of the block
       sums, QPSK and 8PSK products
   * - 5
     - Dq selection and rounding to D, partial squares of SR at a block end
   * - 6 to 8
     - SR^2, Psig, Perr, leading zero counts and normalization
   * - 9
     - read of the scale
   * - 10
     - table reads, w = D sm
   * - 11
     - LLR rounding and saturation, p = q RT, delta
   * - 12
     - demap_vld with the LLRs, scale normalization, delta 3083
   * - 13
     - MER rounding, write of the scale
   * - 14
     - demap_mer_vld

demap_vld follows the input item by 12 cycles and demap_mer_vld follows the
last symbol of a block by 14 cycles. The scale written in cycle 13 is read by
the channel's next symbol no earlier than its cycle 9, which is cycle 17 of
the block's last symbol. The block sums are read in cycle 3 and written in
cycle 4, within the 8-cycle symbol spacing.

Every product by one of the constants above is built by mcd_demap_cmul as a sum
of shifted copies of the operand, one for each nonzero digit of the constant in
canonical signed-digit form. A run of ones then costs one add and one subtract,
which roughly halves the adders of an array multiplier with a constant input.
The turn by pi/8 takes three such products, 15137 (z_i + z_q), 21407 z_q and
8867 z_i, and u_i and u_q are the first minus each of the others. The off-axis
forms of 8PSK bits 1 and 2 are built as 12540 u_i + sgn(u_i) Dq0 and
12540 u_q - sgn(u_q) Dq0, with Dq0 the bit 0 term, which equal the table
entries exactly because 21407 = 12540 + 8867. Five products (12540 u_i,
12540 u_q, Dq0, 23170 z_i and 23170 z_q) therefore serve every bit.
The squares (abs(z_i)^2, abs(z_q)^2 and the two outer partial squares of SR) are
built by mcd_demap_sq, which adds each cross product once at double weight.

Contexts
--------

.. list-table::
   :header-rows: 1

   * - RAM
     - Bits
     - Fields
     - Read, write
   * - sums
     - 73
     - SP [37:0], SR [61:38], count [71:62], scale valid [72]
     - cycle 3, cycle 4
   * - scale
     - 16
     - sm [9:0], se [15:10]
     - cycle 9, cycle 13

A flush replaces the sums read by zeros, so the default scale is used until the
first block ends. The active modulation is a register per channel, reset by
rst_n. The unit keeps no copy of the active epoch, which only the checker
needs, so the checker latches its own from the items with tok.

Area
----

``make synth BUILD=small UNIT=mcd_demap`` gives 19,499 ASAP7 cells with a setup
slack of 1,097 ps at the slow corner before placement. About 4,400 of these
cells are the two context RAMs, which mcd_ram_1r1w builds from flip-flops, as
counted with the RAMs kept as separate modules in the same run.

Verification
------------

The unit testbench (``dv/unit/demap``) drives interleaved channels with
symbols of one channel at least 8 cycles apart and compares every output item
and MER report with a C model written from this section. The model also keeps
a double-precision estimate over the same blocks, with exact decisions.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - demap_bitexact
     - all channels, random modulation, amplitude and Es/N0 from 0 to 35 dB,
       full-scale symbols, flushing recommits, restarts and hitless tokens
     - bit-exact items and MER at the stated latencies
   * - demap_reset
     - as demap_bitexact, with rst_n asserted for 2 to 9 cycles in
       mid-traffic and an item in the first cycle after it
     - no output valid in reset, bit-exact before and after
   * - demap_mer
     - each modulation at Es/N0 20 dB, four blocks per channel
     - bit-exact, MER within 0.3 dB of the double-precision estimate
   * - demap_labels
     - each modulation at 22 dB with known labels, amplitudes 3000 to 10000
     - every LLR sign gives the sent bit of the Gray map in the interface
       specification, unused LLRs zero
   * - demap_scale
     - BPSK at 6 dB, amplitudes 8192 and 4096
     - mean LLR from the second block on within 8% of 4 Es/N0

The checker (``mcd_demap_chk``) asserts the epoch rule, the channel spacing,
the write of the block sums in cycle 4, the output latency, the LLR range and
known outputs.
