Verification
============

Top-level testbench
-------------------

The top-level testbench drives pdsp_top from converter sample files and scores
the AXI4-Stream against the bits that were transmitted. A NumPy channel generator
writes the files, and the testbench starts it through ``$system`` at the beginning
of every test, so no sample file is ever committed. The testbench is built from
plain SystemVerilog classes in ``dv/top``:

- The scenario holds the channel settings as scalars (IF, LO offset, linewidth, CD,
  DGD, rotation rate, SNR, ppm, roll-off, start symbol, LOS and slip counts). Random
  tests randomize these on a fixed seed, and the event lists are filled in
  ``post_randomize``. The scenario builds the generator's command line.
- The converter driver plays one record per clock into the four lanes.
- The APB agent reads the register addresses from ``sw/pdsp_regs.h`` at run time, so
  the testbench never carries its own copy of the map.
- The stream monitor also models the FEC. It holds ``i_tready`` low only as the
  stall contract allows, except in the modes that are meant to break it.
- The scoreboard checks every beat and every delivered superframe, as listed below.
- Covergroups sample the scenario, the outcome of every injected event and the
  stream and reset modes.

Every test runs under a cycle watchdog of the generated clock count plus 2,000
clocks. A test also fails when the samples run out before its superframes were
scored.

The specification states a recovery time for a step of the local oscillator only
(the sequencer section, "Recovery from an oscillator step"), for steps that foe
follows, and the oscillator step tests check it up to 300 MHz. For the other laser steps the step tests check the relock they
can see: a superframe
after the step's own is delivered with at most 2% erased, the last one scored is,
and frame lock and tracking hold at the end. The step tests run until the link is
back for 1,000 pilot intervals in a row or the samples end, and print where
delivery resumed.

Channel generator
-----------------

The generator transmits whole superframes per polarization with the header and
pilots of the line frame and a seeded random payload, shapes them with a
root-raised-cosine pulse at four samples per symbol and applies, in this order:

#. LOS (the transmitter goes dark for a stretch of symbols).
#. Transmit laser phase: Wiener phase noise, frequency offset, frequency steps and
   forced quadrant slips (a phase step of a multiple of π/2 before a chosen symbol).
#. DGD about a random principal axis, then CD as ``exp(-j·π·λ²·D·f²/c)``, which
   pdsp_cdc undoes with the same signed ``D``.
#. Polarization rotation about a random Stokes axis, static or at a set rate.
#. Local oscillator phase: its share of the linewidth, offset and steps.
#. Hybrid IQ imbalance per polarization.
#. Sampling of each converter lane at its own instants (ppm and skew) at 61.44 GS/s
   by a 32-tap Kaiser-windowed sinc.
#. White noise at the set Es/N0 per polarization over the converter band, DC and
   8-bit quantization at a set RMS level (24 LSB by default).

The generator splits the linewidth between the two lasers by ``--lo-share``, the
local oscillator's part, which is one half unless a test sets it. Note that the
local oscillator's share passes the CD compensation and turns into
equalization-enhanced phase noise, which at 20,000 ps/nm and a linewidth-to-symbol
rate ratio of 0.001 limits the EVM to about −12 dB in the float model. The
directed tests keep the equal split, the laser-step tests at full dispersion and
the targets put the whole linewidth on the transmit laser, and the random tests
draw the local oscillator's share from 0 to 100%.

The generator writes ``samples.bin`` (per clock XI, XQ, YI, YQ, 2·LANES bytes each,
sample 0 first), ``payload.bin`` (per superframe, X then Y, one byte ``{b1, b0}``
per payload symbol), ``meta.txt`` and the register list. A scenario of seven
superframes at 16 lanes takes a few seconds.

Float receiver model
--------------------

The float model runs the algorithms of the specification on the same converter
codes, with the register reset values and without fixed-point widths. Its ingress
removes DC and orthogonalizes with statistics of the whole capture, and pdsp_cdc is
overlap-save with the mask and taper of the cdc section, centred on the carrier bin.
From the carrier measurement on it follows the unit sections step by step:

- Carrier bin. The measurement of the cdc section's "Carrier bin" (the lag-one
  products at its lanes, over the ``2^12`` beats after the first beat of signal)
  gives ``k0``, with ``carrier_done`` 24 clocks after the window. The bank with
  ``k0`` takes over at the first block whose bin product comes after the longest
  fill (``POINTS/8 + 32`` clocks) from ``carrier_done``, and blocks before it use
  ``k0 = 0``. The timing loop is held at its nominal step until ``settle`` (256)
  clocks after that swap, as the sequencer holds it in the scan stage when the scan
  is skipped, so the delay step of the new bank reaches it first. After LOS the
  bin is kept and the loop is held for ``carrier_done`` and ``settle``.

- Timing. The cubic interpolator makes words of ``2·LANES`` output samples at the
  step in force. The detector of the tr section runs on the band-edge prefiltered
  words (``D`` elements and the element before them, blocks of 16 words, ``AVERAGE``
  blocks per group), and the loop takes the determinant's angle with ``kp_shift``
  and ``ki_shift`` at their reset values, the proportional gain halved once locked,
  the frequency term in the first 32 updates and the clamp of ±300 ppm. The step
  of a group is used 33 words after the group's last word (18 clocks to the
  error, 5 to the NCO and the interpolator's latency). Lock is the mean ``|e|``
  over 16 updates against ``lock_thresh`` 6,554.
- Stages. The taps stay at the centre spike until the timing loop locks, CMA runs
  for 40,000 symbols from there, foe restarts when CMA ends and DD starts once foe
  is locked, with the singularity check of the equalizer at that change.
- Equalizer. 15 taps, errors from the update lanes only, blocks of two beats, a
  gain of 2^−9 per error term in both modes (the tap update of the eq section with
  ``block_shift`` 1, ``mu_cma_shift`` 8 and ``mu_dd_shift`` 9 at the nominal input
  level), leakage 2^−20 per block, and the taps of a block in use 30 beats after
  its last beat. The level is set where ingress sets it, ahead of cdc, so the
  taper of the cdc mask lowers the equalizer's input power and with it the
  effective step, as in the RTL (by about 8% at 20,000 ps/nm and 11 dB).
- Frequency estimator. 16-beat blocks, the update of block j taken at the first
  beat of block j+2, gain 2^−8 and fast gain 2^−4 above ``fast_thresh``, the bound
  and its restart after 16 updates, the lock detector with ``lock_on`` 52 and
  ``lock_off`` 56 (lost after eight blocks in a row above ``lock_off``), and a
  restart of foe when lock is lost, as the sequencer does in
  tracking. The step flag is raised on a beat by its own mean difference, at the
  bound, while the estimate settles (from an innovation above 3·``step_thresh``·2^9
  until two updates in a row at normal gain, with the fast gain kept down to half
  ``fast_thresh`` meanwhile) and by the step detector (the window of
  ``⌈128/LANES⌉`` beats of ``e^{j4Δψ}``, judged four beats later against the beat's
  estimate with the residual level of 24·``step_thresh`` and the range
  ``FREQ_LIMIT``, and held for the window's length).
- Phase window and unwrap. The weighted 11-symbol window across beat boundaries
  with per-tap frequency compensation, the biased quadrant jumps, angle-based
  decisions and ``rel`` in units of 2π/1024.
- Frame. Header correlation ``n_r − n_{r+2}`` against ``hdr_thresh`` 96 on both
  outputs, a pair within 8 symbols on different transmit polarizations, confirm on
  the next header and lock lost after 3 missed headers. The slip decisions of the
  frame section with ``rel_thresh`` 40, ``erase_half`` 4 and ``loc_margin`` 32
  (single, weak and ambiguous intervals, no localization with another jump near
  the reference, ``late``, the suspected move, the position
  search with its moves and hold decisions on step marks), the erasure of the
  ``R`` beats ahead of every rising step mark on both polarizations, and the
  delivery rules (the confirming superframe first, a superframe with a missed
  header and disagreeing references after it erased whole).
- LOS. A dark stretch erases the rest of the superframe and sends frame to hunt,
  holds the timing loop at the nominal step and freezes the taps. At its end every
  unit restarts and the stages start again from timing.

These differences from the specification remain:

- Ingress uses whole-capture statistics in place of its adaptive loops.
- The carrier bin is rounded from the angle of the float sum, without the CORDIC
  and its scaling, so it can differ from the unit's by one bin. The clocks of the
  measurement and of the bank change count from the first converter sample and
  leave out the latency of ingress and the clocks of reset. The timing loop is held
  for a new measurement after every LOS, but the bin of the first measurement is
  kept.
- LOS is found from the window power against a quarter of the median window
  power, not from ``los_on`` and ``los_off``. The sequencer's CD scan, watchdogs and
  escalations are left out, and CMA lasts a fixed 40,000 symbols in place of
  ``eq.converged``. The singularity check runs once, at the change to DD, and there
  is no divergence restart.
- The step detector and the beat condition of the step flag use the exact angle
  difference in place of the coarse angle ``ψ8``.
- Frame works at symbol level. The beat timing of the lock machine (hits kept for
  8 symbols, judgement in the beat of ``T_L``) is left out, and the reach of a
  rising mark is taken from the first marked symbol with the offsets that the
  streams have when lock is found, not from the aligned beat.
- The singularity check compares ``|det|`` of the DC gains with 0.1 of the
  summed squared DC gains, where the eq section takes 0.05 (``sing_thresh``) of
  the tap energy. Both fire on outputs that took one input polarization, and
  they differ only near the threshold.
- The model keeps the carrier bin of its first measurement. pdsp_cdc also
  measures while tracking and re-centres its response, with a move of whole
  symbols, when the carrier leaves ``k0`` by more than ``recentre`` bins (13 at
  reset, 0.78 GHz). The carrier of targets 1 and 3 is fixed, so there the
  tracking measurements stay within a few bins of ``k0`` and no re-centre can
  occur. A scenario whose laser steps add up to more than 0.78 GHz is not
  modelled.
- Angles, windows and taps are not quantized.

None of these is expected to move the BER at the targets' operating point by more
than quantization would. The model prints its errors per delivered superframe and
writes them to ``float_sf.txt``.

Scoreboard checks
-----------------

.. list-table::
   :header-rows: 1

   * - check
     - rule
   * - slots
     - ``tkeep`` in pairs, X and Y contiguous from slot 0 with equal counts, bits
       15:11 zero, erased symbols with zero LLRs
   * - beats
     - a partial beat only with ``tlast``, an empty beat only as the closing beat
       of an overflow, ``tuser[1]`` only on a first beat
   * - count
     - exactly 64,386 payload symbols per polarization between ``tuser[0]`` and
       ``tlast``
   * - order
     - each delivered superframe is matched to a transmitted one by its bits,
       with fewer bit errors than a fifth of the bits compared. It must follow
       the previous one, unless a truncation flag, a reset or a frame lock loss
       explains the gap, and it is never delivered twice. A lock loss explains a
       gap when it is reported while the superframe before the gap leaves,
       counted from SF_LEN/(4·LANES) clocks (1,024 at 16 lanes) before that
       superframe's first beat, because a restart while frame's output is still
       in the header is reported before the first payload beat reaches the
       stream
   * - truncation
     - after a datapath reset cut a superframe or an overflow closed one, the next
       superframe has ``tuser[1]``
   * - bit errors
     - hard decisions from the LLR signs against the transmitted bits, erased
       symbols skipped and counted
   * - slips
     - a pilot interval (64 symbols) in which most non-erased symbols of one
       polarization are rotated counts as rotated. No more than two intervals in a
       row may be rotated. Rotated intervals outside the interval of an injected
       slip or step and the one after it are receiver slips and are printed
   * - wrong runs
     - every run of wrong, unflagged payload symbols that noise does not explain
       is printed with its superframe, symbol, length and turn or offset, and no
       run may be longer than 128 symbols (see below)
   * - events
     - every injected slip and laser step is corrected, flagged or missed (see
       below), and a miss fails the test
   * - overflow and interrupt
     - CNT_OVERFLOW, IRQ_STATUS.OVERFLOW and ``o_irq`` are zero within the stall
       contract and set beyond it, and clearing the enabled sources drops ``o_irq``

Wrong runs and event outcomes
-----------------------------

The scoreboard compares every unerased payload symbol that is delivered with the
symbol sent at its own position. A symbol is wrong when its decided quadrant differs
from the one sent, and its error q (1 to 3) is the difference of the two, as the
frame section defines it. The noise rule is:

- A symbol is in a wrong run when it is wrong and lies in a window of 8 consecutive
  unerased payload symbols of its polarization of which at least 6 are wrong, with
  any errors. A run is a stretch of such windows that overlap or touch, counted
  from its first to its last wrong symbol, in symbol positions, so headers, pilots
  and erased symbols inside it count too.
- At a symbol error ratio of 1e-2 a window holds 6 wrong symbols with a probability
  below 3e-11, so noise does not form runs. A rotated stretch is wrong at every
  symbol, and data from another position (a stream that is misaligned) is wrong
  at about three symbols in four, so both form runs from about 8 symbols on. A
  wrong stretch shorter than 6 symbols is not seen.
- A run is printed as rotated by q when more than half of its wrong symbols have
  the error q, and as garbled otherwise. The unerased symbols of a run are matched
  against the symbols sent up to 8 positions away, in every turn, and a best match
  away from offset 0 that explains at least three in four of them is printed with
  the run.
- As a backstop for wrong data too thin to form a run, an interval of one
  polarization is garbled when at least 16 of its payload symbols are unerased, more
  than half of those are wrong and fewer than half of the wrong ones lie in a run.
  Noise at a symbol error ratio of 1e-2 garbles an interval with a probability below
  1e-13.

Runs are searched over the delivered superframes in transmit order, so a run can
cross a header. A superframe that was not delivered ends a run, and so do 63 erased
payload symbols in a row. Every wrong run and garbled interval is a miss, wherever it
lies. A run longer than 128 symbols (two pilot intervals) fails every test, which is
at least as strict as the requirements' invariant and the interval rule of the
table above. The step tests fail on any wrong run from the step on.

Each injected event has its first and last affected symbols E and L (the same
symbol for a slip or a transmit step) and its second following pilot
P2 = 64·⌊L/64⌋ + 127. Its span runs from the symbol after the pilot before E,
64·⌊E/64⌋ − 1, to P2. The span of a laser step (transmit or oscillator) runs on to
two pilot intervals after the symbol from which foe's estimate stays within 30 MHz
of the channel's offset, when that is later. The testbench takes that symbol from
the channel's own offset and foe's ``freq`` status each clock, and marks it by the
symbol at the converters, so the span ends later than the symbol that foe was
estimating on by the latency of the chain. The event owns every wrong run and
garbled interval that starts in its span, and every stretch of erased or missing
payload of either polarization that starts there. The event is then:

- missed when it owns a wrong run or a garbled interval. The miss fails the test
  and is printed with its position and cause (the run or interval, with its turn
  or its best offset);
- flagged when it is not missed and one of its erased stretches goes on past the
  second pilot after the stretch's own first symbol, or the first payload interval
  after the span was not delivered;
- corrected when nothing of it leaves wrong and unflagged and every erasure that
  began in its span ended by its own second pilot;
- not delivered when the superframe of E was not delivered.

A local oscillator step enters after the dispersion, so the CD filter spreads it
back over up to 96 symbols at 20,000 ps/nm. Its E and L are taken as the step
symbol less and plus ``ceil(96·|D|/20000) + 9`` symbols, the last nine for the
equalizer and the phase window. A slip on a pilot has E on the pilot, so a correction that the receiver
starts ahead of the pilot leaves a wrong run in the span and misses the slip.

Errors outside every span are the receiver's own. Each wrong run or garbled
interval there is a missed receiver slip, printed with its position and cause, and
each erased stretch that starts there is counted. Receiver slips that frame
corrects leave nothing in the stream, so the scoreboard does not count them.
Missed receiver slips do not fail a test on their own, except in the step tests and
through the limit of 128 symbols.

The CI tests bound the BER by that of ideal QPSK at the set SNR less 2 dB, and the
erased fraction by 2% (50% in tests with LOS, laser steps, a late Y or a forced
foe or divergence restart, because the step erasure of the frame section costs up
to one superframe per restart). These limits catch a broken path. The penalty figures are the targets below.

A random test whose channel has local-oscillator linewidth and at least
2,000 ps/nm of CD of either sign is bounded by the float model instead. Such a
channel carries equalization-enhanced phase noise, which the float model of the
same algorithms cannot follow either, so ideal QPSK would test the channel rather
than the receiver. The generator then also runs the float model on the same samples
and lists the errors, compared bits and erased symbols of every superframe it
delivers. Over the superframes that both deliver, the RTL's BER (unerased bits
only, as the scoreboard counts them) must not exceed twice the float model's, or
5 bit errors over the RTL's compared bits where that is larger. The erased fraction
is bounded the same way: over those superframes the RTL's erased payload symbols
must not exceed twice the float model's share of erased symbols, or the fixed
limit above (2%, or 50% with LOS) where that is larger. The exact counts, the
wrong-run rule and the event outcomes stay as they are. Where the float model
erases more than half of the payload the erasure bound is above one and tests
nothing, as in ``top_random_far_9`` (float 69.2%, RTL 54.7%, ``make regress``).

Protocol assertions
-------------------

.. list-table::
   :header-rows: 1

   * - assertion
     - property
   * - ``a_stream_hold``
     - a beat with ``o_tvalid`` high and ``i_tready`` low is held, data and side
       bands unchanged, into the next clock
   * - ``a_tvalid_reset``
     - ``o_tvalid`` is low from the clock after ``i_rst_n`` falls
   * - ``a_pready_reset``
     - ``o_pready`` is low while ``i_rst_n`` is low
   * - ``a_pslverr_idle``
     - ``o_pslverr`` is low outside an access phase
   * - ``a_known``, ``a_known_beat``
     - control outputs are never unknown out of reset, nor is a presented beat

Top-level tests
---------------

Every test starts from random initial state. Unless the table says otherwise it
runs at 16 lanes in the default build, with a calm channel (IF 200 MHz, linewidth
3.05 MHz, CD 0, no DGD or rotation, Es/N0 14 dB, 0 ppm), the CD scan skipped with
the channel's dispersion programmed, random backpressure within the stall contract,
and scores two superframes.

.. list-table::
   :header-rows: 1

   * - test
     - build or change
     - checks beyond the scoreboard
   * - ``top_scoreboard``
     - the scoreboard alone, without RTL (``dv/top/tb_scoreboard.f``), fed
       synthetic cases. The stream is a copy of the symbols sent, and each case
       plants its test bugs in the copy
     - each case gives its known outcome: a clean copy and one with symbol errors
       at 1e-2 form no run, garble no interval and leave the event corrected. A
       localized erasure corrects a slip and an erasure past P2 flags it. A slip
       left rotated to its first pilot, a slip on a pilot corrected 26 symbols
       early, 48 symbols sent 1, 2 and 5 positions later and 40 symbols of random
       data in a span each miss the event, with the cause named. Data moved by 2
       after the span is a missed receiver slip, which fails only where the test
       bars wrong runs. A rotation inside a step's span by testbench truth misses
       the step, and one past it is the receiver's. The cases also cover an event
       in the last interval of a superframe, runs of 128 and 129 symbols, windows
       with 6 and 5 of 8 wrong, runs across 30 erased symbols and across a header,
       gaps with and without a lock loss, a noise superframe, a stray truncation
       flag and a short superframe
   * - ``top_basic_nocdc``
     - ``ENABLE_CDC`` 0
     - first light of the whole chain
   * - ``top_basic``
     - default build, CD 0
     -
   * - ``top_ppm_pos``, ``top_ppm_neg``
     - ±100 ppm
     -
   * - ``top_random_1`` to ``_4``
     - every scenario field random, Es/N0 12 to 18 dB, LOS and up to three slips,
       and eight more superframes generated when there is LOS, because the
       specification states no acquisition time and reacquisition took close to
       six superframes in ``top_random_2``
     - slips corrected or flagged
   * - ``top_random_far_4`` to ``_7``, ``top_random_far_9``
     - as above with the linewidth drawn from 28 to 30.5 MHz (0.92 to 1.0 of
       1e-3 of the symbol rate) and CD from 12,000 to 19,000 ps/nm of either sign
     - as above
   * - ``top_random_far_80``, ``top_random_far_80_11``
     - the same draw at 80 lanes
     - as above
   * - ``top_random_80_10``
     - the draw of ``top_random_1`` to ``_4`` at 80 lanes
     - as above
   * - ``top_lanes80``
     - 80 lanes
     -
   * - ``top_nocdc``, ``top_nomon``
     - ``ENABLE_CDC`` 0 or ``ENABLE_MON`` 0, full acquisition
     - an overflow is counted, raises the interrupt and flags the next superframe
   * - ``top_overflow``
     - one stall of 400 clocks
     - as above
   * - ``top_if_pos``, ``top_if_neg``
     - IF ±0.115 Rs (±3,507 MHz)
     -
   * - ``top_if_pos_cd``, ``top_if_neg_cd``
     - IF ±0.115 Rs (±3,507 MHz) at 20,000 ps/nm
     -
   * - ``top_freq_step``
     - LO +300 MHz and transmit laser −300 MHz steps in mid-superframe, linewidth
       30.5 MHz
     - no rotated interval outside the step windows
   * - ``top_foe_restart``
     - IF 1,000 MHz, both foe lock thresholds committed as zero in tracking and
       restored after the first ``foe.lock_lost``
     - no wrong run from the restart on, CNT_FOE_LOCK_LOST equal to the
       ``foe.lock_lost`` pulses, IRQ_STATUS.FOE_LOCK_LOST and ``o_irq``, an
       ``acq.restart`` pulse, tracking and frame lock held, foe locked at the end
   * - ``top_foe_alias``
     - IF −400 MHz, transmit laser step of +3,900 MHz (to +3.5 GHz, beyond the
       estimator's ±π/4T) in superframe 4
     - as ``top_foe_restart`` after the second pilot that follows the step's
       first affected symbol, CNT_FOE_BOUND equal to the ``foe.bound_restart``
       pulses, relock
   * - ``top_lo_step_pos``, ``top_lo_step_neg``
     - CD ±20,000 ps/nm, linewidth 30.5 MHz all in the transmit laser, local
       oscillator step of ±300 MHz in superframe 4, which moves the compensated
       signal by 2.95 samples
     - no wrong run from the step on, the link back within the recovery time T
       from the step symbol, and at most 2% of the payload from then on erased or
       missing. T is the row of the step's size in the table of "Recovery from an
       oscillator step" in the sequencer section, in the column of the lane count
       (4,416 symbols at 300 MHz and 16 lanes)
   * - ``top_lo_step_<s><size>_cd<p|m>``
     - as above with an oscillator step of ±100, ±300, ±500, ±1,000, ±2,000 and
       ±3,500 MHz at +20,000 (``cdp``) and −20,000 ps/nm (``cdm``), from an
       offset of half the step on one side to half of it on the other
     - as above. Up to 1 GHz T is taken from the same table (2,640, 4,416, 5,072
       and 5,088 symbols at 16 lanes for 100, 300, 500 and 1,000 MHz), and the step
       must leave the next header outside T. For 2 and 3.5 GHz frame cannot follow
       the move, and T is the same section's "the link is back within
       T = 64·LANES + (miss_limit + 2)·65,536 symbols of the step" at the reset
       miss_limit of 3 (328,704 symbols at 16 lanes)
   * - ``top_lo_step_80_p1000``, ``top_lo_step_80_m1000``
     - as above at 80 lanes, ±1,000 MHz at +20,000 ps/nm
     - as above, with T of 19,216 symbols from the 80-lane column
   * - ``top_tx_step_cd``
     - CD 20,000 ps/nm, linewidth 30.5 MHz all in the transmit laser, transmit
       laser step of +300 MHz in superframe 4
     - no wrong run from the step on, relock. The specification states a recovery
       time for oscillator steps only, so the outage is printed and not judged
   * - ``top_tx_step_far_cd``
     - as ``top_tx_step_cd`` with the carrier stepped from −3.5 to +3.5 GHz
     - no wrong run from the step on, relock. The specification states no
       recovery time for this step, so the outage is printed and not judged
   * - ``top_slip_pilot``
     - quadrant slips exactly on two pilots
     - slips corrected or flagged
   * - ``top_y_onto_x``
     - transmitter Y dark for the first two superframes
     - both polarizations delivered once Y appears
   * - ``top_stall_wrap``
     - +100 ppm, from a drained budget every stall the contract allows after each
       superframe start
     - no overflow
   * - ``top_rst``, ``top_rst_stall``
     - ``i_rst_n`` in mid-traffic, with and without a stalled beat
     - ID read with its access phase in the first clock after the reset, relock
   * - ``top_dprst``, ``top_dprst_stall``
     - datapath reset in mid-traffic, with and without a stalled beat
     - ID read set up in the first clock after the reset, CNT_CUT or
       IRQ_STATUS.CUT, ``tuser[1]`` on the next superframe
   * - ``top_eq_block_shift_0``, ``_1``, ``_2``, ``_4``, ``_7``, ``_15``,
       ``_0_nocdc``, ``_0_80``
     - noiseless channel without linewidth, random static rotation, IF within
       ±2 GHz. One superframe after tracking, EQ_STEP takes the reset steps with
       the ``block_shift`` of the name, and a commit
     - the superframe in flight and the next three (four at 80 lanes) delivered
       whole, with no erased symbol, no bit error and no slip count
   * - ``top_tr_window_track``, ``_nocdc``, ``_80``
     - ``metric_window`` committed from 12 to 5 in tracking
     - ``metric_valid`` within 2^12 words of the commit and then every 2^5 words,
       TR_STATUS.metric_valid and a changing TR_METRIC over the APB
   * - ``top_tr_window_scan``, ``_80``
     - CD scan of the channel ±1,000 ps/nm (coarse 1,000, fine 500, settle 32),
       channel within ±15,000 ps/nm. ``metric_window`` committed from 12 to 5
       4,200 to 6,200 clocks after the datapath reset, in the scan stage
     - the scan hands over to timing within the old window in progress, eight
       candidates at the new window and the retune to the result
   * - ``top_mon_window_track``, ``_nocdc``, ``_80``
     - ``accum_shift`` committed from 10 to 4 in tracking (5 at 80 lanes), inside
       a window
     - over 256 windows from the end of the old window, MON_SIG_POWER and
       MON_ERR_POWER change only at multiples of 2^s beats and at least every four
       windows, and read on average 2^(10−s) times less than before, within 10%
       and one LSB
   * - ``top_foe_snr_low``, ``_nocdc``, ``_80``
     - registers at reset with the scan skipped, no dispersion, IF within ±1 GHz,
       30.5 MHz on the transmit laser. The channel at 11.75 dB acquires first, then
       ``i_rst_n`` and the same channel at 10.0 dB
     - tracking at 10.0 dB within twice the clocks from reset to tracking at
       11.75 dB, read in ACQ_STATUS with FOE_STATUS and EQ_STATUS beside it
   * - ``top_mon_dgd_half``, ``top_mon_dgd_quarter``, ``top_mon_dgd_one``, the same
       three with ``_nocdc``, and ``top_mon_dgd_half_80``
     - clean link (no noise, linewidth, dispersion or rotation), Y delayed by 0.5,
       0.25 or 1 symbol at its two converters, IF within ±1 GHz. The ``_nocdc``
       tests use ``ENABLE_CDC`` 0 and ``_80`` runs at 80 lanes. On this link a
       delay at the converters differs from a transmit delay only by a constant phase
     - the mean of 24 readings of MON_DGD_NUM / MON_DGD_DEN, taken about 40 clocks
       apart one superframe after tracking, has a magnitude within 0.15 symbols of
       \|d + s\|, with d the delay and s the X field of FRAME_SKEW, which must not
       change during the readings. The figure is the centroid of output X less that
       of output Y (the monitor section, "Tap moments"), and frame's skew of tx X is
       its header end less that of tx Y, so the two differ by d
   * - ``top_lo_step_80_p300_cdp``, ``top_lo_step_80_m300_cdp``,
       ``top_lo_step_80_p300_cdm``, ``top_lo_step_80_m300_cdm``
     - 80 lanes, no noise or linewidth (``+clean``), IF −1,077 MHz, oscillator step
       of ±300 MHz at ±20,000 ps/nm in superframe 12, which is 4 plus twice the
       superframes that the carrier measurement adds at 80 lanes
     - as ``top_lo_step_<s><size>_cd<p|m>`` with T of 15,936 symbols, computed from
       the section's formula, and no payload symbol erased or missing after T.
       Tracking must be reached before the step
   * - ``top_lo_step_p300_nocdc``, ``top_lo_step_m300_nocdc``
     - ``ENABLE_CDC`` 0, CD 0, no noise or linewidth, IF −1,077 MHz, oscillator
       step of ±300 MHz in superframe 4
     - as above with T of 4,416 symbols. The section's T holds for moves of up to
       5 symbols, and a step at zero dispersion moves none
   * - ``top_lo_step_clean_p300_cdp``, ``top_lo_step_clean_m300_cdp``,
       ``top_lo_step_clean_p300_cdm``, ``top_lo_step_clean_m300_cdm``
     - the channel of the 80-lane tests above at 16 lanes, step in superframe 4
     - as above with T of 4,416 symbols

Sequencer and monitor tests
---------------------------

These tests drive pdsp_acq through its stages, restarts and escalations at the
top level and check the capture RAM of pdsp_mon against the testbench's own view
of the tap point. They use the calm channel and the register settings of the
other top-level tests unless the table says otherwise, and then score two more
superframes with the same BER and count rules.

The testbench logs, clock by clock, the sequencer stage, its watchdog pulses, the
restart requests of the sequencer's control record (``tr_restart``,
``eq_restart``, ``foe_restart``, ``frame_restart``), the divergence, foe and frame
event pulses, LOS edges and the dispersion that cdc uses. A stream recorder keeps,
for each complete superframe, the first payload position from which every
symbol is erased. The scoreboard can leave a stretch of transmit symbols out of
the error count, which the LOS test uses for the noise between the dark stretch
and the loss of lock.

.. list-table::
   :header-rows: 1

   * - test
     - build or change
     - checks beyond the scoreboard
   * - ``top_acq_scan_pos_tx``, ``top_acq_scan_neg_tx`` (``top_acq_scan_pos`` and
       ``top_acq_scan_neg`` run the same with half the linewidth in the oscillator,
       ``+lo_share=50``)
     - CD ±20,000 ps/nm, the whole linewidth on the transmit laser, scan enabled
       with the programmed dispersion at 0 over 11,000 to 23,000 ps/nm of the
       channel's sign, coarse step 2,000 (the metric's null distance), fine step
       500, clock-tone window 2^12 words, committed while the datapath reset holds
       the sequencer
     - ACQ_SCAN_RESULT equals ``status.acq.scan_result`` and lies within the fine
       step of the channel's dispersion, cdc uses it, and after a commit of
       MON_CTRL the result, the dispersion in use, the stage and frame lock stay
       and the next two superframes carry no erasure
   * - ``top_acq_scan_sweep_m20000``, ``_m12000``, ``_0``, ``_p7000``, ``_p20000``
     - CD of −20,000, −12,000, 0, +7,000 and +20,000 ps/nm, the whole linewidth on
       the transmit laser, scan over the channel ±3,000 ps/nm limited to ±20,000,
       coarse step 2,000, fine step 500, window 2^12 words
     - ACQ_SCAN_RESULT within the fine step of the channel's dispersion, cdc uses
       it, and the receiver acquires and scores two superframes within the bound
   * - ``top_acq_los``
     - 6,000 dark symbols from symbol 30,000 of superframe 4, LOS window 2^6
       clocks
     - LOS rises and falls, frame lock is lost, every unit is restarted, the scan
       stage is entered after LOS clears, the superframe of the LOS is delivered
       whole and erased to its end from at most 3·64·LANES + 1,024 symbols past
       the start of the dark stretch, tracking again
   * - ``top_acq_diverge``
     - tap limit 1 committed in tracking until the first ``eq.diverged``, then
       restored
     - CMA entered with ``foe_restart`` and ``frame_restart`` within 8 clocks, no
       stage below CMA and no timing restart, CNT_EQ_DIVERGED equals the
       restarts seen, IRQ_STATUS.EQ_DIVERGED set, tracking again
   * - ``top_acq_alias``
     - IF −400 MHz, transmit laser step of +3,900 MHz (beyond π/4T) at symbol
       30,000 of superframe 4
     - foe restarted, no equalizer or timing restart, no stage below frame, the
       estimate within 300 of +3,500 MHz, tracking again
   * - ``top_acq_frame_loss``
     - in tracking, ``hdr_thresh`` 255 and ``miss_limit`` 1, then a watchdog of
       5,000 clocks in the frame stage, then both restored
     - frame lock lost, the loss and the first watchdog expiry restart frame
       only, the second expiry also restarts foe, no stage below frame, tracking
       again
   * - ``top_acq_cma_watchdog``
     - scan skipped, ``hold`` bit 3 and a watchdog of 5,000 clocks from reset,
       then released
     - the first CMA expiry restarts the equalizer and the second one in a row
       enters the scan stage, tracking once released. The BER and erasure
       figures start with the first superframe that begins in tracking
   * - ``top_acq_timing_watchdog``
     - scan skipped, ``hold`` bit 2, watchdog 6,000 clocks
     - three expiries in timing 6,000 or 6,001 clocks apart, each with
       ``tr_restart`` and no other restart, the stage kept, CNT_ACQ_WATCHDOG
       equal to the expiries seen, IRQ_STATUS.ACQ_WATCHDOG set, tracking once
       released
   * - ``top_acq_freq_watchdog``
     - as above with ``hold`` bit 4
     - as above, each expiry with ``foe_restart`` only
   * - ``top_acq_dd_watchdog``
     - scan skipped, ``hold`` bit 5, watchdog 6,000 clocks
     - two expiries in DD, each followed within 3 clocks by CMA with
       ``eq_restart``, no stage below CMA, no timing or frame restart, counter
       and interrupt, tracking once released
   * - ``top_acq_frame_escalation``
     - scan skipped, ``hold`` bit 6, watchdog 6,000 clocks
     - four expiries in frame, each with ``frame_restart``, the second and fourth
       also with ``foe_restart``, the stage kept, no equalizer or timing restart,
       counter and interrupt, tracking once released
   * - ``top_acq_cma_escalation``
     - scan enabled over −1,000 to 0 ps/nm (coarse step 1,000, fine step 500,
       window 2^9), ``hold`` bit 3, watchdog 5,000 clocks
     - the first CMA expiry restarts the equalizer alone, the second returns to
       the scan within 3 clocks with ``acq.restart``, the new scan moves the
       dispersion in use and ends within the fine step of 0, the next CMA expiry
       restarts the equalizer alone, tracking once released
   * - ``top_acq_scan_hold``
     - scan as in the row above, ``hold`` bit 1, watchdog 5,000 clocks
     - three expiries in the scan stage, each but the last followed by a return
       of the dispersion in use to ``scan_min`` before the next, timing never
       entered, no unit restarted, counter and interrupt, tracking and the scan
       result once released
   * - ``top_acq_los_skip``
     - scan skipped, 3,000 dark symbols in superframe 4, then 60,000 in
       superframe 9 with a watchdog of 2,000 clocks
     - for each LOS: ``frame_restart`` in the clock after LOS rises,
       ``acq.restart`` as it rises and falls, every unit restarted and the scan
       entered as it falls, the skipped scan left after a ``carrier_done`` and
       within the bound of the sequencer section, timing held, the equalizer frozen
       and DD off while it is asserted, frame lock lost, tracking again. After
       the short LOS, CMA is entered only after ``tr.lock`` was seen low after
       the ``tr_restart``. No expiry during the long LOS
   * - ``top_acq_commit``
     - CD 10,000 ps/nm, scan over 9,000 to 11,000 ps/nm at the scan tests'
       steps and window, programmed dispersion 0, FOE_GAIN.BOUND_UPDATES written
       and committed in tracking
     - the scan result lies within the fine step, and after the commit the scan
       result and the dispersion in use stay, frame keeps lock, tracking is kept
       and the next two superframes carry no erasure and stay within the BER
       bound
   * - ``top_mon_capture``
     - capture armed before the first lock with trigger 3 (frame lock found) at
       tap point 1, then armed by CTRL.CAP_ARM with trigger 0 at tap point 0
     - the 4,096 symbols of each polarization, read over APB, equal 256
       consecutive valid beats of the tap point starting at most 8 beats after
       the trigger, and bits 31:20 read zero
   * - ``top_mon_figures``, ``top_mon_figures_1``, ``top_mon_figures_2``
     - three channel points (14 dB, 0 ps/nm, no DGD; 11 dB, 20,000 ps/nm, 16 ps;
       16 dB, −10,000 ps/nm, 40 ps), half of the 3.05 MHz linewidth in the local
       oscillator, slips on two pilots in superframes 7 and 8, the programmed
       dispersion moved by 300 ps/nm towards zero in tracking. The superframe that
       the retune enters and the next one are left out of the BER and erasure
       figures, because foe flags the beats that follow the new bank and frame
       erases them (see the run notes)
     - err_power and sig_power equal the testbench's own arithmetic of the
       monitor section, with the 5-clock delay of the amplitude update, in every
       window, cd_num, cd_den, dgd_num and dgd_den equal its tap moments at one
       fixed latency, and against the channel's own values: the EVM SNR (with the
       oscillator's term), the growth of the tap spread with the residual and the
       mean DGD figure of 256 consecutive reports before the retune lie within the
       monitor section's accuracy, FOE_FREQ lies within
       4·fast_thresh of the channel's offset or of its alias a quarter turn away
       (16,384 steps), MON_SLIPS and CNT_SLIP_X/Y equal
       frame's slip decisions, and MON_ERASED equals the count of erased symbols
       with keep that had left frame at some clock of the APB read, from 8 clocks
       before it
   * - ``top_nocdc``
     - ACQ_CTRL written 0, so the build alone skips the scan
     - every stage from the scan to tracking entered, ACQ_SCAN_RESULT reads 0
   * - ``top_nomon``
     - monitor registers written, CAP_ARM pulsed
     - MON_CTRL and every address from 0x400 to 0x428 read zero without PSLVERR,
       every stage entered

Every test with an injected event also fails when a pilot interval leaves
rotated and unflagged after the event, counted as in the scoreboard's slip
rule. The scan tests cover 12,000 ps/nm rather than the whole range, because
the whole range at their settings takes about 60 superframes at 16 lanes. A test
that holds a stage starts its BER and erasure figures with the first superframe
that begins in tracking, because frame can lock on its own and deliver while an
earlier stage is held or the scan runs.

The monitor tests take every expected figure from the formulas of the monitor
section's "Accuracy" and its bounds as written: the EVM SNR from 1.0 dB below to
0.3 dB above the expected reading, the growth of ``cd_num / cd_den`` within −30% and
+30% of the formula for 300 ps/nm (+50% with a skew of ±1 or ±2, and a failure with a
larger skew, for which the section gives no figure), the DGD figure within ±0.15
symbols of n·τ/T + skew and FOE_FREQ within 4·``fast_thresh`` of the offset or its
alias. The EVM model applies the amplitude update to the errors of beats that reach
the monitor 5 clocks or more after it, and it closes a window on the first valid beat
whose count reaches 2^``accum_shift`` or more, with the ``accum_shift`` of 6 clocks
after that beat reached the monitor.

The DGD figure is checked as the mean of 256 consecutive reports, taken at the
register updates before the retune, because the section bounds that mean and no
single report. The residual of 300 ps/nm after the retune lies outside the conditions
of the section's DGD figure, so the figure read after it is printed and not checked.
The expected value is n·τ/T + skew, negated when FRAME_STATUS.SWAPPED is set, with
skew the X field of FRAME_SKEW read before and after the reports. The channel draws
its DGD axis at random, so the testbench reads n = \|basis[0,1]\|² − \|basis[0,0]\|²
of the generator's DGD basis from a ``dgd_state`` line of the channel summary. A
channel with DGD and no such line fails the check.

The monitor tests judge the BER bound of the CI tests (ideal QPSK 2 dB below the
channel's Es/N0) by the count of bit errors. Read as a ratio, a bound fails a
receiver that meets it whenever the run expects less than about one error at the
bound. At the third point the bound is 2.7e-7 and the 1.54 million bits scored
expect 0.42 errors at it, so a receiver exactly at the bound shows an error, and
fails the ratio, in 34% of runs. The test therefore fails when the count exceeds the
largest count that a receiver exactly at the bound exceeds with a probability of at
most 10⁻³ (Poisson, with the bound times the scored bits as its mean). The test
sets the allowance before the last superframes are scored and counts them whole,
which can only lower it. That allows
3 errors in the 1.54 million bits of the third point, and where the bound expects
thousands of errors the allowance lies a few percent above it (a limit of 2.52e-3
against the bound of 2.41e-3 at the second point). The bound itself applies
at all three points. By the monitor section's formula the oscillator's term through
the dispersion and the phase walk cost about 1 dB of the 2 dB at the third point
(0.0059 and 0.0003 beside a noise of 0.0251) and 0.6 dB at the second (0.0117 and
0.0003 beside 0.079). The other CI tests still read the bound as a ratio, with the
same weakness where a run expects less than one error.

On commit 4d5f58c ``top_mon_figures`` passes and ``top_mon_figures_1`` and
``top_mon_figures_2`` fail. At all three points err_power and sig_power equal the
model in all 38 windows, and the four tap-moment registers equal the model at a
latency of 4 clocks in every one of 594, 564 and 562 reports. The figures against the
channel are:

.. list-table::
   :header-rows: 1

   * - figure
     - first point
     - second point
     - third point
   * - EVM SNR (expected)
     - 14.66 dB (15.08)
     - 11.73 dB (11.54)
     - 15.97 dB (15.91)
   * - FOE_FREQ (offset)
     - 417 (429.7)
     - −3,220 (−3,223.1)
     - 5,372 (5,371.8)
   * - mean DGD figure, skew, swap
     - −0.006, 0, no
     - 0.068, 0, no
     - −1.180, 1, yes
   * - growth of the tap spread (formula 1.68)
     - 1.71 (+2%)
     - 2.39 (+42%)
     - 1.63 (−3%)

The DGD check passes at the first point, where there is no DGD and the expected value
is the skew of 0. The channel generator does not yet write the ``dgd_state`` line, so
the DGD check fails at the second and third points for want of n. The figures there
would need n = 0.14 and n = 0.15, which were not checked against the channel.

The second point also fails the growth of the tap spread, at +42% against +30%. The
256 reports take about 15,400 clocks, so the retune now comes in superframe 7, next to
the slips of superframes 7 and 8, where it came in superframe 4 before, and the whole
of superframe 8 leaves frame erased. Two further runs of this point on commit 4d5f58c
were made with the test changed and not committed:

- With the 256 reports taken out, which puts the retune back in superframe 4, the
  spread grew by 2.09 (+25%) and passed that check.
- With the slips moved to superframes 11 and 12 and 17 superframes, the retune still
  in superframe 7 and no superframe wholly erased, it grew by 2.40 (+43%).

The growth therefore depends on when the retune comes and not on the slips. The
spread before the retune (0.91 to 0.96) lies below the Wiener solution of the section,
which suggests taps that have not settled, but this has not been traced.

Run options
-----------

The testbench takes a few plusargs besides ``+test`` and ``+seed``. They serve
bring-up and the target runs, and no CI test uses them.

.. list-table::
   :header-rows: 1

   * - plusarg
     - effect
   * - ``+reg=NAME:HEX,...``
     - writes registers by their header names before the commit
   * - ``+reset_at=N``
     - in the reset tests, resets after N clocks instead of in the second
       superframe
   * - ``+need=N``
     - superframes to score (2 by default)
   * - ``+superframes=N``
     - superframes the generator writes
   * - ``+float``
     - the generator also runs the float model and writes its BER to ``meta.txt``
   * - ``+snr_centi``, ``+if_mhz``, ``+cd``, ``+dgd``, ``+rot``, ``+lo_share``
       (percent)
     - scenario of the ``target`` test. ``+lo_share`` also sets the oscillator's
       share in the sequencer and monitor tests
   * - ``+slips=N``, ``+steps=N``
     - events of the ``target`` test, placed as target 2 describes, with the
       superframe count set to hold them

A progress line every 4,096 clocks shows the sequencer stage and the lock flags.

Bit-true model and chain tests
------------------------------

The bit-true model in ``dv/model`` is a set of SystemVerilog classes, one per unit
from pdsp_foe to pdsp_egress, written from the unit sections of the specification.
Each class takes the beats and bubbles of its unit's input in order and queues the
beats it expects at the output. ``chain_model`` links them, feeds the a-posteriori
feedback of unwrap back to foe and holds the register reset values of these units.

The chain testbench ``dv/unit/chain/tb_chain.sv`` drives the real units foe, cpe,
unwrap, frame and egress from equalizer-like beats and compares every output beat
of every unit with the model, field by field, the feedback of unwrap included. It
also checks that each unit's ``valid`` follows the latency of its section and that
the stream presents each beat no earlier than the model's write clock allows and
holds it under stall. With ``+isolate`` every unit model takes the beats that the
real unit before it produced, so a disagreement upstream does not hide the
behaviour of the units behind it.

The stimulus is framed QPSK with the header and pilots of the line frame, a
carrier offset, Wiener phase noise of 0.001 of the symbol rate, Es/N0 14 dB, one
bubble in 140 clocks and random backpressure inside the FEC stall contract. The
first header arrives 3,000 symbols after reset and lock is confirmed on the
second, so the first delivered superframe is the second one sent.

Beyond the comparison with the model, the testbench checks:

- every nonzero LLR at the unwrap output has the sign of its decision;
- every complete superframe on the stream carries exactly 64,386 symbols per
  polarization;
- ``freq`` never leaves ±FREQ_LIMIT on any beat;
- pdsp_frame's ``o_status.slip`` and ``o_status.erased`` equal the model's on every
  clock, from reset below 64 lanes and from the first lock at 80 lanes;
- every kept payload symbol of pdsp_frame is looked up at the transmit position its
  index names, and no interval of 64 positions holds two or more wrong symbols
  that are not erased;
- no single payload symbol that the channel left clear of noise leaves wrong and
  not erased. The stimulus turns each received symbol back by the true carrier
  phase and calls it clear when it lies in its own quadrant at least 30° from
  both axes, so only a carrier estimate off by more than 30° or a wrong
  correction can turn it. At 14 dB about 6% of the symbols are not clear by
  calculation, and a lone noise error among them is still allowed by the interval
  rule;
- every payload symbol of a flagged input beat, of a gap of at most R beats between
  two flagged beats and of the raw positions ahead of the first flagged beat that
  frame's reach must cover leaves erased (the frame section's "Step erasure"). The
  testbench keeps the outcome of every delivered payload position for this, and
  skips the check after a reset, which drops the beats in flight;
- no run of wrong payload symbols that are not erased is longer than two pilot
  intervals (128 transmit positions) on either polarization. A run spans from its
  first to its last wrong unerased symbol and ends only after more than 8 right
  unerased symbols in a row. Erased symbols inside it neither end nor extend it,
  because a rotation that lasts through an erased stretch leaves wrong again after
  it. A rotation that turns by 90° per symbol lands on the sent quadrant at every
  fourth symbol and is still one run;
- the scenario reached the state it was written for (listed below), so a test
  whose event never happened fails.

.. list-table::
   :header-rows: 1

   * - scenario
     - stimulus
     - must reach
   * - ``basic``
     - IF 0.03 of the symbol rate
     - frame lock, a complete superframe
   * - ``if_pos``, ``if_neg``
     - IF ±0.115 of the symbol rate
     - estimate within 128 steps of the offset, foe lock
   * - ``phase``
     - no noise, no linewidth, no IF, carrier phase ``+phase_eighths`` times π/8
     - decisions equal to the sent symbols up to one rotation per polarization,
       no zero LLR, no erasure
   * - ``fast``
     - ``fast_thresh`` 8
     - at least one update with ``m_fast``, estimate captured
   * - ``aposteriori``
     - a-posteriori mode
     - estimate captured, foe lock
   * - ``step``
     - offset step beyond π/4T in mid-superframe
     - a bound restart
   * - ``slip_pilot``, ``slip_end``, ``slip_beat``
     - a quadrant slip on a pilot, near a superframe end, on lane 0 of a beat
     - a slip accepted by frame
   * - ``slip_pilots``
     - 24 slips of alternating sign, each on a pilot, 40 intervals apart
     - every slip accepted on both polarizations, and no payload of the interval
       that the slipped pilot closes delivered wrong and unerased
   * - ``slip_near_pilots``
     - no IF, no linewidth, Es/N0 30 dB, 20 carrier turns of ±47° alternating in
       sign, each on a pilot, 2 or 4 symbols before it, or 1 or 3 symbols after it
       (the receiver slips there with a weak jump at about half of the turns, and
       otherwise follows)
     - five slips accepted and one localized on both polarizations, and no payload
       of the interval that the pilot closes delivered wrong and unerased
   * - ``slip_back``
     - a slip and its return 28 symbols later, inside one interval
     - an erased interval
   * - ``slip_weak``
     - no IF, no linewidth, Es/N0 30 dB, a carrier turn of 47° in mid-interval
     - the change localized on both polarizations
   * - ``slip_late``
     - a turn of 43° and errors on the two references around it
     - a localized change contradicted by its third reference
   * - ``slip_back_weak``
     - turns of +47° and −47° at offsets 12 and 40 of one interval
     - an erased interval
   * - ``slip_two`` (80 lanes)
     - two slips inside one beat that holds two references, and a pair whose
       decisions fall in one beat
     - two slips counted in one step
   * - ``freq_step_pos``, ``freq_step_neg``
     - laser step of ±300 MHz at s = 30,000
     - frame lock held, the step rules below, and half a superframe of payload
       unerased from the second pilot after the last flagged beat
   * - ``shift_pos1`` to ``shift_pos5``, ``shift_neg1`` to ``shift_neg5``
     - the stream moved by +1 to +5 or −1 to −5 symbols at s = 30,000 while locked
       (positive skips symbols), with no move in the side data
     - lock kept, no payload erased in the superframe from the relock time
       (1,024 + 5·LANES symbols) after the move on, and a superframe of payload
       delivered right afterwards
   * - ``shift_pos6``, ``shift_neg6``
     - the stream moved by +6 or −6 symbols, beyond frame's search
     - lock lost and found again, and a superframe of payload delivered afterwards
   * - ``move_pos1``, ``move_neg1``, ``move_pos4``, ``move_neg4``, ``move_pos7``,
       ``move_neg8``
     - the stream moved as in ``shift`` (``+announce``), with the move in the side
       data of the beat that holds its first moved symbol, as cdc sends a re-centre
       (positive when symbols arrive again)
     - the move applied, lock kept, every payload symbol of the frame section's
       window of 10 + \|n\| positions erased, and a superframe of payload
       delivered afterwards. The payload erased from one interval before the move
       to a superframe after it is printed
   * - ``move_twice_pos7``, ``move_twice_skew``
     - two announced moves of +7 symbols, 20,000 symbols apart, so the second takes
       the alignment delay below 0
     - the first move applied and the second refused, lock lost and found again.
       ``move_twice_skew`` adds a skew of 8 symbols (``+skew=8``), so the two
       polarizations have different delays and switch positions
   * - ``moves``
     - the moves of ``+moves`` (in the frame section's sign, positive when symbols
       arrive again) at s = 10,000, 30,000 and 50,000 of consecutive superframes,
       found by the position search, or announced in the side data with
       ``+announce``
     - lock kept. Every announced move applied with its window of 10 + \|n\|
       positions erased. Every search move realigned on both polarizations, with its
       bound B no later than the first reference, from the third after the move on,
       whose home position holds moved data that differs from the reference. From
       the end of the erased window (4 + \|n\| past the window's first symbol, f for
       a realigned move) every payload symbol of the next 12,000 positions leaves
       unerased at its own index, apart from the d symbols ahead of the switch that a
       positive move drops
   * - ``header_miss``
     - the header of the superframe after lock sent as random symbols
     - lock kept and that superframe delivered
   * - ``pilot_errors``
     - one pilot symbol turned by 90°, and two consecutive ones
     - erased intervals on both polarizations
   * - ``sweep``
     - 17 carrier steps: 0.3, 1, 2, 3.5, 5 and 7 GHz, each up and back down about
       zero (−0.15 to +0.15 GHz and so on to −3.5 to +3.5 GHz), with a step of
       0.35 to 1 GHz between the pairs to the next lower level. A step lands on a
       random lane once foe has been out of settling and frame locked for 512
       beats, at s = 4,096 (6,496 at 80 lanes, so that the payload checked ahead
       of the reach lies in the same superframe) to 65,536 − 64·LANES − 4,096 of a
       superframe whose header was found, so the 64 beats after it are never
       erased for a missed header.
     - every step taken, and the step rules below for each step
   * - ``swap``, ``skew_pos``, ``skew_neg``
     - transmit X on output Y, output Y 8 symbols late or early
     - the swap or a skew of ∓8 on tx X
   * - ``lock_loss``, ``los``
     - foe and frame restarted in mid-superframe, with 20,000 symbols of noise
       only for ``los``
     - relock
   * - ``reset``, ``reset_stall``
     - ``i_rst_n`` in mid-superframe, with a beat held by a 40-clock stall for
       ``reset_stall``
     - a reset under traffic

The datapath reset handshake, overflow beyond the stall contract and every start
lane of a superframe are not modelled in the chain yet. They are covered only by
the unit tests of pdsp_egress against their own expected values.

Carrier steps
~~~~~~~~~~~~~

The laser step and sweep scenarios hold every carrier step to the step flag of
pdsp_foe and the step erasure of pdsp_frame, beside the check of every flag episode
above. We take L as the beats from the beat
that holds the first symbol after the step to the first flagged beat, and R as
frame's reach of 52 beats. A flag episode is a run of flagged beats whose gaps are
at most R beats, because the reach of the next rising mark covers such a gap. Every
step of these scenarios is 300 MHz or more, above the step level of the
estimator's innovation (179 MHz), so every one must be flagged. The testbench
keeps the outcome of every delivered payload position and checks, per step:

- L is at most 12 beats at 16 lanes and 6 beats at 80 lanes for a step of 1 GHz or
  more, which the step detector must flag, and at most 47 beats for a smaller
  step, which the update that sees it must flag. These are the latencies of the
  table in the estimator's "Following a step".
- The 2,048 payload symbols ahead of the reach leave unerased on both
  polarizations. The reach starts R beats and at most frame's largest alignment
  delay (28 symbols) ahead of the first flagged beat.
- No payload symbol from the step to the last flagged beat of the first episode
  leaves unerased. The reach covers the symbols ahead of the flag, since L is
  below R, and the hold decisions cover the flagged beats.
- The payload of the interval that follows the one closed by the second reference
  after the last flagged beat leaves unerased on both polarizations, unless the
  ordinary slip decision of that interval erases it, as the frame section allows.
  The model marks the symbols that their own interval's decision erased, and the
  testbench takes those from it. That pair of references settles the hold, and
  payload leaves again from the next interval.
  When the header of that interval's superframe lies inside the erased span, it
  may be missed, and the frame section's "Delivery" then erases the superframe
  whole, so an erased interval there passes when the first payload interval of
  the next superframe leaves unerased.

Receiver slips after the flag has dropped are left to the slip decisions of frame,
so later erasures are allowed, and the rotated-run rule above applies to them as
everywhere else.

What the model implements
~~~~~~~~~~~~~~~~~~~~~~~~~

Two points of the specification were read differently by the model and the RTL.
The model implements them as follows.

- SNR scale of pdsp_unwrap. Blocks are 16 valid beats counted from reset. The
  first beat of block j+2 applies the update of block j before any of its
  symbols is processed, so that beat's LLRs use the new G and its deviation
  terms ``|16·|a| − μ|`` use the new μ. The loop shifts are arithmetic, so
  ``(mean − μ) >>> snr_shift`` rounds toward minus infinity. P and Q are formed
  from μ, ν and G before the update, as whole products with no truncation.
- Delivery delay of pdsp_frame. The delay line holds 55 beats at every lane
  count from 4 to 80, as the frame section states. The index of the aligned beat
  formed in the step after the machine enters confirm is
  ``(p0 + 4·LANES − T_L + 117) mod 65,536``, and every later aligned beat adds
  LANES. The output beat of step n carries aligned beat n − 55.

The frame section leaves a few points of its response moves and alignment doubt
open. The model takes them as follows, each the most literal reading we found.

- The expected header ends move by a response move in the step that takes the
  input beat of the move, before the lock machine takes the hits of that step.
- A response move that is not applied acts as ``i_restart`` in the clock after the
  later of the two switches would have been formed.
- The ask for a move clears the doubt history after the asking reference has
  entered it, so its own change is cleared too. The erasure back to ``T + 1`` at
  that decision spares what has already left, as a raised doubt does.
- The erased window of a response move counts in neither ``erased`` status field.
- When a garbled reference raises doubt, the intervals from ``T + 1`` to ``m − 1``
  are erased from the first symbol that leaves after the step of the decision on,
  so an interval that has begun to leave loses its remaining symbols. A decision of
  aligned beat ``b`` is seen by the output from aligned beat ``b + 6 − K``.
- Clearing the doubt history clears the two older errors and the three change
  flags. The error of the latest reference is the home error of the position
  search, which is not cleared, so the next change is taken against it.
- A reference matches ``A`` for the trusted reference, and differs from it in the
  probation, by ``A`` as it was before the decision. The trusted reference needs
  ``P = 0`` at the start of the decision, which then takes 1 from ``P``.
- The model makes the decision at the reference that asks for a move in the same
  call as the search, one clock before the lock machine takes the move. It judges
  there whether the move will be taken (locked, and the new delay in range), and the
  take stops the test when its own outcome differs, because a change of lock state
  or delay in that clock is not modelled.
- While ``W`` is set a reference is read where its symbol sits, at offset ``d``
  when that position lies before the switch position ``a`` and at home otherwise.
  The section names offset ``d`` for every such decision, which at the first
  reference at or after ``a`` reads another symbol (see "Status of the chain
  tests").
- The intervals ``T + 1`` to ``B`` of a realigned move are erased from the first
  symbol that leaves after the step of the decision on, as for a raised doubt, and
  the released intervals ``B + 1`` to ``m`` take back their symbols from the same
  point.

Status of the chain tests
~~~~~~~~~~~~~~~~~~~~~~~~~

The chain tests follow the frame section with its five-symbol search, alignment
doubt, response moves, quiet references and the reach to the end of the rising
beat. With the pdsp_frame that implements those rules, every chain test at 16 lanes
in the CI set passes against the model beat for beat, among them
``chain_shift_pos1`` to ``_pos6``, ``chain_shift_neg1`` to ``_neg6``, the seven
announced-move tests, ``chain_slip_pilots`` and ``chain_slip_near_pilots`` (11 and 12
of its 20 turns slip, 8 and 12 of them localized). The pdsp_frame before those rules fails every chain test on
the model at its first doubt. At 80 lanes ``chain_basic_80``,
``chain_phase_quarter_80``, ``chain_slip_pilot_80_iso``, ``chain_slip_beat_80_iso``,
``chain_reset_80_iso`` and ``chain_slip_two_80`` pass with these rules.

In ``chain_move_twice_skew`` output Y is 8 symbols late, so the delays at lock are 18
on tx X and 10 on tx Y, and the first move of +7 takes them to 11 and 3. The second
would take tx Y to −4, so by the frame section's "Response moves" it is applied on
neither tx polarization, and every decision of tx X then erases its interval until
frame has relocked. The pdsp_frame before the realignment counted no erasure on tx X
in those decisions (frame steps 11,514 to 12,503), as if tx X had taken the move.
The section now states that both delays are checked in the step that takes the move,
and with the pdsp_frame of the realignment the test passes. Without the skew
(``chain_move_twice_pos7``) both delays leave the range.

With the realignment of the frame section a followed move no longer waits for the
hold after it. The decision at the reference that asks for the move erases from the
trusted reference to the bound ``B`` and releases the intervals after it at the new
position, so the erasure of ``chain_shift_pos1`` to ``_pos5`` and ``_neg1`` to
``_neg5`` now ends a few intervals after the move instead of after the relock time.
Their check (no payload erased from the relock time on) is unchanged and still holds.
``chain_realign`` and ``chain_realign_80`` run ten search moves of ±1 to ±5 symbols
in one stream, and ``chain_realign_announce`` and ``chain_realign_announce_80`` the
same moves announced by cdc, with the checks of the ``moves`` scenario above. All
four pass against the pdsp_frame of the realignment. Every search move is realigned
on both polarizations, its erased window starts 81 to 304 symbols after the move
(176 to 304 at 80 lanes), no payload symbol is erased in the 12,000 positions after
it, and no interval is delivered wrong.

A literal reading of "Decisions up to the switch" makes the decision at the first
reference at or after the switch take its error at offset ``d``. At the new
alignment that position holds the symbol ``d`` places from the reference, so the
decision holds with a chance of three in four, and the hold erases about three
intervals after the switch. A copy of the model that reads it so erased 184 to 189
payload symbols per polarization after the window at every move of +1 to +5 and at
−1 in ``chain_realign``, against the section's own "Recovery", while pdsp_frame
erased none. The model reads every reference while ``W`` is set where its symbol
sits, at offset ``d`` before the switch and at home from it on, which is the same
symbol either way for the reference at or after ``a``.
The model
follows the step flag of pdsp_foe (settling from reset, from every restart and from
every update above the step level, and the step detector on a window of
⌈128/LANES⌉ beats), erases the R beats ahead of a rising step mark at frame's
output and reads frame's localization margin from the configuration. Every
scenario must see at least one flagged beat after reset, and a copy of the model
without the settling term fails ``chain_basic`` at its first beat. Scenario checks count slips, erasures and localizations only while
frame is locked, because before lock the slip state runs at an arbitrary alignment.

``chain_slip_back_iso`` stays known. Its slip and return are whole-quadrant jumps
with no weak symbol inside one interval, which frame's limits list as left rotated
and unflagged, so the erased interval it asks for cannot occur.
``chain_slip_back_weak`` covers the pattern that the ambiguity rule does catch.
``chain_shift_pos2`` once left 10 symbols of transmit Y wrong between the move and
the first moved reference, one of frame's stated limits. With the alignment doubt
it passes, with no interval delivered wrong and nothing wrong where noise left the
symbol clear. A followed move of 1 to 5 symbols erases 12 to 18 intervals per
polarization, and a move of 6 keeps erasing until frame has relocked, with 34 to 40
doubts raised on the way. Every slip of ``chain_slip_pilots`` carries no jump,
because a quarter turn of the carrier leaves the fourth power unchanged, so frame
erases the interval the pilot closes and the ones on either side of it whole (189
payload symbols per polarization) and never localizes it. In ``chain_move_neg8``
tx Y also accepted one slip with three erased intervals in the superframe after the
move, which the test does not trace to the move.

At 80 lanes the estimator's block spans five times the symbols, so every
scenario's events and end move two superframes later, and a restart scenario runs
three more.

``chain_step_sweep`` and ``chain_step_sweep_80`` run the ``sweep`` scenario at 16
and 80 lanes with ``+allow_silent``, so besides the step rules they are decided by
the rotated-run check of the requirements (nothing rotated and unflagged for more
than two pilot intervals) rather than by the tighter interval and single-symbol
checks. They print, for every step, its latency against the stated one, the
flagged beats, the flag episodes, the payload kept ahead of the reach, under the
flag and in the interval after it, the longest run on each polarization and what
the 64 beats after the step delivered.

``chain_step_sweep`` passes. The steps of 1 GHz and more are flagged 1 to 10 beats
after them (12 stated), the smaller ones 11 to 40 beats after them (47 stated), each
step has one flag episode, and the longest run is one symbol. With the reset m_fast
of 1 a followed step of 300 to 750 MHz keeps its flag for 64 to 101 beats.
``chain_step_sweep_80`` agrees with the model beat for beat with the present frame
rules and meets the latency, the reach, the erasure under the flag, every flag
episode and the run limit at every step, with the steps of 1 GHz and more flagged 4
to 6 beats after them (6 stated) and the followed steps flagged for 64 to 119 beats.
It failed the release at its last step, −7 GHz from +3.5 GHz, whose flag episode
lasts 539 beats and covers the next header. That superframe is missed and erased
whole, as "Delivery" allows, so the release is scored on the first payload interval
of the superframe after it. The run ended 64 beats after the sweep had settled,
before that superframe was sent, so the interval was never delivered and counted as
erased. A trace of the model's decisions showed that the hold settles at the second
reference after the last mark, as the section states. The sweep now runs on for a
superframe and the frame delay after the last step settles, and the test passes.
``chain_freq_step_pos`` and ``chain_freq_step_neg`` pass with their steps flagged
34 beats after them and 64 and 80 beats flagged. Before the step detector and the
reach, the step from −3.5 to +3.5 GHz was flagged 32 beats after it and left 126
symbols of tx X wrong and not erased in a run of 487 positions, because an aliasing
step shows only a few degrees per symbol to the beat condition of the step flag.

Under the earlier step rule of two fast updates of one sign the flag also rose
during an ordinary capture of the IF after the estimate first settled (528 of 16,634
beats flagged in ``chain_basic``). ``carrier_capture`` checks that the present rule
raises no flag after the estimate first settles, at an IF of 200 MHz and ±3.5 GHz.
The flagged beats of ``chain_basic`` have not been counted again.

Cover points
------------

The top-level testbench samples three covergroups of its own.

.. list-table::
   :header-rows: 1

   * - covergroup
     - points and crosses
   * - ``cg_channel``
     - IF (five bands to ±0.115 Rs), CD (zero, negative, two positive bands), DGD,
       rotation, SNR, ppm sign, lane count, IF × CD, rotation × DGD
   * - ``cg_event``
     - slip in an interval, slip on a pilot, laser step, each × corrected or
       flagged
   * - ``cg_stream``
     - FEC mode, reset kind, reset under stall, reset kind × stall

The unit covergroups sit in bind modules in ``dv/cover``, which the unit file lists
compile, so the RTL files stay as they are.

.. list-table::
   :header-rows: 1

   * - unit, bound into
     - covergroup
     - bins
   * - frame, ``pdsp_frame_slip``
     - ``cg_decision``, ``cg_move``
     - one and two intervals corrected in a step, one and two erased, a move
       by each offset (−2, −1, +1, +2). Two in one step needs more than 64
       lanes, and two corrections in one step cannot happen (excluded, below).
   * - unwrap, ``pdsp_unwrap``
     - ``cg_jump``
     - a jump up and a jump down at every lane, lane 0 being the jump across the
       beat boundary
   * - egress, ``pdsp_egress``
     - ``cg_fill``
     - every buffer fill level from 0 to ``DEPTH``, overflow, overflow with the
       closing word written and with nothing written
   * - acq, ``pdsp_acq``
     - ``cg_transition``, ``cg_watchdog``, ``cg_escalation``
     - the eleven stage transitions of the sequencer, a watchdog event in each of
       the six stages before tracking, the CMA escalation to the scan, the frame
       escalation to foe, LOS
   * - csr, ``pdsp_csr``
     - ``cg_access``, ``cg_control``
     - read and write × without and with ``PSLVERR``, full, partial and empty write
       strobes, a commit, a datapath reset

Verilator's ``get_coverage()`` returns 0, so the figures are read from the
coverage data file.

Coverage
~~~~~~~~

``make coverage`` builds the tests of the CI set with Verilator line, branch and
covergroup coverage (``make test COVERAGE=1``), so one build of each testbench
serves both the tests and the figures, and ``make coverage-report`` then merges the
data of every run with ``verilator_coverage`` and reads it with
``dv/cover/report.py``. It is meant to replace ``make test`` in CI once it passes,
and it is not in CI until then (the status below). Verilator counts a line point per block of statements
(each ``case`` arm is one) and a branch point per arm of each ``if`` and
conditional operator. A point counts as hit when any instance of it was hit. The
report reads the bins of the unit covergroups and of the three top-level ones from
the same data files, because ``get_coverage()`` returns 0. The step fails when:

- lines or branches of ``rtl/`` are below 90%,
- a bin of any covergroup was never hit,
- a covergroup of the table above is in no data file,
- an exclusion does not name exactly one line or bin, or its line has no point of
  its kind,
- an excluded bin was hit,
- a measured RTL file is newer than the data, so that its lines may have moved,
- a test of the run left no data (it failed, or was built without coverage),
- a module of ``rtl/`` has no point in any run.

The top-level bins need channels and events that the directed tests of the CI set
do not have, so the CI set holds short scenarios of the test ``cover`` for them
(``top_cover_*``, 16 lanes, about 11 superframes each). A scenario starts from the
quiet channel and takes its IF, CD, DGD, rotation, SNR, ppm and linewidth by
plusarg. ``+slips`` and ``+steps`` place slips and transmit laser steps as the
target runs do, ``+tx_step`` places one transmit step of the given size alone, and
with ``+no_stall`` the FEC takes every beat. Each is scored like every other CI test:
the BER bound, the erasure limit and the event outcomes, where a missed event fails
the test.

.. list-table::
   :header-rows: 1

   * - bins
     - tests of the CI set
   * - IF × CD
     - one ``top_cover_<IF>_<CD>`` per pair, ``top_basic``, ``top_if_pos``,
       ``top_if_neg``, ``top_if_pos_cd`` and ``top_if_neg_cd``
   * - rotation × DGD
     - the eight ``top_cover_midneg_*`` and ``top_cover_midpos_*`` scenarios and every
       test without either
   * - SNR, ppm, lanes
     - ``top_cover_midneg_zero`` (11.5 dB), ``top_cover_midpos_zero`` and
       ``top_cover_edgeneg_poslow`` (16 dB), ``top_ppm_pos``, ``top_ppm_neg``,
       ``top_lanes80``
   * - slip and slip on a pilot, corrected
     - ``top_cover_low_neg``, ``top_cover_low_poslow``, ``top_cover_edgepos_neg``
   * - slip, flagged
     - ``top_random_3``, whose slip lands in the reacquisition after its LOS
   * - slip on a pilot, flagged
     - none yet (see "Results and run notes")
   * - laser step, corrected and flagged
     - ``top_cover_step_small`` (120 MHz), ``top_cover_low_poshigh`` (two steps of
       100 to 300 MHz), ``top_cover_edgeneg_neg`` (1 GHz)
   * - FEC modes
     - ``top_cover_edgeneg_poslow`` and ``top_cover_edgepos_poslow`` (no stall), every
       other test (random stalls), ``top_stall_wrap`` (at the limit),
       ``top_overflow`` (past it)
   * - resets and resets under stall
     - ``top_rst_stall``, ``top_dprst_stall``

Exclusions are kept in ``dv/cover/exclusions.tsv``, one row each with the file, the
kind of point (``line``, ``branch``, ``bin`` or ``module``), a scope, the text and
the reason. A line or branch row names its line by the whole text of that line,
without the indentation, and the report finds the line in the RTL as it stands, so
rows do not drift when code above them moves. The scope, where given, is the
function that holds the line, and it is needed where the text is not unique in the
file. Every point of that kind on the
line is excluded. A bin row gives the coverpoint and bin as they appear in the data
(``cp_corrected.two``, or ``x_reset_stall.none_x_auto_1`` for a cross), with the
covergroup as its scope. A module that only instantiates others (pdsp_top,
pdsp_cdc_block) is listed with the kind ``module`` and its ``module`` line, and fails
the step if any point of it is measured. A point is excluded only when it cannot be
reached by design. Every other point that no test reaches needs a test. The points
that no test reached are written to ``build/coverage.missed``.

``make coverage-report`` judges the whole CI set. For a subset of tests,
``python3 dv/cover/report.py --partial build/tests`` reads the data files of the
last ``make test`` run and judges only the RTL files that those tests measured. It
lists the modules and exclusion rows that it left out, applies the 90% limit to the
files that it read, and is not a coverage result.

Verilator 5.052 never counts a line or branch point whose arm is a ``return``,
even when the arm runs. A function in ``rtl/`` therefore assigns its result in
each arm and returns once. A single ``return`` of a conditional operator is
counted correctly.

Formal proofs
-------------

``make formal`` runs every ``.sby`` file in ``dv/formal``. Each harness drives a
unit at a small size from free inputs, starting in reset, and a property module
bound into the unit holds the checks. The same property modules are bound into the
unit testbenches, where the checks run as concurrent assertions in Verilator. In
the proof they are immediate assertions, because SymbiYosys takes no implication.
Where a check follows a symbol, the harness picks the symbol freely, while the
testbench takes every lane in turn.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - size and inputs
     - result
   * - ``unwrap``
     - the parallel quadrant prefix equals the serial recursion
     - 4 lanes, any jumps
     - unbounded (abc pdr)
   * - ``egress`` bounds
     - the elastic buffer is never written when full or read when empty
     - 2 lanes, depth 2, any stall, datapath reset, truncation and superframe
       phase, every lane kept
     - unbounded (k-induction, depth 8)
   * - ``egress`` order
     - a symbol taken into the packer leaves the stream at its own position in
       the count of symbols, with its own value, and the stream never moves past
       it. The counts restart whenever the path is empty, and an overflow
       suspends the check until then.
     - as above
     - bounded, 16 clocks
   * - ``tr_gearbox``
     - every interpolated sample leaves once, in order, at its own position in
       the count of samples
     - 1 lane (two samples a word), any count per clock
     - unbounded (k-induction, depth 4)
   * - ``csr``
     - the configuration seen by the units changes only in the clock after a
       commit, and then equals the whole shadow of the clock before
     - any APB traffic, status and handshakes
     - unbounded (abc pdr)
   * - ``frame_lock``
     - in CONFIRM and LOCKED the expected header arrives within
       ``SF_LEN / LANES + 1`` steps, and a judged header ends CONFIRM or, in
       LOCKED, passes or counts a miss
     - 16 lanes, any hits and miss limit, raw position one beat per step, no
       moves
     - unbounded (k-induction, depth 4)
   * - ``acq``
     - before tracking and outside LOS the stage or scan step changes or a
       watchdog event is raised within ``watchdog + settle + 2`` clocks
     - any unit status, limits held and below 16
     - unbounded (abc pdr)

The egress order proof is bounded because an unbounded one needs the contents of
the buffer in its induction, which we have not written. The per-superframe count
is checked in simulation by egress's own assertion and by the scoreboards, not
proved. The frame lock proof leaves moves out, because a move shifts the expected
header by up to two symbols and could postpone it. A proof that is not decided
fails ``make formal``, and each proof has a time limit of 1,800 seconds of wall time.

To see that the proofs can fail, four of them were run once on a copy with a planted
fault, and each was refuted: the gearbox emitting only above a full word (its count
invariant fails at step 3), the lock machine skipping judges once the miss count
reaches 8 (its bound fails induction), csr copying the shadow on a snapshot as well
as on a commit (step 8), and acq expiring its watchdog two clocks late (step 6).

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 30 one-line faults, drawn with
``shuf`` across the units by ``make mutants-draw`` and kept with their old text,
new text and tests. They are deliberate test bugs, applied to a copy of the tree,
and ``make mutants`` runs them in CI. ``dv/mutants/README.md`` gives the rules and
the outcome of each row.

- Rows 32 to 35 were drawn to replace the four rows whose lines are gone, and the
  table was committed before they ran.
- Rows 32, 33 and 34 were killed by their tests. Row 35 (frame's output valid set
  in reset) survived the three frame tests and is now killed through two
  assertions in pdsp_frame_out, frame's output stage, taken from its port table and
  reset rule.
- Rows 24 and 31 are waived, the most the rules allow. The other rows were killed
  or proved equivalent in an earlier whole run.
- Row 11, the one row marked equivalent, runs no test. ``make mutants`` proves it
  with eqy in the same run, on pdsp_ingress_frac alone at the widths that ingress
  gives it, and counts it only when that proof passes. A proof that fails, times out
  or cannot start fails the row.

Test runs
---------

``make test`` runs the tests marked ``ci`` in ``dv/tests.list``. The set is:

- every unit's own tests at 16 lanes, in each build option the unit has,
  ``egress_lanes_80``, where the fill counter wraps at a count that is not a power
  of two, and ``frame_patterns_80``, where a step closes two intervals,
- the top-level tests of the main path at 16 lanes (``top_basic_nocdc``,
  ``top_basic``, ``top_ppm_pos``, ``top_ppm_neg``, ``top_if_pos``, ``top_if_neg``),
- ``top_lanes80``.

The other unit tests at 80, 4, 2 and 1 lanes run cases of the tests above at another
lane count, each in a Verilator build of its own, so they run in ``make regress`` only.
``make regress`` runs every line of the list and keeps the last result of each test
in the table below, with the commit it ran on. A commit with a trailing + ran with
changes that were not committed, and a test without a row has no recorded result.

Tests with the same file list, top and parameters share one Verilator build. The
runner keeps ``JOBS`` builds and runs going. A free slot takes the first test in the
order whose build is done and starts the next build only when no test is ready, so
the tests of a build start as soon as it is done. The order is longest first, by the
time of the last run, otherwise top-level tests ahead of unit tests and wide builds
ahead of narrow ones. Each test leaves ``run.log``, ``result`` and ``time`` (wall,
user and system seconds) in ``build/tests/<name>``, and each build its
``build.log`` and ``time`` in ``build/tests/build_<key>``.

A simulation may use 1,200 seconds of CPU time (``TEST_CPU_LIMIT``), and so may the
channel generator it starts, and the whole run 7,200 seconds of wall time
(``TEST_TIMEOUT``). The CPU limit is the one meant to end a runaway test, because on
a machine shared with other work a healthy top-level test has taken up to seven
times its CPU time on the wall clock. Either time-out is reported as such, and the
mutant runner does not count it as a kill.

Nearly all of the test time goes into compiling the Verilator models. A 16-lane
top-level test takes 25 to 90 CPU seconds with its channel generator, while its
model takes 10 to 20 CPU minutes to compile, and most unit tests simulate for
seconds. The builds are set up for that:

- The generated model is compiled at ``-O1`` (``OPT_FAST``) in place of Verilator's
  ``-Os``. ``-O0`` compiles faster still but simulates several times slower.
- Every generated file is compiled on its own (``--output-groups 0``), with
  ``TOP_BUILD_THREADS`` jobs (4) for the top-level testbench and ``BUILD_THREADS``
  (2) for a unit, so one large file no longer sets the wall time of a build.
- Where ccache is installed (``.ci/run`` installs it), every object is kept in
  ``$TMPDIR/pdsp-ccache`` unless ``CCACHE_DIR`` names another folder. The runtime
  library is then compiled once per machine, an unchanged testbench is not compiled
  again, and a mutant recompiles only the generated files that its change alters.
  That is one file for most rows, but a changed loop bound can alter most of them.

.. results table begin

===============================  =============  ========
test                             result         commit
===============================  =============  ========
acq_sequence                     pass           5c95811
acq_sequence_nocdc               pass           5c95811
mon_unit                         pass           5c95811
mon_unit_80                      pass           faf6dae
mon_window                       pass           5c95811
mon_dgd                          pass           5c95811
csr_regs                         pass           5c95811
csr_regs_nocdc                   pass           5c95811
csr_regs_nomon                   pass           5c95811
top_basic_nocdc                  pass           5c95811
top_basic                        pass           5c95811
top_ppm_pos                      pass           5c95811
top_ppm_neg                      pass           5c95811
top_random_1                     pass           53c0782
top_random_2                     known failure  53c0782
top_random_3                     pass           5c95811
top_lanes80                      pass           5c95811
top_nocdc                        pass           53c0782
top_nomon                        pass           53c0782
top_if_pos                       pass           5c95811
top_if_neg                       pass           5c95811
top_if_pos_cd                    pass           5c95811
top_if_neg_cd                    pass           5c95811
top_freq_step                    pass           53c0782
top_slip_pilot                   pass           53c0782
top_y_onto_x                     pass           53c0782
top_stall_wrap                   pass           5c95811
top_overflow                     pass           5c95811
top_rst                          pass           53c0782
top_rst_stall                    pass           5c95811
top_dprst                        pass           53c0782
top_dprst_stall                  pass           5c95811
top_cover_midneg_zero            pass           5c95811
top_cover_midneg_neg             pass           5c95811
top_cover_midneg_poslow          pass           5c95811
top_cover_midneg_poshigh         pass           5c95811
top_cover_midpos_zero            pass           5c95811
top_cover_midpos_neg             pass           5c95811
top_cover_midpos_poslow          pass           5c95811
top_cover_midpos_poshigh         pass           5c95811
top_cover_low_neg                pass           5c95811
top_cover_low_poslow             pass           5c95811
top_cover_low_poslow_snr_low     pass           53c0782
top_cover_step_small             pass           5c95811
top_cover_low_poshigh            pass           5c95811
top_cover_edgeneg_neg            pass           5c95811
top_cover_edgeneg_poslow         pass           5c95811
top_cover_edgepos_neg            pass           5c95811
top_cover_edgepos_poslow         pass           5c95811
top_scoreboard                   pass           5c95811
egress_lanes_16                  pass           5c95811
frame_slips                      pass           5c95811
frame_events                     pass           5c95811
frame_start_lanes                pass           5c95811
frame_lanes80                    pass           53c0782
frame_patterns                   pass           5c95811
frame_patterns_80                pass           5c95811
frame_moves                      pass           5c95811
frame_moves_80                   pass           53c0782
frame_moves_wide                 pass           5c95811
frame_moves_wide_80              pass           53c0782
frame_doubt                      pass           5c95811
frame_doubt_80                   pass           53c0782
frame_cdc_moves                  pass           5c95811
frame_cdc_moves_80               pass           53c0782
frame_pilot_slip                 pass           5c95811
frame_pilot_slip_80              pass           53c0782
frame_seeds                      pass           5c95811
frame_reach                      pass           5c95811
frame_reach_80                   pass           53c0782
egress_lanes_80                  pass           5c95811
egress_stall_limit               pass           5c95811
egress_overflow                  pass           5c95811
egress_resets                    pass           5c95811
eq_adapt                         pass           5c95811
eq_move                          pass           5c95811
eq_move_fraction                 known failure  53c0782
eq_mark                          pass           5c95811
eq_lanes80                       pass           53c0782
eq_block                         pass           5c95811
eq_block80                       pass           53c0782
eq_block_clean                   known failure  53c0782
eq_noise10                       pass           5c95811
ingress_impair                   pass           5c95811
ingress_lanes80                  pass           53c0782
tr_ppm_pos                       pass           5c95811
tr_ppm_neg                       pass           5c95811
tr_dgd                           pass           5c95811
tr_reset                         pass           5c95811
tr_silence                       pass           5c95811
tr_move                          pass           5c95811
tr_move_reset                    pass           5c95811
tr_lanes80                       pass           53c0782
tr_window                        pass           5c95811
cdc_transform_16                 pass           5c95811
cdc_coef_16                      pass           5c95811
cdc_carrier_16                   pass           5c95811
cdc_unit_16                      pass           5c95811
cdc_unit_carrier_16              pass           5c95811
cdc_unit_recentre_16             pass           5c95811
cdc_unit_recentre_far_16         pass           5c95811
cdc_unit_80                      pass           53c0782
cdc_transform_4_p64              pass           53c0782
cdc_coef_4_p64                   pass           53c0782
cdc_unit_4_p64                   pass           53c0782
cdc_unit_2_p64                   pass           53c0782
cdc_unit_carrier_2_p64           pass           53c0782
cdc_unit_1_p64                   pass           53c0782
carrier_phases                   pass           5c95811
carrier_if                       pass           5c95811
carrier_step                     pass           5c95811
carrier_fast                     pass           5c95811
carrier_aposteriori              pass           5c95811
carrier_aposteriori_reset        pass           5c95811
carrier_reset                    pass           5c95811
carrier_lanes80                  pass           53c0782
carrier_lanes4_phases            pass           53c0782
carrier_lanes4_reset             pass           53c0782
carrier_lanes2_phases            pass           53c0782
carrier_lanes2_reset             pass           53c0782
carrier_restart_flag             pass           5c95811
carrier_aposteriori_reset_short  pass           5c95811
carrier_slips                    pass           5c95811
carrier_snr_shift8               pass           5c95811
carrier_snr_shift0               pass           5c95811
carrier_snr_shift15              pass           5c95811
carrier_step_small               pass           5c95811
carrier_step_burst               pass           5c95811
carrier_step_quiet               pass           5c95811
carrier_step_small_80            pass           53c0782
carrier_capture                  pass           5c95811
carrier_capture_80               pass           53c0782
carrier_lock_low                 pass           5c95811
carrier_lock_low_80              pass           53c0782
carrier_step_large               pass           5c95811
carrier_step_large_80            pass           53c0782
carrier_step_sweep               pass           5c95811
carrier_step_sweep_80            pass           53c0782
carrier_slip_probe               pass           5c95811
carrier_step_cost                pass           5c95811
carrier_step_cost_80             known failure  53c0782
unwrap_prefix_4                  pass           53c0782
unwrap_prefix_16                 pass           5c95811
unwrap_prefix_80                 pass           53c0782
eq_lanes4                        pass           53c0782
ingress_frozen_clean             pass           5c95811
ingress_skew_limit               pass           5c95811
ingress_limits                   pass           5c95811
egress_lanes_2                   pass           53c0782
ram_behavioural                  pass           5c95811
ram_macros                       pass           5c95811
sincos_default                   pass           5c95811
sincos_wide                      pass           5c95811
chain_basic                      pass           5c95811
chain_if_pos                     pass           5c95811
chain_basic_80                   pass           53c0782
chain_depth_72                   pass           5c95811
chain_step_iso                   pass           5c95811
chain_slip_pilot_iso             pass           5c95811
chain_slip_end_iso               pass           5c95811
chain_lock_loss_iso              pass           5c95811
chain_reset_iso                  pass           5c95811
chain_if_neg_iso                 pass           5c95811
chain_phase_0                    pass           5c95811
chain_phase_pos                  pass           5c95811
chain_phase_neg                  pass           5c95811
chain_phase_quarter              pass           5c95811
chain_fast                       pass           5c95811
chain_aposteriori                pass           5c95811
chain_slip_beat_iso              pass           5c95811
chain_slip_back_iso              known failure  53c0782
chain_slip_weak                  pass           5c95811
chain_slip_late                  pass           5c95811
chain_slip_back_weak             pass           5c95811
chain_pilot_errors_iso           pass           5c95811
chain_swap_iso                   pass           5c95811
chain_skew_pos_iso               pass           5c95811
chain_skew_neg_iso               pass           5c95811
chain_los_iso                    pass           5c95811
chain_reset_stall_iso            pass           5c95811
chain_phase_quarter_80           pass           53c0782
chain_slip_pilot_80_iso          pass           53c0782
chain_slip_beat_80_iso           pass           53c0782
chain_reset_80_iso               pass           53c0782
chain_model_truth                pass           5c95811
chain_freq_step_pos              pass           5c95811
chain_freq_step_neg              pass           5c95811
chain_shift_pos1                 pass           5c95811
chain_shift_neg1                 pass           5c95811
chain_shift_pos2                 pass           5c95811
chain_shift_neg2                 pass           5c95811
chain_header_miss                pass           5c95811
chain_slip_two_80                pass           53c0782
chain_step_sweep                 pass           5c95811
chain_step_sweep_80              pass           53c0782
chain_slip_pilots                pass           5c95811
chain_slip_near_pilots           pass           5c95811
chain_shift_pos3                 pass           5c95811
chain_shift_neg3                 pass           5c95811
chain_shift_pos4                 pass           5c95811
chain_shift_neg4                 pass           5c95811
chain_shift_pos5                 pass           5c95811
chain_shift_neg5                 pass           5c95811
chain_shift_pos6                 pass           5c95811
chain_shift_neg6                 pass           5c95811
chain_move_pos1                  pass           5c95811
chain_move_neg1                  pass           5c95811
chain_move_pos4                  pass           5c95811
chain_move_neg4                  pass           5c95811
chain_move_pos7                  pass           5c95811
chain_move_neg8                  pass           5c95811
chain_move_twice_pos7            pass           5c95811
chain_move_twice_skew            pass           5c95811
chain_realign                    pass           5c95811
chain_realign_announce           pass           5c95811
chain_realign_80                 pass           53c0782
chain_realign_announce_80        pass           53c0782
top_acq_scan_pos                 pass           53c0782
top_acq_scan_pos_tx              pass           53c0782
top_acq_los                      pass           53c0782
top_acq_diverge                  pass           53c0782
top_acq_frame_loss               pass           53c0782
top_acq_cma_watchdog             pass           53c0782
top_acq_alias                    pass           53c0782
top_mon_capture                  pass           53c0782
top_acq_scan_neg                 pass           53c0782
top_acq_scan_neg_tx              pass           53c0782
top_acq_scan_sweep_m20000        pass           53c0782
top_acq_scan_sweep_m12000        pass           53c0782
top_acq_scan_sweep_0             pass           53c0782
top_acq_scan_sweep_p7000         pass           53c0782
top_acq_scan_sweep_p20000        pass           53c0782
top_acq_timing_watchdog          pass           53c0782
top_acq_freq_watchdog            pass           53c0782
top_acq_dd_watchdog              pass           53c0782
top_acq_cma_escalation           pass           53c0782
top_acq_frame_escalation         pass           53c0782
top_acq_scan_hold                pass           53c0782
top_acq_los_skip                 pass           53c0782
top_acq_commit                   pass           53c0782
top_mon_figures                  pass           53c0782
top_mon_figures_1                known failure  53c0782
top_mon_figures_2                pass           53c0782
tr_det_exact                     pass           5c95811
tr_det_average                   pass           5c95811
csr_regs_16                      pass           5c95811
csr_regs_4                       pass           53c0782
tr_channel_pos                   pass           5c95811
tr_channel_neg                   pass           5c95811
tr_channel_if_pos                pass           5c95811
tr_channel_if_neg                pass           5c95811
tr_lanes80_rolloff_pos           pass           53c0782
tr_lanes80_rolloff_neg           pass           53c0782
tr_lanes80_rc_pos                pass           53c0782
tr_lanes80_rc_neg                pass           53c0782
top_random_far_4                 known failure  53c0782
top_random_far_5                 pass           53c0782
top_random_far_6                 pass           53c0782
top_random_far_7                 pass           53c0782
top_random_far_80                pass           53c0782
top_random_4                     pass           53c0782
top_random_far_9                 pass           53c0782
top_random_80_10                 pass           53c0782
top_random_far_80_11             pass           53c0782
top_foe_restart                  pass           53c0782
top_foe_alias                    pass           53c0782
top_lo_step_pos                  pass           53c0782
top_lo_step_neg                  pass           53c0782
top_tx_step_cd                   pass           53c0782
top_lo_step_p100_cdp             pass           53c0782
top_lo_step_m100_cdp             pass           53c0782
top_lo_step_p300_cdp             pass           53c0782
top_lo_step_m300_cdp             pass           53c0782
top_lo_step_p500_cdp             pass           53c0782
top_lo_step_m500_cdp             pass           53c0782
top_lo_step_p1000_cdp            pass           53c0782
top_lo_step_m1000_cdp            pass           53c0782
top_lo_step_p2000_cdp            known failure  53c0782
top_lo_step_m2000_cdp            known failure  53c0782
top_lo_step_p3500_cdp            known failure  53c0782
top_lo_step_m3500_cdp            known failure  53c0782
top_lo_step_p100_cdm             pass           53c0782
top_lo_step_m100_cdm             pass           53c0782
top_lo_step_p300_cdm             pass           53c0782
top_lo_step_m300_cdm             pass           53c0782
top_lo_step_p500_cdm             pass           53c0782
top_lo_step_m500_cdm             pass           53c0782
top_lo_step_p1000_cdm            pass           53c0782
top_lo_step_m1000_cdm            pass           53c0782
top_lo_step_p2000_cdm            known failure  53c0782
top_lo_step_m2000_cdm            known failure  53c0782
top_lo_step_p3500_cdm            known failure  53c0782
top_lo_step_m3500_cdm            known failure  53c0782
top_lo_step_80_p1000             pass           53c0782
top_lo_step_80_m1000             pass           53c0782
top_tx_step_far_cd               pass           53c0782
top_mon_dgd_half                 pass           5c95811
top_mon_dgd_quarter              pass           5c95811
top_mon_dgd_one                  pass           5c95811
top_mon_dgd_half_nocdc           pass           5c95811
top_mon_dgd_quarter_nocdc        pass           5c95811
top_mon_dgd_one_nocdc            pass           5c95811
top_mon_dgd_half_80              pass           53c0782
top_lo_step_80_p300_cdp          pass           53c0782
top_lo_step_80_m300_cdp          pass           53c0782
top_lo_step_80_p300_cdm          pass           53c0782
top_lo_step_80_m300_cdm          pass           53c0782
top_lo_step_p300_nocdc           pass           5c95811
top_lo_step_m300_nocdc           pass           5c95811
top_lo_step_clean_p300_cdp       pass           5c95811
top_lo_step_clean_m300_cdp       pass           5c95811
top_lo_step_clean_p300_cdm       pass           5c95811
top_lo_step_clean_m300_cdm       pass           5c95811
frame_realign                    pass           5c95811
frame_realign_80                 pass           53c0782
top_eq_block_shift_0             pass           5c95811
top_eq_block_shift_0_nocdc       pass           5c95811
top_eq_block_shift_1             pass           5c95811
top_eq_block_shift_2             pass           53c0782
top_eq_block_shift_4             pass           53c0782
top_eq_block_shift_7             pass           53c0782
top_eq_block_shift_15            pass           53c0782
top_eq_block_shift_0_80          pass           53c0782
top_tr_window_track              pass           5c95811
top_tr_window_track_nocdc        pass           5c95811
top_tr_window_track_80           pass           53c0782
top_tr_window_scan               pass           5c95811
top_tr_window_scan_80            pass           53c0782
top_mon_window_track             pass           5c95811
top_mon_window_track_nocdc       pass           5c95811
top_mon_window_track_80          pass           53c0782
top_foe_snr_low                  pass           5c95811
top_foe_snr_low_nocdc            pass           5c95811
top_foe_snr_low_80               pass           53c0782
===============================  =============  ========

.. results table end

CI
--

CI runs ``bash .ci/run``, which installs what the checks need and then runs
``make lint``, ``make elab``, ``make formal``, ``make test`` and ``make mutants``.
Now that every unit runs at the top level we aim at 30 minutes on eight cores from a
cold compiler cache. Once ``make coverage`` passes, CI builds the tests with coverage
instead, so that one build of each testbench serves both the tests and the coverage
figures, and the mutant rows are built the same way (``make mutants COVERAGE=1``),
so that their objects still come from the compiler cache. The length of ``make test`` is set by the 80-lane
top-level testbench. Verilator converts it on one thread for about seven minutes,
even when every object then comes from the compiler cache, and ``top_lanes80`` runs
after it. In a clean run with a warm cache every other test of ``make test`` had
finished after 289 seconds, and one core then worked alone for another 222. So
``.ci/run`` places the other steps beside it:

- ``make lint`` and ``make elab`` start with ``make test`` at a lower priority,
  the units at their shipped size first because they are read one after another,
  three recipes at a time, so that together they stay within about 5 GB besides
  the one unit that elab reads at its shipped size (up to 9 GB).
- ``make formal`` starts with them at the same priority, three proofs at a time.
- ``make mutants`` starts once every unit testbench of ``make test`` is built,
  because its rows take those objects from the compiler cache, and runs beside the
  rest of ``make test``.
- The mutant outcomes count only when ``make test`` passes, because a test that
  fails on the unmutated tree kills every row. After a failed ``make test`` the
  mutants do not run.

``.ci/run`` fails when any step fails. Each step leaves its log, exit status and
time (wall, user and system seconds) in ``build/ci_<step>.*``, and the script prints
them at the end. A ``JOBS`` set by the caller replaces the default of one job per
core and at most one per 3 GB.

We estimate the length of a run from the CPU time of every build, test, lint and
elab recipe and mutant row, with the cores shared evenly among whatever runs and
the runner's own order. For a cold compiler cache we take 6.1 CPU seconds per MB
of generated C++, the rate of a cold build of the chain testbench, which puts
``make test`` at about 8,600 CPU seconds against 2,080 with a warm cache.

.. list-table::
   :header-rows: 1

   * - step
     - CPU seconds, warm cache
     - measured by
   * - ``make lint``
     - 194
     - each recipe alone, on this tree
   * - ``make elab``
     - 248
     - each recipe alone, on this tree
   * - ``make test``
     - 2,080 (1,167 in 31 builds, 913 in 79 tests)
     - ``bash .ci/run`` on a clean clone, steps in sequence, on this tree's RTL
   * - ``make mutants``
     - 565 in the builds and tests of 26 rows
     - the same run

.. list-table::
   :header-rows: 1

   * - machine and cache
     - steps in sequence
     - steps overlapped, as ``.ci/run`` runs them
   * - eight cores, warm cache
     - 1,064 s measured (lint 193, elab 198, test 514, mutants 159)
     - about 520 s, estimated
   * - eight cores, cold cache
     - about 1,970 s, estimated
     - about 1,440 s, estimated
   * - two cores, warm cache
     - about 1,690 s, estimated
     - about 1,640 s, estimated
   * - two cores, cold cache
     - about 4,950 s, estimated
     - about 4,880 s, estimated

With a cold cache the CPU time alone is over 15 minutes on eight cores, whatever the
order, so CI meets its 15 minutes only when it keeps ``$TMPDIR/pdsp-ccache`` from
one run to the next. The overlapped ``.ci/run`` has not been timed on an idle
eight-core machine. Its exit status on a failing lint, elab, test or mutant step and
the early start of the mutants were checked with stand-in recipes, and with
``JOBS=1`` it passed every step on a clone whose test list held four tests and
whose mutants were the acq rows. With three recipes at a time, ``make lint`` and
``make elab`` together took 436 CPU seconds.

Before ``make formal`` joined it, a clean clone with an empty HOME and a cold
compiler cache ran ``.ci/run`` in 36 minutes on eight cores: ``make test`` took
2,110 s (10,912 CPU seconds), ``make lint`` and ``make elab`` 1,547 s beside it, and
``make mutants`` 599 s. That is over the aim of 30 minutes. The steps added since
have not been timed in a whole run. Their own CPU time, measured on a machine
shared with other work, is small against ``make test``:

.. list-table::
   :header-rows: 1

   * - step
     - CPU seconds
     - measured by
   * - ``make formal``
     - 110 (207 s of wall time, two proofs at a time)
     - ``make -j2 formal``, every proof passed
   * - each unit of ``make elab`` at its shipped size
     - see the README
     - ``make elab-unit-<unit>``
   * - mutant rows 32 to 35
     - not recorded
     - ``make mutants``

One build with coverage costs about what one build without it costs, so serving
both from it saves the second build. Verilator generated 231.7 MB of C++ for the
csr, chain, cdc and frame testbenches with coverage against 226.2 MB without
(40.2 against 45.6, 56.0 against 65.7, 95.0 against 78.9 and 40.5 against 36.0), in
about the same conversion time. The unit simulations take 1.4 to 3 times their CPU
time with coverage (``carrier_step_sweep`` 14 s against 7, ``cdc_transform_16`` 10
against 7, the 16-lane egress tests 6 against 2), which is small beside the builds.
The top-level tests have not been run with coverage, so their cost, and the memory
of the 80-lane top-level build with coverage (its first build was killed when the
machine ran out of memory), are not known, and a whole ``.ci/run`` with coverage has
not been timed. The units that ``make elab`` now reads at their shipped size add
about 540 CPU seconds to it, 197 of them in pdsp_frame and 159 in pdsp_cpe.

In the coverage run of the unit tests the costliest builds were the four csr
testbenches (468 to 569 CPU seconds each, 40 to 46 MB of C++ at 16 and 80 lanes
alike), the cdc and chain testbenches (556 and twice about 430) and frame (213).
No test has been shortened yet.

The coverage runs of "Results and run notes" give the figures for CI with ``make
coverage`` in place of ``make test``. Verilator generated 1,819 MB of C++ for the
testbenches of the CI set with coverage, 776 MB of it for the 80-lane top-level
testbench, whose conversion alone took 650 CPU seconds and whose build peaked at
6.8 GB (``/usr/bin/time``), against 2.8 GB without it. At the cold rate above
the builds take about 11,100 CPU seconds, and the tests took 1,503 (760 for the unit
and chain tests, 698 for the 30 top-level tests at 16 lanes, 45 for ``top_lanes80``),
measured on the shared machine. With lint, elab, formal and the mutants that is about
14,300 CPU seconds, so a cold ``.ci/run`` with coverage needs about 30 minutes of all
eight cores, whatever the order. Its longest chain is the 80-lane build, about
1,670 s (the conversion on one thread, then 4,080 CPU seconds over four compilers),
and ``top_lanes80`` after it. We estimate 30 to 35 minutes on an idle eight-core
machine from a cold cache, over the aim, and about 15 minutes from a warm one. No
whole ``.ci/run`` with coverage has been run. Building ``top_lanes80`` with
covergroups alone (``--coverage-user``) would shorten that chain. It has not been
tried, and whether the 16-lane tests reach every point that it reaches is not known.
The job count of ``.ci/run`` allows 3 GB per job, which the 80-lane build with
coverage exceeds by about 4 GB.

Targets
-------

The targets run outside CI. Each prints one line with the figure and the limit and
exits non-zero when the limit is missed or the measurement could not be made.
Targets 1 and 3 run at 16 lanes and target 2 at 80 lanes by default, all at the
operating point of the requirements (linewidth-to-symbol
rate ratio 0.001, CD 20,000 ps/nm, IF within ±3.5 GHz). ``--lanes`` sets the lane
count, and each simulation of targets 1 and 3 runs 12 superframes plus those that
acquisition adds at wide lane counts (16 at 80 lanes). A target run scores every
superframe that ends before the samples do, and the 2% erasure bound of the CI
tests does not fail it.

Targets 1 and 3 are measured on six channels, CD +20,000 and −20,000 ps/nm at IF
−3.5, 0 and +3.5 GHz, each on seed 7. Every channel is swept over Es/N0 of 11, 12
and 13 dB, and a curve with no point on one side of BER 1e-3 gets one more point
1 dB beyond its end, up to two times. The SNR at BER 1e-3 is interpolated in log BER
between the nearest points on either side, and a point with fewer than 100 bit
errors is not used. The penalty of a target is the largest difference over the six
channels.

Both sides count erased symbols the same way: every erased payload symbol is taken
as one of its two bits wrong, so the BER of a point is (bit errors + erased symbols)
/ (compared bits + 2·erased symbols), and erasing cannot make a curve look better.
The erased fraction is printed beside every point. For target 1 the float model
runs on the channel of each RTL run, generated again from the command that the
testbench printed. Both sides are then scored over the same superframes, from the
later of their first delivered superframes to the earlier of their last ones,
because each side locks in its own time and stops where its samples run out. A
superframe inside that span that one side did not deliver counts on that side as
delivered with every symbol erased, so a lost superframe always weighs against the
side that lost it, and a side that delivers nothing is taken as wholly erased over
the superframes of the other. Target 3
compares the RTL at 100 krad/s and 50 ps DGD with target 1's RTL points on the
same channels, each over the superframes that it delivers, and takes those points
as they are when they have run in the same build folder.

Targets 1 and 2 put the whole ratio of 0.001 (30.5 MHz) on the transmit laser, and
the local oscillator's linewidth is zero. Target 3 runs at the operating point of
target 1. The requirements fix the ratio but not its split, and the split decides
whether target 1 has a reference point at all. The oscillator's phase noise enters
before the CD compensation, which turns it into equalization-enhanced phase noise
that no carrier recovery after it can follow. With half of the linewidth in the
oscillator its variance at 20,000 ps/nm is about 0.12 rad², and the float model
of the same algorithms had its own floor above BER 1e-3 on the earlier float model
(2.7e-2 at 12 dB and 1.4e-2 at 16 dB).

The equal split is still measured, as information and not as a target. After its
figure, ``targets.py 1`` runs the float model and the RTL with half of the linewidth
in the oscillator on the two channels at IF 0, each at the SNR where the float
model reaches BER 1e-3 with none, and prints both BERs side by side. ``--lo-share`` and ``--split-share`` change the two
shares.

``--channels`` (``CD:IF_MHZ`` pairs) runs part of the six channels, and a run on
fewer than six gives no target figure. ``--seeds`` runs every point of targets 1
and 3 on several seeds and sums its counts over them. The seed sets the noise, the
payload, where the samples start and how the offset splits between the two lasers.
At the targets' operating point most of the counted errors are erasures, which come
a few intervals at a time, so a point on one seed rests on some tens of erasure
events. ``--rtl-only`` runs the RTL points of
target 1 without the float model, and a later run with ``--reuse`` adds the float
model on the same channels.

.. list-table::
   :header-rows: 1

   * - target
     - limit
     - command
   * - fixed-point penalty against the float model at BER 1e-3
     - at most 0.3 dB
     - ``python3 dv/chan/targets.py 1``
   * - slips and transmit laser steps corrected by the second following pilot,
       312 events in six simulations at 80 lanes and at 16 lanes (see below)
     - at least 99%, the rest flagged, no miss, misses printed
     - ``make target2``, ``make target2 TARGET_ARGS="--lanes 16"``
   * - added penalty at 100 krad/s with 50 ps DGD
     - at most 0.5 dB
     - ``python3 dv/chan/targets.py 3``

Target 2 runs at the SNR where the generator's float model alone reaches BER 1e-3
(8 superframes, seed 7, with the IF drawn from the seed), or at ``--snr``. At 80
lanes the carrier measurement adds four superframes to acquisition, so the float
model runs 12 there. It then
runs six simulations (``--shards``), ``--jobs`` at a time (two by default), seeds 7
to 12, each with its IF drawn from its own seed within ±3.5 GHz, at 80 lanes or at
the lane count of ``--lanes``. Each simulation places 42 slips, ten transmit laser
steps and one oscillator step (``--slips``, ``--steps``, ``--lo-steps``) one after
another from superframe 7 on (11 at 80 lanes, for the same reason), so the figure
counts 252 slips and 60 steps:

- Slips cycle through three places (the pilot symbol, the first symbol of a stream
  beat, a random symbol inside an interval), three polarizations (both, X alone, Y
  alone) and four turns (+1, −1, +2, −2 quadrants), so every combination comes
  once in 36 slips. A slip of one polarization turns that transmitted field alone.
- The transmit laser steps and then the oscillator steps are 100 to 300 MHz in
  either direction, turned round where the offset would leave ±3.5 GHz.
- The next event starts 2,048 to 3,071 symbols after a slip,
  3,500·LANES + 16,384 to 3,500·LANES + 17,407 symbols after a transmit step, and
  four superframes (262,144 to 270,335 symbols) after an oscillator step. No event
  starts in a header or the interval after it. A step's span lasts until foe's
  estimate holds within 30 MHz. At the reset gains (m_fast 1, m 8) the fast updates
  bring it to half the fast threshold within a few updates, and about 176 updates
  at normal gain then bring it to 30 MHz, so a span is tens of thousands of
  symbols long (3,406 to 73,127 after the transmit steps of the 16-lane run below).

Every event is scored by the rule of "Wrong runs and event outcomes". The figure is
the corrected share of every delivered slip and frequency step, oscillator steps
included, as the requirements count them, and it needs at least 99% with no miss.
The share of the slips and transmit laser steps alone and the oscillator class are
printed beside it, and a run that delivers no slip, no transmit step or no
oscillator step fails.
``make target2`` prints each simulation's figures, every miss with its position and
cause, the outcome per class of event, the receiver slips outside every span
(missed and erased stretches, as the scoreboard counts them), the garbled intervals
and the total. Events whose superframe was not delivered are printed apart.

The environment variable ``PDSP_LAUNCH`` puts a command in front of every build,
generator run and simulation of the targets, for a machine that queues its large
jobs. The wall-clock limit of ``--timeout`` (none by default, since the testbench's
cycle watchdog ends a run that hangs) sits behind that command, so the time that a
run waits in the queue never counts.

Status
------

``make target2 TARGET_ARGS="--lanes 16 --jobs 2"`` ran on commit 9029495 under the
rule above, with the figure not met. The script found its operating point at
10.70 dB, where the float model of seed 7 (IF −848 MHz) crosses BER 1e-3 between
10 dB (2.90e-3) and 11 dB (6.35e-4). All six simulations finished, with 20 to 22
superframes each, a BER of 9.5e-4 to 9.7e-4 and 3.6% to 4.4% of the payload erased.

.. list-table::
   :header-rows: 1

   * - class
     - corrected
     - flagged
     - missed
   * - slip on a pilot
     - 79
     - 4
     - 1
   * - slip on a beat boundary
     - 74
     - 9
     - 1
   * - slip inside an interval
     - 79
     - 5
     - 0
   * - transmit laser step, 100 to 300 MHz
     - 3
     - 57
     - 0
   * - figure (slips and transmit steps)
     - 235 of 312 (75.3%)
     - 75
     - 2
   * - oscillator step, 100 to 300 MHz, outside the figure
     - 0
     - 5
     - 1

- The slip of −1 on X on a pilot (seed 11, superframe 7 symbol 32,319) left X
  rotated by +1 for the 34 symbols ahead of the pilot, which is frame's correction
  placed too early.
- The slip of +1 on both polarizations on a beat boundary (seed 11, superframe 8
  symbol 32,343) left Y rotated by +1 for 21 symbols from the slip itself, so the
  correction on Y came 21 symbols late.
- The oscillator step of −102 MHz (seed 11) is charged with a run of 16 symbols on X
  rotated by 3 in superframe 23, about 395,000 symbols after the step. After every
  oscillator step foe's estimate stayed within 30 MHz of the channel only after
  265,430 to 404,509 symbols, so the spans of these steps reach nearly to the end
  of the samples and take in the receiver's own slips and erasures. The five
  flagged oscillator steps count 17,388 to 268,632 payload symbols erased past
  their second pilots over those spans, against an erased fraction of about 4%
  before the first event. In seed 7 the superframe of the step erased 17,140
  symbols and the two after it 7,377 and 5,678, against 1,764 to 5,481 in the
  others.
- Three transmit steps (145, −122 and −105 MHz) are corrected. The 57 flagged ones
  have 63 to 8,694 payload symbols erased past their second pilots. Their spans run
  3,406 to 73,127 symbols past the step, at an erased fraction of about 4%, so the
  receiver's own erasures in the span flag a step as well as the step flag does.
  Which erasure flagged each step was not traced.
- Outside every span the scoreboard found one missed receiver slip (seed 12, Y
  rotated by 1 for 17 symbols in superframe 7) and 1,858 erased stretches. No
  interval was garbled.

``make target2 TARGET_ARGS="--jobs 2 --snr 10.78"`` ran at 80 lanes on commit
ed56b26 (the tree above with the carrier changes of commit 10b1d05 merged and the
target 2 events moved after the longer acquisition), with the figure not met. The
operating point of 10.78 dB is the float model's crossing at 80 lanes (seed 7, IF
−848 MHz, 3.81e-3 at 10 dB and 6.91e-4 at 11 dB), taken by the script's own
function in a run before the simulations and passed with ``--snr``. All six
simulations finished, with 54 or 55 superframes each, a BER of 8.8e-4 to 1.1e-3 and
4.9% to 8.3% of the payload erased.

.. list-table::
   :header-rows: 1

   * - class
     - corrected
     - flagged
     - missed
     - not delivered
   * - slip on a pilot
     - 54
     - 23
     - 1
     - 6
   * - slip on a beat boundary
     - 55
     - 23
     - 0
     - 6
   * - slip inside an interval
     - 60
     - 18
     - 0
     - 6
   * - transmit laser step, 100 to 300 MHz
     - 0
     - 53
     - 6
     - 1
   * - figure (slips and transmit steps)
     - 169 of 293 delivered (57.7%)
     - 117
     - 7
     - 19
   * - oscillator step, 100 to 300 MHz, outside the figure
     - 0
     - 6
     - 0
     - 0

- Six transmit steps (199, −261, −286, 128, −295 and 210 MHz, seeds 8, 9, 11, 11,
  11 and 12) are missed on rotated runs of 8 to 26 symbols, 788 to 147,944 symbols
  after the step and inside its span, before foe's estimate held within 30 MHz.
  These are the lag's slips of the design review's row on m_fast, and
  foe's flag with its reset follow_level of 0 did not cover them.
- The slip of +1 on X on a pilot (seed 11, superframe 11 symbol 10,239) left X
  rotated by 3 for the 32 symbols ahead of the pilot, the early correction again.
- The 19 events not delivered are those of seed 8 in superframes 11 and 12, where
  frame locked only at clock 10,586. At 80 lanes foe took 400 to 9,844 clocks from
  its stage to lock (about 12 superframes in seed 9), and frame delivered
  superframes at up to 10% erased meanwhile.
- The spans of the steps ended 15,309 to 447,420 symbols after them. The flagged
  transmit steps count 378 to 195,804 payload symbols erased past their second
  pilots over their spans, at an erased fraction of 5% to 8%.
- Outside every span the scoreboard found 4 missed receiver slips (rotated runs of
  10 to 61 symbols in superframes 10 and 11, all before the sequencer reached
  tracking) and 3,423 erased stretches. No interval was garbled.

The same command with ``--reg PDSP_FOE_FOLLOW:C0`` (follow_level 192, so that foe
leaves a followed step of up to 357 MHz unflagged) ran on the same build, at the
same operating point and seeds, to decide foe's flag on the lag of a followed step:

.. list-table::
   :header-rows: 1

   * - class
     - flag kept (follow_level 0)
     - flag dropped (follow_level 192)
   * - slips, corrected, flagged, missed, not delivered
     - 169, 64, 1, 18
     - 214, 37, 1, 0
   * - transmit steps, corrected, flagged, missed, not delivered
     - 0, 53, 6, 1
     - 0, 53, 5, 2
   * - figure
     - 57.7% of 293
     - 69.0% of 310
   * - oscillator steps, flagged
     - 6 of 6
     - 6 of 6
   * - erased symbols of the six simulations
     - 5.98%
     - 4.98%
   * - missed receiver slips, erased stretches outside every span
     - 4, 3,423
     - 1, 2,841

- With the flag dropped five transmit steps are missed (−186, −286, 113, 128 and
  −295 MHz, seeds 8 and 11) on rotated runs of 14 to 36 symbols, 788 to 188,603
  symbols after the step. Two of them leave the same runs as with the flag and a
  third is missed in both runs, so the flag, which falls a few updates after the step, does not cover the
  lag's slips, which come while the estimate settles from half of fast_thresh to
  30 MHz at normal gain.
- Every transmit step stays flagged either way, because its span lasts until the
  estimate holds within 30 MHz and collects the receiver's own erasures
  (630 to 140,679 payload symbols past their second pilots with the flag dropped).
- The pilot slip of seed 11 is corrected 32 symbols early in both runs.
- The sequencer's foe stage took 400 to 9,844 clocks with the flag and 400 to
  8,699 clocks without it, so the slips of the first superframes met different
  acquisition states in the two runs, and the difference in the slips' figures
  comes mostly from there.

By the plan's rule the flag on the lag is dropped when the lag's missed slips cost
less than the flag's erasure. Here the flag erased 1% more of the payload and
missed as many steps, so the measurement favours dropping it, on one run of six
seeds each way.

The run below was scored by the earlier rule, with transmit and oscillator steps of
300 to 1,000 MHz in the figure, a miss looked for up to the next event, and a
rotated or garbled interval only.

``make target2 TARGET_ARGS="--jobs 2"`` ran on this tree, two simulations at a time,
in 98 minutes after the build, much of it spent waiting in the machine's job queue.
The script found its operating point at 10.73 dB, where the generator's float model
crosses BER 1e-3 between 10 dB (3.62e-3) and 11 dB (6.28e-4) for seed 7 at IF
−848 MHz. That BER leaves the float model's erased symbols out. Counted as one wrong
bit each, as targets 1 and 3 count them, the crossing would lie at 12.11 dB (the
float model erased 32% of the symbols at 9 dB, 13% at 10 dB and 1.3% at 11 dB).

Five of the six simulations ran, seeds 8 to 12. The simulation of seed 7 waited in
the job queue that ``PDSP_LAUNCH`` put in front of it until the script's time-out of
3,600 s ended it, because the time-out also counts the time in the queue, so its 52
events have no outcome and the script reports a failed simulation. The table below
is the script's. Seed 7 then ran on its own with the script's plusargs and the same
build, outside the script: 42 of its 50 delivered events corrected, 7 flagged (the
five transmit steps and two oscillator steps), one missed (an oscillator step of
+748 MHz, on a garbled interval 2,568 symbols after it with the data sent 4
positions earlier) and two oscillator steps not delivered. With it, the six
simulations give 235 of 303 delivered events corrected (77.6%), 58 flagged, 10
missed and 9 not delivered, and 107 receiver slips, 14 of them unflagged.

.. list-table::
   :header-rows: 1

   * - events
     - corrected
     - flagged
     - missed
     - not delivered
   * - 70 slips on a pilot
     - 62
     - 8
     - 0
     - 0
   * - 70 slips on a beat boundary
     - 67
     - 3
     - 0
     - 0
   * - 70 slips inside an interval
     - 64
     - 4
     - 2
     - 0
   * - 25 transmit laser steps
     - 0
     - 25
     - 0
     - 0
   * - 25 oscillator steps
     - 0
     - 11
     - 7
     - 7
   * - all 260
     - 193 (76.3% of 253 delivered)
     - 51
     - 9
     - 7

Target 2 is not met, and it cannot be met while laser steps are flagged. foe flags
every step of 300 MHz and more that it follows, and frame erases from 52 beats ahead
of the flag to the pilots that confirm the rotation after it, so the interval after
the second pilot was erased on both polarizations (126 of 126 symbols) for every
delivered transmit step and every oscillator step that was not missed. Steps are a
fifth of the events, so even with every slip corrected this run could not pass 83%
of the delivered events. The slips alone reach 91.9% (193 of 210). Each of the 15
flagged slips has the interval after its second pilot erased whole on one
polarization (63 of 126 symbols). Before the first event the simulations already
erase 1.5% to 2.4% of the payload at this SNR, so some of these flags need not come
from the slip. Which decision erased each interval was not traced.

The misses, as the script printed them:

- Seven oscillator steps of +495, +640, +641, +675, −682, −799 and −827 MHz (seeds 9,
  8, 10, 11, 12, 11 and 12). Each is missed on a garbled interval 2,856 to 13,625
  symbols after the step, with 42 to 49 of its 63 unerased symbols wrong, whose data
  best match the symbols sent 3 positions away (4 for −799 and −827 MHz). The steps
  move the symbols beyond the two positions that frame's position search follows,
  and an interval whose two references agree with the accepted rotation by chance
  then leaves with the moved data (the frame section's "Delivery").
- Two slips inside an interval (+1 on Y, seed 9, and −1 on Y, seed 11), each charged
  with an unflagged run that belongs to the next event, a slip on a pilot of both
  polarizations: tx Y turned by +1 for the 26 symbols ahead of a slip of −1, and tx X
  turned by 2 for the 31 symbols ahead of a slip of +2. Every symbol of both runs is
  wrong by minus the pilot slip's turn, so the correction of that slip started 26 and
  31 symbols ahead of the pilot. This matches the first pattern of the frame
  section's "Limits" (a slip localized at the only weak symbol of its interval), but
  frame's status was not traced. The scoreboard counts such a run as a receiver
  slip, because it starts ahead of the slip's first symbol, and charges it to the
  event before.

The scoreboard found 95 receiver slips, 85 flagged and 53 charged to events. Of the
10 unflagged, three are the corrections of a pilot slip that start early (the two
above and one of 42 symbols, seed 10, ahead of the first event), six are runs in
data moved by an oscillator step and one is a run of 10 symbols (seed 8) with no
event near it. It also found 281 garbled intervals, 168 of them charged to events.
The other 113 are every unerased interval of two superframes delivered after an
unfollowed move: superframe 16 of seed 8 (79 intervals, data sent 3 positions
earlier, two superframes after the step of 640 MHz) and superframe 11 of seed 11
(34 intervals, data sent 4 positions later, after the step of −799 MHz). Each of the
two superframes has about 5,000 unerased symbols at a BER near one half and the
rest erased. Both lie beyond the 65,536 symbols that the scoreboard charges to a
step, so they count against no event.

The scoreboard takes the second pilot of an oscillator step from the step symbol
plus its spread, which is 192 to 256 symbols later than the rule in "Rotated runs
and event outcomes" gives from the first affected symbol. No run and no garbled
interval of this run lies between the two, so no miss of these 25 steps depends on
it.

On commit 5abcbf7 ``make regress`` ran every line of the list with ``JOBS=3`` on a
machine shared with other work. It took two hours, 4,577 CPU seconds in 51 builds
and 2,908 in 140 tests, and the results table holds its outcome: 128 tests pass, 11
fail as known and one fails.

- ``top_nocdc``, ``top_nomon``, ``top_acq_alias``, ``top_acq_scan_neg`` and
  ``tr_channel_pos`` pass for the first time, so their known marks are cleared.
- ``top_acq_cma_watchdog`` fails, although it passed on commit 13e5508. Its second
  superframe is delivered while the sequencer still holds the CMA stage, with 119
  bit errors in 199,870 bits and 28,837 symbols erased, so the BER of 1.7e-4 and the
  erased fraction of 7.5% exceed the bounds of the test.
- ``top_acq_scan_pos`` ends its scan at 19,500 ps/nm against 20,000.
- ``top_lo_step_pos`` and ``top_lo_step_neg`` deliver no superframe whole after
  the step.
- ``top_random_2`` runs out of samples before its tenth superframe is delivered.
- ``top_random_far_4`` misses a slip. ``top_random_far_5``, ``_6``, ``_7`` and
  ``top_random_far_80`` exceed their BER bounds, with BERs of 4.1e-3, 1.7e-3,
  9.6e-4 and 6.5e-4 and 58%, 22%, 17% and 22% of their symbols erased. The bound
  of ``top_random_far_7`` prints as 0 because the testbench truncates bounds below
  1e-9.
- ``tr_channel_neg`` does not reach timing lock within 12,000 clocks.
- ``chain_slip_back_iso`` stays known for the reason given with the chain tests.

The float model has since been changed to follow the unit sections (see "Float
receiver model"), so the float figures of the random tests below were taken with an
earlier model, and only those of targets 1 and 3 further down come from the present
one. On the tree with that model, the 16-lane
top-level testbench with the float reference of the random tests builds.
``top_random_1`` to ``_3`` and ``top_random_far_5`` to ``_7`` pass under that
reference and ``top_random_far_4`` fails on a missed slip. On commit 353804d with
this scoreboard the slip of ``top_random_far_4`` is handled, but a receiver slip of
15 symbols that turns and returns inside one interval, 2,186 symbols after it, falls
in its scope. It is one of 23 such runs in six superframes of a channel with 17 MHz
of oscillator linewidth at 15,584 ps/nm, where the RTL erases about 14% of the
payload and the float model about 27%. In ``top_random_far_7`` the float model
delivers superframes 2 to 6, before the LOS, at a BER of 0.25, as if one
polarization were turned throughout, and about 1e-3 after it, so over the
superframes that both deliver its BER is 0.20 and the bound of 0.41 tests nothing.
The test passes on commit 353804d with this scoreboard and stays known for that
reason. Of the new seeds, ``top_random_4`` passes and ``top_random_far_9`` fails
like ``top_random_far_4`` (27 MHz of oscillator linewidth at −14,773 ps/nm, 23 short
receiver slips, one of them 2,868 symbols after an injected slip, and 46% erased
against the float model's 47%), and the two 80-lane seeds and ``top_random_far_80``
were not run.

On the generator command of ``top_random_far_7`` (seed 7, 16,399 ps/nm, 45% of
the linewidth in the oscillator, 100 krad/s, LOS at symbol 483,030), the earlier
model delivered superframes 2 to 7, before the LOS, with BER 0.25 and was right
after it. The present model, which runs the sequencer's stages (timing, then CMA,
then foe, then DD) from the start and after LOS, gives 2,811 bit errors in
3,399,934 unerased bits (8.3e-4) over 15 superframes on both sides of the LOS.
In the full regression of this tree ``top_random_far_7`` passes against a float BER
of 8.7e-4 (RTL 8.3e-4, bound 1.7e-3), so it is no longer known. In the same run the
float model delivers ``top_random_1`` and ``top_random_3`` at a BER of 0.33 and
0.19, so their float bound tests nothing there.

The earlier float model scaled the equalizer input to unit power after the cdc
mask, which raised its LMS step by about 8% over the RTL's at 20,000 ps/nm and made
it the worse of the two. We compared both on the clean superframes (before the
first event) of the four ``make target2`` simulations of seeds 7 to 10 (10.67 dB,
CD +20,000 ps/nm, whole linewidth on the transmit laser), the RTL from the
scoreboard's lines per superframe and the float model on the same converter
samples, cut 25,500 clocks in, ahead of the first slip (``dv/chan/compare.py
<simulation folder> --clocks 25500``). Both are taken over the superframes that
both delivered, with erased symbols as one of their two bits wrong:

.. list-table::
   :header-rows: 1

   * - seed, IF
     - RTL
     - float model before
     - float model now
   * - 7, −848 MHz
     - 1.318e-2 (2.45% erased)
     - 1.410e-2 (2.62%)
     - 1.313e-2 (2.45%)
   * - 8, −1,643 MHz
     - 1.333e-2 (2.47%)
     - 1.416e-2 (2.62%)
     - 1.321e-2 (2.45%)
   * - 9, +292 MHz
     - 1.311e-2 (2.41%)
     - 1.433e-2 (2.66%)
     - 1.306e-2 (2.41%)
   * - 10, +1,180 MHz
     - 9.09e-3 (1.62%)
     - 9.24e-3 (1.63%)
     - 7.80e-3 (1.36%)

The "before" column is the model with tr's loop and the stages but the old
equalizer scaling. At this operating point the erasures of frame make up more than
90% of the counted BER.

``make target1 BUILD=<folder> TARGET_ARGS="--jobs 1 --snrs 12,13 --seeds 7,8,9"``
ran on commit 9029495, with 12 superframes per simulation, both sides over the same
superframes and every erased symbol counted as one wrong bit. Every point sums three
seeds, 21 superframes per side. It gave +0.37 dB (+20,000 ps/nm, IF −3.5 GHz),
because the float model still localized a slip next to another jump near its
reference, which the frame section's slip decisions forbid. Away from zero offset
φ̂ wraps every few symbols, so nearly every reference has a jump near it, and the
RTL erases those intervals whole where the model erased 8 symbols. The model now
follows that rule. The same command with ``--reuse --split-share 0 --jobs 2`` then
took the RTL points as they were and ran the float model again on the same
channels. Both curves of every channel bracket BER 1e-3 between 12 and 13 dB, and
every point holds at least 900 counted errors. The largest penalty is +0.12 dB
(+20,000 ps/nm, IF −3.5 GHz), within the 0.3 dB of the target:

.. list-table::
   :header-rows: 1

   * - channel
     - 12 dB, RTL and float
     - 13 dB, RTL and float
     - BER 1e-3, RTL and float
     - penalty
   * - +20,000 ps/nm, IF −3.5 GHz
     - 2.37e-3 (0.44%), 2.03e-3 (0.37%)
     - 4.55e-4 (0.08%), 3.52e-4 (0.06%)
     - 12.52 dB, 12.40 dB
     - +0.12 dB
   * - +20,000 ps/nm, IF 0
     - 1.61e-3 (0.29%), 1.72e-3 (0.31%)
     - 3.20e-4 (0.06%), 3.04e-4 (0.05%)
     - 12.29 dB, 12.31 dB
     - −0.02 dB
   * - +20,000 ps/nm, IF +3.5 GHz
     - 1.60e-3 (0.28%), 1.68e-3 (0.30%)
     - 3.14e-4 (0.06%), 2.67e-4 (0.05%)
     - 12.29 dB, 12.28 dB
     - +0.00 dB
   * - −20,000 ps/nm, IF −3.5 GHz
     - 1.68e-3 (0.30%), 1.72e-3 (0.31%)
     - 3.47e-4 (0.06%), 1.72e-4 (0.03%)
     - 12.33 dB, 12.23 dB
     - +0.09 dB
   * - −20,000 ps/nm, IF 0
     - 1.73e-3 (0.31%), 1.48e-3 (0.26%)
     - 2.36e-4 (0.04%), 2.39e-4 (0.04%)
     - 12.27 dB, 12.21 dB
     - +0.06 dB
   * - −20,000 ps/nm, IF +3.5 GHz
     - 1.78e-3 (0.32%), 1.80e-3 (0.33%)
     - 2.63e-4 (0.05%), 2.84e-4 (0.05%)
     - 12.30 dB, 12.32 dB
     - −0.02 dB

The erased fraction is in parentheses. Erasures make up about 85% of the counted
errors at 12 dB and come a few intervals at a time. The RTL of this tree crosses
BER 1e-3 0.10 to 0.33 dB later than on commit 4c9e659 on every channel, and the
rule moves the float model's crossing by 0.03 to 0.04 dB at IF 0 and 0.19 to
0.29 dB at IF ±3.5 GHz. Which of the frame changes costs the rest at IF 0 was not
traced. A single seed scatters by about ±0.2 dB and three seeds by about ±0.1 dB,
so the target figure shows that the penalty is within the 0.3 dB rather than how
large it is.

With half of the linewidth in the local oscillator (information), the first run on
commit 9029495, with the float model before the rule, gave 2.66e-1 (52.7% erased)
for the float model and 3.12e-1 (62.0%) for the RTL at 12.27 dB on +20,000 ps/nm,
and 2.44e-1 (48.3%) and 3.13e-1 (62.2%) at 12.18 dB on −20,000 ps/nm. The
figures below are older. The same command
run again on commit cd33ae2 took every point above as it was and ran seed 7 at the
float model's SNR of BER 1e-3 from the three-seed curves (12.27 dB on
+20,000 ps/nm and 12.17 dB on −20,000 ps/nm). The float model gave 2.58e-1 (51.1%
erased) and the RTL 2.60e-1 (51.5%) on +20,000 ps/nm, and the float model 2.39e-1
(47.4%) and the RTL 2.44e-1 (48.3%) on −20,000 ps/nm, with one superframe of the
span undelivered by the float model on each. Both sides of the same algorithms
share the floor of equalization-enhanced phase noise, and neither is usable at
that split.

``make target3 BUILD=<folder> TARGET_ARGS="--jobs 2 --snrs 12,13 --seeds 7,8,9 --reuse"``
ran on commit 9029495 (the RTL of target 1 above) after target 1, and took target
1's RTL points as its static curve, each side over the superframes that it
delivered itself. The largest added penalty at 100 krad/s and 50 ps DGD is
+0.21 dB (−20,000 ps/nm, IF +3.5 GHz), within the 0.5 dB of the target. A first
pass on seed 7 alone gave +0.41 dB (+20,000 ps/nm, IF −3.5 GHz), which shows the
scatter of one seed.

.. list-table::
   :header-rows: 1

   * - channel
     - 12 dB, 13 dB at 100 krad/s and 50 ps
     - BER 1e-3, static and moving
     - added
   * - +20,000 ps/nm, IF −3.5 GHz
     - 2.08e-3 (0.38%), 4.01e-4 (0.07%)
     - 12.54 dB, 12.45 dB
     - −0.09 dB
   * - +20,000 ps/nm, IF 0
     - 1.63e-3 (0.29%), 3.23e-4 (0.06%)
     - 12.36 dB, 12.30 dB
     - −0.06 dB
   * - +20,000 ps/nm, IF +3.5 GHz
     - 2.22e-3 (0.41%), 3.94e-4 (0.07%)
     - 12.29 dB, 12.46 dB
     - +0.17 dB
   * - −20,000 ps/nm, IF −3.5 GHz
     - 2.00e-3 (0.36%), 3.26e-4 (0.06%)
     - 12.33 dB, 12.38 dB
     - +0.05 dB
   * - −20,000 ps/nm, IF 0
     - 1.65e-3 (0.30%), 2.26e-4 (0.04%)
     - 12.27 dB, 12.25 dB
     - −0.02 dB
   * - −20,000 ps/nm, IF +3.5 GHz
     - 2.28e-3 (0.42%), 4.61e-4 (0.08%)
     - 12.30 dB, 12.52 dB
     - +0.21 dB

Every simulation of both targets passed its own checks. The static crossings
differ a little from target 1's RTL column, because here each RTL run is taken over
all of its own superframes (21 or 22 per point), where target 1 takes the span that
it shares with the float model. The scatter of about ±0.1 dB that three
seeds leave applies to each of the two curves.

Earlier trees had no target figure. With the cdc mask centred on 0 Hz the timing
loop never locked at IF ±3.5 GHz on ±20,000 ps/nm, in the RTL and in the float
model alike, because the taper removed the far roll-off band of the carrier and with
it the clock tone. On the two channels at IF 0 the RTL before the foe, frame, tr
and eq changes of the previous tree gave −0.03 and −0.18 dB against an earlier float
model, with each side over the superframes that it delivered itself. The first of
those runs, with 4 superframes scored, gave +0.38 dB, and one of 8 superframes on
commit 5abcbf7 had the RTL leave its erased symbols out of the count, which made it
look better than the float model.

``make coverage`` does not pass yet, so CI still runs ``make test``. On the RTL of
commit 9029495, with the testbench and test list of this tree, the tests of the CI set ran with ``COVERAGE=1`` in three runs of
``dv/run_tests.sh``, because the shared machine had no room for the whole of ``make
coverage`` at once: the unit and chain tests, ``top_lanes80``, and the other top-level
tests. ``dv/cover/report.py`` read the three folders together, as ``make
coverage-report`` reads one. Every test passed apart from ``carrier_step_cost``,
which failed its stated flag latency (21 beats against 12 at −700 MHz) and so left
no data. Without coverage it passes on the same tree, with 11 beats at ±700 MHz, so
its outcome depends on the build, through the random initial state or the stimulus,
and that has not been traced.

.. list-table::
   :header-rows: 1

   * - unit
     - line points
     - branch points
     - bins
   * - acq
     - 41 of 41 (100.0%)
     - 68 of 68 (100.0%)
     - 20 of 20 (100.0%)
   * - cdc
     - 89 of 92 (96.7%)
     - 151 of 160 (94.4%)
     -
   * - cpe
     - 21 of 21 (100.0%)
     - 14 of 14 (100.0%)
     -
   * - csr
     - 96 of 96 (100.0%)
     - 33 of 34 (97.1%)
     - 13 of 13 (100.0%)
   * - egress
     - 27 of 27 (100.0%)
     - 78 of 78 (100.0%)
     - 84 of 84 (100.0%)
   * - eq
     - 348 of 354 (98.3%)
     - 153 of 158 (96.8%)
     -
   * - foe
     - 56 of 56 (100.0%)
     - 127 of 128 (99.2%)
     -
   * - frame
     - 149 of 149 (100.0%)
     - 222 of 228 (97.4%)
     - 7 of 7 (100.0%)
   * - ingress
     - 95 of 95 (100.0%)
     - 20 of 20 (100.0%)
     -
   * - mon
     - 28 of 41 (68.3%)
     - 46 of 52 (88.5%)
     -
   * - shared blocks
     - 26 of 26 (100.0%)
     - 34 of 38 (89.5%)
     -
   * - top
     -
     -
     - 76 of 77 (98.7%)
   * - tr
     - 121 of 123 (98.4%)
     - 110 of 118 (93.2%)
     -
   * - unwrap
     - 42 of 42 (100.0%)
     - 69 of 70 (98.6%)
     - 50 of 50 (100.0%)
   * - total
     - 1,139 of 1,163 (97.9%)
     - 1,125 of 1,166 (96.5%)
     - 250 of 251 (99.6%)

The top-level row counts the bins of ``cg_channel``, ``cg_event`` and ``cg_stream``,
less the excluded one (no reset under stall, the empty case of the stream cross).
The ``cover`` scenarios of the Coverage section and ``top_random_3`` (a slip flagged after its
LOS) reach every other bin but one: a slip on a pilot that is flagged. It can be
reached, because 4 of the 84 slips on a pilot in the 16-lane target 2 runs were
flagged at 10.7 dB and 30.5 MHz of linewidth. No short scenario has been found that
flags one and stays within the 2% erasure limit of the CI tests. Three seeds of 18
slips at 11 dB with the targets' linewidth flagged a slip inside an interval and a
slip on a beat boundary, none on a pilot, and erased 2.3% to 2.9%. A slip on a pilot
placed in the reacquisition after an LOS would be flagged by the scoreboard's rule,
as the slip of ``top_random_3`` is, but the ``cover`` test cannot place an LOS yet.

Every unit bin is hit apart from frame's two corrections in one step, which that
run excluded: a correction sets the accepted rotation to the last reference, so the
next correction needs a reference that differs from it and then one that agrees,
and a step closes at most two intervals. A realignment after a followed move can now
also count a change, in the second interval of a step after a correction in the
first, so that reason no longer covers the RTL. The bin is no longer excluded and
no test reaches it. Two erasures in one step are hit by
``frame_patterns_80``, which joined the CI set for that reason, as did
``carrier_snr_shift0`` and ``carrier_snr_shift15`` for unwrap's scale step and
``ingress_skew_limit`` for the skew register past its range.

Of the 65 points not hit, these can be reached by a test and have none yet:

- 13 line and 6 branch points of mon: its saturating report and narrowing arms and
  several of its capture and counter branches,
- the saturation arms of tr's band-edge filter and loop clamp, four points of tr's
  detector and unwrap's statistics limit,
- the saturation arms of eq's tap update, of its check's gain and of the CMA error
  scale,
- six points of pdsp_cdc_recentre's move limits and one of the carrier search,
- the saturation arms of the cdc functions that still end in ``return``
  (``pdsp_cdc_coef``, ``pdsp_cdc_outbuf_round``, ``pdsp_cdc_sdf``) and of tr's
  ``clamp``, which Verilator cannot count until those functions assign their result
  per arm.

The remaining branches of csr, foe, frame, the sine table and unwrap were not
examined one by one. The list of every point not hit is written to
``build/coverage.missed``.

The functions of the other units now assign their result per arm. This took eq from
57 of 319 line points in the earlier run to 346 of 352. The top-level tests added one
line point that the unit tests had missed, a clamp of eq's determinant scale. The reference table of
``pdsp_eq_ref_rom`` is written that way by its generator, and it gives the same
value as before at all 1,024 angles.

A mutant built with ``COVERAGE=1`` takes its objects from the compiler cache of the
coverage builds: the build of csr's row 5 took 26 CPU seconds against 499 for the
coverage build of ``csr_regs``. So once ``make coverage`` replaces ``make test`` in
CI, the mutants are to run with ``COVERAGE=1`` as well.

``carrier_step_large`` passed in its coverage build on this tree (seed 1).
Whether it passes depends on the random stream of the build, which differs with
and without coverage, so its earlier failure (the flag falling at beat 2,079 on the
step of −1 GHz) has not been explained, only not repeated.

Results and run notes
---------------------

The README's results table names the commit of every figure. These notes give the
runs behind the table and behind its known issues, with the details that a line of
the README leaves out. A run that is not named here has no figure on the present
tree.

CI run
~~~~~~

The CI figures of commit f5b55d9 come from ``bash .ci/run`` on a clean clone with an
empty HOME, taken shortly before that commit. The clone's RTL and the tests of
``make test`` are those of f5b55d9, apart from the stimulus of ``top_lanes80``,
which f5b55d9 lengthened from 8 to 12 superframes. The carrier measurement of cdc
runs over 4,096 beats at every entry to the scan stage, which is about one
superframe at 16 lanes and five at 80 lanes, so the 80-lane test ran out of samples
before it scored. It then ran alone on f5b55d9 and passed.

.. list-table::
   :header-rows: 1

   * - step
     - wall time
     - outcome
   * - ``make test``
     - 2,424 s (10,188 CPU seconds)
     - 104 of 105 passed, ``top_lanes80`` out of samples
   * - ``make lint`` and ``make elab``
     - 1,546 s, beside ``make test``
     - passed
   * - ``make formal``
     - 61 s
     - passed
   * - ``make mutants``
     - 332 s
     - passed, rows 24 and 31 waived

The whole run took 2,425 s on eight cores with the default ``JOBS`` and a compiler
cache that was warm for most units. Its Verilator builds waited for memory behind a
limit of the machine, so the 80-lane build started 18 minutes in. No run from a
cold cache was made, and the aim of half an hour with coverage added is not met.

Runs on commit f3638ea
~~~~~~~~~~~~~~~~~~~~~~

``make formal`` passed on commit f3638ea with two proofs at a time, every proof
decided as the formal proofs table states, and the cover task of the egress harness
reached its order check at step 6. ``make gatesim`` passed there too (below). The
worst-case analysis of the elastic buffer
(``dv/unit/egress/egress_depth.py 80`` and ``16``) gives a smallest depth of 70
beats at 80 lanes and 75 at 16 lanes, under the default of 80.

CI set on 5c95811
~~~~~~~~~~~~~~~~~

``bash .ci/run`` passed on a clean clone of 5c95811 with an empty HOME: the 191
tests of the CI set, lint and elab, the formal proofs, and the mutants (28 of 29
killed or proved equivalent, row 24 waived). The results table gives those tests
at 5c95811, whose RTL is that of faf6dae.

Regression of 53c0782
~~~~~~~~~~~~~~~~~~~~~

``make regress`` ran every line of the list on commit 53c0782, two jobs at a time,
beside layout runs, in 2 hours 14 minutes. 319 tests passed, the 15 tests marked
known failed as known (``top_random_2``, ``eq_move_fraction``, ``eq_block_clean``,
``carrier_step_cost_80``, ``chain_slip_back_iso``, ``top_mon_figures_1``,
``top_random_far_4`` and the eight oscillator steps of 2 and 3.5 GHz), and no other
test failed. ``top_cover_low_poslow_snr_low``, ``top_acq_scan_pos`` and
``top_random_far_5``, marked known, passed. The results table holds the outcome of
each test.

Regression of ba906a3
~~~~~~~~~~~~~~~~~~~~~

``make regress`` ran every line of the list on commit ba906a3, two jobs at a time,
beside synthesis runs, in about three hours. 317 tests passed, 13 known tests failed
as known, and two tests failed that are not marked known. ``top_random_2`` ran out of
samples with none of its two superframes scored, and ``top_random_far_4`` erased 40.5%
of its payload against a float bound of 33.5% and left ten receiver slips outside
every span. Both are random tests under strong laser linewidth outside the CI set,
and both are now marked known. ``top_cover_low_poslow_snr_low``, ``top_acq_scan_pos``
and ``top_random_far_5``, marked known, passed.

Regression of ed81aa1
~~~~~~~~~~~~~~~~~~~~~

``make regress`` ran every line of the list on commit ed81aa1, two jobs at a time,
in about two hours. 272 tests passed, 14 known tests failed as known, and no other
test failed. The known failures are the eight oscillator steps of 2 and 3.5 GHz,
``top_lo_step_80_p1000`` and ``_m1000``, ``top_cover_low_poslow_snr_low``,
``carrier_step_cost_80``, ``chain_slip_back_iso`` and ``top_random_far_5``.
``top_acq_scan_pos``, marked known for its rare lone pilot error, passed. The
results table holds the outcome of each test. The tests added after ed81aa1 and the
tests whose lines changed since ran on later commits, as the table says.

Top-level tests outside the CI set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On commit 9afd5af the 51 top-level tests at 16 lanes outside the CI set ran through
``dv/run_tests.sh``. 44 passed, ``top_random_2`` failed on its erased fraction and
was marked known, and the six known tests failed again (``top_acq_scan_pos``,
``top_mon_figures_2``, ``top_random_far_4``, ``top_random_far_9``,
``top_lo_step_pos`` and ``top_lo_step_neg``). The 80-lane top-level tests did not
run, because their build was killed when the machine ran out of memory, and
neither did the unit and chain tests outside the CI set. Since then the carrier-centred
CD response, the rewritten coverage functions and the changes to foe, frame and
ingress have landed, and only the tests named below have run again.

- ``top_if_pos_cd`` and ``top_if_neg_cd`` (IF ±3,507 MHz at 20,000 ps/nm) pass on
  commit ef6f13f with 15 and 11 bit errors in 515,088 bits against a limit of 17.7
  and no erasure. With the mask centred on 0 Hz the timing loop had not locked
  there.
- ``top_lo_step_pos`` and ``top_lo_step_neg`` step the local oscillator by
  ±300 MHz at ±20,000 ps/nm, which moves the compensated signal by 2.95 input
  samples. The stated recovery time is 543·LANES + 128 symbols (8,816 at 16 lanes).
  On ef6f13f the positive step was back after 5,264 symbols with no payload erased
  after that, and the negative step after 9,168 symbols with 692 of 125,748 payload
  symbols erased after it. In the run of the negative step on foe's branch the
  equalizer moved its taps about 80 clocks after the first block of unusable output
  reached foe, against its allowance of 64, and the followed-step flag lasted about
  450 beats against the 432 of 27 updates.
- ``top_random_2`` (26.6 MHz of linewidth, with the oscillator's share at
  18,658 ps/nm, and LOS) failed on 9afd5af with a BER of 3.06e-3 within its bound of
  twice the float model's 3.04e-3, but with 58.3% of its payload erased against the
  bound of 50%. The float model of the same algorithms erases 65.4% of its
  superframes on the same samples, with 28 foe restarts. No rotated run is longer
  than 17 symbols.
- ``top_random_far_4`` (17 MHz of oscillator linewidth at 15,584 ps/nm) and
  ``top_random_far_9`` (27 MHz at −14,773 ps/nm) fail the same way on 9afd5af. The
  receiver makes 23 short slips in six and five superframes, most of them turned
  and back inside one interval and not erased. One of them in each test falls after
  the second pilot of an injected slip (2,186 and 2,868 symbols after it), and 14%
  and 46% of the payload is erased against a bound of 2%. The float model erases
  27% and 47% there.
- ``top_random_far_7`` passes on 9afd5af against a float BER of 8.7e-4 (RTL 8.3e-4,
  bound 1.7e-3, 18.7% erased). ``top_random_1``, ``_3`` and ``_4`` pass there too,
  but the float model delivers ``top_random_1`` and ``_3`` at a BER of 0.33 and
  0.19, so their float bound tests nothing. ``top_random_far_80`` has not run
  since commit 5abcbf7, and ``top_random_80_10`` and ``top_random_far_80_11`` have
  no recorded result.
- The nine scan tests pass on commit 9029495. Every scan ends on the channel's
  dispersion exactly (±20,000 for the four range scans, −20,000, −12,000, 0,
  +7,000 and +20,000 ps/nm for the sweep), cdc uses the result, and no scored
  superframe carries a wrong run. After the commit of MON_CTRL the two scored
  superframes carry no erasure in all four range scans. With half of the 3.05 MHz
  linewidth in the oscillator, ``top_acq_scan_pos`` and ``top_acq_scan_neg`` deliver
  at a BER of 1.5e-5 and 1.9e-5 against a bound of 3.4e-5, and with the linewidth on
  the transmit laser the ``_tx`` runs make 1 and 2 bit errors in 1,287,720 bits.
- ``top_acq_scan_pos`` keeps its known mark although it passes here. Its channel
  puts half of the linewidth in the oscillator, whose noise through the dispersion
  compensation leaves an error floor at ±20,000 ps/nm, and the two superframes after
  the commit must carry no erasure. That criterion is stricter than the sequencer
  section, which asks that a commit never writes the scan result, so that the
  dispersion in use, the stage and frame lock stay as they were. A lone disagreeing reference erases the two
  intervals beside it whatever the commit does, and at the symbol error rate of
  this run (about 3e-5) the 4,088 references of two superframes hold one in about
  one run in nine. The run that failed on an earlier tree erased 126 symbols in this
  way, with no step mark, move, missed header, cdc swap or stage change near them.
  The ``_tx`` variants run the same scans on the channel of the targets, where the
  criterion tests the commit alone.
- The erasure that the 300 ps/nm retune of ``top_mon_figures`` causes was traced on
  commit 9029495 with ``+trace``, which prints the equalizer's whole-position tap
  moves, foe's estimate, frame's slip and erasing decisions and every erased run of
  64 symbols or more at frame's output from the retune on. At all three points cdc takes the new
  bank 148 to 153 clocks after the commit, and about 120 clocks later foe's step flag is
  set on the beats entering frame for 8 to 44 clocks. Frame then erases every
  interval on both transmit polarizations for 85 to 108 clocks, a run of 1,356 to
  2,343 symbols per output (2,060 and 1,356 at the first point, 2,023 and 2,343 at
  the second, 1,880 and 1,624 at the third). No tap move of the equalizer, lock loss
  or restart comes with it. The erasure is frame's step erasure, the reach of
  ``R·LANES`` symbols before the rising mark and the hold decisions after it. The
  errors table of the specification says that the equalizer and the carrier path
  ride through a small retune during traffic, and a retune moves no carrier, so
  none of foe's flag conditions should hold. foe's estimate moves by at most 4 steps
  in the 2,000 clocks after the commit at the first point (422 to 426, the channel at
  429.7), so no update took an innovation above the step level, and the estimate
  never reached the range limit. The flag therefore comes from the beat's own mean
  difference or from the step detector, both taken on the coarse angles of single
  beats or short windows, which the new residual disturbs until the equalizer has
  adapted. Which of the two fires was not traced, because foe's internals are
  outside the testbench's view.

Targets
~~~~~~~

``make target1`` and ``make target3`` ran on the RTL of commit 9029495 at 16 lanes,
the script's default, on all six channels with three seeds per point, as "Status"
gives in full. The largest fixed-point penalty there is +0.12 dB against 0.3 dB,
with the float model of commit b4920cd, and the largest added penalty at 100 krad/s
and 50 ps DGD is +0.21 dB against 0.5 dB. One seed alone scatters either figure by
about ±0.2 dB.

``make target1 TARGET_ARGS="--lanes 80 --jobs 2 --snrs 12,13 --seeds 7,8,9"`` ran
at 80 lanes, the shipped size, on commit ed81aa1 and printed FAIL, because the
penalty could not be measured on three of the six channels. Each simulation ran
12 superframes, the default of that commit. At 80 lanes acquisition takes four
superframes more than at 16, so the RTL scored only superframes 8 to 10 of each
run and a point holds 6 or 7 superframes over its three seeds, against 21 at
16 lanes. The RTL delivered every point, but the 12 dB simulation of seed 7 on
+20,000 ps/nm at IF 0 stopped with one of its two needed superframes scored.

.. list-table::
   :header-rows: 1

   * - channel
     - BER 1e-3, RTL and float
     - penalty
   * - +20,000 ps/nm, IF −3.5 GHz
     - 12.31 dB, none
     - none
   * - +20,000 ps/nm, IF 0
     - 12.21 dB, 11.97 dB
     - +0.24 dB
   * - +20,000 ps/nm, IF +3.5 GHz
     - 12.46 dB, 12.50 dB
     - −0.03 dB
   * - −20,000 ps/nm, IF −3.5 GHz
     - 12.29 dB, none
     - none
   * - −20,000 ps/nm, IF 0
     - 12.51 dB, 12.31 dB
     - +0.20 dB
   * - −20,000 ps/nm, IF +3.5 GHz
     - none, none
     - none

The missing crossings come from the float model. For seed 8 it delivered no
superframe on +20,000 ps/nm at IF −3.5 GHz from 13 dB up and on −20,000 ps/nm at IF
−3.5 GHz from 14 dB up, so those points count it as wholly erased (BER 0.21 and
0.29 up to 15 dB). For seed 9 on −20,000 ps/nm at IF ±3.5 GHz it delivered
superframes 3 to 6 with most symbols erased, mixed with lines for a superframe 0,
and none after them, so at 13 and 14 dB on IF +3.5 GHz its superframes and the
RTL's share no span and the point has no figure. Where both sides crossed, the
penalties of +0.24 and +0.20 dB are within the 0.3 dB of the target, but with a
third of the superframes of the 16-lane runs their scatter is larger than the
±0.1 dB given there. The RTL crossed at 12.21 to 12.51 dB, against 12.27 to 12.52 dB
at 16 lanes.

The same command then ran again with the script of commit f869a6e, which runs 16
superframes per simulation at 80 lanes, on a new build folder and the same 80-lane
testbench, built from the RTL of ed81aa1. Every point of the six channels was
measured, each over 18 or 19 scored superframes of its three seeds, and the script
printed PASS with a largest penalty of +0.11 dB:

.. list-table::
   :header-rows: 1

   * - channel
     - BER 1e-3, float and RTL
     - penalty
   * - +20,000 ps/nm, IF −3.5 GHz
     - 12.48 dB, 12.49 dB
     - +0.01 dB
   * - +20,000 ps/nm, IF 0
     - 12.21 dB, 12.32 dB
     - +0.11 dB
   * - +20,000 ps/nm, IF +3.5 GHz
     - 12.44 dB, 12.36 dB
     - −0.08 dB
   * - −20,000 ps/nm, IF −3.5 GHz
     - 12.59 dB, 12.71 dB
     - +0.11 dB
   * - −20,000 ps/nm, IF 0
     - 12.17 dB, 12.22 dB
     - +0.05 dB
   * - −20,000 ps/nm, IF +3.5 GHz
     - 12.50 dB, 12.53 dB
     - +0.04 dB

Its information points with half of the linewidth in the oscillator erased 51% and
100% of the float model's symbols and 84% and 76% of the RTL's, as at 16 lanes.

``make target3`` with the same arguments and ``--reuse`` then ran in that folder
and took the RTL points of this target 1 run as its static curve. Each point holds
18 to 20 scored superframes over its three seeds, and the script printed PASS with
a largest added penalty of +0.24 dB (+20,000 ps/nm, IF 0). The other channels added
−0.08, +0.06, −0.22, +0.05 and +0.04 dB. The figure of +0.44 dB below comes from the
first run, of 12 superframes per simulation.

``make target3 TARGET_ARGS="--lanes 80 --jobs 2 --snrs 12,13 --seeds 7,8,9 --reuse"``
then ran on commit ed81aa1 in the same build folder, with ``--channels`` listing the
six channels worst first by their 16-lane figures, and took target 1's RTL points
above as its static curve. That commit's script compared the channel list in its
default order and printed FAIL although all six were measured, so the same command
without ``--channels`` was run again on the finished points, which it took as they
were, and printed PASS. The largest added penalty is +0.44 dB (+20,000 ps/nm, IF
−3.5 GHz) against 0.5 dB. The runs have the same 12 superframes and thin span as
target 1 above (6 to 9 superframes per point), and the static point at 12 dB on
+20,000 ps/nm at IF 0 includes the simulation of seed 7 that stopped with one of
its two needed superframes scored.

.. list-table::
   :header-rows: 1

   * - channel
     - BER 1e-3, static and moving
     - added
   * - +20,000 ps/nm, IF −3.5 GHz
     - 12.31 dB, 12.75 dB
     - +0.44 dB
   * - +20,000 ps/nm, IF 0
     - 12.30 dB, 12.32 dB
     - +0.03 dB
   * - +20,000 ps/nm, IF +3.5 GHz
     - 12.66 dB, 13.02 dB
     - +0.36 dB
   * - −20,000 ps/nm, IF −3.5 GHz
     - 12.48 dB, 12.66 dB
     - +0.18 dB
   * - −20,000 ps/nm, IF 0
     - 12.51 dB, 12.41 dB
     - −0.10 dB
   * - −20,000 ps/nm, IF +3.5 GHz
     - 12.45 dB, 12.24 dB
     - −0.21 dB

The moving curve on +20,000 ps/nm at IF +3.5 GHz needed a point at 14 dB. At
16 lanes the largest added penalty was +0.21 dB, so the slower loops at 80 lanes
may cost part of the difference, but with this scatter the run does not show how
much. Target 3 has not run with the 16 superframes that the script now uses at
80 lanes.

``make target2`` ran on commit 9029495 at 16 lanes and on commit ed56b26 at 80
lanes, with foe's flag on the lag kept and dropped, as "Status" gives in full. Those
runs put the slips and transmit laser steps alone in the figure (75.3% at 16 lanes,
57.7% and 69.0% at 80 lanes) and printed the oscillator steps beside it. The
requirement counts frequency steps of both lasers, and none of the 18 oscillator
steps of the three runs was corrected by the second pilot (17 flagged, one missed).
With them in the figure the same outcomes give 73.9% (235 of 318) at 16 lanes and
56.5% (169 of 299) and 67.7% (214 of 316) at 80 lanes. Target 2 is not met in any of
them. ``make target2`` now counts every slip and frequency step in its figure and
fails a run that places no oscillator step, and it has not run since that change.

Frame and carrier steps
~~~~~~~~~~~~~~~~~~~~~~~

Frame's position search follows moves of ±2 symbols. Oscillator steps of 495 MHz
and more at 20,000 ps/nm move the symbols by 3 to 5 positions and are missed in
target 2. A search of ±5 (``FRAME_SHIFT_MAX`` of 5, alignment delay up to 28
symbols) was built and passed the frame unit tests, but it was taken out again.
With it ``chain_freq_step_pos``, ``chain_freq_step_neg`` and ``chain_step_sweep``
left one payload symbol unerased on both polarizations about 6,900 symbols before
the end of the flag episode, against the rule that nothing leaves unerased from a
laser step to the last flagged beat, and the bit-true model agreed with the RTL. It
also left up to 63 symbols of moved data unerased before the relock time after a
move of 2, where the ±2 search leaves none. The frame section has to settle that
rule for the wider search before it returns.

While foe follows a step of 300 to 700 MHz, the window's tap compensation at the
old estimate makes the receiver slip about seven times as often, and many of those
slips turn and return inside one pilot interval. foe therefore flags a step from
the update that sees it (step level 179 MHz) until the estimate is within half the
fast threshold, and frame erases from 52 beats ahead of the flag. The frequency
estimator section ("Following a step") gives the cost in erased symbols, which
grows about threefold with the reset m_fast of 4 over m_fast = 2. Erasing on frame's
jump record instead would cost 42% of the payload near zero offset and every
interval above 1 GHz (the frame section's "Limits"), so it is not built.

Elaboration, synthesis and layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make elab`` reads every build at 4 lanes and 64 cdc points, because Yosys runs
out of memory on the full-size transforms. Every unit but pdsp_eq and pdsp_cdc is
also read alone at its shipped size. In ``make elab-unit-<unit>``, one unit at a
time on a loaded machine and on an earlier tree, none showed a latch, loop or
driver fault:

.. list-table::
   :header-rows: 1

   * - unit
     - CPU time
     - memory
   * - pdsp_frame
     - 197 s
     - 2.6 GB
   * - pdsp_cpe
     - 159 s
     - 5.7 GB
   * - pdsp_ingress, pdsp_tr, pdsp_foe, pdsp_unwrap, pdsp_mon
     - under 65 s each
     - under 1.4 GB each

pdsp_cpe is left out of ``ELAB_UNITS``, because its 5.7 GB beside the builds of
``make test`` would crowd the memory of CI, and is read by ``make elab-unit-cpe``.
pdsp_eq at 80 lanes and 15 taps was stopped unfinished after 9 minutes at 3.0 GB,
and pdsp_cdc at full size has not been read alone.

pdsp_frame_slip missed by 725 ps at 80 lanes from ``i_index`` through the lane
membership of each segment and a 7-level merge tree. With the membership and the
lower four levels of each tree registered, its worst path ran port to port from
``i_out_index`` through the record lookup to ``o_erase`` (−153 ps). The lookup now
reads the records of the output beat's intervals once and each lane picks its own,
which halves the module but still misses by 184 ps, mostly on the fanout of one
record-select bit. Closing it needs a register in frame's output path, with the
lookup made one step early on the next beat's index.

pdsp_egress_compact alone misses by 373 ps, port to port. In pdsp_egress at 80 lanes
it runs between registers and the unit meets timing with +413 ps. The worst path of
the unit runs from ``i_index`` through the superframe-start compare of every lane
and the quantizer to ``a_pair_r``. That run took 32 minutes and 1.1 GB.

Three synthesis runs at full size did not finish. pdsp_foe was killed after
17.5 minutes in Yosys's optimization after technology mapping (5.0 GB) when the
machine ran out of memory. pdsp_unwrap was stopped after 40 minutes (4.6 GB), with
ABC still mapping its top module. pdsp_tr_ted alone with 128 elements per word was
stopped after 16 minutes at 7.5 GB, in the step where pdsp_foe was killed.
pdsp_ingress at 80 lanes ran Yosys out of memory (8.3 GB) on an earlier tree. Since
pdsp_tr and pdsp_frame last failed to finish at 80 lanes, each interpolator tap of
pdsp_tr picks among the four window positions its select can reach, and the header
correlation of pdsp_frame counts its match bits in balanced adder trees of 16.
Neither unit has been synthesized at 80 lanes since.

The layout of pdsp_eq_tap (35,495 cells) was killed twice in detailed routing when
the machine ran out of memory, the second time at 10% of the first iteration with no
violation so far and 3.5 GB in the router. pdsp_eq_cma first ended at −0.86 ps of
hold at the fast corner, because detailed routing took the last of a repair that
stopped at zero, which is why hold is now repaired to 20 ps. cdc_block_window failed
in clock tree synthesis with 120 flop inputs of its shift register below the 20 ps
margin (none below zero), when the repair reached its default cap of hold buffers
(20% of the instances). The cap is raised for the clock tree and global route repairs
(``syn/hold_repair.tcl``), and the run has not been repeated. pdsp_eq_ref_rom passed
before its table was rewritten with one assignment per entry.

The parents of the children runs hold logic that no run lays out: the four rounding
stages of pdsp_eq_slice, the determinant, its square and the threshold products of
pdsp_eq_check, the valid and slot pipelines and twiddle tables of the transform
stages, and the write and read control of pdsp_cdc_outbuf. pdsp_sincos is
combinational, and alone the SDC's port budgets leave it 992 ps against the
2,020 ps of the step interpolation of a 16-bit angle. pdsp_cdc_coef now uses
pdsp_sincos_reg, which holds the angle and output registers that pdsp_cdc_coef had
around it, so the coefficient latency is unchanged. pdsp_unwrap and pdsp_mon read
the table at a 10-bit angle without a step, and pdsp_cpe reads its 64-entry form at an
8-bit angle. All three keep pdsp_sincos.

pdsp_cpe and pdsp_mon hold their per-symbol arithmetic in pdsp_cpe_lane (one
polarization of one lane) and pdsp_mon_evm (one symbol), and the tap moments of
pdsp_mon sit in pdsp_mon_taps. Each has a layout run at its shipped parameters
(``cpe_lane``, ``mon_evm``, ``mon_taps``). pdsp_cpe is also laid out whole at one
lane (``cpe_lanes1``, 27,377 cells after synthesis), which takes in its window and
beat registers and the tap compensation. The own logic of pdsp_mon (EVM window and
amplitude loop, counters, capture control and the capture word and read selects) has
no layout run. At one lane pdsp_mon still holds pdsp_mon_taps and two pdsp_mon_evm,
about 33,000 cells by their synthesized sizes, and 32 capture RAM macros.

Layout of every unit
~~~~~~~~~~~~~~~~~~~~

``make pnr`` now lists a run for every unit, whole, at a reduced lane count or through
its modules, and ``make synth`` fails on negative setup slack. Neither target ran from
start to end on one tree. The runs ran alone, most of them queued for hours behind one
another for memory, and the README's layout table gives each outcome with the commit
of its RTL. The machine ran out of memory in the detailed routing of
``frame_align_lanes2``, ``frame_slip_lanes32``, ``cdc_coef_control`` and
``egress_lanes16``, which have no outcome. For the runs made on an earlier commit, ``make synth-<run>`` on the tree
that adds this note gave the same netlist, apart from source attributes, for
the 20 runs compared (``cdc_cos_table``, ``cdc_sincos``, ``eq_err_sum``, ``eq_ref_rom``, ``cdc_cmul``, ``cdc_cmul_coef``, ``eq_slice_sum``, ``acq``, ``csr``, ``foe_step_sum``, ``foe_coarse_sum``, ``unwrap_prefix``, ``tr_farrow``, ``ingress_frac``, ``ingress_orth``, ``tr_loop``, ``frame_lock``, ``eq_block``, ``eq_cma`` and ``cdc_coef_writer``), so their layouts stand for this tree.

Laying the units out found and fixed these faults:

- pdsp_cdc_carrier missed WC setup by 20 ps on a 114,966-cell die sized for its 6,400
  input pins, from an input port through a product. Its 32 lag products now register
  their samples first, one clock more to ``o_done`` (15 clocks after the last beat,
  within 24).
- pdsp_frame at 2 lanes missed by 585 ps and pdsp_frame_slip at 80 lanes by 770 ps.
  The records are placed by their distance back from each segment's reference, from
  registers beside the decisions, and the separate synthesis of the children found
  pdsp_frame_corr 284 ps late at 4 lanes and pdsp_frame_lock 187 ps late at 80 lanes,
  both mended.
- Moving frame's delay-line write behind a register of pdsp_frame_align left its enable
  unknown at the first clock edge in reset, which every top-level test caught through
  the delay line's address assertion. Reset now gates the write.

Layout runs of 53c0782
~~~~~~~~~~~~~~~~~~~~~~

The runs without an outcome ran through ``make pnr-<run>`` on commit 53c0782, each
alone in its own work folder, with at most two or three detailed routes at a time
because detailed routing takes 3.9 to 10.4 GB and 19 to 61 minutes (the other steps
stay under 1.3 GB). The README's layout table gives the figures of every run that
passed. These findings came out of them:

- ``mon_evm`` missed WC setup by 85 ps (−219 ps at synthesis) on the path from the
  running amplitude, an input port of the run, through the error square to
  ``o_err_term``. Inside pdsp_mon that path starts at the amplitude register. Each
  pdsp_mon_evm now loads its own copy of the running amplitude on the same clocks as
  pdsp_mon's register, so the terms are cycle-exact and the square starts from a
  register. The run then passed on faf6dae with +233 ps. ``mon_unit``,
  ``mon_unit_80``, ``mon_window``, ``mon_dgd``, ``top_mon_dgd_half`` and
  ``top_mon_window_track`` pass on that commit, and mutant rows 3 and 4 moved to the
  lines that now hold their code.
- ``frame_delay`` fails in clock tree synthesis. Its 2,906 write data inputs go from
  the input ports straight to the register-file macros, whose write data hold time
  is 50 ps. With the 130 ps minimum input delay, 50 ps of uncertainty and the 20 ps
  hold margin, each such input must be delayed by roughly the clock latency at the
  macros, which we worked out from the library and did not measure. The repair inserted 20,656 of them before it reached its cap, and the
  paths to the far macros were then 322 ps short of setup. Two changes were tried
  and not kept. A register in front of the macros (write two clocks late, with the 20
  frame unit tests passing) moved the fault to the register inputs, with 9,012 hold
  endpoints, 30,765 buffers and −269 ps of setup. A core utilization of 60% left
  no legal place for the 46 macros with their halos (MPL-0003).
- ``foe_lanes2`` and ``unwrap_dev_sum`` were stopped before detailed routing to
  give the machine to other runs, and ``ingress_loops_2``, ``tr_gearbox``, ``tr_nco``,
  ``tr_det_angle`` and ``tr_ted_1`` were stopped unfinished when the time ran out.
  None of them has an outcome.

Other notes
~~~~~~~~~~~

- The gate-level check of ``make gatesim`` passes on commit f3638ea. After reset
  from unknown state ``o_tvalid``, ``o_tlast``, ``o_tuser``, ``o_pready``,
  ``o_pslverr`` and ``o_irq`` are known, and an identity read returns the block ID.
  Icarus reports that it does not support the ``ifnone`` timing paths of the
  sequential cell models, which the check does not need.
  The top does not synthesize here at its smallest size (pdsp_eq alone is 360,590
  cells at 2 lanes and 3 taps, and pdsp_cdc at 2 lanes and 64 points did not finish
  synthesis in 45 minutes), so no top-level test has run on a netlist.
- The timing loop pulls in from the 32 updates of its frequency term. With the weak
  clock tone of a roll-off of 0.05 at 12 dB their noise can leave it tens of ppm
  off, and it then locks only when the term runs again 8 lock windows later.
  ``tr_channel_neg`` and ``tr_lanes80_rc_neg`` pass with the narrowed loop, but such
  a channel can take more than 12,000 clocks to lock at 16 lanes.
- The LOS window resets to 16 clocks, so that LOS is asserted before the first dark
  symbols leave frame. That the dark stretch is erased in every build follows from
  the unit latencies and is not measured at the top level.
- The carrier measurement assumes a spectrum symmetric about the carrier. An ingress
  response that is not flat pulls it towards 0 Hz, which is not measured. The bin is
  held while tracking, so a carrier that drifts by more than about 2.4 GHz reaches
  the zero region of the mask.
