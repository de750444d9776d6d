mcd_mf
======

mcd_mf is the root-raised-cosine matched filter of a lane. It filters the
2-sps stream of every channel from mcd_tim with a 33-tap design for the
channel's roll-off, from 0.05 to 0.35 in steps of 0.01, and produces one output
for every input item.

.. code-block:: text

   tim_* -> bank select -> delay line RAM -> fold -> 17 multiplies -> adder tree -> round -> mf_*
                 |                                       ^
                 +------------> coefficient RAM ---------+
   ctl_mf_load_* -> design ROM ---------^ (idle bank)

Each channel has two coefficient banks in the lane's coefficient RAM and a bank
select that chooses the active one. The bank select is not part of the flushed
context. It flips on every item with tok, and only then. Before each token
mcd_ctl loads the idle bank with the design of the committed roll-off, so the
item with tok and every later item of the new epoch use the new design, while
the items ahead of it finish with the old one.

Ports
-----

The unit has the parameters NUM_CHANNELS and LANE, the number of its lane.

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
   * - tim_vld, tim_hdr, tim_i, tim_q
     - in
     - 1, 13, 18, 18
     - input item from mcd_tim at 2 samples per symbol
   * - ctl_mf_load_vld
     - in
     - 1
     - load request
   * - ctl_mf_load_ch
     - in
     - 5
     - channel to load
   * - ctl_mf_load_rolloff
     - in
     - 6
     - roll-off in percent, 5 to 35
   * - ctl_mf_load_lane
     - in
     - 1
     - lane of the request; other lanes ignore it
   * - mf_vld, mf_hdr, mf_i, mf_q
     - out
     - 1, 13, 18, 18
     - output item to mcd_eq

Coefficient loads
-----------------

A request with ``ctl_mf_load_vld`` high in cycle t and ``ctl_mf_load_lane``
equal to LANE writes the design for ``ctl_mf_load_rolloff`` into the idle bank
of channel ``ctl_mf_load_ch``, the one that the bank select does not point to in
cycle t + 1. The write completes at the end of cycle t + 2, and an item that
enters in cycle t + 3 or later can use it. One request per cycle is accepted,
with no limit on consecutive cycles. A roll-off outside 5 to 35 writes zeros.
A request must not be made for a channel whose token is within the unit or
enters it before cycle t + 3. mcd_ctl meets this because every accepted commit
places its token at least 64 cycles after the COMMIT write, and the token
passes mcd_ddc, mcd_sched, mcd_chflt and mcd_tim before it reaches mcd_mf.

A bank that has never been loaded reads as X in simulation.

Filter
------

Let x[n] be the n-th sample of a channel since its last flush (n = 0 at the
flushing item), with x[n] = 0 for n < 0, and h the design of the bank that the
item uses. Each part (I and Q) is computed as

.. code-block:: text

   acc = sum over k of h[k] x[n - k],   k = 0 to 32
   y   = sat18((acc + 2^16) >> 17)

where ``>>`` is an arithmetic shift and sat18 saturates to -131072 to 131071.
The filter folds the symmetric taps (h[32 - k] = h[k]) and uses 17 multipliers
per part. Its adder tree and rounding are the mcd_chflt ones (mcd_chflt_tree
and mcd_chflt_round).

The design for roll-off p percent (beta = p / 100) samples the root-raised-cosine
pulse at t = (k - 16)/2 symbols:

.. code-block:: text

   g(0)                = 1 - beta + 4 beta / pi
   g(+-1/(4 beta))     = beta/sqrt(2) ((1 + 2/pi) sin(pi/(4 beta)) + (1 - 2/pi) cos(pi/(4 beta)))
   g(t)                = (sin(pi t (1 - beta)) + 4 beta t cos(pi t (1 + beta)))
                         / (pi t (1 - (4 beta t)^2))
   h[k] = floor(2^17 g(t_k) / sum of g(t_j) + 0.5)   for k != 16
   h[16] = 2^17 - sum of h[k] for k != 16

so each design has unity gain at DC and its taps sum to exactly 2^17. The
coefficients are 18-bit two's complement in units of 2^-17. The 31 designs are
generated into ``rtl/mcd_mf_coef_rom.v`` by ``scripts/gen_rrc_table.py``.

Flags and flushes
-----------------

An item with flush clears the channel's delay line before it is processed. An
item with tok flips the channel's bank select before it reads the coefficients.
A restart without tok (flush and restart set, tok clear) clears the delay line
and keeps the bank select. Every item leaves with its own header unchanged,
ontime included.

Reset
-----

Reset clears every bank select to 0. The coefficient and delay-line RAMs are
not reset, so after a reset every channel needs a load and a flushing token
before its first item, as after enabling.

Latency and group delay
-----------------------

The unit has a fixed latency of 8 cycles from an item on ``tim_*`` to its
output on ``mf_*``. The group delay is 16 samples, which is 8 symbols.

Verification
------------

``rtl/sva/mcd_mf_chk.sv`` is bound to every instance. It checks that the epoch
of each input and output item equals the active epoch of its channel or that
the item carries tok, that no channel enters twice in consecutive cycles, that
every item leaves after 8 cycles with its header, that a load request of the
lane is written two cycles later and a request of the other lane never, that
no RAM read meets a write of the same word, that every coefficient read and
every delay-line read without flush hits a word written since reset, and that
no load lands on the bank in use.

The testbench in ``dv/unit/mf`` runs one instance per lane on a shared load
port and compares every output, header and cycle included, with a C model
written from this section. The model computes the designs from the formula
above, not from the generated table.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass criterion
   * - mf_random
     - every channel with random roll-off, flushing commits with and without a
       roll-off change, hitless commits, lane moves and restarts, tokens 3 to
       80 cycles after their load, full-scale samples
     - bit-exact, at least one saturated output
   * - mf_bank_sequence
     - channel 0: roll-off change, a commit without a roll-off change, a lane
       move, a hitless commit, a restart without tok and a move back
     - bit-exact in every step, no read of an unloaded bank
   * - mf_load_b2b
     - all channels commit at once, loads on consecutive cycles, every token 3
       cycles after its load
     - bit-exact
   * - mf_reset
     - mf_random with a reset in mid-traffic, loads and tokens again from the
       first cycle after reset
     - no output during reset, bit-exact after it

Every test sends a channel at most every 4 cycles with ontime on every second
item, so its symbols are at least 8 cycles apart.
