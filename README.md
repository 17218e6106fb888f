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
  Gardner-type detector taken from the clock-tone matrix's determinant on band-edge
  filtered samples and averaged over 2,048 detector samples per update, a PI loop
  over ±100 ppm whose proportional gain halves once locked and which holds through
  silence, and a gearbox into full words.
- 2x2 butterfly equalizer with 15 T/2-spaced taps per filter, CMA then
  decision-directed LMS, block-averaged updates, leakage, divergence restart and a
  singularity re-seed.
- Carrier path after "Frequency and Phase Estimation for Coherent QPSK Transmission
  With Unlocked DFB Lasers": the angle-difference frequency estimator taken about
  its own estimate, with fast mode, a-posteriori mode and bound restart, and a step
  flag on the beats whose rotation the estimator cannot vouch for (from a restart
  until the estimate settles, at the bound, and from a step above the step level
  until it settles), the weighted 11-symbol phase window with per-tap frequency
  compensation, and a parallel unwrap proved equal to the serial recursion.
- Superframe lock on headers over four rotations and a polarization swap, pilot
  slip correction and erasure, a pilot position search that follows a move of the
  symbols by up to two positions while locked, erasure of a superframe whose header
  is missed, and a stream with an elastic buffer, exact per-superframe counts and
  overflow accounting.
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
| `make pnr` | every module of pdsp_eq and pdsp_cdc at the shipped parameters through OpenROAD-flow-scripts on ASAP7, smallest first (`make pnr-<run>` takes one) |
| `make synth` | synthesis and timing per unit at 80 lanes, pdsp_eq at 2 lanes and 3 taps and pdsp_cdc at 2 lanes and 64 points, plus one equalizer lane slice and one transform stage at full width (`make synth-<unit>` takes one, `SYNTH_PARAMS` sets its size) |
| `make gatesim` | synthesizes pdsp_csr and pdsp_egress at 4 lanes and checks in Icarus that every control output is known after reset from unknown state |

CI runs `make test` with `make lint` and `make elab` beside it, and `make mutants`
once the unit testbenches are built, and fails when any step fails.

## Measured results

Every figure below was measured here by the make target named beside it, on this
tree unless the row says otherwise.

| result | figure | measured by |
| --- | --- | --- |
| unit tests and chain tests of the CI set | 91 of 91 pass | `make test` |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | 3 bit errors in 515,088 with cdc, 1 without, no erasures, exact superframe counts | `make test` (`top_basic`, `top_basic_nocdc`) |
| end to end, 80 lanes, every register at reset | 3 bit errors in 515,088 bits, no erasures | `make test` (`top_lanes80`) |
| end to end at ±100 ppm, 16 lanes | 1 and 3 bit errors in 515,088 bits, no erasures | `make test` (`top_ppm_pos`, `top_ppm_neg`) |
| end to end at an IF of ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 2 and 2 bit errors in 515,088 bits, no erasures | `make test` (`top_if_pos`, `top_if_neg`) |
| laser steps of the corner case, 16 lanes | both steps corrected, no rotated run | `make regress` (`top_freq_step`) |
| forced restart of foe in tracking, 16 lanes | no rotated run, frame lock held | `make regress` (`top_foe_restart`) |
| random channels at 16 lanes with LOS | seeds 1 and 3 pass, no rotated run | `make regress` (`top_random_1`, `top_random_3`) |
| sequencer paths at the top level | every watchdog, both escalations, a held stage, LOS with the scan skipped, a commit after the scan, divergence, frame loss and a step beyond π/4T pass | `make regress` (`top_acq_*`) |
| foe on a ±300 MHz step at reset configuration | never flagged, estimate within the fast threshold 288 to 320 beats after the step | `make test` (`carrier_step_small`) |
| foe on steps of +2.5, −1 and +7 GHz | flagged 27 to 32 beats after the step, no unflagged beat off afterwards | `make test` (`carrier_step_large`) |
| foe capture at 200 MHz and ±3.5 GHz | no flag after the estimate first settles | `make test` (`carrier_capture`) |
| frame after a move of ±1 and ±2 symbols while locked | last erasure 798 to 862 symbols after the move at 16 lanes and 1,054 to 1,182 at 80, against 1,104 and 1,424 stated | `make test` (`frame_moves`), `make regress` (`frame_moves_80`) |
| timing lock at roll-off 0.05, 12 dB, 40 ps DGD, ±3.5 GHz, ±100 ppm | locked at 16 and 80 lanes | `make test` (`tr_channel_if_pos`, `tr_channel_if_neg`), `make regress` (`tr_lanes80_rolloff_*`) |
| mutant table, every unit in CI | 24 of 26 rows killed or proved equivalent, rows 24 and 31 waived | `make mutants` |
| unwrap prefix against the serial recursion | proved at four lanes, unbounded (abc pdr) | `make formal` |
| elastic buffer depth within the FEC stall contract | 70 beats at 80 lanes, 75 at 16 lanes by worst-case analysis, default max(80, 72 + 96/LANES) | `dv/unit/egress/egress_depth.py`, `make test` (`egress_stall_limit`) |
| equalizer update latency | at most 30 clocks against the 32-clock budget, with the feedback path modelled | `make test` (`eq_adapt`) |
| cdc against a linear convolution of the whole stream | −38.6 dB at ±20,000 ps/nm, 16 lanes | `make test` (`cdc_unit_16`) |
| cdc coefficients from the shared sine table | 1.11 LSB worst error against a bound of 4 | `make test` (`cdc_coef_16`) |
| timing detector gain under DGD at 45° | +0.09 dB at 16 and 49.5 ps against zero DGD | `make test` (`tr_dgd`) |
| target 1, fixed-point penalty | not measured, BER 1e-3 not bracketed by the sweep of the earlier tree | `make target1` |
| target 2, slips and steps corrected by the second pilot | 81.0% (34 of 42 events), 6 flagged, 2 missed, at 11.09 dB | `python3 dv/chan/targets.py 2 --snr 11.09` (`make target2` with the operating point given) |
| target 3, penalty at 100 krad/s and 50 ps DGD | not measured, BER 1e-3 not bracketed by the sweep of the earlier tree | `make target3` |

## Synthesis and layout

We run the stock OpenROAD-flow-scripts on ASAP7 with the single clock at 384 MHz
(2,604 ps), from one configuration (`syn/config.mk`) and one SDC
(`syn/constraint.sdc`). Every port has a maximum delay of 30% and a minimum delay
of 5% of the period, and the clock has 50 ps of uncertainty. Synthesis slack is at
the slow corner on data pins only, before placement, because the reset net has no
buffer tree yet.

### Layout

pdsp_eq and pdsp_cdc are mostly multipliers that work at full width every clock, so
no reduced size comes near 40,000 cells (pdsp_eq at 2 lanes and 3 taps synthesizes
to 360,590). Both units go through the flow module by module at the shipped
parameters (80 lanes, 15 taps, 1,024 points), and a module past 40,000 cells goes
through as its children. `make pnr-<run>` lays out one module and fails unless every
net is routed, the router reports no DRC violation, and neither setup nor hold slack
is negative at the slow (WC) or fast (BC) corner (`syn/check_layout.py`). `make pnr`
runs them all, smallest first. Layout runs one module at a time here, so only some
of the runs below have started. Cells and area come from the synthesis step, and the
slack of a passed run is after routing.

| run | module and parameters | cells | area (µm²) | slack | outcome |
| --- | --- | --- | --- | --- | --- |
| `make pnr-eq_tap` | pdsp_eq_tap, 8 update lanes, tap reset 0 | 35,495 | 4,343 | WC setup +358 ps after synthesis, +283 ps after global routing | not finished: the router was killed when the machine ran out of memory (7.2 GB in the router), at 20% of its first pass with no violation so far |
| `make pnr-eq_ref_rom` | pdsp_eq_ref_rom | 714 | 72 | setup +169.6 ps WC and +608.2 ps BC, hold +341.3 ps WC and +270.1 ps BC | passed: every net routed, no router violation |
| `make pnr-eq_err_sum` | pdsp_adder_tree, the error power sum of pdsp_eq_adapt (16 terms, 27 to 31 bits) | 2,222 | 318 | setup +984.3 ps WC and +1,409.3 ps BC, hold +7.8 ps WC and +23.1 ps BC | passed: every net routed, no router violation |
| `make pnr-eq_cma` | pdsp_eq_cma | 4,610 | 554 | setup +613.7 ps WC and +1,253.3 ps BC, hold +11.3 ps WC and −0.9 ps BC | failed on BC hold (−0.86 ps), every net routed, no router violation, one attempt |
| `make pnr-cdc_cmul_coef` | pdsp_cdc_cmul, 12-bit coefficient, shift 11 (bin product) | 5,726 | 691 | WC setup +669 ps after synthesis | not started |
| `make pnr-cdc_cmul` | pdsp_cdc_cmul, 16-bit twiddle, shift 14 | 7,844 | 947 | WC setup +507 ps after synthesis | not started |
| `make pnr-cdc_cos_table` | pdsp_cos_table, 13-bit values | 619 | 63 | WC setup +644 ps after synthesis | not started |
| `make pnr-cdc_sincos` | pdsp_sincos, 16-bit angle, 14-bit output | 5,677 | 624 | WC setup −1,029 ps after synthesis | not started, misses alone (see below) |
| `make pnr-eq_check` | pdsp_eq_check, 15 taps | not known | | | not started, its synthesis was stopped after 40 minutes in technology mapping |

The other runs of `make pnr` (`eq_slice_sum`, `cdc_bank_lane`, `cdc_coef`, the four
`cdc_sdf_*` stages, `cdc_outbuf`, `cdc_block`, `cdc_spatial_stage` and `eq_slice`) have
not been started or synthesized. pdsp_eq, pdsp_eq_adapt (60 taps), pdsp_cdc_bank
(256 bank lanes) and the two transforms go through as their children and have no run
of their own. pdsp_eq_slice (240 products at 15 taps), pdsp_eq_check, the lane
stages of the transforms at 256 lanes, pdsp_cdc_block and pdsp_cdc_outbuf are
expected past 40,000 cells from their arithmetic and stores, but they keep that logic
inline, so they have no children to go through yet.

pdsp_sincos is combinational. Alone, the SDC's port budgets leave it 992 ps, and the
step interpolation of the 16-bit angle takes about 2,020 ps. In pdsp_cdc_coef it runs
from a register to a register, which by the same figures leaves about +530 ps, but
pdsp_cdc_coef has not been synthesized, so that is not measured.

### Synthesis

`make synth-<run>` synthesizes and times one unit or module, and `SYNTH_PARAMS` sets
its size. Rows without a note were run on this tree.

| unit or module | size | cells | area (µm²) | worst setup slack | measured by |
| --- | --- | --- | --- | --- | --- |
| pdsp_csr | LANES 80 | 10,161 | 1,422 | +455 ps | `make synth-csr` (earlier tree) |
| pdsp_acq | full | 2,546 | 311 | +970 ps | `make synth-acq` (earlier tree) |
| pdsp_eq | LANES 2, EQ_TAPS 3 | 360,590 | 46,016 | +646 ps | `make synth-eq` (the same synthesis, as the first step of an earlier reduced-size layout run) |
| pdsp_eq_tap | 8 update lanes | 35,495 | 4,343 | +358 ps | `make synth-eq_tap` (as the first step of `make pnr-eq_tap`) |
| pdsp_eq_cma | full | 4,610 | 554 | +701 ps | `make synth-eq_cma` |
| pdsp_eq_ref_rom | full | 714 | 72 | +411 ps | `make synth-eq_ref_rom` |
| pdsp_adder_tree (error power sum of pdsp_eq_adapt) | 16 terms | 2,222 | 318 | +943 ps | `make synth-eq_err_sum` |
| pdsp_cdc_cmul | 16-bit twiddle | 7,844 | 947 | +507 ps | `make synth-cdc_cmul` |
| pdsp_cdc_cmul | 12-bit coefficient | 5,726 | 691 | +669 ps | `make synth-cdc_cmul_coef` |
| pdsp_sincos | 16-bit angle, 14-bit output | 5,677 | 624 | −1,029 ps alone (combinational) | `make synth-cdc_sincos` |
| pdsp_cos_table | 13-bit values | 619 | 63 | +644 ps | `make synth-cdc_cos_table` |
| pdsp_unwrap_prefix | LANES 80 | 2,201 | 291 | +338 ps | `make synth-unwrap_prefix SYNTH_PARAMS="LANES 80"` |
| pdsp_frame_slip | LANES 80 | 85,414 | 8,602 | −725 ps | `make synth-frame_slip SYNTH_PARAMS="LANES 80"` |
| pdsp_tr_gearbox | LANES 80 | 169,864 | 19,896 | +1,211 ps | `make synth-tr_gearbox SYNTH_PARAMS="LANES 80"` |

pdsp_frame_slip misses from i_index (with the SDC's input budget) to the segment
records: the lane membership of each segment and its 7-level merge tree over 128
leaves sit in one clock, 2,478 ps from the pin. It needs a register after the
membership decode and one inside the merge tree.

Not timed at full size: pdsp_ingress, pdsp_cdc, pdsp_tr, pdsp_eq, pdsp_foe,
pdsp_cpe, pdsp_unwrap, pdsp_frame, pdsp_egress and pdsp_mon at 80 lanes, the
ingress lane, equalizer lane slice and transform stage at full width, and the
LANES-deep structures other than the unwrap prefix, the frame segment trees and the
gearbox's word packing (frame localization, egress compaction, and the adder trees
of foe, cpe, mon and the timing detector with its 128 elements per word).
pdsp_csr's counter sums were timed at 80 lanes on the earlier tree. pdsp_ingress at
80 lanes ran Yosys out of memory (8.3 GB) on the earlier tree. pdsp_tr and
pdsp_frame do not finish in Yosys at 80 lanes: pdsp_tr's tap selection builds a
full window multiplexer for each of its 4·2·LANES taps (quadratic in LANES) and its
detector holds 2,560 products, and pdsp_frame's header correlation unrolls
LANES·HDR_LEN·4 chained conditional counts (two instances of 84,596 cells after
elaboration at 32 lanes, 220 s before mapping). The tap selection needs a 4:1
multiplexer over the four window positions that the select can reach, and the
correlation a balanced count of its match bits.

## Known issues

Each item is a test that fails or has not run, a target not yet met or measured,
or a feature or check not yet built. Tests marked `known` in `dv/tests.list` run in
`make regress` and are reported without failing it.

- The last complete `make regress` ran on the tree before the latest changes to
  tr, foe, frame, acq, cdc and the chain model: 128 tests passed, 11 failed as known
  and `top_acq_cma_watchdog` failed on a testbench fault that is now fixed (the test
  plan's table). On this tree the CI set passed, and of 34 other top-level tests
  29 passed and five failed as known (`top_lo_step_pos`, `top_lo_step_neg`,
  `top_acq_scan_pos`, `top_mon_figures`, `top_random_2`). The unit tests outside the
  CI set and the random far tests were not run on this tree.
- Target 2 misses: 34 of 42 events corrected by the second pilot (81.0%), 6 flagged
  and 2 missed. Both misses are short receiver slips on Y (12 and 8 symbols, within
  one pilot interval) after the local-oscillator step of superframe 7, which the
  scoreboard charges to the slips before them. A slip and its return inside one
  pilot interval is one of frame's stated limits. The figure was taken at the
  operating point found earlier (11.09 dB); `make target2`, which searches it with
  the float model first, was not rerun.
- `top_lo_step_pos` and `top_lo_step_neg` (±300 MHz local-oscillator step at
  20,000 ps/nm): the link is back 4,816 and 7,632 symbols after the step, against
  the frame section's 1,104 symbols from the move. The move reaches frame only once
  the timing loop and the equalizer have followed it, and no section states that
  time yet.
- The random tests `top_random_2` and `top_random_far_4` to `_7` and `_80` fail. Their
  BER bound is ideal QPSK 2 dB below the channel's SNR, and they draw 32% to 95% of a
  27 to 30 MHz linewidth into the local oscillator at 14,500 to 18,700 ps/nm. On the
  same channels the float model of the same algorithms gives 4.8e-3 to 1.9e-2 before
  the LOS and the RTL 6.5e-4 to 4.3e-3, so the bound is beyond what the architecture
  can reach under equalization-enhanced phase noise. The earlier tree's runs also
  showed the foe lock detector dropping lock under that noise (17 times in
  `top_random_2`), and each restart erases data. `top_random_far_4` also misses an
  injected slip through a later receiver slip. On this tree `top_random_2` fails only
  on its bound (BER 2.9e-3 against 4.2e-10, 46.6% erased within its 50%).
- A frequency step beyond π/4T (for example −3.5 to +3.5 GHz) can leave up to 47
  beats unflagged and rotated 90° per symbol before the update that sees it.
- `top_acq_scan_pos` ends at +19,500 ps/nm on a +20,000 ps/nm channel, within its
  500 ps/nm fine step, and fails on 126 erased symbols in a superframe after the
  commit that follows the scan, where it allows none. Near ±20,000 ps/nm cdc's mask
  cuts part of the roll-off band that carries the clock tone, which pulls the scan
  toward zero, so a fine step of 250 ps/nm is not enough there.
- `top_mon_figures`: the test's own EVM arithmetic does not yet take the 5-clock
  delay of the amplitude update that the monitor section now states, and the EVM
  SNR and DGD figures have no specified tolerance, so they are printed, not checked.
- `tr_channel_neg` and `tr_lanes80_rc_neg` (raised-cosine spectrum, roll-off 0.05,
  12 dB): the loop locks, but its step reads 10.5 ppm from the channel's against a
  bound of 10, from detector noise on the proportional term.
- `chain_slip_back_iso` stays known: a slip and its return inside one pilot interval
  at jumps that are not weak is one of frame's stated limits, so it is neither
  corrected nor erased.
- Targets 1 and 3 are not measured. On the earlier tree the sweep of 11 to 17 dB did
  not reach BER 1e-3, and runs below it failed the CI erasure bound; the sweep now
  runs from 9 to 13 dB without that bound but has not been rerun. Targets 1 and 2
  put the whole linewidth of 0.001 of the symbol rate on the transmit laser, because
  with half of it in the local oscillator the float model itself stays above BER
  1e-3 at 20,000 ps/nm.
- `.ci/run` runs lint and elab beside `make test` and starts the mutants once the
  unit testbenches are built. A clean clone with an empty HOME took 901 s here on
  eight cores with a warm compiler cache, while a layout run held two of them
  (`make test` 900 s, lint and elab 752 s beside it, mutants 308 s), just over the
  aim of 15 minutes. From a cold cache it is estimated at 1,440 s from the CPU time
  of each step, so meeting 15 minutes needs CI to keep `$TMPDIR/pdsp-ccache`
  between runs.
- Mutants: rows 1, 15, 16 and 26 left the table because their lines are gone, and no
  replacements have been drawn, so the table holds 26 rows. Rows 24 and 31 are
  waived.
- Layout: of the runs of `make pnr`, only pdsp_eq_ref_rom and eq_err_sum have passed.
  pdsp_eq_cma misses hold at the fast corner by 0.86 ps after routing. The run of
  pdsp_eq_tap (35,495 cells) was killed in detailed routing when the machine ran out
  of memory, and most other runs have not started or have not been synthesized (see
  "Layout" above). pdsp_sincos misses alone at the SDC's port budgets, and
  pdsp_eq_slice, pdsp_eq_check, the transform lane stages, pdsp_cdc_block and
  pdsp_cdc_outbuf have their bulk inline, so they cannot go through as their children
  until it moves into modules of its own.
- Synthesis: the units at 80 lanes and the full-width repeated modules are not timed
  (see "Synthesis" above for the list and the reasons). pdsp_frame_slip misses by
  725 ps at 80 lanes. Apart from the two passed layouts, no 384 MHz timing is
  closed after placement.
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
- `make gatesim` fails. It runs outside CI on the pdsp_csr and pdsp_egress netlists
  at 4 lanes, not on the top. After reset from unknown state o_tvalid, o_pready,
  o_pslverr and o_irq are known and an identity read returns the block ID, but
  o_tuser and o_tlast stay unknown in all 64 clocks checked, because pdsp_egress
  drives them from the elastic buffer's read word, which no reset reaches, rather
  than gating them with o_tvalid. The top does not synthesize here at its smallest
  size: pdsp_eq alone is 360,590 cells at 2 lanes and 3 taps, and pdsp_cdc at 2 lanes
  and 64 points did not finish synthesis in 45 minutes, so no top-level test has run
  on a netlist.
