mcd_in
======

mcd_in is the sample input of the block. It accepts one complex sample per
cycle on ``s_axis``, numbers every accepted sample, removes the DC offset and
the IQ imbalance of the input, and delivers each sample to the tuners exactly
MCD_IN_LATENCY = 3 cycles after the cycle in which it was accepted. It has no
backpressure. ``s_axis_tready`` comes from a register of its own that is
cleared by ``rst_n`` and set on the first clock edge after the logic leaves
reset. It is therefore low from the assertion of ``rst_n`` until one cycle
after the logic leaves reset and high in every cycle after that. The
synchronized reset drives only asynchronous reset pins.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - clk
     - in
     - 1
     - clock
   * - rst_n
     - in
     - 1
     - synchronized reset, active low
   * - s_axis_tvalid
     - in
     - 1
     - input sample valid
   * - s_axis_tready
     - out
     - 1
     - low in reset and in the first cycle after it
   * - s_axis_tdata
     - in
     - 32
     - I in [15:0], Q in [31:16], two's complement
   * - s_axis_tuser
     - in
     - 1
     - overrange flag of the sample
   * - ctl_ic_dc_i, ctl_ic_dc_q
     - in
     - 16
     - DC offsets of I and Q from IC_DC, signed
   * - ctl_ic_gain
     - in
     - 16
     - Q gain from IC_IQ[15:0], signed Q2.14
   * - ctl_ic_phase
     - in
     - 16
     - I-into-Q phase term from IC_IQ[31:16], signed Q1.15
   * - ctl_ic_commit
     - in
     - 1
     - one-cycle pulse, the four coefficient inputs are captured in this cycle
   * - in_vld
     - out
     - 1
     - corrected sample valid
   * - in_i, in_q
     - out
     - 16
     - corrected sample, two's complement
   * - in_idx
     - out
     - 48
     - index of the sample
   * - in_ovr
     - out
     - 1
     - the sample had ``s_axis_tuser[0]`` set
   * - in_ic_done
     - out
     - 1
     - the sample is the first one that uses the coefficients of a commit

Acceptance and index
--------------------

A sample is accepted in every cycle in which ``s_axis_tvalid`` and
``s_axis_tready`` are both high. A cycle without ``s_axis_tvalid`` carries no
sample and changes nothing. If a sample is accepted in cycle c, ``in_vld`` is
high in cycle c + 3 together with that sample's ``in_i``, ``in_q``, ``in_idx``,
``in_ovr`` and ``in_ic_done``, so gaps in ``s_axis_tvalid`` appear unchanged on
``in_vld``. ``in_ovr`` and ``in_ic_done`` are low whenever ``in_vld`` is low.
``in_i``, ``in_q`` and ``in_idx`` carry no meaning while ``in_vld`` is low.

``in_idx`` is the number of samples accepted since reset before this one, in
48 bits, so the first sample accepted after reset has index 0. The counter wraps
at 2^48. The output register of ``in_idx`` is the counter. It advances with
every sample that leaves, and it holds the index of the last sample while
``in_vld`` is low.

Input correction
----------------

With I = ``s_axis_tdata[15:0]`` and Q = ``s_axis_tdata[31:16]``, and the active
coefficients DC_I, DC_Q, GAIN and PHASE, all 16-bit two's complement, the
outputs are:

.. code-block:: text

   di    = I - DC_I                                   17 bits, exact
   dq    = Q - DC_Q                                   17 bits, exact
   in_i  = sat16(di)
   in_q  = sat16((2 * dq * GAIN + di * PHASE + 2^14) >> 15)

Here ``>>`` is an arithmetic shift (floor division by a power of two) and
sat16 clamps to the range -32768 to 32767. The sum is exact (36 bits are
enough). This is the formula of the interface specification. The phase
product takes the exact difference ``di``, not the saturated ``in_i``, and the
two differ only when ``I - DC_I`` is outside 16 bits.
GAIN = 0x4000 is a gain of 1.0 and PHASE = 0x7FFF is just below 1.0.

Coefficient commit
------------------

The active coefficient set changes only in a cycle with ``ctl_ic_commit`` high,
when it takes the values of the four coefficient inputs in that cycle. A sample
accepted in that cycle, and every later sample, uses the new set. The first
sample accepted in the commit cycle or later carries ``in_ic_done``. If a
second commit comes before that sample, the later set wins and only one
``in_ic_done`` is given. After reset the active set is the identity (DC_I = 0,
DC_Q = 0, GAIN = 0x4000, PHASE = 0) and no ``in_ic_done`` is pending.

Timing
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle after acceptance
     - Work
   * - input register
     - 0
     - ``di`` and ``dq`` and the flags captured, coefficient set updated on a commit
   * - products
     - 1
     - ``dq * GAIN``, ``di * PHASE`` and ``in_i``
   * - sum
     - 2
     - sum, rounding and saturation of ``in_q``
   * - output
     - 3
     - ``in_vld``, the sample and the index

The latency is 3 cycles and the group delay is zero. The offsets are removed
ahead of the input register, and a sample accepted in a commit cycle takes them
from ``ctl_ic_dc_i`` and ``ctl_ic_dc_q`` directly, so two multipliers serve the
correction. Both are instances of the shared radix-4 Booth multiplier
mcd_mul_booth, which returns the exact 33-bit product.

Reset
-----

Reset clears ``in_vld``, ``s_axis_tready`` and the pending ``in_ic_done``,
sets ``in_idx`` to all ones (one below the first index) and returns the
coefficient set to the identity. The data registers are not reset.

Assertions
----------

The checker ``mcd_in_chk`` asserts that ``in_vld`` follows acceptance by exactly
3 cycles, that ``in_ovr`` and ``in_ic_done`` imply ``in_vld``, that ``in_idx``
advances by one between consecutive valid samples and starts at 0 after reset,
and that ``s_axis_tready`` is low in reset and in the first cycle after it.
