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
     - simulation, place and route of the whole block
   * - large
     - 32
     - 2
     - simulation, synthesis, place and route at 8 channels with both lanes
   * - formal
     - 4
     - 1
     - SymbiYosys proofs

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
     - high whenever the block is out of reset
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
     - 6
     - [3:0] epoch, [4] lock, [5] restart mark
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
     - high whenever the block is out of reset, so every access has no wait state
   * - pslverr
     - out
     - 1
     - high in the access phase of an access to an unmapped address
   * - irq
     - out
     - 1
     - level interrupt, see `Interrupts`_

Clock and reset
---------------

The block has one clock domain. ``rst_n`` asserts asynchronously and its release
passes a two-stage synchronizer, so the logic leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. From the assertion of ``rst_n`` until
that edge, ``s_axis_tready``, ``pready``, ``m_axis_tvalid``, ``pslverr`` and
``irq`` are low, and no transfer is accepted on any port. In the first cycle
after that edge every other port accepts transfers, and ``s_axis_tready`` rises
one cycle later.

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
the symbol left the carrier loop, and a restart mark on the first symbol after
an overflow restart.

Registers
---------

Every register is 32 bits wide. A write honours ``pstrb``, so a byte lane whose
strobe is low keeps its value (or writes zeros to W1 and W1C bits). Reserved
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
     - bit 0 commits the input-correction shadow set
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
     - index of the next sample to be delivered to the tuners, which lags the input
       port by 3 cycles, [31:0]; a read latches [47:32]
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
     - 0x00001401
     - [1:0] modulation, [13:8] roll-off in percent, [16] lane, [17] sync-word enable, [31] off
   * - 0x0C
     - LOOP
     - RW
     - 0x00408686
     - [3:0] carrier acquisition, [7:4] carrier tracking, [11:8] timing acquisition, [15:12] timing tracking, [23:16] gear-shift threshold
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
     - [3:0] epoch, [4] lock, [5] tracking, [6] busy, [7] enabled, [10:8] refusal reason, [11] gated, [12] active lane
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
     - [15:0] cycle slips, [31:16] elastic buffer overflows, saturating, cleared by any write
   * - 0x3C
     - EVENT
     - W1C
     - 0
     - [0] refused, [1] new epoch, [2] drop, [3] overflow, [4] lock change, [5] slip

Modulation codes are 0 for BPSK, 1 for QPSK and 2 for 8PSK. The LOOP codes and
the EQ and AGC fields are defined in the unit sections of mcd_tim, mcd_eq and
mcd_car. The refusal reasons are 0 none, 1 lane load, 2 symbol spacing,
3 field out of range and 4 busy.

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
     - 0x00031402 (8PSK, 20 percent, lane 1, sync word on)
   * - CH5_LOOP
     - 0x00408686 (the reset value)
   * - COMMIT
     - 0x00000020

Commits
-------

Writing 1 to bit n of COMMIT starts a commit of channel n. Let t be the cycle in
which the access phase of that write completes. The commit is evaluated by
admission, and its outcome is visible in STATUS and EVENT from cycle t + 40 on.
A COMMIT write that arrives while the bits of an earlier write are still being
evaluated waits for them, which can delay its outcome by up to NUM_CHANNELS
cycles.
Bits set in one write are evaluated in ascending channel order, each against
the lane loads left by the accepted ones before it, so two commits that race for
the last capacity of a lane resolve in favour of the lower channel.

Admission refuses a commit, in this order of precedence, when:

1. busy: an earlier commit of the channel is still being evaluated, its token has
   not yet left the demapper, or its hitless frequency step is still pending in
   the carrier loop;
2. range: a field of the shadow set is out of range (R outside 2 to 64, more than
   four halfbands, samples per symbol outside 64/31 to 5.0, roll-off outside 5 to
   35, modulation code 3, a lane at or above NUM_LANES, or a symbol rate outside
   fs/4000 to fs/10, which is 0.1 to 40 Msym/s at 400 MHz);
3. spacing: R x w is below 8, where w = 2^hb x floor(sps x 31/32);
4. load: the lane load with this channel would exceed 3686/4096 of fs (360 MS/s at
   400 MHz), where each enabled channel adds ceil(4096/R) to its lane.

With these range limits every commit with R x w below 8 is already refused as
out of range, so reason 2 is not reported. The spacing check is kept because it
is the rule the scheduler relies on. A commit that sets MODE.OFF is refused only
when busy. A refused commit changes
neither the committed set nor the epoch, writes the reason into STATUS and sets
EVENT.REFUSED. An accepted commit clears the reason, latches the shadow set as
the committed set, increments the channel's epoch modulo 16, sets STATUS.BUSY and
places the token. Shadow writes made after t affect only the next commit.

The commit point is the first sample accepted on ``s_axis`` in cycle t + 64 or
later, or, for a write that waited behind an earlier one and was decided after
t + 47, the first sample accepted after the cycle in which it was decided. It is recorded in CMT_IDX. The token rides that sample, and every stage
switches to the committed set as the token passes it. When the token leaves the
demapper, STATUS.EPOCH shows the new epoch, STATUS.BUSY clears and EVENT.EPOCH is
set. Output symbols made from samples before the token carry the old epoch and
those after it the new one, and no symbol is made from samples of both epochs
unless the commit is hitless.

A commit is hitless when the channel stays enabled on the same lane and only
FREQ changes, by at most 1% of the symbol rate, which is
abs(dFREQ) x R x 2^hb x sps <= 0.01 x 2^32. The NCO phase is continuous, every
loop and delay line keeps its state, and the carrier loop adds the step at a
fixed number of symbols after the token. Every other commit flushes. The token
then clears every context of the channel as it passes, restarts acquisition, and
resets the tuner's NCO phase, CIC state and decimation phase at the commit
point. The first commit that enables a channel always flushes.

A commit that sets MODE.OFF gates the channel's input from the commit point. Its
epoch and STATUS.ENABLED change at the commit point, and the symbols already in
the lanes are delivered with the old epoch. A commit that moves a channel to
the other lane gates its input for 256 samples from the commit point, so that
the old lane drains, and restarts it on the new lane with a flush at the first
sample after that. That sample is recorded as the commit point.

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
     - the sample is dropped, the channel's input is gated and its symbols are
       dropped until the restart, which follows at once
     - ERRS, EVENT.OVERFLOW
   * - input overrange flag
     - none in the datapath
     - OVR_COUNT

A restart is a flush at a restart point, the first sample accepted at least 64
cycles after the restart decision, recorded in RST_IDX. It resets the tuner and
every context of the channel, restarts acquisition and keeps the epoch. The first
symbol after it carries the restart mark in TUSER. A commit accepted while the
channel is gated, or whose token was swallowed by the gate, is merged into the
restart, which then carries the committed set and the new epoch and is also
recorded in CMT_IDX. Other channels are never affected.

Interrupts
----------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set, or while
GLB_EVENT[0] and GLB_ENABLE[0] are both set. Event bits are set by the hardware
and cleared by writing 1. When an event and a W1C write of the same bit fall in
one cycle, the event wins and the bit stays set.

Input correction
----------------

The input correction computes I' = I - DC_I and
Q' = round((Q - DC_Q) x GAIN / 2^14 + I' x PHASE / 2^15), each saturated to 16
bits. Writing 1 to IC_COMMIT makes the shadow IC_DC and IC_IQ active from the
first sample accepted in cycle t + 64 or later, records that sample in IC_IDX and
sets GLB_EVENT[0]. A second IC_COMMIT written before t + 64 replaces the pending
set and restarts the delay.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two COMMIT bits in one write
     - evaluated in ascending channel order, the lower channel takes the capacity first
   * - COMMIT of a channel whose token is in flight
     - refused as busy
   * - shadow write while a token is in flight
     - changes the shadow only, the token carries the set latched at acceptance
   * - commit while the channel's output FIFO is full or it is gated
     - accepted if admitted, merged into the restart
   * - W1C write in the cycle an event sets the same bit
     - the bit stays set
   * - write to a read-only or RC register
     - RO is ignored with no error, RC is cleared
   * - counter increment in the cycle of a clearing write
     - the counter reads zero after the write
   * - APB access in the first cycle after reset
     - completes normally with reset values
   * - read of SAMPLE_IDX_HI without a read of SAMPLE_IDX_LO
     - returns the bits latched by the last read of SAMPLE_IDX_LO
