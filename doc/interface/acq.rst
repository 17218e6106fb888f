Sequencer (pdsp_acq)
--------------------

The sequencer brings the receiver up in a fixed order of stages and keeps it
there. It drives the restart and mode inputs of the other units and the
dispersion that pdsp_cdc uses while the scan result is in force. Its stage is
readable in ``status.acq.stage``.

.. list-table::
   :header-rows: 1

   * - stage
     - code
     - outputs held
     - leaves when
   * - scan
     - 0
     - timing loop held at the nominal ratio, equalizer frozen
     - the scan result is in use by cdc, or at once when the scan is skipped
   * - timing
     - 1
     - equalizer frozen
     - ``tr.lock``
   * - CMA
     - 2
     - DD not allowed
     - ``eq.converged``
   * - frequency
     - 3
     - DD not allowed
     - ``foe.lock``
   * - DD
     - 4
     - DD allowed
     - ``eq.dd``
   * - frame
     - 5
     - DD allowed
     - ``frame.lock``
   * - tracking
     - 6
     - DD allowed
     - only on a fault

Every transition into a stage is registered, so outputs change one clock after
the status that caused them. Entering CMA pulses ``eq_restart``, entering
frequency pulses ``foe_restart`` and entering frame pulses ``frame_restart``. Bit
*i* of the ``hold`` field keeps the sequencer out of stage *i*: the stage before
it is not left even when its exit condition holds.

CD scan
~~~~~~~

The scan runs when ``skip_scan`` is 0 and ``ENABLE_CDC`` is 1. It steps the
candidate dispersion from ``scan_min`` to ``scan_max`` by ``coarse_step`` and, for
each candidate, drives it on ``scan_disp`` with ``use_scan`` high, waits until
cdc reports a bank swap with that dispersion active (or finds it already active),
waits ``settle`` clocks, discards the next clock-tone metric from tr and scores the
one after it. The candidate with the largest metric wins, and the first one wins
a tie. A fine pass then covers the winner ±``coarse_step``, clamped to the range,
by ``fine_step``. Its winner becomes the scan result, readable in
``status.acq.scan_result``, and stays on ``scan_disp`` with ``use_scan`` high
until the next scan. A configuration commit never writes the scan result. A zero
step ends its pass after the first candidate.

When the scan is skipped, ``use_scan`` is low and cdc uses the programmed
dispersion. With ``ENABLE_CDC`` at 0 the scan is always skipped.

Watchdogs and restarts
~~~~~~~~~~~~~~~~~~~~~~

One watchdog counts clocks in the current stage and expires when it reaches the
``watchdog`` field (0 disables it). It restarts at every stage change and every
expiry, and each expiry pulses ``status.acq.watchdog``.

.. list-table::
   :header-rows: 1

   * - event
     - in stage
     - action
   * - watchdog expiry
     - scan
     - the scan starts over
   * - watchdog expiry
     - timing
     - ``tr_restart``
   * - watchdog expiry
     - CMA
     - ``eq_restart``, and on the second expiry in a row back to the scan
   * - watchdog expiry
     - frequency
     - ``foe_restart``
   * - watchdog expiry
     - DD
     - back to CMA
   * - watchdog expiry
     - frame
     - ``frame_restart``, and on the second expiry in a row also ``foe_restart``
   * - LOS asserted
     - any
     - timing held, equalizer frozen, DD off, and when LOS clears every unit is
       restarted and the sequencer starts from the scan
   * - ``eq.diverged``
     - frequency, DD, frame, tracking
     - back to CMA with ``foe_restart`` and ``frame_restart``
   * - ``frame.lock_lost``
     - tracking
     - back to frame with ``frame_restart``
   * - ``foe.lock_lost`` or ``foe.bound_restart``
     - tracking
     - ``foe_restart`` only, the stage stays

The escalation counts clear on reaching tracking and on LOS. A restart of a stage
is not a reset: the unit clears its adaptive state while the stream keeps flowing.
``status.acq.restart`` pulses for every restart that the table marks with a change
of stage or a unit restart in tracking.
