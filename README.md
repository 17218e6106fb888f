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
  Gardner-type detector taken from the clock-tone matrix's determinant, a PI loop
  over ±100 ppm and a gearbox into full words.
- 2x2 butterfly equalizer with 15 T/2-spaced taps per filter, CMA then
  decision-directed LMS, block-averaged updates, leakage, divergence restart and a
  singularity re-seed.
- Carrier path after "Frequency and Phase Estimation for Coherent QPSK Transmission
  With Unlocked DFB Lasers": the angle-difference frequency estimator taken about
  its own estimate, with fast mode, a-posteriori mode, bound restart and a step
  flag, the weighted 11-symbol phase window with per-tap frequency compensation,
  and a parallel unwrap proved equal to the serial recursion.
- Superframe lock on headers over four rotations and a polarization swap, pilot
  slip correction and erasure, and a stream with an elastic buffer, exact
  per-superframe counts and overflow accounting.
- Recovery sequencer with a CD scan, per-stage watchdogs and escalation, and a link
  monitor with EVM, tap moments, counters and a 4,096-symbol capture RAM.
- `ENABLE_CDC` and `ENABLE_MON` remove pdsp_cdc and pdsp_mon.

## Build and test

The checks need Verilator 5, slang, Yosys with `read_slang`, Verible and Python 3
with NumPy and SciPy. `bash .ci/run` installs the Python packages and runs what CI
runs.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, no-cdc and no-mon builds, and a Verible format check |
| `make elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the tests marked `ci` in `dv/tests.list`: every unit's tests at 16 lanes in each build option, `egress_lanes_80`, the six 16-lane main-path top-level tests and `top_lanes80` |
| `make regress` | every test of `dv/tests.list`, with the result of each written into the test plan |
| `make formal` | SymbiYosys proof of the parallel unwrap at four lanes |
| `make mutants` | the rows of the mutant table in `dv/mutants` for the units in `MUTANT_UNITS`, each applied to a copy and run against its tests |
| `make target1`, `target2`, `target3` | the long measurements of the three targets |
| `make pnr` | pdsp_eq and pdsp_cdc through OpenROAD-flow-scripts on ASAP7 at reduced sizes |
| `make synth` | synthesis and timing per unit |

CI runs `make lint`, `make elab`, `make test` and `make mutants`, in that order.

## Measured results

Every figure below was measured here by the make target named beside it. The
unit-test row is from this tree. The other rows were measured on the tree before
the latest changes to csr, frame, acq, ingress and unwrap (see the known issues).
The three targets of the requirements have not been measured yet.

| result | figure | measured by |
| --- | --- | --- |
| unit tests of the CI set | all pass | `make test` (the unit tests marked `ci`) |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | BER 5.8e-6 without cdc, 1.17e-5 with cdc, no erasures, exact superframe counts | `make test` (`top_basic_nocdc`, `top_basic`) |
| end to end, 80 lanes, every register at reset | BER 1.36e-5, no erasures | `make test` (`top_lanes80`) |
| end to end at ±100 ppm, 16 lanes | 2 and 6 bit errors in 515,088 bits, no erasures | `make test` (`top_ppm_pos`, `top_ppm_neg`) |
| end to end at an IF of ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 2 bit errors in 515,088 bits each, no erasures | `make test` (`top_if_pos`, `top_if_neg`) |
| unwrap prefix against the serial recursion | proved at four lanes, unbounded (abc pdr) | `make formal` |
| elastic buffer depth within the FEC stall contract | 70 beats at 80 lanes, 75 at 16 lanes by worst-case analysis, default max(80, 72 + 96/LANES) | `dv/unit/egress/egress_depth.py`, `make test` (`egress_stall_limit`) |
| equalizer update latency | at most 30 clocks against the 32-clock budget, with the feedback path modelled | `make test` (`eq_adapt`) |
| carrier latencies | foe 6, cpe 9 after the next beat, unwrap feedback 3 clocks | `make test` (`carrier_*`) |
| cdc against a linear convolution of the whole stream | −38.6 dB at ±20,000 ps/nm, 16 and 80 lanes | `make test` (`cdc_unit_16`, `cdc_unit_80`) |
| timing detector gain under DGD at 45° | +0.08 dB at 16 ps, +0.09 dB at 49.5 ps against zero DGD | `make test` (`tr_dgd`) |
| target 1, fixed-point penalty | not measured | `make target1` |
| target 2, slips and steps corrected by the second pilot | not measured | `make target2` |
| target 3, penalty at 100 krad/s and 50 ps DGD | not measured | `make target3` |

Layout has not reached the end of the flow for any block (ASAP7, 2,604 ps).

| block | size | cells | area (µm²) | worst setup slack, slow corner, before placement | measured by |
| --- | --- | --- | --- | --- | --- |
| pdsp_eq | LANES 2, EQ_TAPS 3 | 359,795 | 45,801 with eight 64x64 register-file macros | −287 ps | `make pnr-eq` (synthesis step) |
| pdsp_cdc | LANES 2, CDC_POINTS 64 | synthesis not finished after 50 minutes | | | `make pnr-cdc` |

pdsp_eq and pdsp_cdc go through the flow unit by unit from one configuration and
SDC in `syn/` (`make pnr`), and `make pnr` fails unless every net is routed with no
DRC violation and no negative setup or hold slack at the slow and fast corners.
`make synth` takes every unit through synthesis and timing and has not been run.

## Known issues

Each item is a test that fails or has not run, a target not yet met or measured,
or a feature or check not yet built. Tests marked `known` in `dv/tests.list` run in
`make regress` and are reported without failing it.

- The latest changes have not run at the top level: the lane-derived reset values
  of csr and its sign-extended status fields, the default elastic buffer depth, the
  ingress DC estimate, frame's new slip rule and per-clock decision counts, the
  sequencer's frame restart at LOS, unwrap's arithmetic shift of its SNR
  statistics, and the top-level scoreboard's per-symbol rule for rotated runs and
  event outcomes. `make lint`, `make elab` and every unit test of the CI set pass
  on it. Its top-level tests, the CI ones included, have not run here.
- `top_random_1`, `top_random_2` and `top_random_3` stay known. In the last full run
  `top_random_2` and `top_random_3` left one to three pilot intervals per
  superframe rotated and unflagged, and the cause has not been found. The random
  tests now also draw the local oscillator's share of the linewidth, so their
  channels differ from that run.
- The timing loop does not lock in `tr_channel_pos` (+100 ppm, roll-off 0.1, 14 dB,
  20 ps DGD) and `tr_channel_neg` (−83 ppm, roll-off 0.05, 12 dB, 40 ps DGD). A
  detector block of 512 samples is too short for these channels, so the mean error
  per block stays above the lock threshold and the ratio walks to its clamp. This
  is the drift seen in `top_random_2`. Averaging the clock-tone matrix over several
  blocks is the planned fix.
- New top-level tests that have not run yet, all known: `top_random_far_4` to `_7`,
  `top_random_far_80`, `top_foe_restart`, `top_foe_alias`, `top_lo_step_pos`,
  `top_lo_step_neg`, `top_tx_step_cd`, `top_acq_scan_pos`, `top_acq_scan_neg`,
  `top_acq_los`, `top_acq_diverge`, `top_acq_alias`, `top_acq_frame_loss`,
  `top_acq_cma_watchdog` and `top_mon_capture`. Where a random draw puts a large
  share of the linewidth in the local oscillator, the float model's own floor is
  above the BER bound of these tests.
- `top_freq_step` fails: BER 3.9e-5 against its bound of 3.4e-5, and two intervals
  of superframe 8 left rotated and unflagged in the last full run. The cause is not
  confirmed. One candidate is the fast-mode threshold of pdsp_foe, which counts whole
  angle steps, so a ±300 MHz step never enters fast mode.
- pdsp_foe raises the step flag on a beat whose mean difference shows a step or
  whose estimate sits at the bound, but not on every beat after a restart by the
  sequencer or after a loss of lock, so slips after such a restart can reach
  payload before a pilot corrects them.
- The ten top-level tests `top_nocdc`, `top_nomon`, `top_slip_pilot`,
  `top_y_onto_x`, `top_stall_wrap`, `top_overflow`, `top_rst`, `top_rst_stall`,
  `top_dprst` and `top_dprst_stall` are still marked known, because no full run of
  this tree has passed them.
- After a loss of signal, noise from up to two LOS windows before LOS is detected
  is delivered without erasure. From the LOS edge on, the sequencer restarts the
  frame search and the rest of the superframe is erased.
- A lock loss leaves a gap in the delivered superframes without `tuser[1]`, as the
  specification states. `top_random_1` and `top_random_3` reported such a gap as an
  error in the last full run, which points at the scoreboard.
- The chain tests against the bit-true model (`chain_*`) stay known. In
  `chain_basic` unwrap's LLRs fell one count below the model's from block 266,
  which the arithmetic shift in unwrap's SNR statistics is meant to fix. That has
  not been run, and neither have the new chain scenarios.
- `make test` time has not been measured on this tree, and `make regress` has not
  run on it, so the results table of the test plan is empty.
- Mutants: CI runs the rows of acq, mon, egress, tr, eq, cdc and cpe. The rows of
  csr, ingress, unwrap and frame have not been run on this tree's RTL, and foe's row
  20 survives, so those units stay out of CI. Row 1 left the table because its line
  changed, and no replacement has been drawn. Rows 24 and 31 are waived.
- Layout: pdsp_eq at LANES 2 and EQ_TAPS 3 is 359,795 cells. Per-module synthesis
  puts most of it in pdsp_eq_tap (about 11,000 generic cells each with two update
  lanes, twelve of them), from the gradient multipliers and the wide step and leak
  shifts. Getting under 40,000 cells needs the update shared across the block
  period. pdsp_cdc did not finish synthesis. The path from `mu_dd_shift` into the
  tap update misses by 287 ps before placement, and configuration fields feed wide
  shifts in the same clock in foe, ingress, tr, unwrap and mon too. `make synth` has
  not been run, and no 384 MHz timing is closed.
- The block has four sine and cosine tables, three CORDICs and two adder trees
  where one of each would serve.
- Targets 1, 2 and 3 are not measured. Targets 1 and 2 put the whole linewidth of
  0.001 of the symbol rate on the transmit laser, because with half of it in the
  local oscillator the float model itself stays above BER 1e-3 at 20,000 ps/nm.
- `ingress_frozen_clean` passes with a thin margin (−25.4 dB against −25 dB) on one
  seed.
- The CD scan's accuracy (within the fine step for a coarse step up to about
  2,000 ps/nm) is worked out from the form of the metric, not measured.
- `make elab` reads every build at LANES 4 and CDC_POINTS 64, because Yosys runs
  out of memory on the full-size transforms.
- Coverage is not collected, and `make formal` runs outside CI.
- pdsp_egress supports up to 80 lanes.
- pdsp_cdc bypass forces zero dispersion rather than a bit-exact delay.
- The gate-level check from unknown state in Icarus has not been run.
