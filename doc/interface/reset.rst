Resets
------

There is one clock domain and two resets. ``i_rst_n`` resets the whole block. The
datapath reset is a register bit that resets every unit except pdsp_csr, so the
configuration, counters, interrupt state and truncation record survive it.

.. list-table::
   :header-rows: 1

   * - reset
     - source
     - units held
     - ``o_pready``
     - stream
   * - ``i_rst_n``
     - port, synchronous, active low
     - all
     - low
     - ``o_tvalid`` low from the first clock of the reset, buffer emptied
   * - datapath
     - CTRL.DP_RESET
     - all but pdsp_csr
     - high, no wait states
     - the presented beat is held until accepted, then ``o_tvalid`` is low

While either reset is in force, samples at the converter inputs are discarded.
No port accepts a transfer while the logic behind it is in reset. Every register
of pdsp_csr returns to its reset value in the registers section, and the
truncation record (STATE.TRUNC_PENDING) is cleared by ``i_rst_n`` only.

First clock after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~

- An APB access phase in the first clock with ``i_rst_n`` high completes in that
  clock and sees reset values.
- An APB access in the first clock after the datapath reset ends completes as at
  any other time.
- pdsp_egress takes an input beat in the first clock after either reset ends, and
  every other unit does the same after its own reset.

Datapath reset sequence
~~~~~~~~~~~~~~~~~~~~~~~

pdsp_csr keeps one hold bit. Clock numbers below count from the access phase that
writes CTRL.DP_RESET (clock 0).

#. Software writes CTRL.DP_RESET = 1. From clock 1 the hold is set,
   ``o_unit_rst_n`` is low, ``o_dp_rst_req`` is high and CTRL.DP_RESET reads 1.
   ``o_unit_rst_n`` is ``i_rst_n`` AND NOT hold.
#. Egress stops loading beats from its buffer as soon as it sees the request. A
   beat that is already presented (``o_tvalid`` high) keeps ``o_tvalid`` and its
   data until ``i_tready`` takes it, as AXI4-Stream requires. In the clock after
   that acceptance, or in the clock after the request is first seen when no beat
   is presented, egress enters its own reset.
#. While egress is in its own reset ``o_dp_rst_done`` is high. It is a level, not
   a pulse. Egress stays in reset for as long as ``o_dp_rst_req`` is high, and at
   least one clock. Its buffer, compactor and stream state are cleared and
   ``o_tvalid`` is low.
#. In the first clock of its reset, egress pulses ``status.egress.cut`` if it held
   an unfinished superframe, as the egress section defines. pdsp_csr counts it in
   CNT_CUT, sets IRQ_STATUS.CUT and sets the truncation record.
#. Software writes CTRL.DP_RESET = 0. The hold ends at the end of the first clock,
   from that access phase on, in which ``o_dp_rst_done`` is high. Until then
   CTRL.DP_RESET and STATE.DP_HELD still read 1. If software writes 0 while the FEC
   is still stalling the presented beat, the hold therefore lasts until egress has
   been through its reset.
#. In the clock after the hold ends, ``o_unit_rst_n`` rises (with ``i_rst_n``
   high), ``o_dp_rst_req`` falls, ``o_dp_rst_done`` falls and every unit, egress
   included, runs again.

Writing DP_RESET = 1 again while the hold is still set keeps the hold set. A
commit, snapshot or any other register access can be made at any point of the
sequence.

Truncation record
~~~~~~~~~~~~~~~~~

The record (``o_trunc_pending``) is set by ``status.egress.cut`` or
``status.egress.overflow`` and cleared by ``o_trunc_taken`` from egress. When a
set and a clear meet in one clock, the set wins. Because pdsp_csr is not in the
datapath reset, the record survives it, and the first superframe that egress
delivers after the reset carries ``tuser[1]``.
