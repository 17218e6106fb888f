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
| `make test` | every test of `dv/tests.list`, unit and top level |
| `make formal` | SymbiYosys proof of the parallel unwrap at four lanes |
| `make mutants` | the mutant table of `dv/mutants`, each applied to a copy and run against its tests |
| `make target1`, `target2`, `target3` | the long measurements of the three targets |
| `make pnr` | pdsp_eq and pdsp_cdc through OpenROAD-flow-scripts on ASAP7 at reduced sizes |
| `make synth` | synthesis and timing per unit |

The test command of CI is `make test`, after `make lint` and `make elab`.

## Measured results

Every figure below was measured here by the make target named beside it. The
three targets of the requirements have not been measured yet.

| result | figure | measured by |
| --- | --- | --- |
| unit tests | all pass except `ingress_frozen_clean` (listed below) | `make test` |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | BER 5.8e-6 without cdc, 1.17e-5 with cdc, no erasures, exact superframe counts | `make test` (`top_basic_nocdc`, `top_basic`) |
| end to end, 80 lanes, every register at reset | BER 1.36e-5, no erasures | `make test` (`top_lanes80`) |
| end to end at ±100 ppm, 16 lanes | 2 and 6 bit errors in 515,088 bits, no erasures | `make test` (`top_ppm_pos`, `top_ppm_neg`) |
| end to end at an IF of ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 2 bit errors in 515,088 bits each, no erasures | `make test` (`top_if_pos`, `top_if_neg`) |
| unwrap prefix against the serial recursion | proved at four lanes, unbounded (abc pdr) | `make formal` |
| elastic buffer depth within the FEC stall contract | 70 beats at 80 lanes, 75 at 16 lanes by worst-case analysis, default 80 | `dv/unit/egress/egress_depth.py`, `make test` (`egress_stall_limit`) |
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

Each item is a test that fails, a target not yet met or measured, or a feature or
check not yet built. Tests marked `known` in `dv/tests.list` run in `make test`
and are reported without failing it.

- Top-level tests other than `top_basic_nocdc`, `top_basic`, `top_lanes80`,
  `top_ppm_pos`, `top_ppm_neg`, `top_if_pos` and `top_if_neg` are marked known. `top_random_2` and `top_random_3` (linewidth near 1e-3 of the
  symbol rate, 12 to 18 dB, CD 12,000 to 19,000 ps/nm) leave one to three pilot
  intervals per superframe rotated and unflagged, and the timing loop in
  `top_random_2` (−83 ppm) drifts. `top_random_1` and `top_random_3` report a gap
  after LOS without a truncation flag, which may be a scoreboard fault. The others
  have not been run since the register reset values were corrected.
- The chain tests against the bit-true model (`chain_*`) fail and are marked
  known. The unwrap SNR scale differs from the specification by a few counts after
  4,256 beats, giving LLRs one count off. The frame index of the first delivered
  beat differs from the model. `chain_step_iso` never reaches frame lock with its
  stimulus.
- `ingress_frozen_clean`: with the loops frozen at half input amplitude, lane 0
  is −22.1 dB against the clean signal where the bound is −25 dB, from the DC
  estimate's own noise.
- Targets 1, 2 and 3 are not measured. With half the linewidth in the local
  oscillator, the float model itself stays above BER 1e-3 at 20,000 ps/nm, because
  the oscillator's phase noise is turned into amplitude noise by the CD
  compensation. The share of linewidth that the target conditions assume is open.
- Layout: pdsp_eq at LANES 2 and EQ_TAPS 3 is 359,795 cells, nine times the
  40,000-cell aim, and misses setup by 287 ps before placement on a path from the
  step-size configuration into the tap update. pdsp_cdc did not finish synthesis.
  `make synth` has not been run. No 384 MHz timing is closed.
- `make elab` reads every build at LANES 4 and CDC_POINTS 64, because Yosys runs
  out of memory on the full-size transforms.
- `make mutants` is not yet part of CI: rows 15, 20 and 31 survive, row 24 is waived
  (see `dv/mutants/README.md`).
- Coverage is not collected, and `make formal` runs outside CI.
- `make test` takes about an hour on eight cores, against the ten-minute aim.
- pdsp_egress supports up to 80 lanes. Below 16 lanes the default depth of 80 does
  not hold the stall contract.
- pdsp_frame still lets three rare slip patterns out unflagged (listed under its
  limits in the specification), and above 64 lanes two slip decisions in one beat
  give one event pulse, so the counters undercount.
- pdsp_cdc bypass forces zero dispersion rather than a bit-exact delay.
- A restart of foe during traffic causes quadrant slips while its estimate
  restarts from zero, and no test checks the lock-lost pulses of foe.
- Signed status fields read back zero-extended over APB.
- Not yet written: the top-level test of a commit after a scan, the local
  oscillator step at full dispersion, the acquisition and LOS tests of the
  sequencer at the top level, and the capture test of the monitor at the top level.
- The gate-level check from unknown state in Icarus has not been run.
