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
  retuning. The response and its band mask are centred on the carrier, whose bin cdc
  measures from the lag-one autocorrelation of its input before the CD scan.
- Timing recovery with a cubic Farrow interpolator, a polarization-diverse
  Gardner-type detector taken from the clock-tone matrix's determinant on band-edge
  filtered samples and averaged over 2,048 detector samples per update, a PI loop
  over ±100 ppm that narrows in two steps once locked, retries its frequency pull-in
  when it stays unlocked, and holds through silence, and a gearbox into full words.
- 2x2 butterfly equalizer with 15 T/2-spaced taps per filter, CMA then
  decision-directed LMS, block-averaged updates, leakage, divergence restart, a
  singularity re-seed, and a move of all taps by whole positions when the symbols
  jump by half a symbol.
- Carrier path after "Frequency and Phase Estimation for Coherent QPSK Transmission
  With Unlocked DFB Lasers": the angle-difference frequency estimator taken about
  its own estimate, with fast mode, a-posteriori mode and bound restart, and a step
  flag on the beats whose rotation the estimator cannot vouch for (from a restart
  until the estimate settles, at the bound, and from a step above the step level
  until it settles, or from a windowed step detector that sees a step beyond the
  estimator's reach within a few beats), the weighted 11-symbol phase window with
  per-tap frequency compensation, and a parallel unwrap proved equal to the serial
  recursion.
- Superframe lock on headers over four rotations and a polarization swap, pilot
  slip correction and erasure, a pilot position search that follows a move of the
  symbols by up to two positions while locked, erasure of a superframe whose header
  is missed and of the beats ahead of a rising step flag, and a stream with an
  elastic buffer, exact per-superframe counts and overflow accounting.
- Recovery sequencer with a CD scan under one mask for every candidate, per-stage
  watchdogs and escalation, and a link monitor with EVM, tap moments, counters and a
  4,096-symbol capture RAM.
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
| `make elab` | Yosys reads each build at 4 lanes and 64 cdc points, and each unit of `ELAB_UNITS` alone at its shipped size without flattening, and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the tests marked `ci` in `dv/tests.list`: every unit's tests at 16 lanes in each build option, `egress_lanes_80`, the 16-lane chain tests against the bit-true model, the top-level scoreboard's self-test, the six 16-lane main-path top-level tests and `top_lanes80` |
| `make regress` | every test of `dv/tests.list`, with the result of each written into the test plan |
| `make formal` | SymbiYosys proofs at small sizes: the parallel unwrap, egress buffer bounds and symbol order, gearbox order, the csr commit, frame lock progress and the acq watchdogs |
| `make coverage` | `make test COVERAGE=1`, then `make coverage-report`, which prints the line, branch and bin figures of each unit and every bin never hit, and fails below 90% of lines or branches or on a bin never hit |
| `make mutants` | the rows of the mutant table in `dv/mutants` for the units in `MUTANT_UNITS`, each applied to a copy and run against its tests |
| `make target1`, `target2`, `target3` | the long measurements of the three targets, with `PDSP_LAUNCH` in the environment put in front of each build and simulation they start |
| `make pnr` | every module of pdsp_eq and pdsp_cdc at the shipped parameters through OpenROAD-flow-scripts on ASAP7, smallest first (`make pnr-<run>` takes one) |
| `make synth` | synthesis and timing per unit at 80 lanes, pdsp_eq at 2 lanes and 3 taps and pdsp_cdc at 2 lanes and 64 points, plus one equalizer lane slice and one transform stage at full width (`make synth-<unit>` takes one, `SYNTH_PARAMS` sets its size) |
| `make gatesim` | synthesizes pdsp_csr and pdsp_egress at 4 lanes and checks in Icarus that every control output is known after reset from unknown state |

CI runs `make test` with `make lint`, `make elab` and `make formal` beside it, and
`make mutants` once the unit testbenches are built, and fails when any step fails.
`make coverage` is not part of CI yet (see "Known issues").

## Measured results

Every figure below was measured here by the make target named beside it, on this
tree unless the row says otherwise.

| result | figure | measured by |
| --- | --- | --- |
| unit tests and chain tests of the CI set | 105 of 105 pass (104 in `.ci/run`, and `top_lanes80` once more after its stimulus grew to 12 superframes) | `make test` |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | 1 bit error in 515,088 with cdc and 1 without, no erasures, exact superframe counts | `make test` (`top_basic`, `top_basic_nocdc`) |
| end to end, 80 lanes, every register at reset | 4 bit errors in 515,088 bits, no erasures | `make test` (`top_lanes80`) |
| end to end at ±100 ppm, 16 lanes | 0 and 1 bit errors in 515,088 bits, no erasures | `make test` (`top_ppm_pos`, `top_ppm_neg`) |
| end to end at an IF of ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 1 and 1 bit errors in 515,088 bits, no erasures | `make test` (`top_if_pos`, `top_if_neg`) |
| laser steps of the corner case, 16 lanes | both steps flagged by foe's flag on followed steps, no rotated run | `make regress` (`top_freq_step`) |
| forced restart of foe in tracking, 16 lanes | no rotated run, frame lock held | `make regress` (`top_foe_restart`) |
| random channels at 16 lanes with LOS | seeds 1 and 3 pass, no rotated run | `make regress` (`top_random_1`, `top_random_3`) |
| sequencer paths at the top level | every watchdog, both escalations, a held stage, LOS with the scan skipped, a commit after the scan, divergence, frame loss and a step beyond π/4T pass | `make regress` (`top_acq_*`) |
| foe on a ±300 MHz step at reset configuration, 12 dB | flagged from 32 to 527 beats after the step, estimate within the fast threshold 256 to 272 beats after it, no rotation change outside frame's erasure | `make test` (`carrier_step_small`) |
| foe on steps of +2.5, −1 and +7 GHz | flagged 7 to 9 beats after the step, no unflagged beat off afterwards | `make test` (`carrier_step_large`) |
| foe on steps of 0.3 to 7 GHz both ways within ±3.5 GHz, 11.1 dB, 16 lanes | 0.3 GHz flagged 36 beats after the step against 47 stated, the others 7 to 10 beats after it against 12 stated, no rotation change or off beat outside frame's erasure (reach 52 beats) up to the end of the flag episode | `make test` (`carrier_step_sweep`) |
| foe on steps of 0.3 to 7 GHz both ways within ±3.5 GHz, 11.1 dB, 80 lanes | 0.3 GHz flagged 36 beats after the step against 47 stated, the others 4 to 6 beats after it against 6 stated, no rotation change or off beat outside frame's erasure (reach 52 beats) | `make regress` (`carrier_step_sweep_80`) |
| receiver slips around a ±300 MHz step from zero, 11.1 dB, linewidth 0.001, 16 lanes | 5 rotation changes in the 400 beats after each step, all inside frame's erasure, flag 384 and 416 beats long, 20 and 17 rotation changes in about 7,600 beats after the flag against 16 and 15 in 7,700 before the step | `make test` (`carrier_slip_probe`) |
| CD scan from reset on a +20,000 and a −20,000 ps/nm channel, 16 lanes, linewidth on the transmit laser | ends at +20,000 and −20,000 exactly (+19,500 before the common scan mask), then 2 and 4 bit errors in 1,287,720 bits and no erasure over five superframes with a commit among them | `make regress` (`top_acq_scan_pos_tx`, `top_acq_scan_neg_tx`) |
| CD scan from reset at −20,000, −12,000, 0, +7,000 and +20,000 ps/nm, 16 lanes | every scan ends on the channel's dispersion, no erasure in the two superframes scored | `make regress` (`top_acq_scan_sweep_*`) |
| end to end at IF ±3.507 GHz and 20,000 ps/nm, 16 lanes, linewidth on the transmit laser | 15 and 11 bit errors in 515,088 bits (limit 17.7), no erasures, with the CD mask centred on the carrier bin | `make regress` (`top_if_pos_cd`, `top_if_neg_cd`) |
| oscillator step of +300 MHz at 20,000 ps/nm, 16 lanes | link back 5,264 symbols after the step against 8,816 stated, nothing erased after that | `make regress` (`top_lo_step_pos`) |
| foe capture at 200 MHz and ±3.5 GHz | settled 288, 1,440 and 1,392 beats after reset, no flag after that | `make test` (`carrier_capture`) |
| frame after a move of ±1 and ±2 symbols while locked | last erasure 798 to 862 symbols after the move at 16 lanes and 1,054 to 1,182 at 80, against 1,104 and 1,424 stated | `make test` (`frame_moves`), `make regress` (`frame_moves_80`) |
| timing lock at roll-off 0.05, 12 dB, 40 ps DGD, ±3.5 GHz, ±100 ppm | locked at 16 and 80 lanes | `make test` (`tr_channel_if_pos`, `tr_channel_if_neg`), `make regress` (`tr_lanes80_rolloff_*`) |
| mutant table, every unit in CI | 28 of 30 rows killed or proved equivalent, rows 24 and 31 waived | `make mutants` |
| unwrap prefix against the serial recursion | proved at four lanes, unbounded (abc pdr) | `make formal` |
| egress buffer never written when full or read when empty | proved at 2 lanes and depth 2, unbounded (k-induction) | `make formal` |
| egress symbols leave once, in order, with their values | proved at 2 lanes and depth 2, bounded at 16 clocks | `make formal` |
| gearbox passes every interpolated sample once and in order | proved at 1 lane, unbounded (k-induction) | `make formal` |
| csr configuration commits every field in one clock | proved, unbounded (abc pdr) | `make formal` |
| frame lock judges each expected header within `SF_LEN / LANES + 1` steps | proved at 16 lanes without moves, unbounded (k-induction) | `make formal` |
| acq stage, scan step or watchdog event within `watchdog + settle + 2` clocks | proved with both limits below 16, unbounded (abc pdr) | `make formal` |
| elastic buffer depth within the FEC stall contract | 70 beats at 80 lanes, 75 at 16 lanes by worst-case analysis, default max(80, 72 + 96/LANES) | `dv/unit/egress/egress_depth.py`, `make test` (`egress_stall_limit`) |
| equalizer update latency | at most 30 clocks against the 32-clock budget, with the feedback path modelled | `make test` (`eq_adapt`) |
| cdc against a linear convolution of the whole stream | −38.6 dB at ±20,000 ps/nm, 16 lanes | `make test` (`cdc_unit_16`) |
| cdc coefficients from the shared sine table, 20 fills, six of them with a carrier bin | 1.11 LSB worst error against a bound of 4 | `make test` (`cdc_coef_16`) |
| cdc carrier bin, QPSK at Es/N0 10 dB and 20,000 ps/nm, IF 0, ±1.0, ±1.7 and ±3.5 GHz, 16 lanes | equal to the rule in every measurement, at most one bin (60 MHz) from the carrier | `make test` (`cdc_carrier_16`) |
| timing detector gain under DGD at 45° | +0.09 dB at 16 and 49.5 ps against zero DGD | `make test` (`tr_dgd`) |
| target 1, fixed-point penalty | no figure on this tree. With the mask centred on the carrier bin, the timing loop now locks at IF ±3.5 GHz on ±20,000 ps/nm. On a merge of the cdc change at commit c594310 (before the sequencer's wait for the new bank with the scan skipped) with the float model's carrier bin, the four channels at IF ±3.5 GHz gave −0.00 dB (+20,000 ps/nm, +3.5 GHz), −0.15 dB (+20,000, −3.5 GHz), +0.10 dB (−20,000, +3.5 GHz) and +0.21 dB (−20,000, −3.5 GHz), one seed with 7 superframes scored per point. The two channels at IF 0 gave −0.03 dB (+20,000) and −0.18 dB (−20,000) on the RTL before the foe, frame, tr and eq changes of the previous tree. The largest of the six, +0.21 dB, is within the 0.3 dB of the target, but the points come from three trees and none from this one. Erasures count as half wrong on both sides, and the test plan gives every point with its erased fraction | `make target1 TARGET_ARGS="--channels 20000:3500,20000:-3500,-20000:3500,-20000:-3500 --snrs 12,13 --superframes 12 --split-share 0"` on that merge; IF 0 as before: `TARGET_ARGS="--superframes 16 --snrs 12,13 --channels 20000:0"` and `"--superframes 8 --snrs 11,12 --channels -20000:0"` |
| target 2, slips and steps corrected by the second pilot | not met: 76.3% (193 of 253 delivered events), 51 flagged, 9 missed, 7 not delivered, of 260 events in five of the six simulations, at 10.73 dB (the script's float crossing of BER 1e-3). The simulation of seed 7 did not run, because the script's time-out ended it while it waited in the job queue. Run afterwards with the script's plusargs, it brings the six to 77.6% (235 of 303), 58 flagged, 10 missed. No laser step is corrected, because every followed step is flagged, and the slips alone reach 91.9% | `make target2 TARGET_ARGS="--jobs 2"` |
| target 3, added penalty at 100 krad/s and 50 ps DGD | not met as a figure, the IF ±3.5 GHz channels as target 1. At IF 0 the RTL crossed BER 1e-3 at 12.39 dB against 12.54 dB static on +20,000 ps/nm (−0.15 dB) and at 11.99 dB against 11.78 dB on −20,000 ps/nm (+0.21 dB), against 0.5 dB, one attempt | `make target3 TARGET_ARGS="--superframes 8 --snrs 11,12 --channels 20000:0,-20000:0"`, on the RTL before this tree's foe, frame, tr and eq changes |

## Synthesis and layout

We run the stock OpenROAD-flow-scripts on ASAP7 with the single clock at 384 MHz
(2,604 ps), from one configuration (`syn/config.mk`) and one SDC
(`syn/constraint.sdc`). Every port has a maximum delay of 30% and a minimum delay
of 5% of the period, and the clock has 50 ps of uncertainty. Synthesis slack is at
the slow corner on data pins only, before placement, because the reset net has no
buffer tree yet. Hold is repaired to 20 ps above zero at clock tree synthesis and
global routing, because detailed routing took the last 0.86 ps of pdsp_eq_cma at
the fast corner when the repair stopped at zero.

### Layout

pdsp_eq and pdsp_cdc are mostly multipliers that work at full width every clock, so
no reduced size comes near 40,000 cells (pdsp_eq at 2 lanes and 3 taps synthesizes
to 360,590). Both units go through the flow module by module at the shipped
parameters (80 lanes, 15 taps, 1,024 points), and a module past 40,000 cells goes
through as its children. `make pnr-<run>` lays out one module and fails unless every
net is routed, the router reports no DRC violation, and neither setup nor hold slack
is negative at the slow (WC) or fast (BC) corner (`syn/check_layout.py`). `make pnr`
runs them all, smallest first. Layout runs one module at a time here, so only some
of the runs below have started, and the layouts of earlier trees were not repeated. Cells and area come from the synthesis step, and the
slack of a passed run is after routing.

| run | module and parameters | cells | area (µm²) | slack | outcome |
| --- | --- | --- | --- | --- | --- |
| `make pnr-eq_tap` | pdsp_eq_tap, 8 update lanes, tap reset 0 | 35,495 | 4,343 | WC setup +358 ps after synthesis, worst setup +282.5 ps and worst hold +3.2 ps over both corners after global routing | not finished: killed twice when the machine ran out of memory in detailed routing, the second time (without the hold margin) at 10% of the first iteration with no violation so far and 3.5 GB in the router |
| `make pnr-eq_ref_rom` | pdsp_eq_ref_rom | 714 | 72 | setup +169.6 ps WC and +608.2 ps BC, hold +341.3 ps WC and +270.1 ps BC | passed: every net routed, no router violation |
| `make pnr-eq_err_sum` | pdsp_adder_tree, the error power sum of pdsp_eq_adapt (16 terms, 27 to 31 bits) | 2,222 | 318 | setup +984.3 ps WC and +1,409.3 ps BC, hold +7.8 ps WC and +23.1 ps BC | passed: every net routed, no router violation |
| `make pnr-eq_cma` | pdsp_eq_cma | 4,610 | 554 | setup +613.6 ps WC and +1,252.6 ps BC, hold +32.5 ps WC and +19.1 ps BC | passed at the second attempt, with the hold margin: every net routed, no router violation (the first ended at −0.86 ps BC hold) |
| `make pnr-cdc_cmul_coef` | pdsp_cdc_cmul, 12-bit coefficient, shift 11 (bin product) | 5,726 | 691 | setup +567.2 ps WC and +1,217.6 ps BC, hold +51.6 ps WC and +9.2 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_cmul` | pdsp_cdc_cmul, 16-bit twiddle, shift 14 | 7,844 | 947 | setup +374.0 ps WC and +1,131.7 ps BC, hold +54.4 ps WC and +23.5 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_cos_table` | pdsp_cos_table, 13-bit values | 619 | 63 | setup +383.3 ps WC and +713.5 ps BC, hold +295.9 ps WC and +250.1 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_sincos` | pdsp_sincos_reg, 16-bit angle, 14-bit output | 5,721 | 640 | WC setup +420 ps after synthesis (`make synth-cdc_sincos`) | not started |
| `make pnr-eq_slice_product` | pdsp_eq_slice_product, one tap of one filter | 4,267 | 520 | WC setup +732 ps after synthesis (`make synth-eq_slice_product`) | not started |
| `make pnr-eq_check_square` | pdsp_eq_check_square, one tap | 3,674 | 430 | WC setup +664 ps after synthesis (`make synth-eq_check_square`) | not started |
| `make pnr-eq_check_energy` | pdsp_adder_tree, tap energy of pdsp_eq_check (120 terms, 32 to 40 bits) | 21,657 | 3,054 | WC setup +414 ps after synthesis (`make synth-eq_check_energy`) | not started |
| `make pnr-eq_check_dc` | pdsp_adder_tree, a DC gain of pdsp_eq_check (15 terms, 16 to 20 bits) | 1,416 | 196 | setup +1,033.9 ps WC and +1,434.2 ps BC, hold +41.5 ps WC and +19.5 ps BC | passed: every net routed, no router violation |
| `make pnr-eq_slice_sum` | pdsp_adder_tree, an output sum of pdsp_eq_slice (60 terms, 26 to 32 bits) | not synthesized | | | not started |
| `make pnr-cdc_sdf_lane_fft0` | pdsp_cdc_sdf_lane, delay 2, DIF, forward | 1,010 | 146 | setup +1,233.9 ps WC and +1,529.1 ps BC, hold +28.2 ps WC and +17.8 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_sdf_lane_fft1` | pdsp_cdc_sdf_lane, delay 1, DIF, forward, scaled | 1,100 | 147 | setup +1,199.1 ps WC and +1,511.7 ps BC, hold +26.1 ps WC and +16.6 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_sdf_lane_ifft0` | pdsp_cdc_sdf_lane, delay 1, DIT, inverse | 912 | 129 | setup +1,184.5 ps WC and +1,509.0 ps BC, hold +26.2 ps WC and +16.8 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_sdf_lane_ifft1` | pdsp_cdc_sdf_lane, delay 2, DIT, inverse, scaled | 1,153 | 163 | setup +1,168.3 ps WC and +1,499.2 ps BC, hold +32.5 ps WC and +17.2 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_spatial_lane_45` | pdsp_cdc_spatial_lane, difference lane, twiddle at 45° | 4,439 | 545 | WC setup +946 ps after synthesis (`make synth-cdc_spatial_lane_45`) | not started |
| `make pnr-cdc_block_window` | pdsp_cdc_block_window, 6 samples | 387 | 68 | WC setup +1,648 ps after synthesis (`make synth-cdc_block_window`) | failed in clock tree synthesis: 120 flop inputs of its shift register were below the 20 ps hold margin (none below zero), and the repair reached its default cap of hold buffers (20% of the instances). The cap is now raised for the CTS and global route repairs (`syn/hold_repair.tcl`), and the run has not been repeated |
| `make pnr-cdc_block_feed` | pdsp_cdc_block_feed, 4 slots | 411 | 58 | setup +1,458.3 ps WC and +1,640.3 ps BC, hold +38.9 ps WC and +22.9 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_outbuf_round` | pdsp_cdc_outbuf_round | 121 | 13 | setup +697.1 ps WC and +851.4 ps BC, hold +300.8 ps WC and +254.1 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_outbuf_lane` | pdsp_cdc_outbuf_lane, 4 beats | 810 | 125 | setup +1,386.2 ps WC and +1,604.4 ps BC, hold +32.6 ps WC and +17.9 ps BC | passed: every net routed, no router violation |
| `make pnr-cdc_bank_lane` | pdsp_cdc_bank_lane, 4 slots, 8 writers | not synthesized | | | not started |
| `make pnr-cdc_coef` | pdsp_cdc_coef, 256 points per clock | not synthesized | | | not started |
| `make pnr-cdc_carrier` | pdsp_cdc_carrier, 80 lanes, 1,024 points | not synthesized | | | not started |

These modules go through as their children and have no run of their own:

| module | children with a run |
| --- | --- |
| pdsp_eq, pdsp_eq_adapt (60 taps) | pdsp_eq_slice's and pdsp_eq_check's children, `eq_tap`, `eq_cma`, `eq_ref_rom`, `eq_err_sum` |
| pdsp_eq_slice (one output lane) | 60 × `eq_slice_product` (4 products of one tap), 4 × `eq_slice_sum` |
| pdsp_eq_check | 60 × `eq_check_square`, `eq_check_energy` (120 squares), 8 × `eq_check_dc` |
| pdsp_cdc_fft, pdsp_cdc_ifft and their stages | 256 × `cdc_sdf_lane_*` per delay feedback stage, 256 lane-network lanes per stage (`cdc_spatial_lane_45`), `cdc_cmul` |
| pdsp_cdc_bank (256 bank lanes) | `cdc_bank_lane` |
| pdsp_cdc_block | 160 × `cdc_block_window` (5 or 6 samples), 256 × `cdc_block_feed` |
| pdsp_cdc_outbuf | 256 × `cdc_outbuf_round`, 160 × `cdc_outbuf_lane` |

What these parents hold beyond their children is not laid out anywhere: the four
rounding stages of pdsp_eq_slice, the determinant, its square and the threshold
products of pdsp_eq_check, the valid and slot pipelines and twiddle tables of the
transform stages, and the write and read control of pdsp_cdc_outbuf. A lane-network
lane takes its twiddle as a constant, so its 256 lanes per stage are up to 256
different modules. `cdc_spatial_lane_45` is the lane with the twiddle at 45°, one of
those with a full multiply, and stands for the others only by that likeness.

pdsp_sincos is combinational, and alone the SDC's port budgets leave it 992 ps
against the 2,020 ps of the step interpolation of a 16-bit angle (−1,029 ps). Its one
user with that angle, pdsp_cdc_coef, now instantiates pdsp_sincos_reg, which holds
the angle and output registers that pdsp_cdc_coef had around it before, so the
coefficient latency is unchanged and `cdc_sincos` lays out the wrapper. The 10-bit
users (pdsp_cpe, pdsp_unwrap, pdsp_mon) read the table without a step and keep
pdsp_sincos.

### Synthesis

`make synth-<run>` synthesizes and times one unit or module, and `SYNTH_PARAMS` sets
its size. Rows without a note were run on this tree.

| unit or module | size | cells | area (µm²) | worst setup slack | measured by |
| --- | --- | --- | --- | --- | --- |
| pdsp_csr | LANES 80 | 10,161 | 1,422 | +455 ps | `make synth-csr SYNTH_PARAMS="LANES 80"` |
| pdsp_acq | full | 2,546 | 311 | +970 ps | `make synth-acq` (earlier tree) |
| pdsp_eq | LANES 2, EQ_TAPS 3 | 360,590 | 46,016 | +646 ps | `make synth-eq` (the same synthesis, as the first step of an earlier reduced-size layout run) |
| pdsp_eq_tap | 8 update lanes | 35,495 | 4,343 | +358 ps | `make synth-eq_tap` (as the first step of `make pnr-eq_tap`) |
| pdsp_eq_cma | full | 4,610 | 554 | +701 ps | `make synth-eq_cma` (as the first step of `make pnr-eq_cma`) |
| pdsp_eq_ref_rom | full | 714 | 72 | +411 ps | `make synth-eq_ref_rom` |
| pdsp_adder_tree (error power sum of pdsp_eq_adapt) | 16 terms | 2,222 | 318 | +943 ps | `make synth-eq_err_sum` |
| pdsp_eq_slice_product | one tap | 4,267 | 520 | +732 ps | `make synth-eq_slice_product` |
| pdsp_eq_check_square | one tap | 3,674 | 430 | +664 ps | `make synth-eq_check_square` |
| pdsp_adder_tree (tap energy of pdsp_eq_check) | 120 terms | 21,657 | 3,054 | +414 ps | `make synth-eq_check_energy` |
| pdsp_adder_tree (DC gain of pdsp_eq_check) | 15 terms | 1,416 | 196 | +1,016 ps | `make synth-eq_check_dc` |
| pdsp_cdc_cmul | 16-bit twiddle | 7,844 | 947 | +507 ps | `make synth-cdc_cmul` |
| pdsp_cdc_cmul | 12-bit coefficient | 5,726 | 691 | +669 ps | `make synth-cdc_cmul_coef` |
| pdsp_sincos | 16-bit angle, 14-bit output | 5,677 | 624 | −1,029 ps alone (combinational) | `make synth-cdc_sincos` (before the wrapper) |
| pdsp_sincos_reg | 16-bit angle, 14-bit output | 5,721 | 640 | +420 ps | `make synth-cdc_sincos` |
| pdsp_cos_table | 13-bit values | 619 | 63 | +644 ps | `make synth-cdc_cos_table` |
| pdsp_cdc_sdf_lane | delay 2, DIF | 1,010 | 146 | +1,205 ps | `make synth-cdc_sdf_lane_fft0` |
| pdsp_cdc_sdf_lane | delay 2, DIT, inverse, scaled | 1,153 | 163 | +1,165 ps | `make synth-cdc_sdf_lane_ifft1` |
| pdsp_cdc_spatial_lane | twiddle at 45° | 4,439 | 545 | +946 ps | `make synth-cdc_spatial_lane_45` |
| pdsp_cdc_block_window | 6 samples | 387 | 68 | +1,648 ps | `make synth-cdc_block_window` |
| pdsp_cdc_block_feed | 4 slots | 411 | 58 | +1,616 ps | `make synth-cdc_block_feed` |
| pdsp_cdc_outbuf_round | one lane | 121 | 13 | +746 ps | `make synth-cdc_outbuf_round` |
| pdsp_cdc_outbuf_lane | 4 beats | 810 | 125 | +1,592 ps | `make synth-cdc_outbuf_lane` |
| pdsp_unwrap_prefix | LANES 80 | 2,201 | 291 | +338 ps | `make synth-unwrap_prefix SYNTH_PARAMS="LANES 80"` |
| pdsp_frame_slip | LANES 80 | 85,414 | 8,602 | −725 ps | `make synth-frame_slip SYNTH_PARAMS="LANES 80"` (before its pipeline) |
| pdsp_frame_slip | LANES 80 | 91,037 | 9,449 | −153 ps | `make synth-frame_slip SYNTH_PARAMS="LANES 80"` (pipelined, before the lookup change) |
| pdsp_frame_slip | LANES 80 | 45,490 | 5,059 | −184 ps | `make synth-frame_slip SYNTH_PARAMS="LANES 80"` |
| pdsp_tr_gearbox | LANES 80 | 169,864 | 19,896 | +1,211 ps | `make synth-tr_gearbox SYNTH_PARAMS="LANES 80"` |
| pdsp_egress_compact | LANES 80 | 33,147 | 3,261 | −373 ps | `make synth-egress_compact SYNTH_PARAMS="LANES 80"` |
| pdsp_egress | LANES 80, DEPTH 80 | 139,194 | 28,653 | +413 ps | `make synth-egress SYNTH_PARAMS="LANES 80"` |

These pdsp_frame_slip runs take 16 records, its default and what pdsp_frame
gave it at 80 lanes before frame's delay grew to 55 beats. pdsp_frame now gives it
128 records per polarization at 80 lanes, and that size has not been synthesized.
pdsp_frame_slip missed by 725 ps from i_index (with the SDC's input budget) through
the lane membership of each segment and its 7-level merge tree over 128 leaves. The
membership is now registered, and so are the four lower levels of each tree, so the
slip decisions of a beat come two steps after its position search (the frame
section, "Beat steps"). That path is gone, and the worst path of the first synthesis
after the change ran from `i_out_index` through the record lookup to `o_erase`, port
to port (−153 ps). The lookup now reads the records of the output beat's intervals
once, and each lane picks its own, which halves the module but still misses by 184
ps, now mostly on the fanout of one record-select bit. After these two attempts the
miss stays listed (best figure −153 ps). In pdsp_frame the lookup runs from the
output index (a register or the delay line's read data) through frame's rotation and
erasure logic to the output registers, in place of the run's two port budgets of 781
ps, but that is not measured, because pdsp_frame does not finish synthesis at 80
lanes. Closing it alone needs a register in frame's output path (the lookup on the
next beat's index, one step early).

pdsp_egress_compact is combinational, so alone it carries both port budgets and
misses by 373 ps. In pdsp_egress at 80 lanes it runs from the `a_mask_r` and
`a_pair_r` registers to the `b_` registers, and the unit meets timing with +413 ps,
so the compaction has at least that. The worst path of the unit runs from `i_index`,
with the input budget, through the superframe-start compare of every lane, which
picks the LLR shift, and the quantizer to `a_pair_r`. The area includes the RAM
macros of the elastic buffer, and the run took 32 minutes and 1.1 GB.

Not timed at full size: pdsp_ingress, pdsp_cdc, pdsp_tr, pdsp_eq, pdsp_frame,
pdsp_foe, pdsp_cpe, pdsp_unwrap and pdsp_mon at 80 lanes, the ingress lane, the
equalizer lane slice and the transform stage at full width as whole modules, and the
LANES-deep structures other than the unwrap prefix, the frame segment trees and
record lookup (16 records), the gearbox's word packing, the egress compaction
(inside pdsp_egress) and pdsp_csr's counter sums.
The adder trees of foe, cpe and mon and the timing detector with its 128 elements per
word are not timed. Three runs at full size were started and did not finish:

- pdsp_foe was killed after 17.5 minutes in Yosys's optimization after technology
  mapping (5.0 GB), when the machine ran out of memory.
- pdsp_unwrap was stopped after 40 minutes (4.6 GB), with ABC still mapping its top
  module after the 320 cosine tables of its lanes.
- pdsp_tr_ted alone with 128 elements per word (`make synth-tr_ted
  SYNTH_PARAMS="DETECT 128 BLOCK 16 SUM_W 33 HISTORY 5"`) was stopped after 16
  minutes, at 7.5 GB, in the same optimization step where pdsp_foe was killed.

pdsp_cpe, pdsp_mon, pdsp_tr and pdsp_frame at 80 lanes did not get their turn in
the synthesis queue here, and pdsp_ingress at 80 lanes ran Yosys out of memory (8.3
GB) on an earlier tree. The two changes that kept pdsp_tr and pdsp_frame from
finishing Yosys at 80 lanes are in the RTL: each interpolator tap of pdsp_tr picks
among the four window positions that its select can reach, in place of a multiplexer
over the whole window, and pdsp_frame's header correlation counts its match bits in
balanced adder trees of 16 in place of chained conditional counts. Neither unit has
been synthesized at 80 lanes since, and pdsp_tr's detector still holds 2,560
products.

## Known issues

Each item is a test that fails or has not run, a target not yet met or measured,
or a feature or check not yet built. Tests marked `known` in `dv/tests.list` run in
`make regress` and are reported without failing it.

- No complete `make regress` has run since commit 5abcbf7 (the test plan's table:
  128 passed, 11 known, one testbench fault since fixed). On commit 9afd5af, the
  tree before the changes that follow, the 51 top-level tests at 16 lanes outside
  the CI set ran (`dv/run_tests.sh` on those lines of `dv/tests.list`): 44 passed,
  `top_random_2` failed on its erased fraction (now known, see below), and the six
  known ones failed again (`top_acq_scan_pos`, `top_mon_figures_2`,
  `top_random_far_4`, `_far_9`, `top_lo_step_pos`, `_neg`). `top_random_far_7`
  passed and is no longer known. The 80-lane top-level tests did not run there,
  because their build was killed when the shared machine ran out of memory, and the
  unit and chain tests outside the CI set did not run either. This tree adds the
  carrier-centred CD response, the rewritten coverage
  functions and the fixes below. Of the tests outside the CI set, only those named
  in the items below ran on the branch of the unit that changed, and none ran on
  the merged tree.
- The carrier measurement of cdc runs over 4,096 beats at every entry to the
  sequencer's scan stage, so acquisition takes about 4,100 clocks longer: about
  1 superframe at 16 lanes and 5 at 80 lanes. `top_lanes80` now plays 12
  superframes in place of 8 for that reason. The measurement assumes a spectrum
  symmetric about the carrier, and a response of ingress that is not flat pulls it
  towards 0 Hz, which is not measured. The carrier bin is held while tracking, so a
  carrier that drifts by more than about 2.4 GHz reaches the mask's zero region.
  `make target1` points ran on commit c594310 of this change, before the settling
  on the new bank with the scan skipped, merged with the float model's carrier
  changes (the results table).
- Target 2 is not met. `make target2 TARGET_ARGS="--jobs 2"` on this tree found its
  operating point at 10.73 dB (the float model's crossing of BER 1e-3 with its
  erased symbols left out) and ran five of its six simulations, 260 of the 312
  events. The simulation of seed 7 never started, because the script's time-out of
  3,600 s also counts the time that `PDSP_LAUNCH` keeps a job waiting, and it ran
  out in the queue. Of the 253 delivered events 193 were corrected by the second pilot (76.3%),
  51 flagged and 9 missed, and 7 were not delivered. Seed 7, run afterwards on its
  own with the script's plusargs, adds 42 corrected, 7 flagged, one oscillator step
  of 748 MHz missed (moved by 4 positions) and 2 not delivered, so the six give
  77.6% (235 of 303). No laser step is corrected.
  foe flags every step of 300 MHz and more that it follows, so frame's erasure
  covers the interval after the second pilot on both polarizations, and all 25
  transmit steps and the 11 oscillator steps that were not missed count as flagged.
  While steps are a fifth of the events the design cannot reach 99%. The slips alone
  reach 91.9% (193 of 210), with 15 flagged by a whole-interval erasure on one
  polarization after the second pilot. The misses:
  - seven oscillator steps of 495 to 827 MHz. They move the symbols by 3 or 4
    positions, beyond frame's position search of ±2, and each is missed on an
    interval of moved data that left unerased 2,856 to 13,625 symbols after the step.
  - two slips inside an interval, charged with a run of 26 or 31 unflagged symbols
    that belongs to the next event, a slip on a pilot. Its correction started at a
    symbol ahead of the pilot, as in the first pattern of the frame section's
    "Limits". The scoreboard takes a run that starts ahead of an event for a
    receiver slip and charges it to the event before.

  The scoreboard found 95 receiver slips, 10 of them unflagged (three early pilot
  corrections, six runs in moved data, one other). Two superframes delivered after
  an unfollowed move carry about 5,000 unerased symbols each at a BER near one half,
  beyond the scope that the scoreboard charges to the step, so they count against
  no event. This is the third attempt at target 2, so the miss stays listed with
  the figure above.
- Frame's position search follows moves of ±2 symbols. Oscillator steps of 495 MHz
  and more at 20,000 ps/nm move the symbols by 3 to 5 positions and are missed in
  target 2. A search of ±5 (`FRAME_SHIFT_MAX` of 5, alignment delay up to 28
  symbols) was built and passed the frame unit tests and the chain tests of that
  time, but it is not in this tree: with it, the chain tests' rule that no payload
  symbol leaves unerased from a laser step to the last flagged beat failed in
  `chain_freq_step_pos`, `_neg` and `chain_step_sweep`, with one payload symbol
  unerased on both polarizations about 6,900 symbols before the end of the flag
  episode, and the bit-true model agreed with the RTL there, so the frame section
  needs its rule first. The same search also left up to 63 symbols of moved data
  unerased before the relock time after a move of 2, where the ±2 search left none.
- Receiver slips while foe follows a step of 300 to 700 MHz: while the estimate
  lags, the window's tap compensation at the old estimate makes the receiver slip
  about seven times as often, and many of those slips turn and return inside one
  pilot interval. foe now flags a step from the update that sees it (step level
  179 MHz) until the estimate is within half the fast threshold, at most 47 beats
  after the step, and frame's reach is 52 beats at every lane count. In
  `carrier_slip_probe` every rotation change after a ±300 MHz step lies inside the
  erasure, and the rate after the flag is back at the rate before the step. The
  cost is the flagged time plus the reach: about 7,000 erased symbols per
  polarization for a 300 MHz step and 12,000 for 700 MHz at 16 lanes with the reset
  m_fast of 4, five times that at 80 lanes, and about a third of it with m_fast = 2
  (the foe section's "Following a step"). Flagged steps count as flagged, not
  corrected, in target 2. In a-posteriori mode the flag comes up to 79 beats after a
  followed step, beyond the reach. Erasing on frame's jump record instead would cost
  42% of the payload near zero offset and every interval above 1 GHz (the frame
  section's "Limits"), so it is not built, and `chain_slip_back_iso` stays known for
  the same limit.
- Steps beyond the estimator's reach: foe's step detector flags steps of 1 to
  7 GHz, and frame erases the R = 52 beats ahead of the first flagged beat, against
  a stated latency of 12 beats at 16 lanes and 6 at 80. At 16 lanes
  `carrier_step_sweep` flags them 7 to 10 beats after the step. At 80 lanes the reach now leaves 46
  beats of margin over the detector: `carrier_step_sweep_80` passes (`make
  regress`), with the 0.3 GHz steps flagged 36 beats after them against 47 stated,
  the others 4 to 6 beats after them against 6 stated, and no rotation change
  outside frame's erasure, and `frame_reach_80`, `frame_lanes80`,
  `frame_patterns_80` and `frame_moves_80` pass with the delay of 55 beats.
  The chain tests now hold every carrier step to the stated latency, to frame's
  reach and to the release of payload after the flag (the test plan's "Carrier
  steps"), in place of their earlier rules that half of the 2,048 payload symbols
  before a step leave unerased and that nothing is erased after the second pilot
  past the flag. `chain_step_sweep`, `chain_freq_step_pos` and `chain_freq_step_neg`
  pass under them. `chain_step_sweep_80` agrees with the model beat for beat and
  leaves no rotated run longer than one symbol, with the steps of 1 GHz and more
  flagged 4 to 6 beats after them (6 stated) and the others 6 to 33 beats after them
  (47 stated). Its last run, before the rule's last change, failed at the
  −5 GHz step, whose flag episode of 1,515 beats covered a header: the interval
  where payload should leave again lay in that superframe, which frame delivered
  erased, as its "Delivery" allows for a missed header. The rule now takes the
  first payload interval of the next superframe in that case, and the 80-lane sweep
  has not run with it, so the test stays known.
- `top_lo_step_pos` and `top_lo_step_neg` (±300 MHz local-oscillator step at
  ±20,000 ps/nm). Both steps move the compensated signal by 2.95 input samples, and
  the equalizer moves its taps by whole positions (the equalizer section, "Move")
  49 and 50 clocks after such a jump (`eq_move`). foe used to lose its lock about
  200 clocks after the step, while the equalizer's output was unusable, and was
  restarted. foe now loses its lock only after eight blocks in a row above lock_off
  (the frequency estimator section, "Lock detector", with `carrier_step_burst`), and
  the chain's recovery time sits in the sequencer section ("Recovery from an
  oscillator step"), with the move and foe's followed-step flag: 543·LANES + 128
  symbols (8,816 at 16 lanes), which both tests check. On foe's branch, with frame's
  earlier ±2 search, foe kept its lock through 3 (positive step) and 5 (negative
  step) blocks above lock_off (mean |δ| up to 61 and 63 against 56).
  `top_lo_step_pos` passed there, back 7,376 symbols after the step with none of
  the payload after T erased, and its known mark is cleared. `top_lo_step_neg` stays
  known: the link was back after 9,168 symbols, and 692 of 125,748 payload symbols
  after T were erased. In that run the equalizer moved about 80 clocks after the
  first block of unusable output reached foe, against its allowance of 64, and the
  flag of the followed step lasted about 450 beats against the 432 of N + 1 = 27
  updates. On this tree `top_lo_step_pos` passes, back 5,264 symbols after the
  step with none of the payload after T erased, and `top_lo_step_neg` fails the
  same way as on foe's branch (back after 9,168 symbols, 692 erased after T).
- Random tests with oscillator linewidth and at least 2,000 ps/nm of CD are now
  bounded by twice the float model's BER on the same samples over the superframes
  that both deliver (the test plan's "Scoreboard checks"), with every other check
  absolute. On the RTL before this tree's foe and frame changes, `top_random_1`,
  `_2`, `_3` and `top_random_far_5` to `_7` passed with the RTL at 0.95 to 1.22 times
  the float model's BER, and the known marks of `top_random_2`, `_far_5` and `_far_6`
  were cleared. On this tree `top_random_1`, `_2` and `_3` passed before, and of the far
  tests only `_4` and `_7` ran. `top_random_far_7` passed, but the float model
  delivered its superframes before the LOS at a BER of 0.25, as if one polarization
  were turned throughout, so the bound (0.41) tested nothing. In the run of the
  16-lane top-level tests on commit 9afd5af (first item) it passes against a float BER of 8.7e-4 (RTL 8.3e-4,
  bound 1.7e-3, 18.7% erased, no run over 128 symbols), so it is no longer
  known. `top_random_far_4` (17 MHz of oscillator linewidth at 15,584 ps/nm) and
  the new `top_random_far_9` (27 MHz at −14,773 ps/nm) fail (known) the same way:
  the receiver makes 23 short slips in six and five superframes, most of them
  turned and back inside one interval and not erased, one of them falls after the
  second pilot of an injected slip (2,186 and 2,868 symbols after it), and the
  erased fraction (14% and 46%) is far above its 2% bound. The float model of the
  same algorithms erases 27% and 47% there, with 20 foe restarts in the second. The
  new `top_random_4` passes. `top_random_far_5` and `_6` pass on commit 9afd5af, and
  `top_random_far_80` and the 80-lane `top_random_80_10` and `top_random_far_80_11`
  were not run. The foe lock detector dropped lock under
  equalization-enhanced phase noise on the earlier tree (17 times in
  `top_random_2`), and each restart erases data. On commit 9afd5af `top_random_2` (26.6 MHz of linewidth with the oscillator's share at
  18,658 ps/nm, with LOS) fails again, so it is known once more: its BER of 3.06e-3
  is within the bound of twice the float model's 3.04e-3, but 58.3% of its payload
  is erased against the bound of 50%, while the float model of the same algorithms
  erases 65.4% of its superframes on the same samples, with 28 foe restarts. No
  rotated run is longer than 17 symbols. `top_random_1`, `_3` and `_4` pass there,
  but the float model delivers `_1` and `_3` at a BER of 0.33 and 0.19, so their
  float bound tests nothing, as it did for `top_random_far_7` before.
- `top_acq_scan_pos`: the scan ends exactly at +20,000 ps/nm on the +20,000 ps/nm
  channel. The 126 erased symbols in superframes 35 and 37 were traced to frame's
  slip decisions on tx Y: each was a lone disagreeing reference, which erases the
  two intervals beside it, with no step mark, position move, missed header, cdc
  swap or stage change after the commit. The channel had half of its 3.05 MHz
  linewidth in the local oscillator, whose noise through the dispersion
  compensation (0.0117 of the symbol power at 20,000 ps/nm, the monitor section)
  leaves an error floor at ±20,000 ps/nm. `top_acq_scan_pos` keeps that channel
  and stays known, and `top_acq_scan_pos_tx` and `top_acq_scan_neg_tx` run the same
  scans with the whole linewidth on the transmit laser, as the targets do. In that run tx Y had 2
  reference errors in 3,072 references against a payload symbol error rate of
  about 2.3e-5, more than the payload rate explains, which two events cannot
  settle. `top_acq_scan_pos_tx` passes on this
  tree: the scan ends at +20,000 ps/nm, and the five superframes scored from
  tracking have 2 bit errors in 1,287,720 bits and no erasure. `top_acq_scan_neg_tx`
  passes the same way (−20,000 ps/nm, 4 bit errors, no erasure), and the sweep from
  reset at −20,000, −12,000, 0, +7,000 and +20,000 ps/nm (`top_acq_scan_sweep_m20000`,
  `_m12000`, `_0`, `_p7000`, `_p20000`) passes with every scan ending on the
  channel's dispersion exactly and 0 to 2 bit errors and no erasure in the two
  superframes scored. `top_acq_scan_neg` on the channel with half the linewidth in
  the oscillator was not run on this tree.
- `top_mon_figures` and `top_mon_figures_1` pass on this tree and
  `top_mon_figures_2` fails (known). The reported tap moments now
  equal the testbench's model at one latency (4 clocks) in every report, after the
  monitor's sweep was made to end on its own last tap, and the EVM registers equal
  the model in every window. MON_ERASED equals frame's output count in all three.
  Against the monitor section, the EVM SNR reads 14.66, 11.70 and 15.95 dB against
  15.08, 11.54 and 15.91 dB expected (the last two with the oscillator's term), the
  tap spread grows by 1.80, 1.62 and 2.20 against 1.68 ± 30%, and the DGD figure
  reads 0.01, 0.02 and −2.16 symbols against bounds of 0.15, 0.64 and 3.37 (skew 2
  at the third point). The superframe that the 300 ps/nm retune enters erased 2,835,
  30,571 and 31,185 symbols at the three points, while the equalizer adapts to the
  new residual (which unit raised the erasures was not traced), so the test leaves
  it and the next one out of its BER and erasure figures. Over the other
  superframes the three points erase 0.09%, 1.15% and 0.08% of the symbols, with BERs
  of 4.9e-7, 8.8e-4 and 0. `top_mon_figures_2` stays known on the tap spread: the
  15-tap MMSE equalizer of that channel grows by 1.82 to 2.08 with a skew of 2 (computed), and the
  adaptive equalizer reads 2.20, 31% above 1.68. The DGD orientation is drawn at
  random by the channel generator, so the DGD check is a bound only.
- The timing loop pulls in from the 32 updates of its frequency term. With the
  weak tone of a raised-cosine spectrum at a roll-off of 0.05 and 12 dB, their noise
  can leave it tens of ppm off, and it then locks only after the term runs again 8
  lock windows later. `tr_channel_neg` and `tr_lanes80_rc_neg` pass with the
  narrowed loop (77.8 and 103.6 ppm against 83 and 100, `make test` and
  `make regress`), but a channel of that kind can take more than 12,000 clocks to
  lock at 16 lanes.
- Targets 1 and 3 have no figure. `make target1` runs six channels (CD
  ±20,000 ps/nm at IF −3.5, 0 and +3.5 GHz), counts an erased symbol as one of its
  two bits wrong on both sides and needs 100 errors per point, and `make target3`
  takes target 1's RTL points as its static curve. At IF ±3.5 GHz on 20,000 ps/nm
  the sequencer never leaves the timing stage: cdc's taper reaches zero from
  19.2 GHz at that dispersion and removes the far roll-off band of a carrier
  3.5 GHz off centre, and with it the clock tone, so the float model of the same
  sections does not lock either, and locks once the taper is taken out. This is a
  fault of the cdc and tr sections, not yet fixed. tr alone locks at IF −3.5 GHz
  and 11 dB without cdc in 2,091 to 3,123 clocks. On the two channels at IF 0 the
  penalty is −0.03 and −0.18 dB and the added penalty of target 3 is −0.15 and
  +0.21 dB (the results table), measured on the RTL before this tree's foe, frame,
  tr and eq changes. The first run of the +20,000 ps/nm channel, with 4 superframes
  scored, gave +0.38 dB, so the figure depends on how many superframes after lock
  are scored. The float model had scaled the equalizer input to unit power after the
  cdc mask, which raised its step by 8% and made it the worse of the two; that is
  fixed. With half of the linewidth in the oscillator (information) the float model
  gives 2.05e-1 and 2.19e-1 and the RTL 1.79e-1 and 1.87e-1 at the float model's
  SNR of BER 1e-3 on ±20,000 ps/nm, with 35% to 43% erased. Targets 1 and 2 put the
  whole linewidth of 0.001 of the symbol rate on the transmit laser for that reason.
- The float model now has tr's detector and loop, the sequencer's stages, foe's
  step detector and flag on followed steps and frame's step reach. The differences
  that remain are listed in the test plan's "Float receiver model".
- `.ci/run` runs lint, elab and formal beside `make test` and starts the mutants
  once the unit testbenches are built. A clean clone of this tree, before
  `top_lanes80` grew to 12 superframes, ran it here with an empty HOME in 2,425 s
  (40 minutes) on eight cores with the default `JOBS` and a compiler cache warm for
  most units: `make test` 2,424 s (10,188 CPU seconds), lint and elab 1,546 s,
  formal 61 s and mutants 332 s beside it. All passed but `top_lanes80`, whose
  samples ran out before it scored, which the longer stimulus fixes (it passes on
  its own). The Verilator builds of that run waited for memory behind a limit of
  this machine, so the 80-lane build started 18 minutes in. The aim of half an hour
  from a cold cache, with coverage added, is not met, and no cold-cache run was
  made.
- Mutants: rows 32 to 35 were drawn to replace rows 1, 15, 16 and 26, whose lines
  are gone, so the table holds 30 rows again. In `make mutants` on this tree 28 rows
  are killed or proved equivalent and rows 24 and 31 are waived. Row 35 (frame's
  output valid set in reset) survived the frame tests until two assertions were
  added to pdsp_frame from its port table and reset rule.
- Layout: of the runs of `make pnr`, eq_ref_rom, eq_err_sum, eq_cma (at its
  second attempt, with the hold margin), cdc_cmul_coef and cdc_cmul passed on
  earlier trees, and cdc_outbuf_round, cdc_block_feed, cdc_cos_table,
  cdc_outbuf_lane, the four cdc_sdf_lane runs and eq_check_dc pass on this one. cdc_block_window failed
  in clock tree synthesis on the repair's cap of hold buffers, which is now raised,
  and has not run again. The run of pdsp_eq_tap (35,495 cells) was killed twice in
  detailed routing when the machine ran out of memory, and the other runs have not
  started, among them the new pdsp_cdc_carrier (see "Layout" above). pdsp_eq_ref_rom
  passed before its table was rewritten with one assignment per entry. What the parents of the children runs hold beyond their children (the
  slice's rounding, the check's determinant and thresholds, the stage and buffer
  control) has no layout run, and `cdc_spatial_lane_45` stands for 256 lanes with
  different twiddle constants.
- Synthesis: pdsp_frame_slip misses by 184 ps at 80 lanes (best −153 ps) on its
  record lookup, port to port, after two attempts. pdsp_egress_compact misses by
  373 ps alone at 80 lanes, port to port, but pdsp_egress at 80 lanes, which holds
  it between registers, meets timing (+413 ps). pdsp_foe at 80 lanes was killed
  when the machine ran out of memory and pdsp_unwrap was stopped after 40 minutes,
  and pdsp_cpe, pdsp_mon, pdsp_tr, pdsp_frame and pdsp_ingress at 80 lanes have not
  been synthesized on this tree. Many units at 80 lanes and the full-width
  repeated modules as whole modules are not timed (see "Synthesis" above for the
  list and the reasons). Apart from the passed layouts, no
  384 MHz timing is closed after placement.
- `ingress_frozen_clean` passes with a thin margin (−25.4 dB against −25 dB) on one
  seed.
- The LOS window resets to 16 clocks so that LOS is asserted before the first dark
  symbols leave frame. That the dark stretch is erased in every build is worked out
  from the unit latencies, not measured at the top level.
- `make elab` reads every build at LANES 4 and CDC_POINTS 64, because Yosys runs
  out of memory on the full-size transforms. Every unit but pdsp_eq and pdsp_cdc is
  also read alone at its shipped size (80 lanes), and all of them but pdsp_cpe are in
  `ELAB_UNITS`. pdsp_cpe is left out of CI because its 5.7 GB beside the builds of
  `make test` would crowd the machine's memory, and is read by `make elab-unit-cpe`. In `make
  elab-unit-<unit>`, one unit at a time on a loaded machine, pdsp_frame took 197 CPU
  seconds and 2.6 GB, pdsp_cpe 159 CPU seconds and 5.7 GB, and pdsp_ingress,
  pdsp_tr, pdsp_foe, pdsp_unwrap and pdsp_mon less than 65 CPU seconds and 1.4 GB
  each, with no latch, loop or driver fault. pdsp_eq at 80 lanes and 15 taps was stopped
  unfinished after 9 minutes at 3.0 GB, because the machine was short of memory, and
  pdsp_cdc at 80 lanes and 1,024 points has not been read alone. Neither finished
  synthesis at its shipped size on a 23 GB machine.
- `make coverage` is not in `.ci/run`, because it does not pass. On this tree the
  CI set ran with `COVERAGE=1` in several runs read together by the report (the
  test plan's coverage status says which). The RTL reads 97.6% of its line points
  and 96.4% of its branch points against 90%, and every unit bin is hit but frame's
  two corrections in one step, which cannot happen and is excluded. It fails on the
  top-level covergroups, of which the CI set hits 19 of 77 bins and could reach at
  most 20, because its top-level tests run no events, dispersion, DGD, rotation or
  resets, and on
  `top_lanes80`, whose coverage build was stopped unfinished.
  The saturation arms of the cdc functions and of tr's loop clamp still end in
  `return`, which Verilator 5.052 never counts.
- `make formal` proves the order of the egress symbols only to a depth of 16 clocks at
  2 lanes and depth 2, and the exact per-superframe count is checked in simulation
  (egress's own assertion and the scoreboards), not proved. The frame lock proof
  leaves the position moves out, and the acq proof holds the limits below 16.
- pdsp_egress supports up to 80 lanes.
- pdsp_cdc bypass forces zero dispersion rather than a bit-exact delay.
- `make gatesim` checks the pdsp_csr and pdsp_egress netlists at 4 lanes, not the
  top, and runs outside CI. It passes: after reset from unknown state o_tvalid,
  o_tlast, o_tuser, o_pready, o_pslverr and o_irq are known, and an identity read
  returns the block ID. The top does not synthesize here at its smallest size
  (pdsp_eq alone is 360,590 cells at 2 lanes and 3 taps, and pdsp_cdc at 2 lanes and
  64 points did not finish synthesis in 45 minutes), so no top-level test has run
  on a netlist.
