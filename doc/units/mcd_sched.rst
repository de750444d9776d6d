mcd_sched
=========

mcd_sched places the decimated items of every channel into an elastic buffer
of that channel and hands them to the lanes. Each lane has its own arbiter,
which grants in every cycle the eligible channel whose head entry is oldest,
among the channels whose head entry is assigned to that lane. The granted
entry leaves the scheduler two cycles later, with its header and sample
unchanged.

The arbiter follows the scheme of the reference document "Packet-switching
algorithm with parallel-pipeline dispatch" (in Russian, the section with
Figure 2.4). The weight of a waiting entry is cleared when it enters the
buffer and grows by one in every cycle in which it is not served, and the
maximum weight is found by pyramidal comparison. Here the weight is the age of the entry, which is represented by
its arrival time, so a weight never has to be updated while a comparison is
in flight.

.. code-block:: text

   ddc_* (N channels) -> elastic buffer per channel -+-> arrival time, lane (registers)
                                                     |        |
                                                     |   rank of 4 -> merge -> final select -> grant
                                                     |                                        |
                                                     +-> payload (mcd_ram_1r1w) <- read ------+
                                                                   |
                                                                   +-> lane mux -> sched_* (per lane)

Ports
-----

The parameters are NUM_CHANNELS (N) and NUM_LANES (L).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - clk, rst_n
     - in
     - 1
     - clock and synchronized active-low reset
   * - ddc_vld
     - in
     - N
     - item of channel n is offered in this cycle
   * - ddc_hdr
     - in
     - 13 N
     - lane item header of channel n at [13 n +: 13]
   * - ddc_i, ddc_q
     - in
     - 18 N
     - sample of channel n at [18 n +: 18]
   * - ctl_lane
     - in
     - N
     - committed lane of channel n
   * - ctl_hold_w
     - in
     - 3 N
     - committed w of holdoff rule 2, saturated at 7
   * - sched_vld
     - out
     - L
     - item valid on lane l
   * - sched_hdr
     - out
     - 13 L
     - header of the item on lane l
   * - sched_i, sched_q
     - out
     - 18 L
     - sample of the item on lane l
   * - sched_ovf
     - out
     - N
     - one-cycle pulse, an item of channel n was dropped

Elastic buffers
---------------

Every channel has a buffer of MCD_SCHED_DEPTH entries. An accepted item is
written in the cycle of ``ddc_vld`` and is visible to the arbiter from the next
cycle. An entry holds the
item and two fields kept in registers, its arrival time and its lane. The
payload (header bits [7:0] and the sample, 44 bits) is kept in one
mcd_ram_1r1w per channel, because it is read only at a grant, at an address
known in the grant cycle. The channel field is not stored. It is placed on the
output from the buffer number, and the checker asserts that every item arrives
with the channel field of its buffer. The fields the arbiter reads in every
cycle for every channel stay in registers. The payload RAMs are not shared
between channels, because every channel can offer an item in the same cycle
and a mcd_ram_1r1w has one write port.

The lane of an entry is the channel's latched lane. The latch loads
``ctl_lane`` when an item with tok enters the buffer, and that item takes the
new lane. Entries already in the buffer keep the lane they entered with, so an
entry is always served by the lane it was assigned to.

The arrival time is the value of a free-running MCD_SCHED_TS_W = 8 bit cycle
counter in the cycle the entry is written. Entry a is older than entry b when
(ts_a - ts_b) modulo 256, read as a signed 8-bit number, is negative. Equal
times are a tie. The comparison is exact while the two entries arrived less
than 128 cycles apart. Every head compared in one decision has waited at most
the lag bound below, so this holds under admitted load. At 4 channels the
bounded ``sched_bound`` check asserts a wait below 88 cycles for any input
(see Verification). Above admitted load at more channels an old head can be ranked
wrongly. The order within a channel and the holdoff never depend on the
ranking, but the choice among eligible channels does, and a ranking that is
not a strict order can leave the lane idle for a cycle.

Buffer depth
------------

.. list-table::
   :header-rows: 1

   * - NUM_CHANNELS
     - MCD_SCHED_DEPTH
     - largest occupancy found under admitted load
   * - up to 4
     - 8
     - 4
   * - 5 to 8
     - 16
     - 11
   * - 9 to 32
     - 32
     - 25

Only channels without slack against the holdoff build up a lag. These are
R = 2 (served at most every second cycle by rule 1) and R = 4 with w = 2
(at most twice in 8 cycles by rule 2). Such a channel falls one entry behind
every time it loses an arbitration while eligible, and with ``s_axis_tvalid``
always high it never catches up. It loses only to an entry that is older than
its head, or equally old on a lower channel. The worst case is a burst of
items of equal arrival time on lower channels, which happens when slow
channels share the phase of their decimators. One R = 2 channel on the
highest channel number with 25 channels of R = 64 on the same lane (the most
that admission allows beside it) reaches 25 entries and waits of 50 cycles.
The depth is the next power of two above the largest occupancy found with a
cycle model of the arbiter, over the phase alignments of the worst-case mixes
and over random admitted mixes, with and without gaps in ``s_axis_tvalid``. A
gap in the input gives every channel one cycle of slack. An R = 2 channel
waits at most two cycles per entry ahead of it, so the lag bound is
2 MCD_SCHED_DEPTH cycles (64 at N = 32) for every item under admitted load.

Arbiter
-------

Eligibility
~~~~~~~~~~~

Each channel keeps a history of its grants in the last 7 cycles (both lanes
together). A channel is eligible in cycle t when all of the following hold:

1. its buffer is not empty and its head entry is assigned to this lane;
2. it was not granted in cycle t - 1 (holdoff rule 1);
3. it was granted fewer than w times in cycles t - 7 to t - 1 (holdoff rule 2).

Condition 3 is the same as requiring that the w-th most recent grant is at
least 8 cycles old. The w used is the one latched from ``ctl_hold_w`` when the
channel's last item with tok was granted, so the item with tok is itself held
off with the w of the items before it. ``ctl_hold_w`` must carry the w of that
token's commit in the grant cycle, and its value at any other time is ignored.
The tok flag of a granted entry is known only from its payload word, one cycle
after the grant. ``ctl_hold_w`` is therefore registered in every cycle, and in
the cycle after the grant of a token the registered value is used in place of
the latched w before it is latched, so the grants of that cycle and the
ranking for two cycles later already see the new w.
An item with flush or restart but no tok leaves the latched w unchanged, so a
channel keeps the w of its last commit across a restart. A value of 0 or 1
acts as w = 1. Admission keeps w at 2 or more, and for w of 4 or more holdoff
rule 2 never holds back a grant that rule 1 allows.

Among the eligible channels the arbiter grants the one with the oldest head,
and a tie goes to the lower channel number. It never leaves the lane idle
while a channel is eligible.

Pipeline
~~~~~~~~

The ranking takes two cycles, and the final select decides in the third.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - s
     - The channels are split into groups of four. Each group ranks its heads
       by all six pairwise comparisons and keeps its three oldest. A head takes
       part when it is assigned to the lane and the channel's history up to
       s - 1 does not already make it ineligible in cycle s + 2.
   * - s + 1
     - The channel granted in cycle s is removed from every group list, each
       list is cut to two, and a binary tree of two-entry merges finds the two
       oldest heads of the lane.
   * - s + 2 = t
     - Final select, below. The grant is made in this cycle.

The heads seen by the ranking can be stale by the grants of cycles t - 2 and
t - 1, which name two different channels. A channel can be granted at most
once within the tree latency, so two entries of each channel matter: the head
seen by the ranking and the entry behind it. The final select replaces each
entry granted in flight by the next one of its channel.

* The channel granted in t - 1 is ineligible by rule 1 and is removed from
  the pair. The oldest remaining entry of the pair is the candidate B. Its
  head has not changed since cycle s and it is eligible.
* The channel granted in t - 2 is the candidate C with its current head,
  read from the buffer registers, when it is eligible.
* Channels whose head was not visible to the ranking in cycle s (the buffer
  was empty, or the head belonged to the other lane) and that are eligible
  now are the candidates F. Their heads arrived in cycle s or s + 1, later
  than every head the ranking saw. The lowest eligible channel whose head
  arrived in s and, failing that, the lowest one whose head arrived in s + 1
  are taken. A head that moved to this lane can be older only if the buffer
  held entries of both lanes, which the 256-sample gate of a lane move
  prevents.

The older of B (or F when there is no B) and C is granted, ties to the lower
channel. The result is the oldest eligible head of the lane, exactly as a
one-cycle comparison of all channels would find it, and the lane is idle only
when no channel is eligible. The ranking compares arrival times, which do not
change while they are in the pipeline, and the final select only removes
candidates and adds C and F, whose keys it reads in the grant cycle.

Output
------

The RAM of the granted channel is read in the grant cycle t, the lane selects
the read data in t + 1, and the item is on ``sched_vld``, ``sched_hdr``,
``sched_i`` and ``sched_q`` in t + 2. An item offered on ``ddc_vld`` in cycle
a can be granted from cycle a + 1, so the shortest path from input to output
is 3 cycles. The output latency from the grant is exactly 2 cycles, so the
spacing of the grants of a channel is the spacing of its items on the lane,
and the holdoff rules hold at the lane input.

Drops
-----

An item offered to a full buffer is dropped. From then on the channel drops
every offer up to its next item with the restart flag, which is accepted when
the buffer has room and ends the drop. ``sched_ovf[n]`` is high for one cycle
in the cycle after every dropped offer. The full test uses the occupancy at the
start of the cycle, so a grant in the same cycle does not make room. This keeps
the RAM write and read addresses of one channel apart in every cycle, and no
bypass is needed.

The drop lasts up to the restart item so that a gap in a channel's samples
never reaches a lane without a flush behind it. An item accepted after the gap
could otherwise share a symbol with items from before it, and a restart item of
an earlier restart that is still in the lanes would end the drop mode of mcd_out
ahead of such items, which would then leave without the restart mark. mcd_ctl
answers the first ``sched_ovf`` of a running channel with a restart, and every
strobe it places after a drop carries the restart flag, so the drop ends at the
channel's next strobe.

A token item can be among the dropped items. The restart item that ends the
drop is then stored with tok set. It latches ``ctl_lane`` when it enters and
the w at its grant, as the token item would have done, and the lane units take
the committed set from it. The tuner cannot set tok on that item itself,
because it moved to the committed epoch when it made the token item, and a
restart that carries the same epoch raises no tok there (mcd_ctl
specification, section Overflow and restart). An item with restart and tok
both set is also what a commit merged into a restart looks like, so no stage
needs a new case.

.. list-table::
   :header-rows: 1

   * - Offer in cycle a
     - Result
   * - buffer full
     - dropped, the channel drops from cycle a + 1, ``sched_ovf`` in a + 1
   * - channel dropping, no restart flag
     - dropped, ``sched_ovf`` in a + 1
   * - channel dropping, restart flag, buffer not full
     - accepted with tok set when any item dropped since the last accepted one
       had tok, the drop ends
   * - otherwise
     - accepted as offered

Reset
-----

Reset empties every buffer, clears the grant histories, the lane latches (lane
0), the drop state and the output valids, and sets the latched w of every
channel to 7. The RAMs are not reset. A word is read only after it was written.

Verification
------------

The checker ``mcd_sched_chk`` is bound to every instance. It recomputes the
eligibility of every channel and the oldest eligible head of every lane in one
cycle, from its own grant history, and asserts that the arbiter grants exactly
that channel. It recomputes the drop rule, keeps a shadow copy of every
buffer and compares every lane output with the next item of its channel. The
bench in ``dv/unit/sched`` drives tuner-like streams (one item every R input
samples, chosen phases, ``s_axis_tvalid`` always high or with gaps) and
compares every lane output with a cycle model of this section. It also checks
the order, the holdoff and the wait of every item from the outputs alone, each
item against the w of its own commit.

The bench in ``dv/unit/sched/restart`` feeds the highest channel from a real
mcd_ddc, driven as mcd_ctl drives it, beside four R = 4 channels above admitted
load, and passes the lane through a fixed-latency pipe into mcd_out.
``sched_restart_tok`` commits until a token item is the first item dropped at
a full buffer and checks that every item of the channel enters the lane with
the epoch of the last token there or with tok. ``sched_restart_hole``
overflows the buffer while the previous restart item is still in the lane and
checks that no symbol made from an item after a dropped one leaves
``m_axis`` before the symbol with the restart mark.

Proofs
~~~~~~

``make formal`` runs SymbiYosys on the scheduler RTL (mcd_sched,
mcd_sched_arb, mcd_sched_rank4, mcd_sched_merge and the register-array model
of mcd_ram_1r1w) at NUM_CHANNELS = 4. The harnesses are in
``dv/formal/sched``. Each property is an immediate assertion in a harness and
is also a concurrent assertion of ``mcd_sched_chk``, which runs in every
simulation of the unit bench and of the top level.

.. list-table::
   :header-rows: 1

   * - Task
     - Lanes
     - Inputs
     - Method
     - Result
   * - ``sched_lane`` lane1, lane2
     - 1, 2
     - any
     - k-induction, smtbmc bitwuzla, depth 6
     - proved
   * - ``sched_bound`` bmc
     - 1
     - any
     - abc bmc3
     - no failure to depth 12
   * - ``sched`` bmc
     - 1
     - every admitted mix of tuner-like streams, any phases and input gaps
     - abc bmc3
     - no failure to depth 15
   * - ``sched`` mix11
     - 1
     - R = 64, 8, 4, 2 (w = 2, 2, 2, 4), any phases and input gaps
     - abc bmc3
     - no failure to depth 20

"Any input" means that in every cycle ``ddc_vld``, the tok and restart flags,
the epoch of an item with tok, ``ctl_lane`` and ``ctl_hold_w`` (0 to 7) are
free, including loads far above admission. An item without tok carries the
epoch of the last token offered on its channel, accepted or not, as a tuner's
items do. The harness numbers the accepted items of every
channel in the sample field.

The ``sched_lane`` tasks prove the following at the ports.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
   * - An offer is accepted exactly when its buffer is not full and the
       channel has not dropped an offer since its last accepted one or the
       offer has the restart flag. ``sched_ovf`` is high in the next cycle
       exactly for an offer that was not accepted.
     - ``ap_push``, ``ap_ovf``, ``ap_ovf_only``
   * - Per channel, the lanes deliver every accepted item exactly once and in
       the order of acceptance, and no two lanes carry one channel in a cycle.
     - ``ap_out_once``, ``ap_out_order``, ``ap_one_lane``
   * - An item without tok carries the epoch of the previous item of its
       channel on the lanes, and every symbol holds items of one epoch.
     - ``ap_out_epoch``
   * - Every item leaves with holdoff rules 1 and 2 met, against the w of the
       channel's last token out.
     - ``ap_out_rule1``, ``ap_out_rule2``

Each lane after the scheduler is abstracted as a pipe of fixed latency (3
cycles) that ends in a symbol assembler. A symbol starts with an item with tok
or with the first item after the previous symbol ended, and the end of a
symbol is free. This is the lane contract of the architecture: every lane unit
has a fixed latency, keeps the order of a channel and restarts its context at
a token. That the lane units keep this contract is not proved. It is checked
in simulation by their own checkers and by the top-level tests.

The ``sched_bound`` task checks the following on the grant of the lane, for
any input but only to a depth of 12 cycles.

.. list-table::
   :header-rows: 1

   * - Property
     - Checker
   * - Every grant goes to an eligible channel.
     - ``ap_granted_eligible``, ``ap_rule1``
   * - The lane is never idle while a channel is eligible.
     - ``ap_work_conserving``
   * - The granted head is the oldest eligible one, ties to the lower channel.
     - ``ap_oldest``
   * - A channel that is eligible is granted within (N - 1) MCD_SCHED_DEPTH =
       24 cycles. The checker asserts the same formula at every size.
     - ``ap_elig_wait``

The bound holds because an eligible channel stays eligible until it is
granted, and in every cycle it is not granted an entry older than its head
leaves, of which the other buffers hold at most (N - 1) MCD_SCHED_DEPTH.

The harnesses assert the invariants below over the RTL state. The first five
close the ``sched_lane`` proofs. The others are meant to make the
``sched_bound`` properties inductive, and every one of them holds to the depth
checked, but k-induction (smtbmc with bitwuzla and yices at depths 2 to 6) and
abc pdr each stayed undecided for 5 to 15 minutes. With the arbiter invariants
in their present form, k-induction (smtbmc bitwuzla, depth 4) was still
undecided after 25 minutes and abc pdr after 30 minutes, so ``sched_bound``
stays a bounded check. The invariants that do not depend on the size are also
assertions of the checker.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checker
   * - The occupancy is at most MCD_SCHED_DEPTH, and the write pointer is the
       read pointer plus the occupancy.
     - ``ap_occ``, ``ap_ptr``
   * - Every item of a channel not yet delivered (lane pipes, output register,
       read stage and buffer words in order) carries the next number and the
       epoch of the item before it, unless it has tok.
     - ``ap_out_order``, ``ap_out_epoch`` (at delivery)
   * - The grant history of a channel equals its output history, and the
       latched w is the w of the last token out, or of the token in flight.
     - ``ap_hist``, ``ap_w``
   * - The drop state of a channel and its record of a dropped tok match the
       harness's own, and without a dropped tok the last token offered carries
       the epoch of the last accepted item.
     - none
   * - With two lanes, a channel ranked by one lane is not granted by the
       other before the ranked decision is made.
     - none
   * - The grant registers of the arbiter match the grant history, and the
       history never holds grants in two consecutive cycles. The visibility
       flags of one and two cycles ago equal the eligibility that the history
       and the arrival time of the head gave then. The ranked slots hold the
       arrival times of those heads, of different visible channels in age
       order, as many as the slots take, and every visible head left out is
       younger than the kept ones.
     - none
   * - Arrival times are nonzero ages that decrease from head to tail.
     - ``ap_age``
   * - For every entry, its age plus 8 cycles for every entry ahead of it in
       its buffer, plus the cycles until its channel's holdoff expires, plus
       the entries of other channels ranked ahead of it, is at most
       1 + 8 (MCD_SCHED_DEPTH - 1) + 7 + (N - 1) MCD_SCHED_DEPTH = 88.
     - none
   * - The cycles a channel has been eligible without a grant, plus the
       entries of other channels ranked ahead of its head, are at most 24.
     - none

Once proved, the last two invariants give a wait bound of 88 cycles for every
entry at 4 channels and any input, below the 128 cycles of exact arrival-time
comparison. They do not carry over to larger sizes (at 32 channels the same
sum is 1,248 cycles), where the ranking is exact only under admitted load.

Lag bound and buffer depth
~~~~~~~~~~~~~~~~~~~~~~~~~~

No complete proof bounds the occupancy of a buffer under admitted load, from
which the depth would follow. It is checked only to a bounded depth. The
``bmc`` task asserts from the ports that no item is dropped, that at most 4
items of a channel are in the buffer plus 3 in flight, and that no item waits
more than 12 cycles. The ``mix11`` task asserts the same for the mix of design
review row 11 with the no-slack channels on the highest numbers. The depth
table above rests on these runs at 4 channels and on the cycle model and the
bench at 8 and 32 channels. The unbounded proof of the lag under admitted load
(abc pdr on the same harness) was undecided after 50 minutes and is not part
of ``make formal``. In ``make formal`` the ``bmc`` task runs to depth 15 and
``mix11`` to depth 20, so that the whole target ends in about 6 minutes on 2
cores. Longer runs reached depth 17 (``bmc``) and 21 (``mix11``) without a
failure.

Bench results
~~~~~~~~~~~~~

The bench gives these results with seed 1.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Mix
     - Largest occupancy
     - Longest wait (cycles)
   * - sched_random
     - small, large
     - random admitted mixes, with and without input gaps
     - 2
     - 7
   * - sched_r2_alone
     - small, large
     - one R = 2 channel for 10,000 cycles
     - 1
     - 1
   * - sched_commit_w
     - small, large
     - an R = 2 channel enabled while ``ctl_hold_w`` holds the reset value 2 until
       the commit is classified, a restart, then four commits between R = 2
       (w = 4) and R = 4 (w = 2) with ``ctl_hold_w`` changed 50 cycles before the
       token, beside an R = 8 channel
     - 3
     - 6 (small), 5 (large)
   * - sched_fault11
     - small
     - R = 2 (w = 4), 4 (w = 2), 8 (w = 2), every alignment, lowest and highest channels
     - 2
     - 4
   * - sched_worst_align
     - small
     - R = 2 and R = 4 (w = 2) on the highest channels, R = 64 on the rest
     - 11
     - 22
   * - sched_worst_align
     - large
     - the same on 32 channels, as many R = 64 channels as admission allows
     - 18
     - 36
   * - sched_fast_slow
     - large
     - one 40 Msym/s channel (R = 2) on channel 16 with sixteen 0.1 Msym/s channels
     - 16
     - 32
   * - sched_lane_move
     - large
     - random mix on two lanes, channels moved to the other lane behind a 300-cycle input gap
     - 3
     - 7
   * - sched_reset_mid
     - small
     - reset in mid-traffic, then random mixes
     - 1
     - 4
   * - sched_overflow
     - small
     - five R = 4 channels on one lane, above admission, one offer in eight
       with tok, and a restart item 0 to 3 offers after every drop
     - 16 (full, every drop reported)
     - 79
