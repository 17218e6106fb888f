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

Every transition into a stage is registered, so outputs change one clock after the
status that caused them. Entering CMA pulses ``eq_restart``, entering frequency
pulses ``foe_restart`` and entering frame pulses ``frame_restart``. After any
restart of the unit that a stage waits on, the stage is left only once its exit
status has been seen low in a clock after the restart, because a restarted unit can
still show its old status for a few clocks. This holds when the restart came in an
earlier stage too, so timing waits for ``tr.lock`` to drop after LOS clears even
when the scan is skipped. A divergence restart of the equalizer counts as a restart
of it. Timing and DD are entered without a restart and can be left in the clock
after entry. Bit *i* of the ``hold`` field keeps the sequencer out of stage *i*: the
stage before it is not left even when its exit condition holds. Bit 0 has no effect.
A hold does not stop the watchdog, so a held stage keeps expiring with the action of
the table below. Frame hunts and delivers in every stage, so superframes can leave
before tracking.

CD scan
~~~~~~~

The scan runs when ``skip_scan`` is 0 and ``ENABLE_CDC`` is 1. It steps the
candidate dispersion from ``scan_min`` to ``scan_max`` by ``coarse_step`` and, for
each candidate, drives it on ``scan_disp`` and the scan mask on ``scan_mask`` with
``use_scan`` high, waits until cdc reports a bank swap with that pair active (or
finds it already active), waits ``settle`` clocks, read when the wait starts,
discards the next clock-tone
metric from tr and scores the one after it. The scan mask is the larger of
``|scan_min|`` and ``|scan_max|``, limited to 20,000 ps/nm, and is the same for
every candidate of a scan (see "Scan accuracy" for the reason). The candidate with the largest metric wins, and the first one wins
a tie. A fine pass then covers the winner ±``coarse_step``, clamped to the range,
by ``fine_step``. Its winner becomes the scan result, readable in
``status.acq.scan_result``. It is driven on both ``scan_disp`` and ``scan_mask``,
so cdc uses it with its own mask, and the scan stage is left once cdc reports that
pair in use. It stays there with ``use_scan`` high until the next scan. A configuration commit never writes the scan result. A zero
step ends its pass after the first candidate, and ``scan_min`` must not be above
``scan_max``.

The scan keeps its own copy of ``scan_min``, ``scan_max``, ``coarse_step`` and
``fine_step``, taken when it starts. A commit that changes any of the four while
the sequencer is in the scan stage starts the scan over from the new ``scan_min``
in the next clock, and the best candidate found so far is dropped. When the new
values are active from clock t, the first new candidate is on ``scan_disp`` from
clock t + 3. A change made after the scan stage is left is used by the next scan.

When the scan is skipped, ``use_scan`` is low and cdc uses the programmed
dispersion. With ``ENABLE_CDC`` at 0 the scan is always skipped.

Every entry into the scan stage (after reset, when the signal returns after
LOS, and on a restart from the scan) first measures the carrier bin of
pdsp_cdc. The sequencer pulses ``carrier_start`` in the clock after entry
and stays in the scan stage until cdc reports ``carrier_done``, before the
first candidate. When the scan is skipped, it then waits until cdc's
``active_carrier`` equals its ``carrier_bin`` and ``settle`` clocks more,
so that the delay step of the new bank reaches tr before timing starts, and
only then moves to timing. The watchdog runs while it waits, so the
``watchdog`` field must exceed the measurement time of ``2^12 + 26`` clocks.
A shorter field expires in every measurement, each expiry starts the
measurement again, and the scan stage is never left. With the scan skipped,
timing is entered at most ``2^12 + 26 + T_r + settle + 4`` clocks after the
scan stage, with ``T_r`` the retune time of pdsp_cdc (see "Scan duration").
A ``carrier_done`` in
the clock in which ``carrier_start`` is high belongs to an earlier
measurement and is ignored. A candidate and the scan result count as active only when cdc's
``active_carrier`` equals its ``carrier_bin`` as well. A scan that starts
over within the stage does not measure again. With ``ENABLE_CDC`` at 0
there is no measurement and no wait.

Scan duration
~~~~~~~~~~~~~

Each candidate takes the retune time ``T_r`` of pdsp_cdc (a coefficient fill of at
most ``POINTS/8 + 32`` clocks, then the next block boundary), then ``settle + 1``
clocks, then one to two metric windows of ``2^W`` valid words with
``W = max(tr.metric_window, 4)``, and three clocks of sequencing. The passes have

- ``N_c = ⌊(scan_max − scan_min) / coarse_step⌋ + 1`` coarse candidates,
- at most ``N_f = 2·⌊coarse_step / fine_step⌋ + 1`` fine candidates,

so the scan lasts at most ``(N_c + N_f)·(T_r + settle + 2^(W+1) + 4)`` clocks,
after the carrier measurement of ``2^12 + 26`` clocks. At
the reset values and 1,024 points at 80 lanes this is 62 candidates of about
8,600 clocks, about 534,000 clocks or 1.4 ms. The watchdog restarts with every
candidate, so it must exceed ``T_r + settle + 2^(W+1) + 4`` or the scan never
ends.

Scan accuracy
~~~~~~~~~~~~~

The clock-tone metric peaks at zero residual dispersion. The tone comes from the
roll-off band, as the sum over that band of products of the spectrum at ``f`` and
at ``f − Rs``. The residual dispersion turns the phase of each product in proportion
to ``f``, and the products add in phase only at a residual of zero. The scan mask
weights every product by the same amplitude for every candidate, so the metric
peaks at the channel's dispersion however much of the band the mask cuts. A mask
that followed each candidate would cut more of the tone at a larger candidate
than at a smaller one and pull the peak toward zero near the ends of the range.
With root-raised-cosine shaping the band is weighted by a half sine, so the metric
falls to its first nulls at a residual of about ±1.5 / (α·Rs·0.244 ps per ps/nm),
which is ±2,000 ps/nm at 30.5 GBaud and a roll-off α of 0.1, and its side lobes
stay below 1% of the peak. We rely on two rules:

- With ``coarse_step`` at most that null distance, the coarse candidate nearest the
  channel lies within half of it of the peak and keeps at least 30% of the peak
  metric, so it wins the coarse pass and the fine pass brackets the peak.
- The fine pass then ends on the candidate with the largest metric. With
  ``fine_step`` well inside the main lobe and a window long enough that the
  metric's noise is small against its change over one fine step, the result lies
  within ±``fine_step`` of the channel dispersion.

A larger coarse step can leave every coarse candidate near a null, and the scan
can then end on a side lobe or on the noise floor. It is safe only when the channel
dispersion lies on the coarse grid, ``scan_min`` plus a multiple of
``coarse_step``. These figures come from the form of the metric and were not
measured.

The metric is flat at its peak, which limits the fine pass. From the half-sine
form, a residual of 250 ps/nm lowers the metric by about 6% and one of 500 ps/nm
by about 23%. The scored value is a mean of ``2^(W−4)`` block values, and when the
tone is weak against the noise its relative spread approaches ``2^(−(W−4)/2)``,
about 18% at ``W`` = 9. A window of ``2^9`` words is therefore not long enough for
the rule above with a fine step of 250 ps/nm.

The scan mask keeps full amplitude up to about 14.58 GHz · 20,000 / ``|D_m|``
(pdsp_cdc, "Mask and taper"). Above about 17,000 ps/nm that edge lies inside the
upper roll-off band, so a scan whose range reaches there has a weaker tone in every
candidate and a larger relative noise on the metric, which the window must cover.
The limit of 20,000 ps/nm keeps the tone of a range that ends beyond it at the
strength of a range that ends at it. A candidate beyond 20,000 ps/nm then has a
mask slightly wider than its own and a small wrap at the edge of its response,
outside the range that cdc is specified for.

We computed the metric from its form, noise-free, with the integer mask rule, the
band-edge prefilter of tr, a roll-off of 0.1 and an offset of 200 MHz. With a mask
that followed each candidate its peak lay at 19,750 ps/nm for a channel of 20,000.
With the scan mask it lies at the channel's dispersion for channels of ±20,000,
−12,000, 0 and +7,000 ps/nm, with the scan ranges of the sweep tests, and for the
range of 11,000 to 23,000 ps/nm. A residual of 500 ps/nm lowers it by 21% at a mask
of 20,000 ps/nm and by 23% with little of the band cut, and the mask of 20,000 ps/nm
keeps 64% of the metric at zero dispersion. These figures were computed, not
measured.

Before the scan mask, with a mask that followed each candidate, ``W`` = 9, a
coarse step of 2,500 and a fine step of 250 ps/nm, the scan ended at 19,500 ps/nm
for a channel of 20,000 ps/nm and at −19,750 ps/nm for −20,000 ps/nm
(``make regress``, ``top_acq_scan_pos`` and ``top_acq_scan_neg``, seed 1). With
the scan mask and the test's present settings (``W`` = 12, a coarse step of 2,000
and a fine step of 500 ps/nm), ``top_acq_scan_pos`` ends at +20,000 ps/nm for the
same channel (``make regress``, seed 1).

Watchdogs and restarts
~~~~~~~~~~~~~~~~~~~~~~

One watchdog counts clocks in the current stage and saturates at 2^20 − 1. It
expires in the first clock in which the count is at least the ``watchdog`` field,
so a commit that lowers the field below the count expires it in the next clock.
A field of 0 disables it. The count restarts at every stage change, every expiry
and every scan candidate, and is held at zero while LOS is asserted. The count is 0
in the clock after an expiry, so a constant field W expires every W + 1 clocks. Each expiry
pulses ``status.acq.watchdog``, which csr counts in CNT_ACQ_WATCHDOG.

The count is held at zero in tracking, so the watchdog never expires there and
neither ``status.acq.watchdog`` nor CNT_ACQ_WATCHDOG moves. Tracking has no exit
condition to wait for, and its faults arrive as the events of the table.

.. list-table::
   :header-rows: 1

   * - event
     - in stage
     - action
   * - watchdog expiry
     - scan, waiting for the carrier bin
     - ``carrier_start`` again, and the wait starts over
   * - watchdog expiry
     - scan, waiting for a swap, a metric or cdc to take the result
     - the scan starts over from ``scan_min``
   * - watchdog expiry
     - timing
     - ``tr_restart``
   * - watchdog expiry
     - CMA
     - ``eq_restart``, and on the second counted expiry also back to the scan
   * - watchdog expiry
     - frequency
     - ``foe_restart``
   * - watchdog expiry
     - DD
     - back to CMA with ``eq_restart``
   * - watchdog expiry
     - frame
     - ``frame_restart``, and on the second counted expiry also ``foe_restart``
   * - LOS asserted
     - any
     - ``frame_restart`` in the next clock, so frame loses lock and erases the rest
       of the superframe, then timing held, equalizer frozen and DD off
   * - LOS cleared
     - any
     - every unit is restarted and the sequencer starts from the scan
   * - ``eq.diverged``
     - frequency, DD, frame, tracking
     - back to CMA with ``eq_restart``, ``foe_restart`` and ``frame_restart``
   * - ``frame.lock_lost`` with ``tr.lock`` high
     - tracking
     - back to frame with ``frame_restart``
   * - ``frame.lock_lost`` with ``tr.lock`` low
     - tracking
     - back to timing with ``tr_restart``, so every later stage is entered again
   * - ``foe.lock_lost`` or ``foe.bound_restart``
     - tracking
     - ``foe_restart`` only, the stage stays

Each escalation count is 0 or 1. It clears on reaching tracking, on LOS, and when
it escalates, so the second CMA expiry clears the CMA count as it returns to the
scan and the second frame expiry clears the frame count as it restarts foe. The
next expiry then starts a new pair. Leaving a stage in any other way keeps its
count, so a CMA expiry after a return from DD still escalates when CMA expired
once before.

A frame loss while the timing loop is unlocked goes back to timing, because frame
cannot relock on symbols that tr no longer times, and nothing else restarts tr
in tracking. This happens when the mask of cdc cuts the clock tone, as it does
after a carrier step far beyond one re-centre until cdc has re-centred (see
"Recovery from a carrier step" below).

A restart of a stage is not a reset: the unit clears its adaptive state while the
stream keeps flowing. ``status.acq.restart`` pulses in the clock after the
sequencer acts on LOS asserted, LOS cleared, divergence, frame loss, a foe event
in tracking or the second CMA expiry.

Recovery from an oscillator step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step Δf of the local oscillator at dispersion D moves the compensated symbols by
D·λ²·Δf/c, which is 4.89 symbols per GHz at 20,000 ps/nm and 30.5 GBaud (see
"Recovery from an oscillator step" in the equalizer section). We count the recovery
time T from the step symbol until payload leaves unerased again, with every symbol at
its own index, in a-priori mode and at the reset values of foe, frame and cdc. T is
a sum of the latencies that the unit sections state:

* The equalizer moves its taps within 64 clocks, so the symbols have taken their
  new positions within 64·LANES symbols of the step. Its output carries little of
  the carrier before that, so we count foe's flag from the move.
* foe flags the step for ``L_f`` beats from the move. A step below the step level
  of the innovation (179 MHz) is followed without a flag, and ``L_f`` is 0. For a
  followed step S of up to 300 MHz the flag rises within 47 beats and falls after
  N + 1 more updates of 16 beats, so ``L_f = 47 + 16·(N + 1)`` with
  N = ⌈ln(S/F)/ln(2^m_fast/(2^m_fast − 1))⌉ and F half of fast_thresh in the same
  units (see "Following a step" in the frequency estimator section). For a larger
  step ``L_f`` is the flag latency plus the longest flagged span that the table of
  that section gives for its size and lane count.
* Frame then needs its relock time for a followed move ("Position search" in the
  frame section) after the last flagged beat, because a receiver slip under the
  flag restarts every run of its position search, and the eight intervals of the
  probation of a doubt ("Alignment doubt" in the frame section), in which a
  disagreeing reference erases the intervals released so far again. With the frame
  section as it stands, that is ``1,024 + 5·LANES + 512`` symbols.

A move of up to ±5 symbols, which is a step of up to 1 GHz at 20,000 ps/nm, is
followed by frame while it stays locked. The sequencer then stays in tracking,
restarts no unit, and the chain is back within

  T = (64 + L_f)·LANES + 1,024 + 5·LANES + 512 symbols

of the step. At the reset values S/F = 300/59.6, m_fast = 1 and N = 3 for a step of
300 MHz. The table gives T for the step sizes of the tests.

.. list-table::
   :header-rows: 1

   * - step
     - move at 20,000 ps/nm
     - ``L_f``, 16 lanes
     - ``L_f``, 80 lanes
     - T, 16 lanes
     - T, 80 lanes
   * - ±100 MHz
     - 0.49 symbols
     - 0
     - 0
     - 2,640
     - 7,056
   * - ±300 MHz
     - 1.47 symbols
     - 111
     - 111
     - 4,416
     - 15,936
   * - ±500 MHz
     - 2.45 symbols
     - 152
     - 136
     - 5,072
     - 17,936
   * - ±1 GHz
     - 4.89 symbols
     - 153
     - 152
     - 5,088
     - 19,216

A step of 1 GHz also moves the carrier by 16.4 bins, so cdc re-centres its response
by 13 bins at the end of one of the first two carrier measurements after the step
(see "Re-centring" in the cdc section). Frame applies that marked move of 4 symbols
exactly and erases 10 + 4 symbols per polarization around it, apart from T.

A larger move is not followed. For the steps of 2 and 3.5 GHz (9.8 and 17.1 symbols
at 20,000 ps/nm) every header from the first one after the move on is missed, frame
loses lock at the ``miss_limit``-th of them, and the first superframe delivered
again is the one of the second header after the loss ("Position search" in the
frame section). The sequencer takes ``frame.lock_lost`` in tracking back to the
frame stage with ``frame_restart`` and returns to tracking on ``frame.lock``, and no
other stage restarts, as long as the ``watchdog`` field exceeds two superframes.
The first header after the move ends at most 65,536 symbols after it, so the link
is back within

  T = 64·LANES + (miss_limit + 2)·65,536 symbols

of the step, which is 328,704 symbols at 16 lanes and 332,800 at 80 lanes at the
reset ``miss_limit`` of 3. For a step at symbol 30,000 of its superframe it is back
from the first payload symbol of the fifth superframe after it, 297,808 symbols
after the step. foe's flag of these steps ends within 300 beats at the sizes that
the frequency estimator section gives (up to 3 GHz). cdc re-centres
by 2 and 4 chained re-centres of 13 bins at the ends of the first two carrier
measurements after the step, within about two superframes at 16 lanes, before frame
can relock. At 80 lanes a measurement lasts about five superframes, so the second
chain can come after frame has relocked. Frame applies its marked moves exactly
while its delays have room, and otherwise restarts and is back within three
superframes of the chain ("Response moves" in the frame section). ``top_lo_step_*``
print the outage of these steps.

Recovery from a carrier step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step of the transmit laser moves nothing while cdc's response stays put, but a
step beyond the re-centre distance makes cdc re-centre, and every re-centre moves
the output by up to 4 whole symbols with a mark that frame applies exactly. A step
from −3.5 to +3.5 GHz at 20,000 ps/nm needs up to nine re-centres and 36 symbols of
moves, which cdc makes in chains at the ends of the first two carrier measurements
after the step. The moves leave frame's delay room, so frame restarts and the
sequencer goes back to frame, or to timing when the cut clock tone has unlocked tr.
From the last re-centre the link is then back after frame's relock, or after the
stages from timing to tracking. We state no bound for this path, because the time
that tr takes to lose and regain its lock under the cut tone is not specified.
``top_tx_step_far_cd`` prints the outage.

