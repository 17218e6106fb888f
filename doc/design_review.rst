Design review
=============

The plan was reviewed against the requirements before design work, in three
passes that each hunted one kind of fault (ordinary operation, limits and mode
changes, budgets), and once more by working cases through the plan.
Every finding below was shown with a failing case. The table keeps the case, its
severity, the fix that went into the specification, and the test or run that
would fail if the fault came back. A test named here is in the test list unless
the status column says otherwise.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 25 10

   * - failing case
     - severity
     - fix
     - covered by
     - status
   * - Carrier phase 0 and symbol 1+j give Y = −1, so arg/4 puts the phase estimate
       at π/4 and every decision on a quadrant boundary.
     - high
     - The phase is taken from the negated window sum, arg(−ΣY)/4 mod π/2.
     - ``carrier_phases`` (phases 0, ±π/8, π/4 without noise, decisions and LLR
       signs exact), ``top_basic``
     - both pass
   * - The CD coefficients without a delay centre the response on sample 0, so at
       20,000 ps/nm the last 150 of every 640 kept samples wrap.
     - high
     - A linear phase term delays the response, and the kept outputs are the ones
       whose whole response lies inside the block (see the next-but-one row).
     - ``cdc_unit_16``, ``cdc_unit_80`` against a linear convolution of the whole
       stream
     - pass
   * - At 20,000 ps/nm the 384-sample overlap holds only ±19.5 GHz, and at an IF of
       3.5 GHz the band edge reaches 20.3 GHz.
     - high
     - Bins whose group delay exceeds the overlap's half width are zeroed with a
       taper, in the float model too. During a CD scan every candidate takes the
       mask of the range's largest dispersion, so the scan never runs a
       candidate with a wider mask than its own inside ±20,000 ps/nm.
     - ``cdc_coef_16`` (mask against the float formula, five fills with a mask
       dispersion of their own), ``cdc_unit_16``, ``make target1`` at IF ±3.5 GHz
     - the unit tests pass. The fix is not enough: at IF ±3.5 GHz on
       20,000 ps/nm the taper also removes the far roll-off band that carries the
       timing detector's clock tone, so tr never locks there, in the RTL and in
       the float model. See the next row
   * - With the mask centred on 0 Hz, a signal at IF +3.5 GHz on 20,000 ps/nm loses
       its band from 17.2 to 20.3 GHz and with it the clock tone, and the overlap
       is fixed at 384 samples by the requirements.
     - high
     - The mask and the linear delay term are centred on a carrier bin ``k0``
       that cdc measures from the lag-one autocorrelation of its input before
       the scan, so the mask cuts the same part of the band at every IF.
     - ``cdc_carrier_16``, ``cdc_coef_16`` (six fills with a carrier bin),
       ``cdc_unit_carrier_16`` (filter at carrier bins 59, −59 and 64)
     - unit tests pass, and in ``make target1`` tr locks at IF ±3.5 GHz on
       +20,000 ps/nm. The top-level CI set and −20,000 ps/nm have not run with
       the change (README, known issues)
   * - A carrier bin that changes while tr and eq track moves the signal by
       0.59 samples per bin at 20,000 ps/nm, a timing step.
     - medium
     - ``k0`` is measured and changed only when the sequencer enters its scan
       stage, where the timing loop is held. Retunes of the dispersion keep it.
     - ``acq_sequence`` (one measurement per acquisition from reset, one more
       when LOS clears, none outside the scan stage)
     - pass
   * - With the scan skipped, the sequencer released tr on ``carrier_done``, and
       the bank with the new ``k0`` reached tr 250 to 300 clocks later, a step of
       about 34 samples at IF 3.5 GHz and 20,000 ps/nm during timing
       acquisition.
     - medium
     - With the scan skipped, the sequencer waits for the bank with the new
       ``k0`` and ``settle`` clocks before it moves to timing.
     - ``acq_sequence`` (skipped scan)
     - pass
   * - With the 192-sample delay the response spans inputs n−384 to n, so outputs 0
       to 383 wrap and the planned window 192 to 831 is wrong by 192 samples. A
       reference written from the same formula agrees with the wrong RTL.
     - high
     - The 192-sample delay stays and outputs 384 to 1,023 are kept, and the filter
       is checked against a linear convolution of the whole stream.
     - ``cdc_unit_16`` at ±20,000 ps/nm including the first and last kept samples
     - passes, and fails with the old window planted in a copy
   * - 80 lanes with a superframe starting at lane 64: one input beat completes a
       full output beat and the 66-symbol last beat, but the buffer takes one write.
     - medium
     - The compactor holds the last beat one clock, and the next input beat is all
       header.
     - ``egress_lanes_16``, ``egress_lanes_80`` (every start lane, exact counts)
     - pass
   * - A laser step from −0.4 to +3.5 GHz drives the centred estimator to the alias
       at the bound, every pilot shows the same rotation, and nothing restarts.
     - high
     - An estimate held at the bound for a programmed number of updates restarts
       foe, and a frame watchdog that expires twice restarts foe. A step detector
       on a short window of beats flags the alias within a few beats, because a
       carrier on the alias lies beyond ±FREQ_LIMIT.
     - ``carrier_step``, ``carrier_step_sweep``, ``acq_sequence``, ``top_foe_alias``
     - ``carrier_step``, ``carrier_step_sweep`` and ``top_foe_alias`` pass
   * - 50 ps DGD is 1.525 T, so a Gardner detector summed over X and Y fades by
       22 dB in every polarization state.
     - high
     - The timing error is the phase of the determinant of a 2x2 clock-tone
       matrix, and the scan metric its Frobenius norm. Near ±20,000 ps/nm the mask
       cut the tone of a larger candidate more than that of a smaller one and
       pulled the metric's peak toward zero, so every candidate of a scan now has
       the same mask.
     - ``tr_dgd`` (16 ps and 49 to 50 ps at 45°), ``acq_sequence`` (every
       candidate measured with the scan's mask), ``top_acq_scan_sweep_*`` (scan
       at −20,000, −12,000, 0, +7,000 and +20,000 ps/nm)
     - ``tr_dgd`` and ``acq_sequence`` pass, the sweep tests are not yet run
   * - After a scan settles on 15,000 ps/nm, a commit of an unrelated register
       copies the programmed dispersion of 0 into cdc, and the equalizer diverges.
     - high
     - The sequencer keeps its own scan result, cdc uses it unless the scan is
       skipped, and a commit never writes it.
     - ``acq_sequence`` (result driven to cdc), ``csr_regs`` (commit leaves the scan
       result alone), ``top_acq_scan_pos``, ``top_acq_scan_neg`` (commit of
       MON_CTRL after the scan)
     - unit tests pass. ``top_acq_scan_neg`` passed and ``top_acq_scan_pos``
       failed before the scan mask, and neither has run with it
   * - A datapath reset while the FEC stalls withdraws o_tvalid, ends the
       superframe without tlast and loses the truncation flag.
     - medium
     - Egress holds the presented beat until accepted, then resets, and csr keeps
       the truncation flag across the reset.
     - ``egress_resets``, ``top_dprst_stall``
     - ``egress_resets`` passes, ``top_dprst_stall`` passed on the earlier tree and
       is still marked known
   * - Without pdsp_mon the overflow counter is gone, and without pdsp_cdc the scan
       waits forever for a bank swap.
     - medium
     - Overflow counter and truncation flag live in egress and csr, and the scan is
       skipped without cdc.
     - ``csr_regs_nomon``, ``acq_sequence_nocdc``, ``top_basic_nocdc``,
       ``top_nocdc``, ``top_nomon``
     - unit tests and ``top_basic_nocdc`` pass. ``top_nocdc`` reached tracking on
       the earlier tree but failed a testbench race in its stage check, since
       fixed, and ``top_nomon`` has not run; both are still marked known
   * - Full size is 15 to 18 million cells, and even one lane leaves a
       180,000-cell equalizer.
     - high
     - No reduced size of pdsp_eq or pdsp_cdc comes near 40,000 cells at the
       specified throughput, so layout takes both module by module at the shipped
       sizes, a module past 40,000 cells through its children. Lane logic sits in
       small modules for hierarchical synthesis.
     - ``make pnr``, ``make synth``
     - open: of the module layouts only pdsp_eq_ref_rom and the error power sum of
       pdsp_eq_adapt have passed so far, several large modules keep their
       arithmetic inline and have no children to go through, and the units are not
       timed at 80 lanes (the README's synthesis and layout tables)
   * - A 300 MHz to 1 GHz laser step: foe settles slowly while the window loses
       coherent gain, and restarting DD and frame would take two headers.
     - high
     - Loss of frequency lock restarts only foe, and a fast mode uses a smaller
       gain shift while the mean δ is large. foe's step detector flags a step
       above about 700 MHz within 12 beats at 16 lanes. A step above 179 MHz is
       flagged from the update that sees it, at most 47 beats after it, until the
       estimate is within 60 MHz, because the receiver slips about seven times as
       often while the estimate lags, and frame's reach of 52 beats covers the
       beats before the flag. Lock is lost only after eight blocks in a row above
       lock_off, so the burst of an equalizer move after an oscillator step does
       not restart foe.
     - ``carrier_fast``, ``carrier_step_sweep``, ``carrier_slip_probe``,
       ``carrier_step_burst``, ``acq_sequence``, ``top_freq_step``,
       ``top_lo_step_pos``, ``top_lo_step_neg``
     - ``carrier_fast``, ``carrier_step_sweep``, ``carrier_slip_probe`` (no
       rotation change outside the erasure after a ±300 MHz step) and
       ``carrier_step_burst`` pass on the units. ``top_freq_step`` passes with the
       followed-step flag. ``top_lo_step_neg`` misses its recovery time (README)
   * - The stream fills at 0.976 beats per clock, so 10% random backpressure
       overflows a 64-beat buffer after 847 clocks.
     - medium
     - The FEC contract is a leaky bucket of at most 65 + 0.024·t stalled clocks
       in any t.
     - ``egress_stall_limit``, ``egress_overflow``
     - pass
   * - A step from +3.4 to −3.4 GHz aliases the estimate, θ̂ gains 90° per symbol,
       and pilots 64 symbols apart all agree on one rotation, so payload leaves
       rotated and unflagged.
     - high
     - foe flags every beat whose own mean δ shows a step, whose estimate sits at
       the bound, or whose carrier from the step detector lies beyond ±FREQ_LIMIT,
       and frame erases from the interval of that beat until two references after
       the last flagged beat agree. The flag of a step that the beat condition
       misses comes up to a few beats late, so a rising mark also erases the R beats
       ahead of it at frame's output (52 beats at 4 to 80 lanes), within frame's
       own delay line.
     - ``carrier_step`` and ``carrier_step_sweep`` (flag), ``frame_events`` (alias
       case), ``frame_reach`` and ``frame_reach_80`` (flag R beats after the first
       turned beat)
     - ``carrier_step``, ``carrier_step_sweep``, ``frame_events`` and
       ``frame_reach`` pass
   * - foe restarts under traffic (bound restart, or acq after a loss of frequency
       lock). The estimate runs at zero for two blocks and then converges, the
       unwrap bias is wrong meanwhile, and slips made in that time can leave between
       pilots that happen to agree.
     - high
     - foe flags every beat from a restart until its first update at the normal
       gain inside the bound, and frame erases from the first flagged beat until it
       finds a header again.
     - ``carrier_restart_flag`` (restarts, a noise burst that loses lock and a step
       to the bound, every unflagged beat within the fast threshold of the true
       offset, lock_lost pulses against the reference), ``top_foe_restart``
     - ``carrier_restart_flag`` and ``top_foe_restart`` pass
   * - A ±300 MHz laser step leaves an innovation of 10 angle steps, far below a fast
       threshold counted in whole angle steps (64 at reset, 1.9 GHz), so the
       estimate takes about a superframe to follow at the normal gain while the
       window loses coherent gain.
     - medium
     - fast_thresh counts in 1/16 of an angle step, so the reset value of 64 is
       119 MHz and such a step is followed at the fast gain. The flag marks
       restarts, the bound and steps above the step level (179 MHz) until the
       estimate settles.
     - ``carrier_step_small`` (±300 MHz with every foe field at its reset value,
       flagged within 47 beats, estimate within the threshold of the new offset 24
       blocks after the step), ``carrier_capture`` (no flag after the first settling),
       ``carrier_step_large``, ``chain_freq_step_pos``, ``chain_freq_step_neg``,
       ``top_freq_step``
     - all pass
   * - A local-oscillator step at full dispersion shifts the compensated signal by
       about 1.5 symbols, decisions fail, and pilots match by chance.
     - high
     - Frame compares every pilot with the symbols at offsets −2 to +2, erases an
       interval when a move is suspected, and takes the new position once one
       offset agrees ten times in a row, keeping lock and the superframe index.
     - ``frame_moves``, ``frame_moves_80``, ``chain_shift_pos1``,
       ``chain_shift_neg1``, ``chain_shift_pos2``, ``chain_shift_neg2``,
       ``top_lo_step_pos``, ``top_lo_step_neg``
     - the unit and chain tests pass. ``top_lo_step_pos`` and ``top_lo_step_neg``
       fail their relock check (delivery resumes 4,624 and 6,800 symbols after
       the step against 1,104 stated from the move), and ``top_lo_step_pos``
       leaves two short rotated runs in the step's own pilot interval
   * - A slip at s = 65,480 is seen at the last pilot, but the next pilot is 192
       symbols later, beyond the frame delay, so up to 54 payload symbols leave
       rotated and unflagged.
     - high
     - Header symbols 63 and 127 are compared as pilots, so known symbols are 64
       apart everywhere.
     - ``frame_slips`` (slip at 65,480)
     - passes
   * - A datapath reset released while the FEC stalls is missed by egress, whose
       old beats then run into the first new superframe.
     - medium
     - csr holds the datapath reset, with the bit reading 1, until egress reports
       that its own reset is done.
     - ``csr_regs``, ``egress_resets``, ``top_dprst_stall``
     - unit tests pass, ``top_dprst_stall`` passed on the earlier tree and
       is still marked known
   * - The contract allows 66 consecutive stalls, which complete 65 output beats
       with one already presented, so a 64-beat buffer overflows within the
       contract.
     - medium
     - The default buffer depth is raised to 80, above the worst case within the
       contract (70 beats at 80 lanes, 75 at 16 lanes).
     - ``egress_stall_limit`` (stall pattern at the limit just after a header)
     - passes, and overflows at one place less
   * - Three slip patterns leave payload wrongly corrected and unflagged: a slip at a
       jump that is not weak while another symbol of the interval is weak, two
       alike reference errors after an interval with one weak symbol (taken for a
       slip and its return), and a slip and slip back where one jump is weak.
     - high
     - A weak symbol is taken as the slip position only when it is the only weak
       symbol of its interval and every other symbol is ``loc_margin`` more
       reliable. An interval with a weak symbol that fails this is erased whole, and
       a localized change that its third reference contradicts erases its interval
       after all.
     - ``frame_patterns``, ``frame_patterns_80`` (each pattern at the edge of the
       margin, every symbol it would leave rotated must be erased)
     - ``frame_patterns`` passes, ``frame_patterns_80`` not yet run
   * - At more than 64 lanes one beat can hold two references, and the two
       decisions gave one event pulse, so the slip and erasure counters
       undercount.
     - medium
     - The frame status carries the number of decisions per polarization (0 to 2),
       and the csr counters and the monitor add it.
     - ``frame_lanes80`` (slips scenario, counts against the reference of the slip
       rules, at least one clock with two decisions), ``frame_patterns_80``
     - ``frame_lanes80`` and ``frame_patterns_80`` pass (three clocks with two
       decisions in ``frame_lanes80``)
   * - A restart of foe during traffic restarts its estimate from zero, and the
       quadrant slips it causes reach payload before any pilot has confirmed the
       new rotation.
     - high
     - frame erases from the first flagged beat to the first header received wholly
       after the last one. foe flags a beat whose mean difference shows a step or
       whose estimate sits at the bound, and every beat from a restart by the
       sequencer or a loss of lock until its estimate settles.
     - ``frame_patterns`` (a flagged restart with slips at reliable jumps),
       ``top_foe_restart``
     - ``frame_patterns`` and ``top_foe_restart`` pass
   * - A dark stretch in tracking leaves frame locked until ``miss_limit`` headers
       are missed, so at the reset window up to a superframe of noise is delivered
       without erasure.
     - high
     - The sequencer restarts the frame search in the clock after LOS is seen, so
       the rest of the superframe is erased. The LOS window resets to 16 clocks, so
       LOS is asserted before the first dark symbols leave frame in every build.
     - ``acq_sequence`` (frame restart and lock drop at the LOS edge),
       ``top_acq_los``
     - the unit test passes. ``top_acq_los`` passed on the earlier tree with the
       corrected testbench and has not run on this tree
   * - A commit that lowers the sequencer watchdog below its running count would
       read literally as no expiry until the 20-bit count wraps.
     - low
     - The watchdog expires when its count is at least the field, and the count
       saturates.
     - ``acq_sequence`` (limit lowered in CMA expires in the next clock)
     - passes

Steps, moves and target 2
-------------------------

The later change to step handling, symbol moves, the carrier centring of the CD
response and the scoring of target 2 was reviewed the same way, by one reviewer who
worked concrete cases through it. Every finding was checked and the specification
changed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 27 25 10

   * - failing case
     - severity
     - fix
     - covered by
     - status
   * - A +300 MHz oscillator step at 20,000 ps/nm moves the compensated symbols by
       1.47 symbols. The equalizer sits half a symbol off until it moves its taps
       and cdc smears the step over about ±78 symbols, so nothing can be clean by
       the second pilot, and following it without erasing hands the FEC garbage.
     - high
     - Oscillator steps are a class of their own, erased and never missed, with
       the outage stated in the sequencer section ("Recovery from an oscillator
       step"). Frame erases from its last trusted reference while its alignment is
       in doubt (the frame section, "Alignment doubt") and realigns a move that its
       search follows from a bound before the request ("Realignment").
     - ``top_lo_step_pos``, ``top_lo_step_neg`` and the ``top_lo_step_*_cdp`` and
       ``*_cdm`` tests (0.1 to 3.5 GHz both ways at ±20,000 ps/nm, 16 lanes),
       ``top_lo_step_80_p1000``, ``_m1000``, ``frame_doubt``, ``frame_doubt_80``,
       ``frame_realign``, ``frame_realign_80``, ``chain_realign``,
       ``chain_realign_announce`` and their 80-lane versions, the oscillator class
       of ``make target2``
     - checked against the recovery time that the sequencer section states for
       each step size, with re-centring kept on, 20 of the 28 step tests at
       16 lanes pass, ``top_tx_step_far_cd`` among them, and none that reached its
       scoring left a wrong run. The eight steps of 2 and 3.5 GHz are back within the stated time but
       fail the erased-fraction bound of their five scored superframes or end
       before a superframe after that time is scored (known). The 80-lane pair has
       not run against the stated time (known)
   * - Three +300 MHz transmit steps leave the carrier 0.9 GHz off centre and a
       fourth 1.2 GHz (20 bins). A re-centre by 20 bins moves the symbols by 5.86,
       beyond frame's search and with a remainder of 0.86 symbols.
     - high
     - Each re-centre moves the response by at most 4 symbols of group delay, its
       linear term is trimmed to a whole number of symbols, and the move and its
       lane go with the beat to frame, which applies them exactly (the cdc section,
       "Re-centring", and the frame section, "Response moves").
     - ``cdc_unit_recentre_16`` (four re-centres of 4 symbols at ±20,000 ps/nm
       against the reference), ``tr_move``, ``tr_move_reset``, ``eq_mark``,
       ``frame_cdc_moves``, ``frame_cdc_moves_80``, the ``chain_move_*`` tests,
       ``top_tx_step_far_cd``
     - the unit and chain tests pass. ``top_tx_step_far_cd`` passes since cdc
       chains its re-centres from one carrier measurement, the sequencer restarts
       timing on a frame loss while tr is unlocked, and the top-level tests keep
       the re-centre distance when they program the dispersion
   * - A slip on a pilot that frame localizes 26 symbols early leaves a run that a
       per-error rule counts as neither corrected, flagged nor missed, so a silent
       error made while correcting an injected event counts nowhere.
     - high
     - Missed is any unflagged wrong run anywhere. An event owns every quadrant
       error that starts between the pilot before its first symbol and its second
       pilot. A slip whose jump lies near its reference is taken at the reference
       and never localized ahead of it.
     - ``frame_pilot_slip``, ``frame_pilot_slip_80``, ``chain_slip_pilots``,
       ``chain_slip_near_pilots``, ``make target2``
     - the unit and chain tests pass. ``make target2`` at 16 lanes on the merged
       tree still finds one such run (X rotated for the 34 symbols ahead of a
       pilot slip) and one correction 21 symbols late, both missed
   * - After an oscillator step frame realigns by 1 while the data moved by 2.
       Every symbol then leaves one position off, wrong and unflagged, but none is a
       rotated copy of itself, so a rotation-only scoreboard calls the step
       corrected.
     - high
     - The top-level scoreboard compares every unflagged payload symbol with the
       symbol sent at its position, and a step's span ends on testbench truth
       (within 30 MHz of the channel's offset).
     - ``top_scoreboard`` (shifts of 1, 2 and 5 positions, random data and an early
       correction planted on a copy of the stream, and a clean copy that must stay
       silent)
     - passes
   * - At the reset m_fast of 4 a 300 MHz step takes 17 updates to fall to
       100 MHz. At 80 lanes even two updates are 2,560 symbols per polarization, in
       which the lag's slip rate gives about 3.6 slips per step, and a 16-lane run
       sees a fifth of that exposure.
     - medium
     - The reset value of m_fast is 1. Target 2 is measured at 80 lanes as well as
       at 16, and foe's flag on the lag of a followed step is kept or dropped on the
       80-lane figure.
     - ``carrier_step_small``, ``carrier_step_cost``, ``carrier_slip_probe``,
       ``make target2`` at 80 and 16 lanes
     - the reset value is 1 and the carrier tests pass. ``make target2`` at
       80 lanes gives 57.7% with the flag kept and 69.0% with it dropped
       (FOE_FOLLOW of 192), with 6 and 5 transmit steps missed on the lag's slips
       and 5.98% and 4.98% of the payload erased, so the measurement favours
       dropping it. The reset value of follow_level still keeps the flag
