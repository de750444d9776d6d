mcd_ctl
=======

mcd_ctl holds the APB4 register file, the shadow and committed parameter sets
of every channel, the admission check, the token and gate control of every
channel, and the statistics. It is split into five modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - mcd_ctl_regs
     - APB4 slave, shadow banks, global registers, read multiplexer, ``pslverr``
   * - mcd_ctl_adm
     - request capture, write-order queue, admission, committed sets,
       matched-filter bank loads
   * - mcd_ctl_cls
     - hitless classification, steps and group delays of each accepted commit
   * - mcd_ctl_tok
     - commit and restart points, tokens, gates, lane moves, busy, epochs
   * - mcd_ctl_stat
     - STATUS, EVENT, MER, counters, interrupt, input-correction commit

The shadow sets are held in context RAM (see `Shadow banks`_) and every other
per-channel state in flip-flops. In this section t is the cycle in which the
access phase of the COMMIT (or IC_COMMIT) write completes, and "visible from
cycle c" means that a read whose access phase is in cycle c returns the new
value.

Ports
-----

The parameters are NUM_CHANNELS (N) and NUM_LANES (L). A per-channel or
per-lane vector holds channel n or lane l in field n or l (for example
``ctl_freq[32 n +: 32]``).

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
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - paddr
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - pwdata
     - in
     - 32
     - write data
   * - pstrb
     - in
     - 4
     - write byte strobes
   * - pprot
     - in
     - 3
     - ignored
   * - prdata
     - out
     - 32
     - read data
   * - pready, pslverr
     - out
     - 1, 1
     - APB4 response
   * - irq
     - out
     - 1
     - level interrupt
   * - in_vld, in_idx, in_ovr, in_ic_done
     - in
     - 1, 48, 1, 1
     - sample delivered by mcd_in, its index and flags
   * - ctl_ic_dc_i, ctl_ic_dc_q, ctl_ic_gain, ctl_ic_phase
     - out
     - 16
     - input-correction set of the last IC_COMMIT
   * - ctl_ic_commit
     - out
     - 1
     - one-cycle pulse, mcd_in takes the set
   * - ctl_tok_stb, ctl_tok_flush, ctl_tok_restart
     - out
     - N
     - token strobe of channel n with its flags
   * - ctl_tok_epoch
     - out
     - 4 N
     - epoch carried by the token
   * - ctl_gate
     - out
     - N
     - the tuner of channel n ignores its input
   * - ctl_freq
     - out
     - 32 N
     - committed FREQ
   * - ctl_cic_r, ctl_hb, ctl_sps
     - out
     - 7 N, 3 N, 20 N
     - committed DECIM fields
   * - ctl_mod
     - out
     - 2 N
     - committed modulation
   * - ctl_lane
     - out
     - N
     - active lane
   * - ctl_sync_en, ctl_sync_t
     - out
     - N, 6 N
     - committed MODE.SYNC_EN and T
   * - ctl_sync, ctl_loop, ctl_eq, ctl_agc
     - out
     - 32 N
     - committed SYNC, LOOP, EQ and AGC registers
   * - ctl_hold_w
     - out
     - 3 N
     - w of holdoff rule 2, saturated at 7
   * - ctl_mf_fstep
     - out
     - 32 N
     - hitless step S, signed
   * - ctl_mf_gdelay
     - out
     - 8 N
     - group delay G to mcd_mf in 2-sps items
   * - ctl_mf_load_vld, ctl_mf_load_ch, ctl_mf_load_rolloff, ctl_mf_load_lane
     - out
     - 1, 5, 6, 1
     - matched-filter bank load
   * - sched_ovf
     - in
     - N
     - elastic buffer overflow of channel n
   * - out_drop, out_half
     - in
     - N, N
     - symbol dropped by mcd_out, FIFO at half or below
   * - ctl_out_drop
     - out
     - N
     - one-cycle pulse, mcd_out enters drop mode for channel n
   * - demap_vld, demap_hdr
     - in
     - L, 13 L
     - demapper item of lane l
   * - demap_lock, demap_carlock, demap_track, demap_slip
     - in
     - L
     - flags of the demapper item
   * - demap_mer_vld, demap_mer_ch, demap_mer
     - in
     - L, 5 L, 16 L
     - MER report of a completed block

Register access
---------------

``pready`` is a register that the synchronized reset clears and the first
clock edge after reset sets, so it rises one cycle after the other ports leave
reset and an access in that first cycle takes one wait state. The synchronized
reset reaches only asynchronous reset pins in mcd_ctl. Every later access
completes in its access phase with no wait state. ``prdata`` and ``pslverr`` are decoded from ``paddr`` in the access phase
and are zero in every other cycle. A write takes effect at the end of its access
phase, so a read in the next access phase returns the new value.

An address is mapped when it is one of the global registers of the interface
specification (LANE1_LOAD only with two lanes) or an offset of a channel window
below NUM_CHANNELS. Every other address completes with ``pslverr`` high, reads
zero and changes nothing. ``pprot`` is ignored.

A write to a RW register honours ``pstrb`` per byte. W1 and W1C bits in a byte
lane whose strobe is low are written as zero. An RC counter is cleared by any
write access, whatever ``pstrb`` is, and a clear wins over an increment in the
same cycle. A write to a RO register is ignored without an error.

SAMPLE_IDX_LO returns ``in_idx`` + 1 of the last ``in_vld`` before the cycle
of the access phase. mcd_in delivers a sample MCD_IN_LATENCY (3) cycles after
acceptance, so a read whose access phase completes in cycle c returns the
number of samples accepted up to cycle c - 4.

Commit requests
---------------

A COMMIT write requests a commit for every bit n that is set, has its strobe
high and is below NUM_CHANNELS. In cycle t every requested channel is checked
for busy. A channel is busy from its request until its commit completes (see
`Busy`_), so a request of a channel that already has a request under evaluation
or a commit in flight is refused as busy. The outcome of a busy refusal is
visible from cycle t + 2. When the refused write overtakes the decision of the
channel's earlier request, the busy reason is written again when that decision
is made, so STATUS shows the outcomes in write order.

For every channel that is not busy the shadow bank that holds the current set
is frozen at the end of cycle t. The commit is evaluated and committed from this
bank, so a shadow write made after t never reaches it.

Shadow banks
------------

Every channel has two banks for its shadow set, and each bank holds the 164
writable bits of FREQ, DECIM, MODE, LOOP, SYNC, EQ and AGC as one word. The
banks of all channels are placed in one mcd_ram_1r1w of 2 x NUM_CHANNELS words.

A register access reads the current bank of the addressed channel in its setup
phase (and again in the wait cycle of the first access after reset), so the data
is ready in the access phase. The master must therefore keep ``paddr`` from the
setup phase to the access phase, as APB4 requires. A write merges the written
word into that set and writes the whole set back. When the current bank is
frozen for a request, the merged set is written to the other bank instead, which
then becomes the current bank. A bank that has not been written since reset
reads as the register reset values, because the RAM is not reset.

Admission reads the frozen bank of a request in cycle s, or in s + 1 when s is
the setup phase of a register access, and releases the bank in the cycle of the
read. Setup phases are at least two cycles apart, so s + 1 is always free. The
set is held for the checks in s + 2 and again from s + 3 to the decision. A
frozen bank is never written, so the admission read never meets a write of the
same word.

Write order
-----------

Every write with at least one request takes the next value of a 5-bit write
stamp, and each of its channels stores that stamp with a pending bit. A head
stamp names the oldest write with requests left. Admission starts the lowest
pending channel whose stamp equals the head, and moves the head on when it
starts the last channel of that write. A channel has at most one request at a
time, so at most NUM_CHANNELS writes are pending and the stamps never alias.
So requests start in write order, the bits of one write in ascending channel
order, and a write that arrives while another is evaluated is never merged
with it.

A request starts in cycle s = max(t + 1, s_prev + 2), where s_prev is the start
of the request before it. Back-to-back APB writes are two cycles apart, so a
stream of one-bit COMMIT writes never queues.

Admission
---------

Requests pass one shared datapath. Each stage holds a request for one cycle,
and because requests start at least two cycles apart, neighbouring stages never
hold requests in the same cycle and share their operators: one 7 x 20
multiplier (R x sps, then R x GD2[hb]), one contribution table (the new R, then
the committed R), one 23 x 14 multiplier (the two halves of abs(dFREQ) x P) and
one subtractor for each pair of division stages.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - s
     - selection, bank read
   * - s + 1
     - bank read when s is a setup phase
   * - s + 2
     - request and committed fields of the channel, FREQ-only difference, range
       checks (T included), R x sps, ceil(4096 / R), dFREQ
   * - s + 3
     - P, symbol-rate range, spacing, sync-word overlap, R x GD2[hb],
       ceil(4096 / C.R), abs(dFREQ)
   * - s + 4
     - load check and decision, lane loads, committed set, outcome
   * - s + 5, s + 6
     - step product halves, D2, numerator of G, matched-filter load in s + 5
   * - s + 7
     - step product
   * - s + 8
     - hitless decision, rounded step, division set-up
   * - s + 9 to s + 13
     - quotient bits 4 to 0 of G
   * - s + 14
     - classified commit to the token control

The outcome of a request is visible from cycle s + 5. A request alone is thus
visible from t + 6, and the last bit of a 32-bit write from t + 68.

For a channel with request set S and committed set C, the checks are made in
this order and the first one that fails gives the reason:

.. list-table::
   :header-rows: 1

   * - Reason
     - Refused when
   * - busy (4)
     - see `Commit requests`_
   * - range (3)
     - R < 2 or R > 64, hb > 4, sps < 135301 or sps > 327680 (Q4.16),
       roll-off < 5 or > 35, modulation code 3, lane >= NUM_LANES,
       P < 10 x 2^16 or P > 4000 x 2^16, or S.SYNC_EN with T < 17 or T > 32
   * - overlap (5)
     - S.SYNC_EN and overlap(S.SYNC) >= T
   * - spacing (2)
     - R x w < 8
   * - load (1)
     - L[S.lane] - old + ceil(4096 / S.R) > 3686

Here P = R x 2^hb x sps with sps in Q4.16, w = 2^hb x floor(sps x 31/32),
L[x] is the current load of lane x, and old is ceil(4096 / C.R) when C enables
the channel on S.lane, else 0. A request with MODE.OFF set skips the range,
overlap, spacing and load checks. ceil(4096 / R) comes from a constant table
over R.

The overlap check counts, for every shift s from 1 to 15, the pairs of SYNC
bits s apart that are equal (a_s) and the pairs that differ
(n_s = 32 - s - a_s), and refuses when any of them reaches T. The definition
runs over shifts 1 to 31, but a shift of 16 or more has at most 16 pairs and
cannot reach a T that passes the range check, so those shifts are left out
(MCD_CTL_OVL_LAST). The check works on the SYNC and MODE of the request set,
the same bank word as every other check, so no result is kept per channel and
a SYNC write in the access just before the COMMIT write is always included.
Each a_s is a balanced adder tree over the XNOR of the word and its shifted
copy, and the 30 comparisons with T are ORed into one bit, all between the s + 3
registers (SYNC, T and SYNC_EN of the request) and the s + 4 decision register.

Note that the spacing check cannot fail for a set that passes the range check.
R x 2^hb x sps >= 10 together with sps >= 64/31 already gives R x w >= 8 (the
tightest case is R = 2, hb = 0, sps = 5.0 with w = 4). The check is kept
because the interface specification lists it.

An accepted commit copies S into the committed set, increments the committed
epoch modulo 16, subtracts ceil(4096 / C.R) from L[C.lane] when C enabled the
channel, and adds ceil(4096 / S.R) to L[S.lane] unless S sets MODE.OFF. The
next request is checked against these new loads. LANEx_LOAD shows L[x]. A
refusal changes neither the committed set, the epoch nor the loads.

Committed fields
----------------

The committed vectors of the microarchitecture section are driven from the
committed set, with these derived fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ctl_lane
     - the active lane, which changes in the cycle after the token strobe of a
       commit that enables the channel or moves it
   * - ctl_hold_w
     - min(w, 7), see below for when it changes
   * - ctl_mf_fstep
     - S of the interface specification, signed, for a hitless commit, else 0
   * - ctl_mf_gdelay
     - G of the interface specification, in 2-sps items

ctl_hold_w takes the new value when the commit is classified, in cycle s + 14,
which is before the token strobe, and keeps it until the next commit. mcd_sched
latches it when the token item is granted, and the items of the old set still
in its elastic buffer keep the w of the previous token. The reset value is 2.
ctl_mf_fstep changes in cycle s + 9 and ctl_mf_gdelay in cycle s + 13, so every
field is stable before the strobe.

dFREQ is S.FREQ - C.FREQ as a 32-bit two's complement number. The commit is
hitless when C and S both enable the channel, the lane is unchanged, no
register of the set except FREQ differs between S and C, and
abs(dFREQ) x P <= 2814749767106, which is floor(0.01 x 2^48) because P carries
16 fraction bits. The product is formed with P split into two 14-bit halves and
abs(dFREQ) limited to 23 bits (a larger step is never hitless because
P >= 10 x 2^16). The coarse step is

.. code-block:: text

   S = sgn(dFREQ) x floor((abs(dFREQ) x P + 2^16) / 2^17)

which fits 26 bits signed for a hitless step and is sign-extended to 32. A
commit merged into a restart flushes whatever its classification (see
`Overflow and restart`_).

The delay to mcd_mf is computed for every accepted commit:

.. code-block:: text

   D2 = 5 (R - 1) + R x GD2[hb]                       input samples x 2
   G  = floor((D2 x 2^17 + P) / (2 P))                limited to 31

so G is D2 / 2 input samples in 2-sps items, rounded to the nearest item.
5 (R - 1) / 2 is the CIC group delay of the mcd_ddc section. GD2[hb] is twice
the mcd_chflt group delay at its input (16, 45, 95, 193 and 389 samples) plus
3 x 2^hb for the average interpolator delay of 1.5 samples at the mcd_tim input
(mcd_tim section), in CIC output samples. The latencies in cycles do not enter,
because the lane keeps the order of a channel's items. G is at most 25 for any
admitted set.

G comes from a five-stage restoring division. The constants are placed in
``mcd_ctl_defs.vh``:

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - GD2[0..4]
     - 35, 96, 202, 410, 826

Commit point and token
----------------------

A request of channel n loads a delay counter of the channel in cycle t, and the
channel is armed from cycle t + 67 on. Its token strobe is raised,
combinationally with ``in_vld``, in the first cycle from t + 67 with ``in_vld``
high in which the commit is also classified. The classification reaches the
token control in cycle s + 14, so the strobe comes with the ``in_vld`` of the
first sample accepted in cycle max(t + 64, s + 12) or later.

In the strobe cycle ``ctl_tok_flush``, ``ctl_tok_restart`` and
``ctl_tok_epoch`` are valid, and ``in_idx`` is recorded in CMT_IDX. What happens
at the commit point depends on the commit and on the state of the channel:

.. list-table::
   :header-rows: 1

   * - Commit
     - At the commit point
   * - enables a disabled channel
     - flushing token, gate released, ctl_lane set
   * - hitless
     - token with ``ctl_tok_flush`` low
   * - other change, same lane
     - flushing token
   * - moves a running channel to the other lane
     - gate for 256 samples (the commit point and the 255 after it), then a
       flushing token on the next sample, which is recorded in CMT_IDX
   * - sets MODE.OFF
     - no token, gate set, STATUS.EPOCH and STATUS.ENABLED change, commit
       complete
   * - any, channel gated for a drop or an overflow
     - merged into the restart, see `Overflow and restart`_

``ctl_tok_epoch`` is always the committed epoch, which for a restart without a
commit is the epoch the tuner already holds. ``ctl_gate[n]`` is high while the
channel is disabled, in a lane move, or gated for a drop or an overflow, and
also in the cycle of the commit-point sample of a lane move or a MODE.OFF
commit, so that this sample never enters the old lane. A
strobe issued while mcd_out is dropping the channel's symbols always carries
``ctl_tok_restart``, so that the drop ends.

Matched-filter bank loads
-------------------------

Every accepted commit that does not set MODE.OFF issues one load in the cycle
after its decision (``ctl_mf_load_vld`` with the channel, the committed roll-off
and the committed lane). Decisions come at most one per cycle, so loads never
collide, and the load precedes the strobe by at least 10 cycles. A commit that
sets MODE.OFF has no token and loads nothing.

Busy
----

A channel is busy from its request until its commit completes. A commit
completes:

* at the commit point, for a commit that sets MODE.OFF;
* when the first demapper item of the channel with the committed epoch leaves
  mcd_demap (``demap_vld``, ``demap_hdr``), for a flushing commit, including one
  merged into a restart;
* H = floor(G / 2) + 2 demapper items of the channel after that item, for a
  hitless commit. mcd_mf adds the step G items after the token, and a symbol
  leaving mcd_demap is made from lane items at least 2 per symbol later than the
  token item, so by the H-th symbol the step is in the coarse word and a second
  step cannot overtake it. A restart strobe of the channel before the H-th item
  ends the count and completes the commit.

A refused request is busy until its decision in cycle s + 4. An accepted one
stays in flight in mcd_ctl_adm until its classification reaches the token
control, which holds it from the next cycle on, so BUSY has no gap. The first
item with the committed epoch is the token item, or the restart item when the
token was lost behind a gate. STATUS.EPOCH takes the committed epoch from the
cycle after that item, also for a hitless commit, and EVENT.EPOCH is set one
cycle later. A refused request does not change busy for a commit already in
flight.

Overflow and restart
--------------------

Each channel is in one of five states:

.. list-table::
   :header-rows: 1

   * - State
     - Gate
     - Left when
   * - OFF
     - high
     - the commit point of a commit that enables the channel
   * - RUN
     - low
     - an OFF or lane-move commit point, ``out_drop``, ``sched_ovf``
   * - MOVE
     - high
     - 256 samples after entry, with a flushing token
   * - DROP
     - high
     - ``out_half[n]`` high, the restart decision
   * - WAIT
     - high
     - the restart point

``out_drop[n]`` in RUN moves the channel to DROP. ``out_drop[n]`` between a
restart strobe and the restart item leaving mcd_demap is counted but starts no
new drop, because mcd_out keeps dropping until that item. ``sched_ovf[n]`` in
RUN is the restart decision and moves the channel to WAIT directly, and
``ctl_out_drop[n]`` is pulsed in the next cycle so that mcd_out drops the
channel's symbols until the restart item.

The restart point is the ``in_vld`` of the first sample accepted at least 64
cycles after the restart decision, which is the first ``in_vld`` from cycle
d + 67 for a decision in cycle d. Whether a commit is merged is decided in the
cycle of that ``in_vld``. A commit is merged when it is classified and its
token not yet placed, or when its token is placed but the token item has not
left mcd_demap in an earlier cycle. A classified commit reaches the token
control in cycle s + 14 and counts from s + 15, which gives the s_k + 12 rule
of the interface specification (Overflow and restart). A commit classified
later is placed at its own commit point after the restart, and a commit whose
token item has already left mcd_demap keeps its commit point.

The strobe of a merged commit that is not yet placed waits for its own commit
point as well, so the restart point is the later of the two. A merged strobe
carries ``ctl_tok_restart``, ``ctl_tok_flush`` and the committed epoch, and the
point is recorded in CMT_IDX. Without a merged commit the strobe carries
``ctl_tok_restart`` and ``ctl_tok_flush`` with the current epoch, which the
tuner does not count as a token. The committed vectors can already hold a commit
that is accepted but not merged, so at such a restart every unit keeps its
active set and takes committed fields only on an item with tok. A merged commit
that sets MODE.OFF ends in OFF at the restart point with no strobe, and a merged
lane move passes through MOVE first and places its restart strobe on the sample
after the 256 gated ones. RST_IDX records every restart strobe and the OFF point
of a merged MODE.OFF, so CMT_IDX and RST_IDX of a merged commit read the same
sample.

A merged MODE.OFF leaves mcd_out dropping the channel, because no restart item
follows. The strobe of the next enabling commit therefore carries
``ctl_tok_restart`` and ends the drop, and its commit point is recorded in
RST_IDX as well as CMT_IDX.

A merged token can reach the lanes twice when the original token was still
inside them. The tuner raises tok only when ``ctl_tok_epoch`` differs from its
active epoch, so a second tok with the same epoch cannot be created there.

Status and statistics
---------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - STATUS.EPOCH
     - epoch of the last completed commit
   * - STATUS.LOCK, TRACK, CARLOCK
     - ``demap_lock``, ``demap_track`` and ``demap_carlock`` of the channel's
       latest demapper item, cleared when the channel is disabled
   * - STATUS.BUSY
     - from the request until completion, or until the outcome of a refusal
   * - STATUS.ENABLED
     - set at the commit point of an enabling commit, cleared at an OFF point
   * - STATUS.REFUSE
     - reason of the latest refusal, cleared by an accepted commit
   * - STATUS.GATED
     - state MOVE, DROP or WAIT
   * - STATUS.LANE
     - ctl_lane
   * - MER
     - ``demap_mer`` of the latest ``demap_mer_vld`` of the channel
   * - DROPS
     - 16-bit count of ``out_drop[n]`` pulses in [15:0]
   * - ERRS
     - 16-bit counts of ``demap_slip`` items and of ``sched_ovf[n]`` pulses
   * - OVR_COUNT
     - 32-bit count of ``in_ovr``

Counters saturate at their maximum. Demapper items of a disabled channel are
ignored. EVENT bits are set by: a refusal (REFUSED), a completion (EPOCH),
``out_drop`` (DROP), ``sched_ovf`` (OVERFLOW), a change of the lock bit (LOCK)
and ``demap_slip`` (SLIP). A change of CARLOCK alone sets no event.
EVENT.REFUSED is set by the edge that writes STATUS.REFUSE, at the end of the
decision cycle s + 4 or, for a busy refusal, of t + 1. When both lanes report
one channel in one cycle, the higher lane is taken. ``irq`` is combinational
from the event and enable registers.

Input correction
----------------

IC_DC and IC_IQ are shadow registers. An IC_COMMIT write copies them to
``ctl_ic_*`` at the end of cycle t and raises ``ctl_ic_commit`` for one cycle
in cycle t + 64. A second IC_COMMIT before that cycle replaces the set and
restarts the delay. ``in_ic_done`` records ``in_idx`` in IC_IDX and sets
GLB_EVENT[0].

Reset
-----

Reset returns every register to the value of the interface specification,
every channel to OFF with epoch 0, both lane loads to zero and every committed
set to the register reset values with MODE.OFF set.

Assertions
----------

``mcd_ctl_chk`` asserts that:

* ``pready`` is low in reset and high from the second cycle after it
* every access phase follows a cycle with ``psel`` high and the same ``paddr``
* admission reads the bank RAM only outside setup phases and only frozen banks,
  no write reaches a frozen bank, and no read meets a write of the same word
* ``prdata`` and ``pslverr`` are zero outside an access phase and ``irq`` is
  low in reset
* a token strobe comes only with ``in_vld``, and a restart strobe also flushes
* the lane loads never exceed 3686
* every refusal reads EVENT.REFUSED and a nonzero STATUS.REFUSE in the cycle
  after its decision, and a busy refusal reads them, with reason 4, in t + 2
* a request that passes the range check has a T of 17 to 32 when SYNC_EN is
  set, and its overlap bit equals the overlap over all 31 shifts, computed in
  the checker, compared with T
* a request with the overlap bit set is never accepted, unless it sets MODE.OFF
* ``ctl_sync``, ``ctl_sync_en`` and ``ctl_sync_t`` of a channel change only in
  the cycle after an accepted decision of that channel
* STATUS.LOCK and STATUS.CARLOCK are low from the second cycle of a disabled
  channel
* ``ctl_mf_load_vld`` names a channel below NUM_CHANNELS, and so does every
  admission read of a shadow bank
* ``in_ic_done`` implies ``in_vld``, and ``ctl_ic_commit`` is one cycle long

Verification
------------

The bench in ``dv/unit/ctl`` drives mcd_ctl alone. A model of mcd_in delivers
the accepted samples with random gaps, and the bench stands in for the lanes
and mcd_out, so it sends demapper items and pulses ``sched_ovf``, ``out_drop``
and ``in_ovr`` as a test needs them. Expected values come from the bench's own
arithmetic, written from the interface specification.

``ctl_counters`` brings up three neighbouring channels and drives the slip
items, ``sched_ovf`` and ``out_drop`` of the middle one, one per cycle each,
started 1,000 cycles apart so that the three counts reach 65,535 in turn.
ERRS and DROPS are read after every step and must equal the counts exactly,
from two below saturation one count at a time to one past it, and after
1,000 more. A write with every strobe low then clears the saturated ERRS, a
write whose access phase meets a drop clears the saturated DROPS, and writes
that meet a slip and an overflow clear ERRS below saturation. Each neighbour
gets one slip item in between and must read exactly that count, with its
gate low throughout and no token strobe or ``ctl_out_drop`` of its own.
OVR_COUNT is not taken to saturation, because that needs 2^32 - 1 overrange
samples.

Area
----

``make synth BUILD=small UNIT=mcd_ctl`` gives these figures for the small build
(8 channels, one lane):

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flip-flops
     - Setup slack (ps)
   * - mcd_ctl_regs, without the bank register files
     - 4,873
     - 131
     - 1,458.5
   * - mcd_ctl_adm with mcd_ctl_cls
     - 21,314
     - 3,073
     - 849.5
   * - mcd_ctl_tok
     - 6,596
     - 1,192
     - 1,414.7
   * - mcd_ctl_stat
     - 4,370
     - 785
     - 1,041.5
   * - mcd_ctl
     - 37,153
     - 5,181
     - 849.5

The slack is that of the slow corner before placement. The shadow banks
(16 words of 164 bits) are built from four 32x46 register files. Most of the
cells are taken by the committed sets (1,312 flip-flops), which drive the
committed vectors of every channel at once, by CMT_IDX and RST_IDX of every
channel (768 flip-flops) and by the counters. The worst path of mcd_ctl_adm
lies in mcd_ctl_cls, so the overlap check between the s + 3 and s + 4
registers has at least 849.5 ps of slack.
