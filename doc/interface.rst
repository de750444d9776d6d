Interface specification
=======================

mcd demodulates up to 32 BPSK, QPSK or 8PSK carriers from one complex baseband
stream. Samples arrive on an AXI4-Stream port at one complex sample per clock,
every channel is tuned and decimated on its own, and the decimated samples of
all channels share one or two back-end lanes. Soft decisions leave on a second
AXI4-Stream port, tagged with the channel, the configuration epoch and the lock
state. Firmware configures the block through an APB4 register file.

This document specifies what is seen at the ports and in the registers. The
arithmetic of each unit is given in the unit sections (``doc/units``), and the
lane item format and the unit interfaces in ``doc/microarchitecture.rst``.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1

   * - Build
     - NUM_CHANNELS
     - NUM_LANES
     - Use
   * - small
     - 8
     - 1
     - simulation, synthesis, place and route unit by unit
   * - large
     - 32
     - 2
     - simulation and synthesis, and place and route unit by unit at
       8 channels with both lanes (large8)
   * - formal
     - 4
     - 1 and 2
     - SymbiYosys proofs of the scheduler

Channels are numbered from 0 to NUM_CHANNELS - 1 and lanes from 0 to
NUM_LANES - 1.

Ports
-----

Every port is synchronous to the rising edge of ``clk``. Inputs are sampled at
the edge and outputs change after it, so every port takes a separate input and
output delay in the constraints.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - clock, equal to the input sample rate (400 MHz in the reference flow)
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low, release synchronized inside
   * - s_axis_tvalid
     - in
     - 1
     - input sample valid
   * - s_axis_tready
     - out
     - 1
     - high from the second cycle after reset ends, no backpressure after that
   * - s_axis_tdata
     - in
     - 32
     - I in [15:0], Q in [31:16], two's complement
   * - s_axis_tuser
     - in
     - 1
     - overrange flag of the sample, counted in OVR_COUNT
   * - m_axis_tvalid
     - out
     - 1
     - output symbol valid
   * - m_axis_tready
     - in
     - 1
     - output backpressure
   * - m_axis_tdata
     - out
     - 24
     - soft decisions of one symbol, see `Output stream`_
   * - m_axis_tdest
     - out
     - 5
     - channel number
   * - m_axis_tuser
     - out
     - 7
     - [3:0] epoch, [4] lock, [5] restart mark, [6] slip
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
     - read data, zero outside a read access
   * - pready
     - out
     - 1
     - high from the second cycle after reset ends, so every later access has no wait state
   * - pslverr
     - out
     - 1
     - high in the access phase of an access to an unmapped address
   * - irq
     - out
     - 1
     - level interrupt, see `Interrupts`_

Port timing
~~~~~~~~~~~

The block is signed off with the port environment below. Port delays are
measured from the clock arrival at the block's flops. ``rst_n`` is not timed in
``mcd_top``, because it reaches only the asynchronous pins of the reset
synchronizer.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - clock period
     - 2.5 ns
   * - input delay, max and min
     - 500 ps and 50 ps
   * - output delay, max and min
     - 500 ps and 50 ps
   * - driving cell of every input except ``clk``
     - BUFx2_ASAP7_75t_R
   * - load on every output
     - 4 fF

Clock and reset
---------------

The block has one clock domain. ``rst_n`` asserts asynchronously and its release
passes a two-stage synchronizer. The logic takes its reset from the second
synchronizer flop alone, so it always leaves reset on a clock edge, the second
rising edge of ``clk`` after ``rst_n`` rises. From the assertion of ``rst_n``
until that edge, ``s_axis_tready``, ``pready``, ``m_axis_tvalid``, ``pslverr`` and
``irq`` are low, and no transfer is accepted on any port. In the first cycle
after that edge the output port accepts transfers. ``s_axis_tready`` and
``pready`` are registers that the next edge sets, so they rise one cycle later.
The first sample therefore waits one cycle, and an APB access in the first
cycle after reset completes with one wait state.
``m_axis_tdata``, ``m_axis_tdest`` and ``m_axis_tuser`` are not reset and have
no defined value while ``m_axis_tvalid`` is low.

Reset returns every register to its reset value, clears the sample index, every
epoch, every counter and every FIFO, and leaves every channel disabled. The
contents of the context RAMs are not reset. A channel's contexts are written by
the flush of the commit that enables it before any of them is read.

Input stream
------------

A sample is accepted in every cycle with ``s_axis_tvalid`` high while the block
is out of reset. A cycle without ``s_axis_tvalid`` carries no sample for any
channel, and every NCO, decimator and index in the block advances per accepted
sample. The first sample accepted after reset has index 0, and the index counts
every accepted sample in 48 bits (SAMPLE_IDX). Commit and restart points are
recorded as indices of accepted samples.

Output stream
-------------

Each beat carries the soft decisions of one symbol of one channel. Symbols of
one channel leave in order. The order between channels is free (the output
serves the channels with a waiting symbol in round-robin order).

.. list-table::
   :header-rows: 1

   * - Bits
     - Content
   * - [7:0]
     - LLR of label bit 0, sign-extended from 6 bits
   * - [15:8]
     - LLR of label bit 1 (QPSK, 8PSK), else zero
   * - [23:16]
     - LLR of label bit 2 (8PSK), else zero

An LLR is a 6-bit two's complement value from -31 to +31. A positive value
favours a 0 bit. The labels are Gray coded on these points:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Point of label b (b2 b1 b0)
   * - BPSK
     - b0 = 0 at phase 0, b0 = 1 at phase pi
   * - QPSK
     - I sign from b0 and Q sign from b1, positive for 0, at (+-1 +-j)/sqrt(2)
   * - 8PSK
     - phase k pi/4 for labels 000, 001, 011, 010, 110, 111, 101, 100 at k = 0 to 7

The sync word sends bit value 0 as the point of label 0 and bit value 1 as the
point opposite it (BPSK label 1, QPSK label 11, 8PSK label 110), first symbol
from bit 31.

TUSER carries the epoch the symbol was made in, the channel's lock state when
the symbol left the carrier loop, a restart mark on the first symbol made after
a restart (see `Overflow and restart`_), and the slip flag.

Lock
~~~~

The carrier lock means that the carrier loop holds the constellation still on
its decisions. It is set on a symbol when the loop has stepped to its tracking
gain, the last 256-symbol window spent in tracking had a coherent measure of at
least 80 of 256, the loop frequency agrees with the modulation-independent
estimate and the total frequency lies in the pull-in range. These conditions
set the carrier lock. In carrier lock only the frequency agreement is checked
again, against a bound 5/4 as wide, so a locked channel keeps the carrier lock
through hitless steps, also past the edge of the pull-in range. The carrier
lock is cleared only when the magnitude of the coherent measure stays below 64
of 256 for two windows in a row (the carrier is gone or buried), when four
slips of one sign follow each other within 1,984 symbols, or when the
frequency agreement fails at four lock checks in a row (a loop held on another
candidate of the frequency estimate), and the channel then restarts
acquisition. After the carrier disappears at symbol k, the carrier lock is
clear from symbol k + 767 on, unless noise passes the threshold, which happens
in about one window in 100. A channel without carrier lock also restarts after
two such windows of its loop, and at its third lock check (symbol 4100 of an
acquisition for BPSK and QPSK, 8196 for 8PSK). The rules, with the time table
of an acquisition, are in the mcd_car unit specification (sections "Gear
shift", "Lock detector" and "Slip detector").

LOCK (TUSER[4] and STATUS.LOCK) is the carrier lock when MODE.SYNC_EN is clear.
With MODE.SYNC_EN set, LOCK means carrier lock and a frame of the sync word
confirmed since the carrier lock was set. Two finds of the word under the same
rotation give a tentative frame period, their distance (up to 65,535
symbols), and from then on the correlator compares only the window that ends
one period after the last expected word (frame lock). A find in that window
confirms the period. LOCK rises on the symbol after the first such find on or
after the symbol that set the carrier lock, and it holds for as long as the
carrier lock holds. Four missed words in a row end the frame lock, and the
correlator searches again, with LOCK kept. STATUS.CARLOCK is the carrier lock
alone. Both STATUS bits are taken from the channel's latest symbol that left
mcd_demap, in the same cycle. A missing word never fails a lock check and
never restarts acquisition, because the lock checks, the restarts and the
loss-of-lock rules all use the carrier lock. With the word enabled the lock
time is the carrier lock time plus the frames up to the third word found
after it, or more when a word is missed between them. At QPSK Es/N0 6 dB,
T = 30 and a frame of 256 symbols, LOCK is set by symbol 10,144 of an
acquisition with a probability of at least 1 - 10^-4 (mcd_car unit
specification, sections "Frame flywheel" and "LOCK with the word").

In AWGN with the reset LOOP value, the carrier lock is set and held down to
Es/N0 of -1.5 dB for BPSK, 5.0 dB for QPSK and 11.0 dB for 8PSK, and every
acquisition of the search locked within 4,000 symbols down to -1.0 dB for BPSK
and 5.5 dB for QPSK, and within 4,700 symbols down to 11.5 dB for 8PSK (the
lock floor runs of the double-precision model at roll-off 0.20 with the sync
word off, mcd_car unit specification, section "Lock threshold").

A slip is a turn of the derotated constellation by 2 pi/M relative to its
decisions, counted with its sign while the channel is in carrier lock. The slip
flag (TUSER[6]) is set on the symbol at which the carrier loop counts the slip,
which is the same event that increments ERRS[15:0] and sets EVENT.SLIP. The
detector counts a turn once it has passed three quarters of a sector, at the
end of the 64-symbol window in which it did. The correlator turns the channel
back by the rotation of a find that falls on the expected word in frame lock,
or of a find that restores the frame lock exactly one confirmed period after
the previous find. Such a turn counts a slip when LOCK was set before it. A
carrier jump counts exactly one slip whichever of the two sees it first. A
turn counts nothing when the detector has already counted that jump, and the
detector counts nothing when a turn in its direction has counted it within the
last 1,984 symbols (mcd_car unit specification, section "Slip detector"). No
other find turns the channel, so a frame lock set on a new period turns
nothing until its first expected word is found. Isolated slips keep the lock. A hitless step of 1% of
Rs counts no slip.

Registers
---------

Every register is 32 bits wide. A write honours ``pstrb``, so a byte lane whose
strobe is low keeps its value (or writes zeros to W1 and W1C bits). An RC
register is cleared by any write, whatever ``pstrb`` holds. Reserved
bits read as zero. An access to an address that is not listed, or to the window
of a channel at or above NUM_CHANNELS, or to LANE1_LOAD in a build with one
lane, completes with ``pslverr`` high, returns zero and changes nothing.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4D434401
     - block identity
   * - 0x004
     - BUILD
     - RO
     - build
     - [5:0] NUM_CHANNELS, [9:8] NUM_LANES
   * - 0x008
     - COMMIT
     - W1
     - 0
     - bit n starts a commit of channel n, reads zero
   * - 0x00C
     - IRQ_STATUS
     - RO
     - 0
     - bit n is the OR of CHn_EVENT
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - bit n enables channel n onto irq
   * - 0x014
     - IC_COMMIT
     - W1
     - 0
     - bit 0 commits the input-correction shadow set, reads zero
   * - 0x018
     - IC_DC
     - RW
     - 0
     - [15:0] DC offset of I, [31:16] of Q, signed input LSBs
   * - 0x01C
     - IC_IQ
     - RW
     - 0x00004000
     - [15:0] Q gain in Q2.14, [31:16] I-into-Q phase term in Q1.15
   * - 0x020
     - GLB_EVENT
     - W1C
     - 0
     - [0] input-correction commit took effect
   * - 0x024
     - GLB_ENABLE
     - RW
     - 0
     - [0] enables GLB_EVENT[0] onto irq
   * - 0x028
     - OVR_COUNT
     - RC
     - 0
     - overrange samples, saturating, cleared by any write
   * - 0x030
     - IC_IDX_LO
     - RO
     - 0
     - index of the sample at which the last input-correction commit took effect, [31:0]
   * - 0x034
     - IC_IDX_HI
     - RO
     - 0
     - the same, [47:32] in [15:0]
   * - 0x038
     - SAMPLE_IDX_LO
     - RO
     - 0
     - number of samples accepted up to cycle c - 4, where c is the cycle in which
       the read's access phase completes, [31:0]; a read latches [47:32]
   * - 0x03C
     - SAMPLE_IDX_HI
     - RO
     - 0
     - [47:32] as latched by the last read of SAMPLE_IDX_LO
   * - 0x040
     - LANE0_LOAD
     - RO
     - 0
     - committed load of lane 0 in 1/4096 of the input rate
   * - 0x044
     - LANE1_LOAD
     - RO
     - 0
     - committed load of lane 1, large build only

Channel registers
~~~~~~~~~~~~~~~~~

Channel n has a window at 0x100 + 0x40 n. FREQ, DECIM, MODE, LOOP, SYNC, EQ and
AGC are shadow registers. A write changes only the shadow set, and a commit
copies the shadow set into the committed set that the datapath will use.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - FREQ
     - RW
     - 0
     - NCO phase step per input sample in 2^-32 cycles; the tuner moves +FREQ to zero
   * - 0x04
     - DECIM
     - RW
     - 0x40000108
     - [6:0] CIC ratio R, [10:8] halfband count, [31:12] samples per symbol in Q4.16
   * - 0x08
     - MODE
     - RW
     - 0x1E001401
     - [1:0] modulation, [13:8] roll-off in percent, [16] lane, [17] sync-word enable, [29:24] sync threshold T, [31] off
   * - 0x0C
     - LOOP
     - RW
     - 0x00408784
     - [3:0] carrier acquisition, [7:4] carrier tracking, [11:8] timing acquisition, [15:12] timing tracking, [23:16] gear-shift tolerance in 1/256 of the next code's hold-in range
   * - 0x10
     - SYNC
     - RW
     - 0x1ACFFC1D
     - 32-symbol sync word, bit 31 first
   * - 0x14
     - EQ
     - RW
     - 0x000000AA
     - [3:0] CMA step, [7:4] LMS step, [8] freeze taps
   * - 0x18
     - AGC
     - RW
     - 0x00062000
     - [15:0] target amplitude, [19:16] rate
   * - 0x1C
     - STATUS
     - RO
     - 0
     - [3:0] epoch, [4] lock, [5] tracking, [6] busy, [7] enabled, [10:8] refusal reason, [11] gated, [12] active lane, [13] carrier lock
   * - 0x20
     - MER
     - RO
     - 0
     - [15:0] modulation error ratio in dB, Q8.8
   * - 0x24
     - CMT_IDX_LO
     - RO
     - 0
     - sample index of the last commit point, [31:0]
   * - 0x28
     - CMT_IDX_HI
     - RO
     - 0
     - the same, [47:32] in [15:0]
   * - 0x2C
     - RST_IDX_LO
     - RO
     - 0
     - sample index of the last restart point, [31:0]
   * - 0x30
     - RST_IDX_HI
     - RO
     - 0
     - the same, [47:32] in [15:0]
   * - 0x34
     - DROPS
     - RC
     - 0
     - [15:0] symbols dropped by the output, at a full FIFO or while the channel
       waits for its restart, saturating, cleared by any write
   * - 0x38
     - ERRS
     - RC
     - 0
     - [15:0] cycle slips, [31:16] items dropped by the elastic buffer,
       saturating, cleared by any write
   * - 0x3C
     - EVENT
     - W1C
     - 0
     - [0] refused, [1] new epoch, [2] drop, [3] overflow, [4] lock change, [5] slip

Modulation codes are 0 for BPSK, 1 for QPSK and 2 for 8PSK. The LOOP codes and
the EQ and AGC fields are defined in the unit sections of mcd_tim, mcd_eq and
mcd_car. The refusal reasons are 0 none, 1 lane load, 2 symbol spacing,
3 field out of range, 4 busy and 5 sync-word overlap.

MODE.T is the sync threshold, the number of the 32 symbols of the word that must
match for the word to be found. Its legal values are 17 to 32 and its reset
value is 30. T is checked only while MODE.SYNC_EN is set. Without SYNC_EN any
value is accepted and delivered to mcd_car, where it has no effect. Like every
other field, T reaches the datapath only through a commit, so a write of MODE
alone changes nothing until the next commit is accepted.

With the reset word, T = 22 is recommended for 8PSK and for QPSK with frames of
up to 4,096 symbols (23 with longer frames), and for BPSK T = 28 with frames of
up to 256 symbols, 29 with frames of up to 16,384 and 30 with longer frames.
Another word needs T above its overlap by a margin that grows with the shift of
the overlap. A BPSK channel below T = 26 can set LOCK on inverted data, and at
T = 26 and 27 it still does so in 1e-4 to 3e-3 of its acquisitions with frames
of 256 to 4,096 symbols, and more often with longer frames (mcd_car unit
specification, section "Choosing T").

The symbol rate of a channel is fs / (R x 2^hb x sps), where fs is the input
sample rate. The register header ``sw/mcd_regs.h`` gives the offsets and field
macros. Its value macros fill every field, so the bring-up of the requirements
(channel 5 at +23.4375 MHz, 6.25 Msym/s, 8PSK, roll-off 0.20, lane 1) is:

.. list-table::
   :header-rows: 1

   * - Register
     - Value
   * - CH5_FREQ
     - 0x0F000000
   * - CH5_DECIM
     - 0x40000108 (R = 8, one halfband, 4.0 samples per symbol)
   * - CH5_MODE
     - 0x1E031402 (8PSK, 20 percent, lane 1, sync word on, T = 30)
   * - CH5_LOOP
     - 0x00408784 (the reset value)
   * - COMMIT
     - 0x00000020

Commits
-------

Writing 1 to bit n of COMMIT requests a commit of channel n. Let t be the cycle
in which the access phase of that write completes. A bit whose channel is busy
in cycle t (see `Busy`_) is refused as busy at once. Every other set bit below
NUM_CHANNELS with its strobe high becomes a request, and the channel's shadow
set is latched in cycle t, so shadow writes made after t affect only the next
commit. Every check of the request, the overlap check included, is made on that
latched set, so a SYNC or MODE write that completes before t is part of the
request also when the COMMIT write follows it with no idle cycle.

Admission evaluates the requests one at a time in write order: the requests of
earlier writes first, and the requests of one write in ascending channel order.
Each request is checked against the lane loads left by every accepted request
before it in that order. Let request k belong to a write in cycle t_k. Its
evaluation starts in cycle

.. code-block:: text

   s_k = max(t_k + 1, s_(k-1) + 2)

and its outcome is visible in STATUS, EVENT, IRQ_STATUS and LANEx_LOAD from
cycle s_k + 5 on. An APB write takes at least two cycles, so back-to-back
COMMIT writes of one bit each never wait. A request that meets an idle
admission starts in t + 1 and is visible from t + 6, and bit 31 of a write that
sets all 32 bits is visible from t + 68.

Admission refuses a commit, in this order of precedence, when:

1. busy (4): the channel is busy in cycle t;
2. range (3): a field of the shadow set is out of range (R outside 2 to 64, more
   than four halfbands, samples per symbol outside 64/31 to 5.0, roll-off outside
   5 to 35, modulation code 3, a lane at or above NUM_LANES, a symbol rate outside
   fs/4000 to fs/10, which is 0.1 to 40 Msym/s at 400 MHz, or, with MODE.SYNC_EN
   set, a T outside 17 to 32);
3. overlap (5): MODE.SYNC_EN is set and the overlap of SYNC is T or more;
4. spacing (2): R x w is below 8, where w = 2^hb x floor(sps x 31/32);
5. load (1): the lane load with this channel would exceed 3686/4096 of fs
   (360 MS/s at 400 MHz), where each enabled channel adds ceil(4096/R) to its
   lane.

The overlap measures how well the word matches a shifted copy of itself or of
its complement. For a shift s from 1 to 31, let a_s be the number of j from 0
to 31 - s with SYNC[j + s] = SYNC[j], and n_s = 32 - s - a_s the number of
those pairs that differ. The overlap is the largest of a_s and n_s over all
shifts. A word whose overlap reaches T is found early, under a wrong rotation,
in most frames, so such a pair of SYNC and T is refused. The reset word
0x1ACFFC1D has an overlap of 20 (a_1 = 20), so it is accepted for T from 21 to
32, and 0x0F0F0F0F has an overlap of 28 (n_4 = 28) and is accepted for T of 29
and above.

With these range limits every commit with R x w below 8 is already refused as
out of range, so reason 2 is not reported. The spacing check is kept because it
is the rule the scheduler relies on. A commit that sets MODE.OFF is refused only
when busy. A commit that changes a channel's lane frees its load on the old lane
when it is accepted. A request refused for overlap adds no load, so the next
request of the same write is checked against the loads without it.

A refused commit changes neither the committed set, the epoch nor the loads. It
writes the reason into STATUS.REFUSE and sets EVENT.REFUSED, so irq rises when
the channel's IRQ_ENABLE bit is set. A busy refusal is visible from t + 2. When
it overtakes the evaluation of the channel's own earlier request, STATUS.REFUSE
is written to 4 again when that request's outcome becomes visible, so STATUS
shows the outcome of the later write. An accepted commit clears STATUS.REFUSE,
latches the request as the committed set, increments the channel's epoch
modulo 16 and adds its load to its lane.

Two commits that race for the last capacity of a lane resolve as follows:

.. list-table::
   :header-rows: 1

   * - Case
     - Accepted
     - Refused
   * - both bits in one COMMIT write
     - the lower channel
     - the higher channel, reason 1
   * - bits in two COMMIT writes, in any cycles
     - the channel of the earlier write, whatever the channel numbers
     - the channel of the later write, reason 1

The refused channel reads STATUS.REFUSE = 1, STATUS.BUSY = 0 and EVENT.REFUSED
= 1 from cycle s_k + 5 of its own request, and the accepted channel reads
STATUS.REFUSE = 0 and STATUS.BUSY = 1.

Commit point and token
~~~~~~~~~~~~~~~~~~~~~~

The commit point of an accepted request is the first sample accepted on
``s_axis`` in cycle max(t + 64, s_k + 12) or later. That is t + 64 unless the
request starts after t + 52, which takes at least 26 requests ahead of it in
admission (for example bits 26 to 31 of a write that sets all 32). The commit
point is recorded in CMT_IDX. The token rides that sample, and
every stage switches to the committed set as the token passes it. When the
token leaves the demapper, STATUS.EPOCH shows the new epoch, and EVENT.EPOCH is
set in the next cycle. Output symbols made from samples before the token carry
the old epoch and those after it the new one, and no symbol is made from
samples of both epochs unless the commit is hitless.

A commit is hitless when the channel stays enabled on the same lane and only
FREQ changes, by at most 1% of the symbol rate, which is
abs(dFREQ) x P <= 2814749767106 = floor(0.01 x 2^48). Here dFREQ is the new
FREQ minus the committed FREQ as a 32-bit two's complement number, and
P = R x 2^hb x SPS, with SPS the Q4.16 field of DECIM, is the number of input
samples per symbol in Q.16. The NCO phase is continuous, and every loop and
delay line keeps its state. Every other commit flushes. The token then clears
every context of the channel as it passes, restarts acquisition, and resets the
tuner's NCO phase, CIC state and decimation phase at the commit point. The
first commit that enables a channel always flushes.

A hitless step is applied to the frequency word of the coarse derotator at the
input of mcd_mf, in 2^-32 cycles per 2-sps item. The step and its delay are

.. code-block:: text

   S  = sgn(dFREQ) x floor((abs(dFREQ) x P + 2^16) / 2^17)
   D2 = 5 (R - 1) + R x GD2[hb],  GD2 = 35, 96, 202, 410, 826 for hb = 0 to 4
   G  = floor((D2 x 2^17 + P) / (2 P))

S is dFREQ x R x 2^hb x sps / 2 rounded to the nearest integer, halves away
from zero. A higher FREQ moves the carrier at the derotator down by S per item,
and S is added to the word in the same way as a coarse estimate. G is the group
delay from the mixer to mcd_mf in 2-sps items, rounded to the nearest item. D2
is twice that delay in input samples: 5 (R - 1) / 2 for the CIC, R times the
mcd_chflt group delay at its input (16, 45, 95, 193 and 389 samples for hb = 0
to 4), and R x 2^hb x 1.5 for the average delay of the mcd_tim interpolator.
Counting the token item at the mcd_mf input as item 0, S is added at item G,
and item G + 1 is the first item that the new word turns. G is at most 25 for
an admitted set. The bring-up set of the example above (R = 8, hb = 1,
sps = 4.0, P = 2^22) has D2 = 803 and G = 13, and a step of dFREQ = +1000 gives
S = +32000.

A hitless commit made while the channel acquires keeps its coarse estimate. An
estimate that is on its way back to mcd_mf when the token passes is still
applied, and both it and the step are added to the word.

A commit that sets MODE.OFF gates the channel's input from the commit point.
STATUS.EPOCH and STATUS.ENABLED change together with BUSY, from cycle a + 4,
where a is the cycle in which the commit-point sample was accepted, and
EVENT.EPOCH is set in the next cycle. The symbols already in the lanes are
delivered with the old epoch. A commit that moves a channel to the other lane
gates its input for 256 samples from the commit point, so that the old lane
drains, and restarts it on the new lane with a flush at the first sample after
that. That sample is recorded as the commit point. CMT_IDX changes once, to
that sample.

Busy
~~~~

STATUS.BUSY of a channel is set by a request in cycle t, so it reads 1 from
cycle t + 1 on, and a COMMIT write that finds it set is refused as busy. A busy
refusal leaves BUSY and the channel's commit in flight unchanged. BUSY reads 0
from the cycle after the event that completes the commit:

.. list-table::
   :header-rows: 1

   * - Commit
     - BUSY is cleared by
   * - refused for range, overlap, spacing or load
     - the decision in cycle s_k + 4, so BUSY reads 0 together with the reason
   * - flushing, including the first enable
     - the token item leaving mcd_demap, together with STATUS.EPOCH
   * - hitless
     - the H-th item of the channel leaving mcd_demap after the token item, with
       H = floor(G / 2) + 2, by which time mcd_mf has added the step, or
       a restart point of the channel that comes first (cycle a + 4 as for
       MODE.OFF)
   * - lane move
     - the token placed after the 256 gated samples leaving the demapper of the
       new lane
   * - MODE.OFF
     - the commit point, so BUSY reads 0 from cycle a + 4
   * - merged into a restart
     - the restart item, which carries the committed epoch, leaving mcd_demap,
       or the restart point (cycle a + 4 as above) for a merged MODE.OFF

An item of the channel leaves mcd_demap no later than the cycle in which its
symbol is presented on ``m_axis``. So STATUS.EPOCH has advanced and BUSY has
cleared (for a flushing commit or a lane move) by the time the first symbol of
the new epoch is presented, and BUSY of a hitless commit has cleared by the
time the H-th symbol after it is presented, for symbols that are not dropped.

Overflow and restart
--------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Report
   * - output FIFO of a channel full
     - the symbol is dropped, the channel's input is gated and its later symbols
       are dropped until its FIFO has drained to half, then the channel restarts
     - DROPS, EVENT.DROP
   * - elastic buffer of a channel full
     - the item is dropped together with every later item of the channel up to
       its restart item, the channel's input is gated, and the restart follows
       at once
     - ERRS, EVENT.OVERFLOW
   * - input overrange flag
     - none in the datapath
     - OVR_COUNT

A restart is a flush at a restart point. For a restart decision in cycle d the
restart point is the first sample accepted in cycle d + 64 or later, here called
x. The restart resets the tuner and every context of the channel, restarts
acquisition and keeps the epoch. The first symbol after it carries the restart
mark in TUSER. Every restart point is recorded in RST_IDX. Other channels are
never affected.

An accepted commit of the channel (request k, written in cycle t) is merged into
the restart when both of these hold, where a is the cycle in which x is
accepted:

1. s_k + 12 is not later than a;
2. the commit's token item has not left mcd_demap before cycle a + 3, because
   the token has not been placed yet (its commit point fell while the channel
   was gated) or because the item is still in the lanes, was lost behind the
   gate or was dropped by the elastic buffer.

The restart point of a merged commit is x, or the commit's own commit point when
that is later. The restart then carries the committed set and the new epoch,
always flushes, and is recorded in both CMT_IDX and RST_IDX. A merged commit
that sets MODE.OFF switches the channel off at the restart point with no token,
as at the commit point of any MODE.OFF commit, and RST_IDX still records that
point. A merged lane move gates the channel for 256 samples from the restart
point and restarts it on the new lane at the next sample, which CMT_IDX and
RST_IDX both record.

A commit that is not merged is placed at its own commit point. This is the case
for a commit whose token item left mcd_demap before cycle a + 3, even when its
symbols were dropped, and for one whose request starts after a - 12, which is
placed after the restart. A restart that is not merged runs on the channel's
active set and keeps its epoch. A commit made while the channel's output FIFO is
full, but before the channel has dropped a symbol, is therefore placed at its
commit point (t + 64 for a request alone) and CMT_IDX shows that point, unless a
restart follows before its token item leaves mcd_demap.

A channel switched off by a merged commit has had no restart symbol, so the
output keeps dropping its symbols. The next commit that enables it ends the
drop. Its first symbol carries the restart mark in TUSER, and its commit point
is recorded in both CMT_IDX and RST_IDX.

Elastic buffer overflow
~~~~~~~~~~~~~~~~~~~~~~~

An item that finds the channel's elastic buffer full is dropped, and every
later item of that channel is dropped as well until its restart item arrives.
Because the restart item flushes every context, no symbol is made from samples
on both sides of the dropped items. Every dropped item is counted in
ERRS[31:16] and sets EVENT.OVERFLOW. The restart item is dropped too when the
buffer is still full, and the channel then restarts again.

Symbols made from items accepted before the first dropped one are either
delivered or dropped. The output drops the channel's symbols from shortly after
the overflow until the restart item arrives. A restart item of an earlier
restart that is still in the lanes ends this drop early, and the symbols behind
it are then delivered without the restart mark. The first symbol made from a
sample after the first dropped item is the symbol of the restart item, which
carries the restart mark.

When a dropped item carries the token of a commit, the restart item takes the
token over. The commit is merged into the restart by the rules above, and the
symbols from the restart item on are made with the committed set and carry its
epoch, as STATUS.EPOCH shows.

Interrupts
----------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set, or while
GLB_EVENT[0] and GLB_ENABLE[0] are both set. Event bits are set by the hardware
and cleared by writing 1. When an event and a W1C write of the same bit fall in
one cycle, the event wins and the bit stays set. A refusal falls in cycle
s_k + 4, the cycle before its outcome is visible, or in t + 1 for a busy
refusal. A W1C write of EVENT.REFUSED whose access phase completes in that
cycle therefore leaves the bit set, and one that completes from s_k + 5 (t + 2)
on clears it. The event of a completed commit falls in the first cycle in which
STATUS shows the new epoch, so a W1C write of EVENT.EPOCH whose access phase
completes in that cycle leaves the bit set.

Input correction
----------------

The input correction computes I' = I - DC_I and
Q' = floor((Q - DC_Q) x GAIN / 2^14 + (I - DC_I) x PHASE / 2^15 + 1/2), each
saturated to 16 bits. The phase term takes I - DC_I before saturation. Writing
1 to IC_COMMIT makes the shadow IC_DC and IC_IQ active from the first sample
accepted in cycle t + 64 or later, records that sample in IC_IDX and sets
GLB_EVENT[0]. A second IC_COMMIT written before t + 64 replaces the pending
set and restarts the delay.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two COMMIT bits in one write that race for the last capacity of a lane
     - the lower channel is accepted, the higher one refused with reason 1
   * - two COMMIT writes that race for the last capacity of a lane
     - the earlier write is accepted, the later one refused with reason 1
   * - COMMIT of a channel that is busy
     - refused as busy from t + 2, the commit in flight continues
   * - SYNC or MODE write in the access right before a COMMIT write
     - part of the request, checked for range and overlap
   * - SYNC or MODE write in the access right after a COMMIT write
     - part of the next request only
   * - shadow write while a token is in flight
     - changes the shadow only, the token carries the set latched at acceptance
   * - IC_DC or IC_IQ write after an IC_COMMIT write, before the set is active
     - part of the next IC_COMMIT only, the pending set was latched in cycle t
   * - commit while the channel is gated for a drop or an overflow
     - accepted if admitted, merged into the restart or placed after it as
       `Overflow and restart`_ gives
   * - commit while the channel's output FIFO is full, before it drops a symbol
     - accepted if admitted and placed at its commit point, merged into a later
       restart only when its token item has not left mcd_demap at the restart
       point
   * - W1C write in the cycle an event sets the same bit
     - the bit stays set
   * - write to a read-only or RC register
     - RO is ignored with no error, RC is cleared
   * - counter increment in the cycle of a clearing write
     - the counter reads zero after the write
   * - APB access in the first cycle after reset
     - completes with one wait state and reset values
   * - read of SAMPLE_IDX_HI without a read of SAMPLE_IDX_LO
     - returns the bits latched by the last read of SAMPLE_IDX_LO
