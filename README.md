# polska-dsp

polska-dsp is a dual-polarization QPSK coherent receiver DSP for 100G-class
pluggable optics, written in SystemVerilog. Four 8-bit converter lanes at
61.44 GS/s enter as 160 samples per lane per clock at 384 MHz. Two polarizations
of 30.5 GBaud QPSK leave as 5-bit LLR pairs with erasure flags on one AXI4-Stream
to an external FEC. An APB4 slave and one level interrupt carry configuration and
status.

```
 ADC x4 --> ingress --> cdc --> tr --> eq --> foe --> cpe --> unwrap --> frame --> egress --> AXI4-Stream
                                 |      ^                       |   |                           (FEC)
                                 |      +----- phase, decision, tag -+   |
                 acq (sequencer) <-- status of every unit, restarts to every unit
                 csr (APB4, shadowed configuration, counters, o_irq)     mon (EVM, taps, capture)
```

The specification is `doc/interface.rst`, the design notes are
`doc/architecture.rst`, the review findings and what covers them are in
`doc/design_review.rst`, and the test plan is `doc/verification.rst`. Software
uses `sw/pdsp_regs.h`.

## Features

- Ingress: DC removal, lane gain, Gram-Schmidt IQ orthogonalization, skew of ±8
  samples with a 9-tap fractional stage, LOS with hysteresis.
- CD compensation by overlap-save (1,024 points, 384 overlap) with coefficients
  generated in hardware from a signed dispersion value, double-buffered for hitless
  retuning.
- Timing recovery with a cubic Farrow interpolator, a polarization-diverse
  Gardner-type detector taken from the clock-tone matrix's determinant and averaged
  over a group of blocks per update (four at 16 lanes), a PI loop over ±100 ppm that
  holds through silence, and a gearbox into full words.
- 2x2 butterfly equalizer with 15 T/2-spaced taps per filter, CMA then
  decision-directed LMS, block-averaged updates, leakage, divergence restart and a
  singularity re-seed.
- Carrier path after "Frequency and Phase Estimation for Coherent QPSK Transmission
  With Unlocked DFB Lasers": the angle-difference frequency estimator taken about
  its own estimate, with fast mode, a-posteriori mode and bound restart, and a step
  flag on every beat from a restart or a detected step until the estimate settles,
  the weighted 11-symbol phase window with per-tap frequency compensation,
  and a parallel unwrap proved equal to the serial recursion.
- Superframe lock on headers over four rotations and a polarization swap, pilot
  slip correction and erasure, and a stream with an elastic buffer, exact
  per-superframe counts and overflow accounting.
- Recovery sequencer with a CD scan, per-stage watchdogs and escalation, and a link
  monitor with EVM, tap moments, counters and a 4,096-symbol capture RAM.
- `ENABLE_CDC` and `ENABLE_MON` remove pdsp_cdc and pdsp_mon.

## Build and test

The checks need Verilator 5, slang, Yosys with `read_slang`, Verible and Python 3
with NumPy and SciPy, and ccache where it is installed. `bash .ci/run` installs
ccache and the Python packages and runs what CI runs. Builds keep their objects in
ccache (`$TMPDIR/pdsp-ccache`), so a rebuild compiles only the generated files
that changed.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, no-cdc and no-mon builds, and a Verible format check |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the tests marked `ci` in `dv/tests.list`: every unit's tests at 16 lanes in each build option, `egress_lanes_80`, the 16-lane chain tests against the bit-true model, the top-level scoreboard's self-test, the six 16-lane main-path top-level tests and `top_lanes80` |
| `make regress` | every test of `dv/tests.list`, with the result of each written into the test plan |
| `make formal` | SymbiYosys proof of the parallel unwrap at four lanes |
| `make mutants` | the rows of the mutant table in `dv/mutants` for the units in `MUTANT_UNITS`, each applied to a copy and run against its tests |
| `make target1`, `target2`, `target3` | the long measurements of the three targets |
| `make pnr` | pdsp_eq and pdsp_cdc through OpenROAD-flow-scripts on ASAP7 at reduced sizes |
| `make synth` | synthesis and timing per unit |

CI runs `make lint`, `make elab`, `make test` and `make mutants`, in that order.

## Measured results

Every figure below was measured here by the make target named beside it, on this
tree unless the row says otherwise.

| result | figure | measured by |
| --- | --- | --- |
| unit tests and chain tests of the CI set | all pass | `make test` |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | 3 bit errors in 515,088 with cdc, 1 without, no erasures, exact superframe counts | `make test` (`top_basic`, `top_basic_nocdc`) |
| end to end, 80 lanes, every register at reset | 7 bit errors in 515,088 bits, no erasures | `make test` (`top_lanes80`) |
| end to end at ±100 ppm, 16 lanes | 1 and 3 bit errors in 515,088 bits, no erasures | `make test` (`top_ppm_pos`, `top_ppm_neg`) |
| end to end at an IF of ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 1 and 2 bit errors in 515,088 bits, no erasures | `make test` (`top_if_pos`, `top_if_neg`) |
| laser steps of the corner case, 16 lanes | both steps corrected, no rotated run | `make regress` (`top_freq_step`) |
| forced restart of foe in tracking, 16 lanes | no rotated run, the restart's superframe erased, frame lock held | `make regress` (`top_foe_restart`) |
| random channels at 16 lanes with LOS | seeds 1 and 3 pass, no rotated run | `make regress` (`top_random_1`, `top_random_3`) |
| foe on a ±300 MHz step at reset configuration | flagged 48 beats after the step, estimate within the fast threshold of the new offset 320 beats after it | `make test` (`carrier_step_small`) |
| mutant table, every unit in CI | 25 of 27 rows killed or proved equivalent, rows 24 and 31 waived | `make mutants` |
| unwrap prefix against the serial recursion | proved at four lanes, unbounded (abc pdr) | `make formal` |
| elastic buffer depth within the FEC stall contract | 70 beats at 80 lanes, 75 at 16 lanes by worst-case analysis, default max(80, 72 + 96/LANES) | `dv/unit/egress/egress_depth.py`, `make test` (`egress_stall_limit`) |
| equalizer update latency | at most 30 clocks against the 32-clock budget, with the feedback path modelled | `make test` (`eq_adapt`) |
| carrier latencies | foe 6, cpe 9 after the next beat, unwrap feedback 3 clocks (earlier tree) | `make test` (`carrier_*`) |
| cdc against a linear convolution of the whole stream | −38.6 dB at ±20,000 ps/nm, 16 lanes on this tree, 80 lanes on the earlier tree | `make test` (`cdc_unit_16`), `make regress` (`cdc_unit_80`) |
| timing detector gain under DGD at 45° | +0.09 dB at 16 ps, +0.08 dB at 49.5 ps against zero DGD | `make test` (`tr_dgd`) |
| target 1, fixed-point penalty | not measured | `make target1` |
| target 2, slips and steps corrected by the second pilot | 39.1% (9 of 23 events) on the earlier tree, 3 flagged, 11 missed | `make target2` |
| target 3, penalty at 100 krad/s and 50 ps DGD | not measured | `make target3` |

Layout has not reached the end of the flow for any block (ASAP7, 2,604 ps).

| block | size | cells | area (µm²) | worst setup slack, slow corner, before placement | measured by |
| --- | --- | --- | --- | --- | --- |
| pdsp_eq | LANES 2, EQ_TAPS 3 | 359,795 on the earlier tree; 495,016 on this tree in a run with Booth multipliers and abc's area script, a configuration not kept | 45,801; 57,879, each with eight 64x64 register-file macros | −287 ps; +1,002 ps once the configuration is registered | `make synth-eq` |
| pdsp_cdc | LANES 2, CDC_POINTS 64 | Yosys out of memory (3.3 GB) after 36 minutes | | | `make synth-cdc` |

pdsp_eq and pdsp_cdc go through the flow unit by unit from one configuration and
SDC in `syn/` (`make pnr`), and `make pnr` fails unless every net is routed with no
DRC violation and no negative setup or hold slack at the slow and fast corners. A
`make pnr-eq` run started on the earlier tree was killed for memory during
synthesis. `make synth` has not been run for every unit.

## Known issues

Each item is a test that fails or has not run, a target not yet met or measured,
or a feature or check not yet built. Tests marked `known` in `dv/tests.list` run in
`make regress` and are reported without failing it.

- `make regress` has not completed on this tree. Besides the CI set, these
  top-level tests ran on this tree: `top_random_1`, `top_random_3`,
  `top_freq_step`, `top_foe_restart` and `top_foe_alias` pass, and `top_random_2`,
  `top_lo_step_pos` and `top_lo_step_neg` fail (below). The other top-level results
  in the test plan's table are from the tree before the latest changes, run with
  that tree's own testbench. Several tests there failed only on testbench faults
  that are now fixed (the superframe gap after a lock loss, the erase limit of
  forced restarts, two races in the stage and tail logs), passed with the fixed
  testbench on that tree's RTL and are no longer marked known: `top_acq_los`,
  `top_acq_frame_loss`, `top_acq_diverge`, `top_slip_pilot`, `top_tx_step_cd`,
  `top_y_onto_x`, `top_overflow`, `top_stall_wrap`, `top_acq_cma_watchdog`, `top_rst`
  and `top_dprst`. They have not run on this tree's RTL, which changed in foe, tr,
  ingress, acq, mon, eq, cdc and csr.
- `top_random_2` (−83 ppm, 26.6 MHz with 95% in the local oscillator, 18,658 ps/nm)
  now holds timing lock and delivers six superframes with no rotated interval but
  up to 83% of their symbols erased. After the LOS event frame does not lock again
  within the remaining 20,000 clocks, so the run ends before its last superframe.
- `top_lo_step_pos` and `top_lo_step_neg` (±300 MHz local-oscillator step at
  20,000 ps/nm) leave nothing rotated and unflagged, but the superframes after the
  step are wholly erased and none is delivered whole before the run ends. The
  specification gives no relock time after such a step.
- The timing loop does not lock in `tr_channel_neg` (−83 ppm, roll-off 0.05, 12 dB,
  40 ps DGD). A group of four detector blocks still leaves too much detector noise,
  and a longer group exceeds the range of the loop's frequency term at 100 ppm. On
  the earlier tree the loop did not lock in `top_random_far_4` (−100 ppm, roll-off
  0.05) and `top_random_far_5` (+56 ppm), so nothing was delivered. Those tests have
  not run with the averaged detector. At 80 lanes the detector is not averaged, so
  `top_random_far_80` carries the same risk.
- With the averaged detector a lock decision spans 1,024 clocks at 16 lanes
  instead of 256, so timing lock takes longer than before.
- `top_random_far_6` and `top_random_far_7` failed on the earlier tree with BER
  2.0e-3 and 1.2e-3, in draws that put 32% and 45% of the linewidth in the local
  oscillator at 16,000 to 18,000 ps/nm. The bound of `top_random_far_7` prints as 0
  because the testbench truncates bounds below 1e-9.
- pdsp_foe flags a frequency step from its second fast update of one sign until the
  estimate settles, and every beat after a restart until its first update at normal
  gain. Frame erases flagged beats up to the next header, so a ±300 MHz step may be
  flagged rather than corrected, which counts against target 2's share of corrected
  events, and up to about 48 beats between the step and the flag leave unflagged.
  At 16 lanes and 10 dB about one block in 170 enters fast mode on noise alone, so
  a false flag needs two such blocks in a row. The rule also fires during an ordinary
  capture of the IF after the estimate first settles (528 of 16,634 beats flagged
  in `chain_basic`), which costs erasures after start-up.
- `top_acq_alias`: after the +3.9 GHz step foe converged too slowly on the earlier
  tree, and no whole superframe was delivered after the step. It has not run on
  this tree, where `top_foe_alias` passes.
- `top_acq_scan_pos` and `top_acq_scan_neg` end at ±19,500 ps/nm against ±20,000.
  The tests' own scan settings break the conditions that the sequencer section sets
  for that accuracy (a coarse step of 2,500 ps/nm above the 2,000 ps/nm null
  distance, and a 2^9-word metric window).
- Not yet tested at the top level: a DD watchdog expiry back to CMA, timing and
  frequency watchdog expiries, the CMA escalation with the scan enabled, LOS
  clearing with the scan skipped, and a held stage that keeps expiring.
- `top_nomon`, `top_nocdc` with the fixed stage check, `top_rst_stall`,
  `top_dprst_stall` and `top_mon_capture` stay known until they pass with this
  testbench.
- `chain_slip_back_iso` stays known: a slip and its return inside one pilot interval
  at jumps that are not weak is one of frame's stated limits, so it is neither
  corrected nor erased.
- Target 2 on the earlier tree: 9 of 23 delivered events corrected by the second
  pilot (39.1%), 3 flagged and 11 missed, all misses after the local-oscillator
  step of superframe 7, which turned the stream into partly unerased noise (`make
  target2`). Targets 1 and 3 are not measured. Targets 1 and 2 put the whole
  linewidth of 0.001 of the symbol rate on the transmit laser, because with half of
  it in the local oscillator the float model itself stays above BER 1e-3 at
  20,000 ps/nm.
- `make test` meets the aim of 15 minutes on eight cores only with a warm compiler
  cache: `bash .ci/run` on a clean clone here took 514 s for `make test` with JOBS 7
  and the cache of earlier builds (lint 193 s, elab 198 s, mutants 159 s). From a
  cold cache it has not been timed, and its CPU time is estimated at 7,500 to 8,500
  seconds, most of it in the three top-level builds.
- Mutants: rows 1, 15 and 16 left the table because their lines are gone, and no
  replacements have been drawn, so the table holds 27 rows. Rows 24 and 31 are
  waived.
- Layout: no block has reached the end of the flow. pdsp_eq at LANES 2 and EQ_TAPS 3
  is about 360,000 cells and pdsp_cdc at LANES 2 and CDC_POINTS 64 runs Yosys out of
  memory (3.3 GB after 36 minutes in techmap). Both are mostly multipliers that work
  at full width every clock, so the reduced sizes cannot come under 40,000 cells at
  the specified throughput (see "Stores and size" in the eq and cdc sections).
  `make synth` has not been run for every unit, and no 384 MHz timing is closed.
- pdsp_cdc keeps its own CORDIC and sine table beside pdsp_cordic_vec and
  pdsp_sincos, because they cannot meet its coefficient accuracy.
- `ingress_frozen_clean` passes with a thin margin (−25.4 dB against −25 dB) on one
  seed.
- The LOS window resets to 16 clocks so that LOS is asserted before the first dark
  symbols leave frame. That the dark stretch is erased in every build is worked out
  from the unit latencies, not measured at the top level.
- `make elab` reads every build at LANES 4 and CDC_POINTS 64, because Yosys runs
  out of memory on the full-size transforms.
- Coverage is not collected, and `make formal` runs outside CI.
- pdsp_egress supports up to 80 lanes.
- pdsp_cdc bypass forces zero dispersion rather than a bit-exact delay.
- The gate-level check from unknown state in Icarus has not been run.
