mcd_tim
=======

mcd_tim recovers symbol timing for every channel of a lane. It takes the
channel-filtered stream at 2 to 5 samples per symbol and resamples it to exactly
2 samples per symbol with a cubic Farrow interpolator. A position NCO tracks
where the next output lies, a Gardner detector measures the timing error on the
interpolated stream, and a PI loop steers the NCO step. The loop of every
channel closes in 8 cycles, so the error of symbol k corrects the on-time strobe
of symbol k + 1.

Every value below is an integer. ``>>>`` is an arithmetic shift right (floor),
``>>`` a logical shift right of an unsigned value, and ``sat_n(v)`` clamps v to
the range of an n-bit two's complement number.

Ports
-----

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
   * - chflt_vld, chflt_hdr, chflt_i, chflt_q
     - in
     - 1, 13, 18, 18
     - lane item from mcd_chflt
   * - ctl_sps
     - in
     - 20 per channel
     - committed samples per symbol, Q4.16
   * - ctl_loop
     - in
     - 32 per channel
     - committed LOOP register, bits [15:8] used here
   * - ctl_mod
     - in
     - 2 per channel
     - committed modulation
   * - ctl_mf_load_vld, ctl_mf_load_ch, ctl_mf_load_rolloff, ctl_mf_load_lane
     - in
     - 1, 5, 6, 1
     - matched-filter bank load from mcd_ctl, of which only the roll-off class
       is kept
   * - tim_vld, tim_hdr, tim_i, tim_q
     - out
     - 1, 13, 18, 18
     - lane item at 2 samples per symbol

The unit has two parameters, NUM_CHANNELS and LANE, the lane whose bank loads
it takes. An input item produces at most one output item, exactly 6 cycles
after it (``tim_vld`` in cycle t + 6 for ``chflt_vld`` in cycle t). Items of one channel must be at least 2 cycles apart,
and an input that hosts an on-time strobe must come at least 8 cycles after the
input that hosted the previous one. Holdoff rules 1 and 2 of mcd_sched
guarantee both.

Active parameters
-----------------

Every item with tok latches the channel's active set: S = ctl_sps (Q4.16), the
acquisition code A = LOOP[11:8] and the tracking code T = LOOP[15:12] from the
committed vectors, and the narrow flag r (see Roll-off class). The item itself
already uses the new set. From S the unit derives the nominal step, in input
samples per output, and its clamp:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Q2.30 (loop)
     - Q2.24 (position)
   * - nominal step, S / 2
     - N30 = S << 13
     - N24 = S << 7
   * - lower bound
     - L30 = N30 - (N30 >> 5)
     - L24 = L30 >> 6
   * - upper bound
     - H30 = N30 + (N30 >> 5)
     - H24 = H30 >> 6
   * - integrator bound
     - B30 = (N30 >> 11) + (N30 >> 12)
     -
   * - integrator lower bound
     - LI30 = N30 - B30
     -
   * - integrator upper bound
     - HI30 = N30 + B30
     -

The step bound of N/32 is MCD_TIM_CLAMP_SHIFT = 5, and the integrator bound of
3N/4096 takes its first shift from MCD_TIM_INT_CLAMP_SHIFT = 11. The set also
gives the low-rate flag l = 1 when S < 163840 (2.5 samples per symbol,
MCD_TIM_LOW_SPS) and l = 0 otherwise. Admission keeps S at or above 64/31, so
L24 is at least 2^24 (one input sample) and one input never owes two outputs.

Roll-off class
--------------

The narrow flag r is 1 for an 8PSK channel below roll-off 0.20 and 0 for every
other channel. It selects the third gear of the loop (see Loop codes and gear
shift).

The roll-off reaches the unit through the same bank loads that mcd_ctl sends to
mcd_mf. A load with ``ctl_mf_load_vld`` high in cycle t and
``ctl_mf_load_lane`` equal to LANE sets the pending flag of channel
``ctl_mf_load_ch`` to 1 when ``ctl_mf_load_rolloff`` is below 20
(MCD_TIM_NARROW_BELOW) and clears it otherwise. A token item that enters in
cycle t or later sees this load. Every item with tok, flushing or hitless,
sets r to 1 when the pending flag is 1 and ``ctl_mod`` of the channel is 8PSK
(code 2), and clears r otherwise. Like ``ctl_sps``, ``ctl_mod`` holds the
committed value until the token has passed the unit. The pending flag and r are
flip-flops, one each per channel, and reset clears both.

The unit relies on two rules of the mcd_ctl specification (sections
Matched-filter bank loads and Busy). Every accepted commit that does not set
MODE.OFF issues its load at least 10 cycles before its token strobe, and the
token then passes mcd_ddc, mcd_sched and mcd_chflt before it reaches the unit.
The channel stays busy until the commit completes, after its token item has
left mcd_demap, so the load of a later commit cannot overtake the token. Every
item with tok therefore finds the roll-off of its own commit. A restart strobe
without a merged commit carries no tok and leaves r unchanged. Should an item
with tok arrive without a load of its own, the pending flag still holds the
roll-off of the last commit that loaded, which is the committed roll-off of an
enabled channel.

Position NCO
------------

Each channel keeps the position P of its next strobe, a signed Q3.24 number
(28 bits), measured in input samples from the channel's base sample. The base
sample of an input item x[n] is x[n - 2]. When an item arrives, the base moves on
by one sample, so the unit forms P_rel = P - 2^24. The item hosts the strobe when
0 <= P_rel < 2^24, and then mu = P_rel[23:14] (unsigned Q0.10) and the strobe
instant is tau = n - 2 + P_rel / 2^24. After a strobe the step to the next one is
added.

Strobes alternate between on-time strobes, which carry a symbol centre, and
mid strobes halfway between. With s_k the step produced by the loop after the
error of symbol k (Q2.24), the intervals are:

* from on-time strobe k to mid strobe k + 1/2, the step s_(k-1),
* from mid strobe k + 1/2 to on-time strobe k + 1, the step s_k.

The mid strobe therefore never depends on the error of the symbol just before
it, and the error of symbol k acts on the position of on-time strobe k + 1.

Because the loop result s_k lands 8 cycles after the input that hosted on-time
strobe k, a mid strobe can be emitted before s_k is known. The position context
then holds the fractional position of the mid strobe alone and marks the step as
owed. The first item of the channel that sees s_k adds it before the strobe test,
so every item tests the same position as if s_k had been known at once. An item
that arrives while the step is still owed emits nothing, which is exact as long
as that item cannot host on-time strobe k + 1 for any step in [L24, H24]. The
holdoff rules make this true, and an assertion checks it on every such item
(P_rel + L24 >= 2^24).

A 2-bit sequence tag tells a new step from the one already used. Each channel
has a step tag and a position tag, both registers cleared by reset. Each on-time
strobe writes its step with the position tag plus one as the step tag, a step
counts as new while the step tag is the position tag plus one, and consuming it
copies the step tag into the position tag. A flush sets the position tag to the
step tag plus two, so a step still in flight from before the flush is never
taken as new. The tags are registers rather than context words so that the
first flush of a channel never derives its tag from a word that was never
written.

Farrow interpolator
-------------------

The interpolator is the Catmull-Rom cubic (Keys kernel with a = -1/2), whose
coefficients are sums of shifted samples. With the delay line x0 = x[n - 3],
x1 = x[n - 2], x2 = x[n - 1] and x3 = x[n] (each 18 bits, I and Q alike):

.. code-block:: text

   C1 = x2 - x0
   C2 = 2 x0 - 5 x1 + 4 x2 - x3
   C3 = 3 (x1 - x2) + x3 - x0
   mu2 = (mu * mu) >> 10
   mu3 = (mu2 * mu) >> 10
   t1 = (C1 * mu) >>> 4,  t2 = (C2 * mu2) >>> 4,  t3 = (C3 * mu3) >>> 4
   t  = t1 + t2 + t3
   yu = (x1 * 2^7 + 2^6 + t) >>> 7
   y  = sat_18(yu)

This is the cubic y(mu) = x1 + (C1 mu + C2 mu^2 + C3 mu^3) / 2 rounded to the
input scale. Its DC gain is one, so the output has the scale of the input and no
other scaling is applied. Each product drops its 4 lowest bits before the sum,
which keeps every sum within 30 bits and leaves an error below 0.03 of an
output LSB. The 10 bits of mu place a strobe less than 2^-10 of an input
sample early, which at the highest signal frequency of 0.38 cycles per sample
leaves an error more than 50 dB below the signal. Both are far below the MER
budget. mu squared and mu cubed are formed in
parallel with the first products, so three multiplier stages lie in series
with the additions folded between them, where a Horner form would put three
multiplications and three additions in series. Every multiplier of the unit
recodes its narrower operand into radix-4 Booth digits (``rtl/mcd_mul_booth.v``).

Gardner detector
----------------

The detector works on the interpolated stream after a band-edge prefilter that
combines on-time strobes only with on-time strobes and mid strobes only with mid
strobes:

.. code-block:: text

   w[i] = z[i] - 2 z[i - 2] + 2 z[i - 4] - z[i - 6]

where z is the 2-sps sequence of strobes. At the output rate of 2 Rs the
prefilter has its nulls at 0, Rs/6, 5 Rs/6 and Rs and its largest gain, 6, at
Rs/2. The timing information of a band-limited signal lies in the excess band
around Rs/2. The rest of the wanted spectrum only adds pattern noise to the
error of a signal that has not been through the matched filter, and so does a
neighbour that the anti-alias filter of mcd_chflt passes with the wanted
carrier, which reaches the detector between about 0.65 Rs and Rs. From 0.75 Rs
up the prefilter is at least 12.5 dB below its gain at Rs/2, where a first
difference z[i] - z[i - 2] is 3 dB below. Because the two kinds of strobe are
filtered apart, the response repeats every Rs and treats f and Rs - f alike, so
the error keeps its zero at the symbol centre.

Every strobe also forms a difference in the same adder tree as yu, against a
stored value p:

.. code-block:: text

   d = sat_22(((p - x1) * 2^7 + 63 - t) >>> 7)

which equals p - yu exactly. |p| is at most 11 * 2^17, so d never saturates.
Each channel keeps, per rail:

* the outputs y1, y2 and y3 of its last three on-time strobes, newest first,
* the edge value D = 3 y - 4 y1 + 3 y2 - y3, formed by each on-time strobe from
  its own y and the y1, y2 and y3 it read, 22 bits,
* the outputs m1, m2 and m3 of its last three mid strobes, newest first,
* the mid difference n = d formed by the last mid strobe, 22 bits.

An on-time strobe uses p = D and a mid strobe uses p = E = 2 m1 - 2 m2 + m3, and
each then stores its own values. A flush clears all of them before the flushing
strobe uses them. So for on-time strobe k

.. code-block:: text

   d = D(k-1) - yu(k) = w(k-1) - w(k)
   w(k) = y(k) - 2 y(k-1) + 2 y(k-2) - y(k-3)

and the mid strobe k - 1/2 stored n = E - yu(k-1/2) = -w(k-1/2). The error of
symbol k is

.. code-block:: text

   e = Re{-n conj(d)} = -(n_I d_I + n_Q d_Q)

which is the Gardner error of the prefiltered stream, w(k-1/2) (w(k-1) - w(k)).
The prefilter delays the stream by 1.5 symbols, so this error is centred on
symbol k - 2. A positive error means the strobes are early.

Error normalization
-------------------

The unit sits before the AGC, and carriers in one band can differ by 26 dB in
power, so the error is divided by a per-channel power estimate before the loop
filter. The estimate is taken on the stream low-passed by [1 2 1] around the
last on-time strobe. On-time strobe k forms, per rail, from the values it read,

.. code-block:: text

   v = m2 + 2 y1 + m1

with y1 = y(k-1), m1 = m(k-1/2) and m2 = m(k-3/2). The low-pass has its null
at Rs, so a neighbour near the top of the band adds little to the estimate and
the loop keeps its gain beside it. The estimate W (28 bits, unsigned) is updated
on every on-time strobe:

.. code-block:: text

   a  = (v_I >>> 6)^2,  b = (v_Q >>> 6)^2
   q  = a + b + (a >> 1) + (b >> 1)
   W' = W + ((q - W) >>> h),  h = 2 for the first 16 on-time strobes, else 7

v has 20 bits and W only sets the loop gain, so the squares use its top 14
bits. That changes the loop gain by under 2% for samples above 2^11 and by
under 10% for the weakest samples above the floor of W. The low-pass raises the
power of a lone carrier by 10.9, 10.2 and 9.6 at roll-off 0.05, 0.20 and 0.35,
and the factor 1.5 in q brings W to 1.02, 0.96 and 0.90 times the mean of
(y_I >>> 4)^2 + (y_Q >>> 4)^2 over its on-time samples. The estimate follows
128 symbols (h = 7), because a faster one follows the symbol pattern behind the
error and biases the timing, by about 0.004 symbols at roll-off 0.05 with
h = 5.

The division uses a shift and a 16-entry table. Let Wc = max(W, 1024), let E be
the index of its leading one (10 to 27) and let j = (Wc >> (E - 4)) & 15. Then
7/(8 W) is about R[j] 2^-(15 + E), with R[j] = 2^7 round(7 * 2^10 / (33 + 2j)).
The reciprocal only sets the loop gain, so 7 to 8 significant bits are
enough:

.. list-table::
   :header-rows: 1

   * - j
     - R[j]
     - j
     - R[j]
   * - 0
     - 27776
     - 8
     - 18688
   * - 1
     - 26240
     - 9
     - 18048
   * - 2
     - 24832
     - 10
     - 17280
   * - 3
     - 23552
     - 11
     - 16640
   * - 4
     - 22400
     - 12
     - 16128
   * - 5
     - 21376
     - 13
     - 15488
   * - 6
     - 20352
     - 14
     - 15104
   * - 7
     - 19584
     - 15
     - 14592

The scale is applied to the stored mid difference together with the
proportional gain, so that only one multiplier per part sits between d and the
loop filter. With c the loop code in use (see below):

.. code-block:: text

   ms = sat_20((-n * R[j]) >>> (E - 5 + c + l))   for I and Q
   ep = sat_31(ms_I * d_I + ms_Q * d_Q)
   ei = ep >>> c

ep is the proportional term and ei the integral term, both in Q2.30 input
samples. In real terms the proportional gain is (7/8) 2^(1 - c - l) input
samples per unit of normalized error e / (2^11 W), and the integral gain is
(7/8) 2^(1 - 2c - l). The prefilter has a gain of 6 at Rs/2, so it raises the
detector gain by up to 36 against a plain Gardner detector, which the shift of
E - 5 and the factor 7/8 take back to within 2%. W is taken at its value before
this strobe's update.

PI loop
-------

The integrator I (Q2.30, 32 bits, unsigned) holds the step that the loop has
settled on. On on-time strobe k:

.. code-block:: text

   I' = min(max(I + ei, LI30), HI30)
   u  = min(max(I + ep + ei, L30), H30)
   s_k = u >> 6

s_k (Q2.24) is written back to the position NCO. Both sums see I before the
update.

The integrator is held within 3N/4096 (733 ppm) of the nominal step, 233 ppm
above the specified clock tolerance of 500 ppm, while the step u keeps the
full range of the NCO. A clock offset past the integrator bound is followed by
the proportional path with a static timing error, which is about 0.03 symbols
at 1,500 ppm and 4 samples per symbol (see Verification). Because of the bound
the context keeps I - N30, which fits in 23 bits for every admitted S, and
cycle 8 adds N30 back into the sum for u.

A neighbour 20 dB stronger 1.25 Rs away reaches the interpolator about 11 dB
above the wanted carrier, because the anti-alias filter of mcd_chflt must pass
the wanted signal with its carrier offset. The prefilter keeps most of it out of
the error and the low-pass keeps it out of W, so the loop keeps its gain and its
damping. Should the symbol phase still slip, the error averages out over the
slip and only the integrator bound pulls the integrator back (Known issues,
section "Timing beside a strong neighbour").

Loop codes and gear shift
-------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Name
     - Use
   * - LOOP[11:8]
     - TIM_ACQ
     - code c for the first 512 on-time strobes after a flush
   * - LOOP[15:12]
     - TIM_TRK
     - code c from on-time strobe 512 on, up to strobe 2,559 when r = 1

Each step of the code halves the proportional gain and quarters the integral
gain, which roughly halves the loop bandwidth. The loop gain per symbol also
falls as the samples per symbol rise, because the step is in input samples.
Below 2.5 samples per symbol the flag l halves both gains. This keeps the gain
per symbol within a factor of two from 64/31 to 5 samples per symbol, and it
keeps the pattern noise of roll-off 0.05 from driving the strobes of the lowest
rates (see Verification).

The damping of the loop does not depend on the code, and the flag l gives a
channel below 2.5 samples per symbol the damping of one at twice its rate. It
grows with the square root of the detector gain, which falls with the roll-off
while the pattern noise of the detector rises. At roll-off 0.05 the loop is
therefore underdamped, and in noise its integrator swings by hundreds of ppm
over thousands of symbols, which spreads the lag angles of the mcd_car frequency
estimator. The reset acquisition code is 7 for this reason. The integrator bound
limits the swing while mcd_car takes its power sums, because an integrator
950 ppm or more from nominal in that window can put the first frequency
estimate on a wrong candidate. Code 6 acquires no faster from +-500 ppm. At
roll-off 0.05 and Es/N0 of 6 dB code 7 meets the QPSK lock time of 4,000 symbols
in all 1,600 acquisitions of ``lock_sweep_qpsk_6db_ro05`` over seeds 1 to 160
(Known issues, section "QPSK lock at roll-off 0.05"). Firmware that sets LOOP
for a roll-off of 0.20 or more can use code 6. At the reset value (TIM_ACQ = 7,
TIM_TRK = 8) the loop follows +-500 ppm at every roll-off (see Verification).

A counter K (12 bits, saturating at 4095) counts the on-time strobes since the
flush. The strobe at which K = 0 is the flushing item itself. Every strobe uses
the K value before its own increment. While K < 16 the loop is frozen (ep = 0,
ei = 0) so that the power estimate can settle, and the estimate uses h = 2. From
K = 512 on the tracking code applies. A hitless commit keeps K, W and I.

An 8PSK channel below roll-off 0.20 (r = 1) shifts into a third gear at
K = 2560 and uses c = min(T + 2, 15) from then on. Every other channel keeps
c = T. At roll-off 0.05 the detector passes the white noise outside the narrow
excess band, and in tracking the timing jitter that it leaves is the largest
loss of 8PSK at BER 1e-3. The third gear quarters the loop bandwidth, which
roughly halves that jitter. It starts after the power sums of mcd_car for 8PSK
have closed at count 2,047, so the sums and the first frequency estimate are
taken with the loop of the second gear.

The shifting strobe does not take the integrator from its context. It takes the
mean of the integrator over the 2,048 on-time strobes before it, each counted
as it was read:

.. code-block:: text

   Isum = sum of (I - N30) over the strobes with 512 <= K <= 2559
   I = N30 + (Isum >>> 11)        for the strobe with K = 2560 when r = 1

At roll-off 0.05 the integrator of the second gear swings by several hundred
ppm about the clock within a thousand symbols, and the third gear, with a
sixteenth of the integral gain, needs 4,000 to 6,000 symbols to bring a wrong
integrator back. Until it does, the static timing error raises the symbol
errors and can keep the carrier loop of mcd_car incoherent, so the third gear
must start from a settled integrator. The window is the whole second gear, and
its mean averages out most of that swing. The mean of values within the
integrator bound is itself within it, so the loaded value fits the context.

Every channel forms Isum, whatever its class. A hitless commit that sets r
after K = 2560 shifts at once and keeps its integrator. A flush clears K, and
the first strobe of the window starts Isum again.

Only 8PSK needs the lower jitter for its BER target. BPSK and QPSK work at an
Es/N0 where the narrowed loop loses the clock, because at 6 dB it cannot follow
the wander of its own integrator. With the third gear also applied to QPSK, 4 of
the 1,600 acquisitions of ``model_test n lock_sweep_qpsk_6db_ro05 20`` over
seeds 1 to 160 miss the lock requirement with a false lock or a late carrier
lock. The gear is not used from roll-off 0.20 up either, because past the
integrator bound the proportional path alone carries the clock, with a static
timing error that doubles with each step of the code (tim_clamp at +-1,500 ppm).

With the third gear, 8PSK at roll-off 0.05, Es/N0 15.28 dB and white noise reads
a BER of 6.7e-4 to 1.17e-3 over seeds 1 to 8, 8.0e-4 on average
(``model_test n ber_8psk_white``). The worst seed reads above 1e-3.

Contexts and schedule
---------------------

.. list-table::
   :header-rows: 1

   * - Context
     - Content
     - Read
     - Write
   * - position
     - P, owed flag, next-is-on-time flag
     - every item, cycle 0
     - cycle 1
   * - delay line
     - x0, x1, x2 (I and Q)
     - every item, cycle 0
     - cycle 1
   * - step
     - s_k
     - every item, cycle 0
     - on-time, cycle 8
   * - power
     - W, K (12 bits)
     - on-time, cycle 2
     - on-time, cycle 8
   * - on-time sample
     - y1, y2, y3, D
     - on-time, cycle 3
     - on-time, cycle 6
   * - mid sample
     - m1, m2, m3, n
     - every strobe, cycle 3
     - mid, cycle 5
   * - integrator
     - I - N30, 23 bits signed
     - on-time, cycle 7
     - on-time, cycle 8
   * - integrator sum
     - Isum, 34 bits signed
     - on-time, cycle 7
     - on-time with 512 <= K <= 2559, cycle 8

The position NCO, the per-item contexts and the epochs are in mcd_tim. Each
rail (I and Q) has its own interpolator and Gardner difference
(mcd_tim_farrow), and mcd_tim_loop holds the normalization, the PI filter and
the contexts touched only by on-time strobes.

Every context is a mcd_ram_1r1w of depth NUM_CHANNELS. The position and
delay-line contexts are read and written by every item and close within 2
cycles. The other contexts are touched only by on-time strobes, which are at
least 8 cycles apart per channel. A mid strobe reads the mid sample at least 4
cycles after the previous mid strobe of its channel wrote it. A step or mid
sample written in the cycle it is read is forwarded from the write.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - item on the input, context reads
   * - 1
     - position update, strobe test, mu, first coefficient sums
   * - 2
     - mu2, C2 and C3, power read
   * - 3
     - mu3, t1, t2, leading-one and table of W, sample reads
   * - 4
     - t3, partial sum of yu, n times R[j], mid edge value E
   * - 5
     - yu and d, shift of ms, mid sample written, v, the terms of D from y1,
       y2 and y3
   * - 6
     - output item, ms times d, squares of v, on-time sample written
   * - 7
     - ep and ei, step and integrator bounds, integrator and Isum read
   * - 8
     - select of the loaded mean, I + ep + ei in one carry-save sum, I',
       s_k, W' and Isum written

An item that hosts on-time strobe k in cycle t writes s_k in cycle t + 8, and an
item entering in cycle t + 8 or later uses it.

Output
------

Each strobe produces one output item carrying y, the channel, and the on-time
flag, which is set on on-time strobes, so every other item of a channel. The
output epoch is the channel's active output-side epoch.

An output strobe at instant tau is emitted with the input that carries x[n],
n = floor(tau) + 2. The interpolator itself has no group delay, so the unit
delays the signal by n - tau = 2 - P_rel / 2^24, which is more than 1 and at
most 2 input samples (1.5 on average, exactly 2 for the strobe of a flushing
item), plus the 6 cycles of latency.

Tokens, flushes and epochs
--------------------------

The unit keeps two active epochs per channel. The input side is checked on every
input item and the output side on every output item.

A flushing item (flush = 1, with or without tok) clears the channel's contexts
and restarts the interpolator at that item. The delay line is cleared before
the item's sample enters it, P_rel = 0, and the item hosts the first on-time
strobe of the new epoch (mu = 0, its output is made from the cleared line). The
next strobe is a mid strobe at N24. The loop starts with I = N30, s = N24, W = 0,
K = 0 and no error for this strobe. Whatever old strobe was still pending is
dropped. The output item carries the item's tok, flush and restart flags, the
item's epoch, and both sides switch to that epoch.

A hitless token (tok = 1, flush = 0) switches the input side at the token and
the output side at the next on-time strobe, which may be hosted by the token
item itself. The tok flag travels to that output item, and mid strobes emitted
in between carry the old epoch. A flush arriving before that strobe takes the
pending tok flag onto its own output item. So every output symbol belongs to
exactly one epoch.

Assertions
----------

The checker ``mcd_tim_chk`` is bound to every instance and checks:

* that the first item of a channel after reset is a flushing token,
* the epoch of each input item against the input side, or tok set,
* the epoch of each output item against the output side, or tok set,
* that items of one channel are never in consecutive cycles, where an item
  left on the input during reset does not count,
* that an item that arrives while a step is owed cannot host the on-time strobe
  for any step in range, and that no strobe is ever passed over (P_rel >= 0),
* that every on-time strobe finds the step of the previous one consumed,
* that every step is written exactly 8 cycles after its on-time strobe,
* that no mid-context write of a channel falls in the cycle after a read of
  that channel, where it would not be forwarded,
* that output items of a channel alternate between on-time and mid, a flush
  starting again with on-time, and that tok leaves only on an on-time item,
* that every on-time strobe uses the code of section Loop codes and gear shift,
  from a strobe count and narrow flags that the checker keeps itself from the
  bank loads and ``ctl_mod``,
* that the shifting strobe of a channel with r = 1 uses the mean of the
  integrator reads of the window, from a sum that the checker keeps itself.

Verification
------------

The unit testbench (``dv/unit/tim``) feeds mcd_tim as mcd_chflt would. Each
channel carries RRC-shaped random symbols (roll-off 0.25, no noise) generated in
C at its samples per symbol with a symbol-clock offset, QPSK unless the channel
is set up as 8PSK, and the channels are interleaved under holdoff rules 1 and 2
of mcd_sched, either at random or in fixed patterns at the holdoff limit. Before
every token the testbench sets the committed ``ctl_mod`` and issues a bank load
with the channel's roll-off, at most one per cycle, as mcd_ctl does. A C model
written from this section predicts every output item, and the testbench compares
each one in the cycle it is due. The loop code of every on-time strobe is
checked in cycle 3 against the testbench's own count of strobes, roll-off flags
and modulations. The epoch and token rules above are checked a second time on
the outputs, apart from the model. In every test that keeps the rate of its
channels, each integrator write is also checked against the integrator bound
computed from the committed samples per symbol.

For the timing measurements, the error of every on-time strobe is its distance
to the nearest true symbol centre, in symbols. A channel counts as locked at the
first 250-symbol window whose RMS error is below 0.03 symbols. The residual is
taken from symbol 1500 on. A lock test passes when lock comes within 1500
symbols and the residual has an RMS below 0.03, a mean below 0.01 and a peak
below 0.1 symbols.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - tim_lock_sps2p1, tim_lock_sps2p5, tim_lock_sps4, tim_lock_sps5
     - two channels at +500 and -500 ppm with two others
     - bit-exact, lock and residual
   * - tim_lock_40msym
     - two channels at 5 samples per symbol, each fed every other cycle
     - bit-exact, lock and residual, items that meet an owed step
   * - tim_lock_spsmin
     - two channels at 64/31 samples per symbol at the holdoff limit
     - bit-exact, lock and residual, on-time strobes exactly 8 cycles apart
   * - tim_lock_rolloff
     - QPSK at roll-off 0.05 and 0.35 at 2.1 and 5 samples per symbol,
       +-500 ppm
     - bit-exact, lock and residual
   * - tim_clamp
     - two channels at +500 and -500 ppm, two at +1,500 and -1,500 ppm, all at
       4 samples per symbol
     - bit-exact; at +-500 ppm lock, residual and no integrator write at the
       bound from symbol 1500; at +-1,500 ppm lock, a residual peak below 0.1
       symbols and at least 100 writes at the bound from symbol 1500
   * - tim_gear
     - 8PSK at roll-off 0.05 and 0.20 at 4 samples per symbol and +-200 ppm,
       QPSK at roll-off 0.05, 8PSK at roll-off 0.10 with TIM_TRK = 14, and a
       hitless commit on each at strobe 3,200 that changes the modulation of
       the roll-off 0.05 channels and the roll-off class of the others
     - bit-exact, lock and residual at 4 samples per symbol, the code of every
       strobe, the integrator loaded at the shift, at least 500 strobes at the
       third gear on each channel with r = 1 and none on the others
   * - tim_power
     - identical symbols on two channels 26 dB apart
     - residual RMS within 0.005 symbols, integrator within 2e-4 samples, lock
       within 250 symbols of each other
   * - tim_flush_phases, tim_hitless_phases
     - tokens stepped through every phase of the strobe pattern
     - bit-exact, epochs and tokens, all six token phases hit
   * - tim_random
     - all channels, random rates, offsets, powers, loop codes, roll-offs,
       modulations and tokens
     - bit-exact, epochs and tokens
   * - tim_reset
     - as tim_random with three resets in mid-traffic
     - no output in reset, an item in the first cycle after it, bit-exact

The six token phases are: next strobe mid and hosted by the token item, next
strobe mid and not hosted, next strobe on-time and hosted, next strobe on-time
and not hosted, step owed, and step landing at the token item.

Measured by ``make test BUILD=small TEST=<test> SEED=1`` at the reset loop
codes (TIM_ACQ = 7, TIM_TRK = 8), roll-off 0.25 unless stated:

.. list-table::
   :header-rows: 1

   * - Samples per symbol
     - Offset (ppm)
     - Locked by symbol
     - Residual mean (symbols)
     - Residual RMS (symbols)
     - Residual peak (symbols)
   * - 64/31
     - +500, -500
     - 500, 500
     - 0.0003, 0.0007
     - 0.0057, 0.0063
     - 0.024, 0.024
   * - 2.1
     - +500, -500
     - 500, 500
     - 0.0005, 0.0008
     - 0.0055, 0.0057
     - 0.023, 0.023
   * - 2.5
     - +500, -500
     - 500, 500
     - 0.0006, 0.0009
     - 0.0087, 0.0094
     - 0.039, 0.034
   * - 4
     - +500, -500
     - 500, 500
     - 0.0006, 0.0010
     - 0.0056, 0.0064
     - 0.025, 0.024
   * - 5
     - +500, -500
     - 500, 500
     - 0.0005, 0.0007
     - 0.0045, 0.0047
     - 0.021, 0.019
   * - 4, 26 dB apart
     - +500
     - 500, 500
     - 0.0005, 0.0004
     - 0.0056, 0.0056
     - 0.024, 0.024
   * - 2.1, roll-off 0.05
     - +500
     - 750
     - 0.0003
     - 0.0084
     - 0.038
   * - 2.1, roll-off 0.35
     - -500
     - 500
     - 0.0002
     - 0.0051
     - 0.022
   * - 5, roll-off 0.05
     - -500
     - 750
     - 0.0001
     - 0.0078
     - 0.030
   * - 5, roll-off 0.35
     - +500
     - 500
     - 0.0006
     - 0.0035
     - 0.013
   * - 4, past the integrator bound
     - +1500, -1500
     - 500, 500
     - 0.0311, -0.0302
     - 0.0324, 0.0320
     - 0.054, 0.069

Roll-off 0.05 is the hardest case. Its detector gain is several times lower
than at 0.35 and its pattern noise higher, so it locks last. With seeds 1 to 16
of tim_lock_rolloff both of its channels lock by symbol 1250, the channel at
2.1 samples per symbol by symbol 500 to 1000 with a residual RMS of 0.0082 to
0.0097 symbols and a peak of at most 0.051, and the one at 5 samples per symbol
by symbol 750 to 1250 with an RMS of 0.0071 to 0.0096 and a peak of at most
0.044. Their residual means lie between -0.0008 and 0.0037 symbols.

The third gear lowers the loop gain further, and an 8PSK channel at roll-off
0.05 and 5 samples per symbol has the lowest loop gain per symbol. With both
roll-off 0.05 channels of tim_lock_rolloff set up as 8PSK in a copy of the
testbench and the run doubled to 8,000 symbols, the 5-sps channel reads a
residual mean of 0.0003 to 0.0055 symbols, an RMS of 0.0036 to 0.0089 and a
peak of at most 0.041 over seeds 1 to 16, and the 2.1-sps channel a mean of
0.0001 to 0.0022 and an RMS of 0.0030 to 0.0048. No test of the suite runs the
third gear at 5 samples per symbol.
