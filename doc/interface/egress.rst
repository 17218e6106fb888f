Egress (pdsp_egress)
--------------------

Egress turns the frame unit's beats into the AXI4-Stream to the FEC. It keeps the
payload symbols of delivered superframes, quantizes their LLRs to 5 bits, packs
them into full beats of LANES symbols per polarization, buffers the beats and
drives the stream. It is the only unit that sees backpressure, and it is reset by
``i_rst_n`` and by its own side of the datapath-reset handshake, not by
``o_unit_rst_n``.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``LANES``
     - 80
     - symbols per beat per polarization, any divisor of 320 up to 80
   * - ``DEPTH``
     - 80 (``EGRESS_DEPTH``)
     - elastic buffer places in stream beats

Symbol selection
~~~~~~~~~~~~~~~~

Lane *i* of an input beat with index ``i_index`` holds symbol
``s = (i_index + i) mod 65,536`` of both polarizations. A symbol is payload when
``s ≥ 128`` and ``s mod 64 ≠ 63``. Egress takes a symbol when it is payload, its X
``keep`` flag is 1, and its superframe is open. The frame unit drives ``keep``
equally on X and Y and holds it for a whole superframe, and an assertion checks
both.

- A superframe opens at the beat that holds ``s = 128`` with ``keep = 1``. Symbols
  of that beat from ``s = 128`` on are taken.
- It closes after the beat that holds ``s = 65,534`` with ``keep = 1``, the last
  payload symbol of a superframe.
- It also closes when one of its beats is dropped (see overflow below).

Beats with ``i_valid`` low, beats of a closed superframe and beats with no kept
symbol are ignored. Because LANES is at most 80, a beat never holds both the end
of one superframe and the start of the next.

LLR quantization
~~~~~~~~~~~~~~~~

Each 8-bit LLR ``l`` becomes a 5-bit LLR ``q`` with shift ``k = llr_shift``:

.. code-block:: text

    m = (|l| + r) >> k        r = 2^(k-1) for k > 0, r = 0 for k = 0
    q = sign(l) * min(m, 15)

This rounds half away from zero and is symmetric, so ``q(−l) = −q(l)`` and ``q``
stays within ±15 (−16 is never produced). An erased symbol (``erase = 1``) leaves
with both LLRs 0 and its erasure bit set. ``llr_shift`` is taken from ``i_cfg`` at
every input beat that holds ``s = 128`` with ``keep = 1`` and during reset, so one
superframe is quantized with one shift.

Stream beats
~~~~~~~~~~~~

Taken symbols are packed in order. Every LANES symbols per polarization form a
full beat, and the symbol ``s = 65,534`` ends a superframe with a beat of the
symbols left over (1 to LANES). At 80 lanes a superframe is 804 full beats and
one of 66 symbols, and at 16 lanes 4,024 full beats and one of 2.

.. list-table::
   :header-rows: 1

   * - signal
     - content
   * - ``o_tdata``
     - slot *j* in bits ``16j+15:16j``. Slots 0 to LANES−1 carry X and slots LANES
       to 2·LANES−1 carry Y, in time order from slot 0 and slot LANES. A slot holds
       the LLR of bit 0 in 4:0, the LLR of bit 1 in 9:5 and the erasure flag in 10.
       Unused bits and unused slots are zero.
   * - ``o_tkeep``
     - bytes ``2j`` and ``2j+1`` set for every slot that holds a symbol. A beat with
       ``c`` symbols sets slots 0 to c−1 and LANES to LANES+c−1.
   * - ``o_tlast``
     - the last beat of a superframe, or the closing beat of a cut one
   * - ``o_tuser[0]``
     - the first beat of a superframe
   * - ``o_tuser[1]``
     - on a first beat, the previous superframe was truncated. Zero on other beats.

``o_tlast`` and ``o_tuser`` are low whenever ``o_tvalid`` is low, from reset on.

When a superframe's last input beat completes a full beat and leaves more symbols
for the tlast beat, two beats fall due in one clock. The buffer takes one write per
clock, so the tlast beat is written one clock later. The next input beat holds only
header symbols of the next superframe (at 80 lanes this case happens when the
superframe starts in lanes 53 to 64), so nothing else needs that write.

FEC rule
~~~~~~~~

Every superframe that starts with ``tuser[0]`` and ends with ``tlast`` carries
exactly 64,386 symbols per polarization, or the first beat of the next superframe
has ``tuser[1]`` set. A superframe can be cut in three ways:

.. list-table::
   :header-rows: 1

   * - cause
     - what the FEC sees
   * - overflow
     - the beats before the dropped one, then a closing beat with ``tlast`` set,
       ``tkeep`` all zero and ``o_tdata`` zero
   * - datapath reset
     - the beats accepted before the reset, without ``tlast``
   * - ``i_rst_n``
     - the beats accepted before the reset, without ``tlast``. ``o_tvalid`` is low
       in every clock with ``i_rst_n`` low.

In each case the next superframe delivered has ``tuser[1]`` set on its first beat,
except after ``i_rst_n``, which clears the truncation record along with everything
else.

Lock loss and LOS cut nothing. When frame loses lock, or is restarted, in
mid-superframe, the rest of that superframe still arrives with ``keep = 1`` and
every symbol erased, so it leaves whole with its ``tlast``. The superframes after it
are not delivered until frame is locked again, and they leave no beat on the
stream. The first superframe delivered after such a gap has ``tuser[1]`` clear
unless one of the three cuts above happened as well. The gap is seen at the stream
only as a missing run of transmitted superframes, and it falls after the
superframe during which the loss was reported, not before it.

We keep ``tuser[1]`` for a superframe that ended short, because the FEC must throw
away what it holds of that superframe. Every superframe around a gap is whole and
carries its own ``tuser[0]`` and ``tlast``, so the FEC needs no flag to stay
aligned. Software learns of the gap from the FRAME_LOSS interrupt and
CNT_FRAME_LOSS, and of a loss of signal from LOS_ON.

Elastic buffer and stall contract
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Beats are written into a 1R1W RAM of ``DEPTH`` places, and the presented beat is
held in the RAM's read register, so egress holds up to ``DEPTH + 1`` beats.
Occupancy is the number of beats written and not yet read into the read register.
A data beat (full or tlast) that is due while the occupancy is ``DEPTH − 1`` or more
finds the buffer full. The last place is kept for the closing beat of an overflow.

The FEC may hold ``i_tready`` low for at most ``65 + 0.024·t`` clocks in any window
of ``t`` clocks. The input rate is at most that of 30.5 GBaud +100 ppm, a fraction
30.5·1.0001/30.72 of clocks carry a beat, so between headers the payload fills
0.9774 beats per clock and the buffer still grows slowly after the first 65-clock
stall. The window that starts just after a header and stalls as early as the
contract allows is the worst case.

.. list-table::
   :header-rows: 1

   * - LANES
     - clocks between headers
     - largest occupancy reached before a data write
     - smallest ``DEPTH`` without overflow
   * - 80
     - 824
     - 68
     - 70
   * - 16
     - 4,117
     - 73
     - 75

The worst case grows as LANES shrinks, because the same symbol count spans more
clocks between headers. We set the default ``DEPTH`` to 80, which covers both lane
counts with five places to spare. Below 16 lanes a deeper buffer is needed, and the
same script gives the figure. The figures come from a scan of stall start,
start lane and bubble phase by ``dv/unit/egress/egress_depth.py``, and the test
``egress_stall_limit`` runs that pattern at 16 lanes against ``DEPTH`` 75.

Overflow
~~~~~~~~

When a data beat finds the buffer full it is dropped, and so is the rest of its
superframe. ``status.overflow`` pulses once, in the next clock. If a beat of the
superframe has already been written, a closing beat takes the reserved place in
the same clock. The next superframe opens normally at its ``s = 128``, and its first
beat carries ``tuser[1]``. A superframe whose first beat is dropped is not
delivered at all and needs no closing beat.

Truncation record
~~~~~~~~~~~~~~~~~

The record lives in pdsp_csr (``i_trunc_pending``) so that it survives the
datapath reset. Egress copies it into ``tuser[1]`` of the first beat of a
superframe when that beat is written into the buffer, and pulses
``o_trunc_taken`` in that clock. Taking the record at the write, not at the
acceptance, keeps an overflow of that same superframe, which can occur while its
first beat waits in the buffer, for the next superframe.

Datapath reset
~~~~~~~~~~~~~~

The reset section gives the handshake. On ``i_dp_rst_req`` egress stops reading
the buffer and stops taking input, and beats that entered in the two clocks before
are discarded with the packer. A presented beat stays on the stream until it
is accepted. Egress then enters its own reset, with ``o_dp_rst_done`` high, and
empties the buffer and the packer. In the first clock of the reset,
``status.cut`` pulses when a superframe was unfinished: it had opened at the input,
or had beats in the buffer, or had a beat accepted by the FEC without its
``tlast`` beat. Egress leaves its reset in the first clock in which
``i_dp_rst_req`` is low, and takes an input beat in that clock.

Status and timing
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``status.overflow``
     - pulse, a data beat found the buffer full
   * - ``status.cut``
     - pulse, the datapath reset cut a superframe
   * - ``status.sf_start``
     - pulse in the clock after a beat with ``tuser[0]`` is accepted
   * - ``o_dp_rst_done``
     - level, egress is in its own reset

An input beat in clock *t* is written into the buffer at the end of clock *t + 2*
when it completes a beat, and with the buffer empty and ``i_tready`` high that beat
is presented from clock *t + 4*. The held tlast beat of the two-beats-due case is
written one clock later. Reads from the buffer need an occupancy above zero at the
start of the clock, so a beat is never read in the clock it is written.
