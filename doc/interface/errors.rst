Errors and their outcomes
-------------------------

Every fault below keeps the stream flowing unless the table says otherwise. A
delivered superframe always has 64,386 payload symbols per polarization, erased
where the data is unusable, or is followed by a superframe whose first beat has
``tuser[1]`` set. Interrupt bits and counters are those of the register section.

.. list-table::
   :header-rows: 1

   * - fault
     - outcome
     - counter
     - interrupt
   * - loss of signal (ingress power below ``los_on``)
     - the sequencer restarts the frame search in the clock after LOS is seen, so
       frame loses lock and delivers the rest of the superframe erased, then holds
       every loop and restarts from the scan when LOS clears (symbols that left
       frame before LOS was seen are delivered as received, see below)
     - CNT_FRAME_LOSS
     - LOS_ON, then LOS_OFF
   * - equalizer divergence (tap energy or error power over its limit for
       ``div_blocks`` blocks)
     - centre-spike taps and CMA, the sequencer restarts foe and frame, and frame
       erases until a header is found again
     - CNT_EQ_DIVERGED
     - EQ_DIVERGED
   * - singular equalizer, or both outputs on one transmit polarization
     - Y taps re-seeded from the conjugate-reversed X taps, traffic continues
     - CNT_EQ_SINGULAR
     - EQ_SINGULAR
   * - frequency lock lost (mean \|δ\| above ``lock_off``)
     - only foe restarts, DD and frame lock stay, and pilots correct the slips
     - CNT_FOE_LOCK_LOST
     - FOE_LOCK_LOST
   * - estimate held at the ±π/4 bound for ``bound_updates`` updates
     - foe restarts from zero, and every beat from the first one at the bound
       carries the step flag, so frame erases it
     - CNT_FOE_BOUND
     - FOE_BOUND
   * - a frequency step seen in one beat (its mean δ above ``step_thresh``) or in
       one update (its innovation above 3·``step_thresh``·2^9)
     - frame erases from R beats ahead of the first flagged beat (the frame
       section's "Step erasure") until two references after the last flagged beat
       agree
     - CNT_ERASED_X, CNT_ERASED_Y
     - ERASED
   * - the symbols of a polarization move by 1 or 2 in time while frame is locked
       (a local-oscillator step at high dispersion)
     - frame takes the new position from the pilots and delivers again within the
       relock time of the frame section, erasing in between
     - CNT_ERASED_X, CNT_ERASED_Y
     - ERASED
   * - a header missed while frame stays locked (fewer than ``miss_limit`` in a row)
     - its superframe is delivered with every symbol erased, unless the references
       at s = 127 and s = 191 agree on both polarizations
     - none
     - none
   * - frame loss (``miss_limit`` headers missed)
     - the rest of the superframe is delivered erased, then nothing is delivered
       until lock is found again, and the sequencer restarts the frame search
     - CNT_FRAME_LOSS
     - FRAME_LOSS
   * - quadrant slip confirmed by two pilots
     - symbols after the least reliable jump are rotated and ``erase_half``
       symbols each side of it erased, or the whole interval erased
     - CNT_SLIP_X, CNT_SLIP_Y
     - SLIP
   * - single disagreeing pilot
     - its two neighbouring intervals are erased
     - CNT_ERASED_X, CNT_ERASED_Y
     - ERASED
   * - elastic buffer full
     - the beat and the rest of its superframe are dropped, and the next delivered
       superframe has ``tuser[1]``
     - CNT_OVERFLOW
     - OVERFLOW
   * - datapath reset during a superframe
     - the held beat is delivered, egress then resets, and the next superframe has
       ``tuser[1]``
     - CNT_CUT
     - CUT
   * - sequencer watchdog
     - the stage is restarted as in the sequencer section
     - CNT_ACQ_WATCHDOG
     - ACQ_WATCHDOG
   * - APB access to an unmapped address
     - PSLVERR in the access phase, nothing written, zero read
     - none
     - none
   * - dispersion retune during traffic
     - the new coefficients take effect at a block boundary, so every block uses
       entirely old or entirely new ones, and the equalizer and carrier path ride
       through a small change
     - none
     - none
   * - configuration commit during a stage change
     - the whole active set changes in one clock, each unit takes it at its own
       boundary, and the scan result is never overwritten
     - none
     - none

LOS is judged at the end of each ``2^los_window``-clock window, so it is asserted
up to two windows after a dark stretch reaches ingress. The sequencer then restarts
frame, and frame erases every symbol it delivers from then to the end of the
superframe. A dark symbol is erased when it is still on its way to the frame output
at that moment, that is when the latency from ingress to the frame output is longer
than ``2^(los_window+1)`` clocks plus about 8 clocks for the power sum, the
sequencer and the restart. Summed from the unit sections, that latency is about 56
clocks without pdsp_cdc at 80 lanes, about 140 clocks with it at 80 lanes and about
205 clocks with it at 16 lanes. The reset window of 16 clocks (``los_window`` 4)
therefore covers every build, and a window of 32 clocks covers the builds with
pdsp_cdc. With a longer window the first ``2^(los_window+1) + 8`` clocks of noise,
less that latency, leave unerased. These latencies have not been measured at the
top level.
