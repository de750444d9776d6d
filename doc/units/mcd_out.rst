mcd_out
=======

mcd_out takes the demapper items of every lane into one FIFO per channel and
serves the channels with a waiting symbol in round-robin order onto
``m_axis``, one symbol per beat. A lane is never stalled. When a channel's FIFO
is full, that channel's symbol is dropped and the channel stays in drop mode
until mcd_ctl restarts it, while the other channels continue.

.. code-block:: text

   demap lane 0 --> RAM lane 0 (FIFO ch 0 .. N-1) --+
   demap lane 1 --> RAM lane 1 (FIFO ch 0 .. N-1) --+--> round robin --> 3-entry output queue --> m_axis
   pointers per channel -----------------------------+

Ports
-----

The parameters are NUM_CHANNELS (N) and NUM_LANES.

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
   * - demap_vld, demap_hdr, demap_llr, demap_lock, demap_slip
     - in
     - per lane
     - demapper items, 18-bit LLR word with bit 0 in [5:0]
   * - ctl_out_drop
     - in
     - N
     - one-cycle pulse, enter drop mode for that channel
   * - m_axis_tvalid, m_axis_tdata, m_axis_tdest, m_axis_tuser
     - out
     - 1, 24, 5, 7
     - output stream of the interface specification
   * - m_axis_tready
     - in
     - 1
     - output backpressure
   * - out_drop
     - out
     - N
     - pulse in the cycle after a symbol of the channel was dropped
   * - out_half
     - out
     - N
     - the channel's FIFO holds DEPTH / 2 entries or fewer

FIFO
----

Each channel has a FIFO of DEPTH = 16 entries of 25 bits (three LLRs, epoch,
lock, restart mark, slip). The entries of every channel are kept in one
mcd_ram_1r1w per lane, of NUM_CHANNELS x DEPTH words, at address
channel x DEPTH + pointer. A lane delivers at most one item per cycle, so the
write port of its own RAM is enough, and the round robin reads one entry per
cycle. Each channel keeps its own write and read pointers in registers. The
read pointer advances when the arbiter issues the read, and the occupancy
counts the entries not yet read.

With two lanes, a channel can move from one lane to the other while its FIFO
still holds entries. A register per word then records the lane that wrote it,
both RAMs are read at the same address, and that lane selects the read data.
A channel is served by at most one lane at a time, which the checker asserts.
The read address equals the write address of a RAM only when the FIFO of that
channel is empty or full, and neither case reads and writes it in one cycle.

The depth covers the round-robin wait and a burst of backpressure. Symbols of
one channel leave the demapper at least 8 cycles apart (at most one per 10
cycles at 40 Msym/s), and a channel waits at most NUM_CHANNELS - 1 beats for
its turn, which at 32 channels is at most 4 symbols. The remaining 12 entries
hold 120 cycles of ``m_axis_tready`` low for a 40 Msym/s channel and
proportionally longer for slower ones.

Round robin and output
----------------------

An arbiter issues at most one FIFO read per cycle while the output queue and
the read in flight hold fewer than three entries. It grants the first non-empty
channel after the last granted one in ascending order, wrapping from
NUM_CHANNELS - 1 to 0, so a channel with a waiting symbol is served within
NUM_CHANNELS beats of the output. The read data enter a three-entry queue one
cycle later. ``m_axis_tvalid`` is high while the queue
is not empty, and the head stays stable until the beat with ``m_axis_tready``
high. Three entries let the output sustain one beat per cycle without a path
from ``m_axis_tready`` to the arbiter.

.. list-table::
   :header-rows: 1

   * - Field
     - Content
   * - TDATA[8b+7:8b]
     - LLR b sign-extended from 6 bits, b = 0 to 2
   * - TDEST
     - channel
   * - TUSER[3:0]
     - epoch from the item header
   * - TUSER[4]
     - ``demap_lock`` of the item
   * - TUSER[5]
     - restart flag from the item header
   * - TUSER[6]
     - ``demap_slip`` of the item

Drop mode
---------

An item of channel n is dropped when its FIFO is full, when the channel is in
drop mode, or when ``ctl_out_drop[n]`` is high in the same cycle. Each dropped
item pulses ``out_drop[n]`` in the next cycle. A drop at a full FIFO and
``ctl_out_drop[n]`` both put the channel in drop mode. In drop mode every item
of the channel is dropped except an item whose header has the restart flag
set, which leaves drop mode and is written when the FIFO has room. Drop mode
never changes another channel's FIFO.

``out_half[n]`` is high while the FIFO of channel n holds 8 entries or fewer,
whatever the mode.

Reset
-----

Reset empties every FIFO, clears every drop mode and the output queue, and
holds ``m_axis_tvalid`` low. The RAM contents are not reset and are read only
after they were written.

The pointers and count of the output queue are reset, but its entries are not.
``m_axis_tdata``, ``m_axis_tdest`` and ``m_axis_tuser`` therefore have no
defined value while ``m_axis_tvalid`` is low, and they are X in simulation
until the head entry has been written. A receiver must not use them in those
cycles.

Assertions
----------

``mcd_out_chk`` asserts the AXI4-Stream rules (``m_axis_tvalid`` held and
TDATA, TDEST and TUSER stable until ``m_axis_tready``), that
``m_axis_tvalid`` is low in reset, that no FIFO holds more than DEPTH entries or
is read while empty, that two lanes never deliver one channel in the same
cycle, and that an item is never written in drop mode unless it has the restart
flag.
