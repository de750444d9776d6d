Microarchitecture
=================

The block has one tuner (mcd_ddc) per channel running at the input rate, an
elastic buffer per channel and an oldest-first arbiter per lane (mcd_sched), and
per lane a chain of units that runs every channel assigned to the lane:

.. code-block:: text

   mcd_in -> mcd_ddc x N -> mcd_sched -> mcd_ddc_gain -> mcd_chflt -> mcd_tim
          -> mcd_mf -> mcd_eq <-> mcd_car -> mcd_demap -> mcd_out
   mcd_ctl: registers, admission, tokens, gates, statistics

Lane rules
----------

A lane unit takes at most one item per cycle and has a valid and no ready. It
has a fixed latency, and for each input item it forwards one item, absorbs it
(decimation) or, in mcd_tim, emits at most one item. Per-channel order is kept
and the spacing between two items of one channel never shrinks along the lane.
There is no FIFO and no stall between the arbiter and mcd_out.

Every unit keeps per-channel state in context RAMs (mcd_ram_1r1w, one read and
one write port, depth NUM_CHANNELS) and closes every read-modify-write of one
channel within 2 cycles, because the arbiter never grants a channel in two
consecutive cycles. Each stage that reads and writes context has its own RAM.
Read data is defined only in the cycle after a read, and a read that meets a
write to the same word returns X in simulation, so units register the read data
and bypass the write data instead. In synthesis the wrapper is tiled from the
ASAP7 1R1W register files (32x46, 64x64 and 128x64) whenever the tiles, with
their placement halo, take less area than flops, which keeps arrays below about
320 bits in flops. The shape with the least area is picked per array, and the
simulation models of the register files are in ``syn/models``.

A flushing token that mcd_tim turns into the first on-time item of the new
epoch can follow the channel's previous on-time item by fewer than 8 cycles,
because the token is placed on the input stream without regard to the strobe
pattern. Every unit replaces each context word it reads for a flush item by its
reset value, and the writes of the two items land in pipeline order, so the old
symbol's late write never reaches the new epoch. The spacing and read-meets-write
assertions of the units exempt a flush item for this reason.

Lane item
---------

An item is a header and one complex sample of MCD_SW = 18 bits per part, two's
complement. Units pass them on separate ports (``x_vld``, ``x_hdr``, ``x_i``,
``x_q``).

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
     - Meaning
   * - [0]
     - tok
     - commit token: the stage switches to the committed set at this item
   * - [1]
     - flush
     - the channel's contexts are cleared before this item is processed
   * - [2]
     - restart
     - the item starts a restart; the first symbol after it is marked
   * - [3]
     - ontime
     - set by mcd_tim on the item that carries a symbol's centre sample
   * - [7:4]
     - epoch
     - configuration epoch of the item
   * - [12:8]
     - channel
     - channel number

A commit token is tok = 1 with flush = 1 (flushing) or flush = 0 (hitless). An
overflow restart without a commit is flush = 1, restart = 1 and tok = 0. A
commit merged into a restart has all three set. Only tok = 1 switches
parameters, advances an epoch or flips a matched-filter bank.

A stage that absorbs an item carrying tok, flush or restart keeps the flags and
places them on its next output item of that channel. On a flushing item a
decimating stage resets its decimation phase so that the item itself produces
an output, and no flag ever waits. Every unit asserts that the epoch of each
item it takes equals the active epoch of that channel on the stage side it
enters, or that the item carries tok.

Committed configuration
-----------------------

mcd_ctl drives the committed set of every channel as flat vectors, channel n at
bits [n W +: W]. A committed set changes only when a commit is accepted, and a
commit is refused while the channel's previous token is in flight. So when a
token item enters a stage, the committed set is the set of that token's commit,
and each stage latches the fields it needs into its own per-channel active
registers there.

.. list-table::
   :header-rows: 1

   * - Vector
     - Width per channel
     - Content
     - Used by
   * - ctl_freq
     - 32
     - FREQ
     - mcd_ddc
   * - ctl_cic_r
     - 7
     - R
     - mcd_ddc, mcd_ddc_gain
   * - ctl_hb
     - 3
     - halfband count
     - mcd_chflt, mcd_mf, mcd_eq, mcd_car
   * - ctl_sps
     - 20
     - samples per symbol at the mcd_tim input, Q4.16
     - mcd_chflt, mcd_tim, mcd_mf, mcd_eq, mcd_car
   * - ctl_mod
     - 2
     - modulation
     - mcd_tim, mcd_eq, mcd_car, mcd_demap
   * - ctl_lane
     - 1
     - lane
     - mcd_sched
   * - ctl_hold_w
     - 3
     - w of holdoff rule 2, saturated at 7
     - mcd_sched
   * - ctl_loop, ctl_eq, ctl_agc, ctl_sync
     - 32
     - the registers as written
     - mcd_tim, mcd_car, mcd_eq
   * - ctl_sync_en
     - 1
     - MODE.SYNC_EN
     - mcd_car
   * - ctl_sync_t
     - 6
     - MODE.T, the sync threshold
     - mcd_car

Tokens at the tuner
-------------------

mcd_in delivers each accepted sample MCD_IN_LATENCY = 3 cycles after its
acceptance (``in_vld``, ``in_i``, ``in_q``, ``in_idx``). mcd_ctl raises
``ctl_tok_stb[n]`` with ``ctl_tok_flush``, ``ctl_tok_restart`` and
``ctl_tok_epoch`` in the cycle of ``in_vld`` for the commit or restart point,
and records ``in_idx`` of that cycle. The tuner takes its new FREQ and R from
the committed set on that sample when it sets tok, and a restart without tok
keeps the active set. ``ctl_gate[n]`` high makes the tuner ignore input samples,
except the one with ``ctl_tok_stb``, which is always taken. A disabled channel
is gated.

Matched-filter banks
--------------------

Each mcd_mf holds two coefficient banks per channel and a bank select per
channel that is outside the flushed context and flips on every item with tok.
For every accepted commit that does not set MODE.OFF mcd_ctl issues one load (``ctl_mf_load_vld`` with
channel, roll-off and lane), at most one per cycle and finished before the token
is placed. The mcd_mf of that lane writes the idle bank of the channel with the
design for that roll-off. The write completes within 3 cycles of the request.

The mcd_tim of the lane takes the same loads and keeps per channel whether the
roll-off is below 0.20. An item with tok combines that flag with ctl_mod, and
an 8PSK channel below roll-off 0.20 tracks in the third gear of the timing
loop (mcd_tim specification, section Loop codes and gear shift).

From a flush until the load of the first frequency estimate that mcd_car
keeps, mcd_mf filters a channel with an acquisition design in place of its
bank. A channel with hb = 0
below 4 samples per symbol uses the droop-compensated design of its SPS bin,
which an item with tok takes from ctl_hb and ctl_sps, and any other channel
below roll-off 0.20 uses the roll-off 0.35 design (mcd_mf specification,
section Acquisition design). An estimate that the range rule of mcd_car
returned to zero is marked by ``car_est_acq`` and leaves the acquisition
design on, because mcd_car restarts on its load symbol. Any other restart
inside mcd_car does not pass mcd_mf, so an estimate after it is taken behind
the bank.

Feedback up the lane
--------------------

Two kinds of update flow from mcd_car back to an earlier unit of the same lane:
the decision error and mode of every symbol to mcd_eq (``car_fb_*``), and the
coarse frequency estimate of an acquisition to mcd_mf (``car_est_*``). Each is
tagged with the symbol index k modulo 256, where symbols (on-time items) are
counted from 0 at the channel's last flush, and with the sender's restart count
for that symbol.

Every lane unit from mcd_mf on keeps per channel a restart count of
MCD_RCNT_W = 2 bits, which advances on every item with flush as it enters the
unit. A receiver compares the tag with its own restart count at the item where
it applies the update. A mismatch means that a flushing commit or a restart
passed the receiver after the update's symbol, so the update is dropped, and
the checker of the receiving unit counts the drop in simulation. A flush also
discards any load already accepted but not yet applied. The epoch is not
compared, because a hitless commit advances it while every loop keeps its
state. An update in flight across a hitless token therefore still lands, and
the estimate is added to the coarse derotator's word, so a hitless step added
in the same interval is kept.

mcd_eq applies the error of symbol k in the tap update it makes at the on-time
item of symbol k + MCD_FB_DELAY, with MCD_FB_DELAY = 4. The error is the
decided point at radius 2^13 turned back into the frame of the mcd_eq output,
minus that output, and it leaves mcd_car 10 cycles after the on-time item of
symbol k enters it. Because consecutive symbols of one channel are at least 8
cycles apart, the feedback has 32 cycles to arrive.

The estimate ``car_est_freq`` is a signed word in units of 2^-32 cycles per
2-sps item, the same units as the coarse derotator's frequency word. mcd_mf
adds it to the word at the on-time item of symbol k + MCD_EST_DELAY, with
MCD_EST_DELAY = 8, and the new word first advances the derotator phase after
that item. The phase is never reset by a load, so the derotated signal stays
continuous. ``car_est_acq`` travels with the estimate and is kept with it
while the load is pending.

Hitless steps reach mcd_mf from mcd_ctl as ``ctl_mf_fstep``, the frequency
change dFREQ x R x 2^hb x sps / 2 in the same units, and ``ctl_mf_gdelay``, the
group delay G in 2-sps items from the mixer to mcd_mf. mcd_mf adds the step to
the coarse word G items after the hitless token enters it. mcd_car keeps its own
copy of the coarse word (estimates sent and loaded, plus the steps) for the
range check of the lock detector.

Status from the lanes
---------------------

mcd_ctl watches the demapper outputs. An item with tok that leaves mcd_demap
completes a commit (STATUS epoch, busy). The flags on every demapper output
item update STATUS and ERRS of the channel, and ``demap_mer_vld`` writes the
channel's MER register.

mcd_car gives every symbol four flags, and mcd_demap delays each of them by the
12 cycles of its latency, so they leave with the item they came with:

.. list-table::
   :header-rows: 1

   * - mcd_car
     - mcd_demap
     - Meaning
     - Used by mcd_ctl for
   * - car_lock
     - demap_lock
     - LOCK, the carrier lock and, with SYNC_EN, a found word
     - STATUS.LOCK, EVENT.LOCK
   * - car_carlock
     - demap_carlock
     - the carrier lock alone
     - STATUS.CARLOCK
   * - car_track
     - demap_track
     - tracking gains in use
     - STATUS.TRACK
   * - car_slip
     - demap_slip
     - a slip counted on this symbol
     - ERRS[15:0], EVENT.SLIP

mcd_out takes ``demap_lock`` and ``demap_slip`` into TUSER.

Unit latencies
--------------

Each unit section states its latency in cycles from input item to output item
and its group delay. The sections are:

* ``doc/units/mcd_in.rst``, ``doc/units/mcd_ddc.rst`` (with mcd_ddc_gain)
* ``doc/units/mcd_sched.rst``
* ``doc/units/mcd_chflt.rst``, ``doc/units/mcd_mf.rst``
* ``doc/units/mcd_tim.rst``
* ``doc/units/mcd_eq.rst``
* ``doc/units/mcd_car.rst``, ``doc/units/mcd_demap.rst``
* ``doc/units/mcd_ctl.rst``, ``doc/units/mcd_out.rst``

Coding rules
------------

Ports are declared in the non-ANSI form. The module header lists the port
names and keeps the module parameters in its ``#( )`` list, the body includes
the localparam files of ``rtl/include``, and the port declarations that follow
give every width by name (``input wire [MCD_HDR_W-1:0] eq_hdr;``). A width
used by more than one unit is named in ``mcd_defs.vh`` (or ``mcd_regs.vh`` for
register words), any other in the unit's own file, and a width that depends on
the build is an expression of NUM_CHANNELS or NUM_LANES. A signed net port is
written ``input signed`` without the net type, because Verible's formatter
aborts on the non-ANSI ``wire signed`` form.
