# polska-dsp

polska-dsp is a dual-polarization QPSK coherent receiver DSP for 100G-class
pluggable optics, written in SystemVerilog. Four 8-bit converter lanes at
61.44 GS/s enter as 160 samples per lane per clock at 384 MHz. Two polarizations of
30.5 GBaud QPSK leave as 5-bit LLR pairs with erasure flags on one AXI4-Stream to an
external FEC. An APB4 slave and one level interrupt carry configuration and status.

```
ADC x4 --> ingress --> cdc --> tr --> eq --> foe --> cpe --> unwrap --> frame --> egress --> AXI4-Stream
                                      ^      ^                 |  |
                                      |      +-----------------+  |   phase to foe (a-posteriori mode)
                                      +---------------------------+   phase, decision and tag to eq

acq   recovery sequencer, status from every unit, stage restarts to every unit
csr   APB4 slave, shadowed configuration, counters, o_irq
mon   EVM, residual CD and DGD from the taps, counters, capture RAM
```

The interface specification, the design notes, the design review and the test plan
are in `doc/`. Software uses the register header `sw/pdsp_regs.h`, which
`sw/gen_regs.py` generates.

## Features

- Ingress with DC removal, lane gain, Gram-Schmidt IQ orthogonalization, skew of
  ±8 samples with a 9-tap fractional stage, and LOS with hysteresis.
- Overlap-save CD compensation to ±20,000 ps/nm (1,024 points, 384 overlap), with
  coefficients generated in hardware from a signed dispersion, double-buffered for
  hitless retuning, centred on the measured carrier bin and re-centred while
  tracking by whole-symbol moves that frame applies exactly.
- Timing recovery with a Gardner-type detector taken from the 2x2 clock-tone matrix,
  a PI loop over ±100 ppm, a cubic Farrow interpolator and a gearbox into full words.
- 2x2 butterfly equalizer, 15 T/2-spaced taps per filter, CMA then decision-directed
  LMS, leakage, divergence restart, singularity re-seed and whole-tap moves.
- The carrier path of "Frequency and Phase Estimation for Coherent QPSK Transmission
  With Unlocked DFB Lasers" (angle-difference frequency estimator, weighted 11-symbol
  window with per-tap frequency compensation, biased parallel unwrap), with a step flag.
- Superframe lock over four rotations and a polarization swap, pilot slip correction
  and erasure, a position search of ±5 symbols and erasure while the alignment is in
  doubt, and a stream with an elastic buffer and exact per-superframe counts.
- Recovery sequencer with a CD scan and per-stage watchdogs, and a link monitor with
  EVM, tap moments, counters and a 4,096-symbol capture RAM.

| parameter | default | meaning |
| --- | --- | --- |
| `LANES` | 80 | symbols per clock per polarization, any divisor of 320 (4, 16 and 80 are tested) |
| `ENABLE_CDC`, `ENABLE_MON` | 1, 1 | 0 removes pdsp_cdc (a wire, CD scan skipped) or pdsp_mon (registers read as zero) |
| `EGRESS_DEPTH` | 80 | elastic buffer depth in beats |
| `EQ_TAPS`, `CDC_POINTS` | 15, 1,024 | reduced only for layout runs |

## Build and test

The checks need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with yices,
Verible, and Python 3 with NumPy and SciPy. ccache is used where installed. The
flow targets need OpenROAD-flow-scripts with ASAP7 in `$FLOW_HOME`, `make gatesim`
needs Icarus Verilog, and eqy proves the equivalent mutants. `bash .ci/run`
installs ccache and the Python packages and runs what CI runs.

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default, no-cdc and no-mon builds, and a Verible format check |
| `make elab` | Yosys reads each build at 4 lanes and 64 cdc points, and each unit of `ELAB_UNITS` alone at its shipped size, and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the tests marked `ci` in `dv/tests.list` |
| `make regress` | every test of `dv/tests.list`, with each result written into the test plan |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | `make test COVERAGE=1`, then the line, branch and bin report, which fails below 90% or on a bin never hit |
| `make mutants` | each row of the mutant table applied to a copy and run against its tests |
| `make target1`, `target2`, `target3` | the measurements of the three targets of the requirements |
| `make synth` | synthesis and timing of every unit, whole or through its modules (`make synth-<run>`, size by `SYNTH_PARAMS`) |
| `make pnr` | layout of every unit, whole, at a reduced size or through its modules (`make pnr-<run>`) |
| `make gatesim` | the pdsp_csr and pdsp_egress netlists at 4 lanes, checked in Icarus to leave reset with every control output known |

CI runs `make test` with `make lint`, `make elab` and `make formal` beside it, and
`make mutants` once the unit testbenches are built. It fails when any step fails.
`make coverage` is not part of CI yet.

## Measured results

Each figure was measured by the make target beside it on the commit named. The test
plan's "Results and run notes" says how.

| result | figure | measured by | commit |
| --- | --- | --- | --- |
| unit, chain and top-level tests of the CI set | 191 of 191 pass | `make test` | 7ead26b |
| end to end, 16 lanes, CD 0, 14 dB, IF 200 MHz, 3.05 MHz linewidth | 1 bit error in 515,088 with cdc and 1 without, no erasure | `make test` (`top_basic`, `top_basic_nocdc`) | 47fd282 |
| end to end, 80 lanes, every register at reset | 4 bit errors in 515,088, no erasure | `make test` (`top_lanes80`) | 47fd282 |
| end to end at ±100 ppm, 16 lanes | 1 and 1 bit errors in 515,088, no erasure | `make test` (`top_ppm_pos`, `top_ppm_neg`) | 47fd282 |
| end to end at IF ±3.507 GHz (±0.115 of the symbol rate), 16 lanes | 1 and 1 bit errors in 515,088, no erasure | `make test` (`top_if_pos`, `top_if_neg`) | 47fd282 |
| end to end at IF ±3.507 GHz and 20,000 ps/nm, 16 lanes | 10 and 11 bit errors in 515,088 (limit 17.7), no erasure | `make test` (`top_if_pos_cd`, `top_if_neg_cd`) | 47fd282 |
| equalizer step per beat at block_shift 0 and 1, clean link, 16 lanes, with and without cdc | no erased symbol and no bit error in the three superframes after the commit | `make test` (`top_eq_block_shift_0`, `_1`, `_0_nocdc`) | 68b7a97 |
| clock-tone metric and EVM windows shortened by a commit, 16 lanes | first metric 36 clocks after the commit, then every 2^5 words; in the scan, timing entered 1,353 clocks after the commit; EVM windows of 16 beats from the window in progress on | `make test` (`top_tr_window_track`, `top_tr_window_scan`, `top_mon_window_track`) | 68b7a97 |
| acquisition at 10 dB with 30.5 MHz on the transmit laser, every register at reset, 16 lanes | tracking 11,323 clocks after reset with cdc and 7,057 without, the same as at 11.75 dB | `make test` (`top_foe_snr_low`, `_nocdc`) | 68b7a97 |
| DGD figure on a clean link with Y delayed by 0.5, 0.25 and 1.0 symbol, mean of 24 reports, 16 lanes | 0.420, −0.662 and −0.006 against 0.5, −0.75 and 0 (FRAME_SKEW X 0, −1, −1), and without cdc −0.426 and 0.187 against −0.5 and 0.25 | `make test` (`top_mon_dgd_*`) | 68b7a97 |
| ±300 MHz oscillator step at ±20,000 ps/nm from IF −1,077 MHz, clean channel, 16 lanes | delivered again 2,256 to 2,512 symbols after the step, nothing erased after the stated 4,416, and 1,616 symbols without cdc | `make test` (`top_lo_step_clean_*`, `top_lo_step_*300_nocdc`) | 68b7a97 |
| mutant table | 28 of 29 rows killed or proved equivalent, row 24 waived, row 11 proved equivalent by eqy in the same run | `make mutants` | e77c668 |
| elastic buffer depth under the FEC stall contract, worst case | 70 beats at 80 lanes and 75 at 16 lanes, against the default of 80 | `dv/unit/egress/egress_depth.py` | f3638ea |
| SymbiYosys proofs of unwrap equivalence (4 lanes), egress buffer bounds and symbol order, gearbox order, csr commit, frame lock progress and acq watchdogs | 7 of 7 proved (8 proof tasks), egress order to a depth of 16 clocks, the others unbounded | `make formal` | 29bb6b2 |
| pdsp_csr and pdsp_egress netlists at 4 lanes, reset from unknown state | every control output known after reset, identity read returns the block ID | `make gatesim` | 25fc8e8 |
| target 1, fixed-point penalty at BER 1e-3 (at most 0.3 dB), 16 lanes | +0.12 dB, the largest over the six channels (±20,000 ps/nm, IF −3.5, 0 and +3.5 GHz), each point over three seeds, RTL of 9029495 against the float model with the frame section's near-reference rule | `make target1 TARGET_ARGS="--jobs 2 --snrs 12,13 --seeds 7,8,9"` | 9029495 (RTL), b4920cd (float model) |
| target 2, slips and laser steps corrected by the second pilot (at least 99%), 16 lanes | 75.3% (235 of 312) of the slips and transmit laser steps alone, oscillator steps left out, 75 flagged, 2 missed, oscillator class 5 flagged and 1 missed (73.9%, 235 of 318, with them counted) | `make target2 TARGET_ARGS="--lanes 16 --jobs 2"` | 9029495 |
| target 2 at 80 lanes, the shipped size | 57.7% (169 of 293 delivered) of the slips and transmit laser steps alone, oscillator steps left out, 117 flagged, 7 missed, 19 not delivered, oscillator class 6 flagged (56.5%, 169 of 299, with them counted) | `make target2 TARGET_ARGS="--jobs 2 --snr 10.78"` | ed56b26 |
| target 2 at 80 lanes with foe's flag on the lag dropped (FOE_FOLLOW of 192) | 69.0% (214 of 310 delivered) of the slips and transmit laser steps alone, oscillator steps left out, 90 flagged, 6 missed, 2 not delivered, oscillator class 6 flagged (67.7%, 214 of 316, with them counted) | `make target2 TARGET_ARGS="--jobs 2 --snr 10.78 --reg PDSP_FOE_FOLLOW:C0"` | ed56b26 |
| target 3, added penalty at 100 krad/s and 50 ps DGD (at most 0.5 dB), 16 lanes | +0.21 dB, the largest over the same six channels, each point over three seeds | `make target3 TARGET_ARGS="--jobs 2 --snrs 12,13 --seeds 7,8,9"` | 9029495 |
| target 1 at 80 lanes, the shipped size | +0.11 dB (+20,000 ps/nm, IF 0, and −20,000 ps/nm, IF −3.5 GHz), the largest over the six channels, each point over three seeds of 16 superframes, 18 or 19 of them scored | `make target1 TARGET_ARGS="--lanes 80 --jobs 2 --snrs 12,13 --seeds 7,8,9"` | ed81aa1 (RTL), f869a6e (script) |
| target 3 at 80 lanes, the shipped size | +0.24 dB (+20,000 ps/nm, IF 0), the largest over the six channels, each point over three seeds of 16 superframes, 18 to 20 of them scored | `make target3 TARGET_ARGS="--lanes 80 --jobs 2 --snrs 12,13 --seeds 7,8,9 --reuse"` after target 1 | ed81aa1 (RTL), f869a6e (script) |
| every test of the list | 317 pass, 13 known failures, and `top_random_2` and `top_random_far_4` failed (now marked known) (the test plan's results table) | `make regress` | ba906a3 |
| oscillator steps of ±100 MHz to ±1 GHz at ±20,000 ps/nm, 16 lanes | the 16 steps and `top_lo_step_pos`, `_neg` pass, back within the stated recovery time with nothing wrong unflagged | `make regress` (`top_lo_step_*`) | 68b7a97 |
| oscillator steps of ±300 MHz at ±20,000 ps/nm from IF −1,077 MHz, clean channel, and of ±1 GHz at +20,000 ps/nm, 80 lanes | delivered again 10,512 to 11,792 symbols after the step, nothing erased after the stated 15,936 (19,216 for ±1 GHz) | `make regress` (`top_lo_step_80_*`) | 68b7a97 |
| the tests of the mended faults at 80 lanes (block_shift 0, the shortened windows, 10 dB acquisition, the DGD figure at 0.5 symbol) | pass | `make regress` (`top_*_80`) | 68b7a97 |

## Synthesis and layout

We run the stock OpenROAD-flow-scripts on ASAP7 at 384 MHz (2,604 ps) from one
configuration (`syn/config.mk`) and one SDC (`syn/constraint.sdc`), with port delays
of 5% to 30% of the period and 50 ps of clock uncertainty. Synthesis slack is at the
slow corner on data pins only, because the reset net has no buffer tree before
placement. Hold is repaired to 20 ps above zero. Each run reads the files that slang
lists for its module, so a run covers exactly the module it names.

### Layout

`make pnr` lays out every unit. A unit under 40,000 cells at its shipped size is laid
out whole (pdsp_acq, pdsp_csr at 80 lanes). A unit past that is laid out whole at a
reduced lane count where that stays near 30,000 cells (pdsp_foe and pdsp_unwrap at 2
lanes, pdsp_egress at 16), and otherwise through its modules (pdsp_eq, pdsp_cdc,
pdsp_tr, pdsp_ingress, pdsp_cpe, pdsp_mon, pdsp_frame). A module runs at its shipped
parameters where it stays near 30,000 cells, and a structure whose size grows with the
lane count runs alone at 80 lanes or at the largest lane count below that size. One
run stands for every copy of a repeated module. A run passes when every net is routed
with no router DRC violation and no negative setup or hold slack at the slow (WC) or
fast (BC) corner, and `make pnr` tries every run and fails if any of them failed.

Runs under 15,000 cells go two at a time and the larger runs one at a time, because a
30,000-cell run takes about 10 GB in detailed routing (`PNR_JOBS`, `FLOW_CORES`).

| unit | run | module and parameters | cells | slack | outcome (RTL commit) |
| --- | --- | --- | --- | --- | --- |
| pdsp_eq | `make pnr-eq_tap` | pdsp_eq_tap, 8 update lanes | 35,141 | setup +226.0 ps WC and +1,077.8 ps BC, hold +48.0 ps WC and +17.5 ps BC | passed (53c0782) |
| pdsp_eq | `make pnr-eq_check_energy` | pdsp_adder_tree, tap energy of pdsp_eq_check (120 terms), 34% utilization | | | not run to the end here |
| pdsp_eq | `make pnr-eq_ref_rom` | pdsp_eq_ref_rom | 746 | setup +227.0 ps WC and +644.7 ps BC, hold +328.2 ps WC and +267.2 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_err_sum` | pdsp_adder_tree, error power sum of pdsp_eq_block (16 terms) | 2,222 | setup +985.2 ps WC and +1,409.8 ps BC, hold +31.5 ps WC and +22.9 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_cma` | pdsp_eq_cma | 4,858 | setup +646.4 ps WC and +1,266.2 ps BC, hold +31.5 ps WC and +17.1 ps BC | passed (32153e4) |
| pdsp_eq | `make pnr-eq_slice_sum` | pdsp_adder_tree, output sum of pdsp_eq_slice (60 terms) | 8,536 | setup +696.9 ps WC and +1,286.3 ps BC, hold +44.9 ps WC and +19.5 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_slice_product` | pdsp_eq_slice_product, four products of one tap | 4,267 | setup +614.0 ps WC and +1,248.8 ps BC, hold +54.6 ps WC and +62.4 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_check_square` | pdsp_eq_check_square, one tap | 3,674 | setup +537.3 ps WC and +1,215.6 ps BC, hold +51.1 ps WC and +56.9 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_check_dc` | pdsp_adder_tree, a DC gain of pdsp_eq_check (15 terms) | 1,416 | setup +1,033.9 ps WC and +1,434.2 ps BC, hold +41.5 ps WC and +19.5 ps BC | passed (4b04db4) |
| pdsp_eq | `make pnr-eq_update_lane` | pdsp_eq_update_lane, errors and window of one update lane | 12,215 | setup +834.2 ps WC and +1,468.1 ps BC, hold +51.6 ps WC and +17.3 ps BC | passed (53c0782) |
| pdsp_eq | `make pnr-eq_block` | pdsp_eq_block, gradient, block sums, step and write | 6,601 | setup +735.9 ps WC and +875.7 ps BC, hold +41.3 ps WC and +17.0 ps BC | passed (32153e4) |
| pdsp_eq | `make pnr-eq_balance` | pdsp_eq_balance, tap balance of the move rule | 16,605 | setup +494.4 ps WC and +1,194.5 ps BC, hold +56.1 ps WC and +18.1 ps BC | passed (53c0782) |
| pdsp_eq | `make pnr-eq_rules` | pdsp_eq_rules, divergence, move, singularity and mode, 9% utilization for 5,892 pins | | | not run to the end here |
| pdsp_cdc | `make pnr-cdc_cos_table` | pdsp_cos_table, 13-bit values | 619 | setup +383.3 ps WC and +713.5 ps BC, hold +295.9 ps WC and +250.1 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_sincos` | pdsp_sincos_reg, 16-bit angle, 14-bit output | 5,721 | setup +118.2 ps WC and +1,408.1 ps BC, hold +30.8 ps WC and +24.5 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_cmul_coef` | pdsp_cdc_cmul, 12-bit coefficient (bin product) | 5,726 | setup +562.0 ps WC and +1,214.3 ps BC, hold +50.7 ps WC and +20.8 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_cmul` | pdsp_cdc_cmul, 16-bit twiddle | 7,844 | setup +376.1 ps WC and +1,132.6 ps BC, hold +54.9 ps WC and +36.5 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_bank_lane` | pdsp_cdc_bank_lane, 4 slots, 8 writers | 3,812 | setup +1,001.9 ps WC and +1,413.5 ps BC, hold +28.3 ps WC and +18.7 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_recentre` | pdsp_cdc_recentre, 1,024 points | 4,484 | setup +540.3 ps WC and +933.6 ps BC, hold +30.6 ps WC and +16.0 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_coef_writer` | pdsp_cdc_coef_writer, one of eight coefficient writers | 8,888 | setup +82.0 ps WC and +1,283.9 ps BC, hold +33.6 ps WC and +18.6 ps BC | passed (9de226e) |
| pdsp_cdc | `make pnr-cdc_coef_control` | pdsp_cdc_coef_control, bank control, K·D products and start values | 13,406 | setup +46.0 ps WC and +703.3 ps BC, hold +40.3 ps WC and +17.6 ps BC | passed (53c0782) |
| pdsp_cdc | `make pnr-cdc_carrier_product` | pdsp_cdc_carrier_product, one of 32 lag products | 3,453 | setup +1,071.9 ps WC and +1,663.2 ps BC, hold +42.0 ps WC and +34.3 ps BC | passed (7ead26b) |
| pdsp_cdc | `make pnr-cdc_carrier_sum` | pdsp_adder_tree, a component sum of the lag products (32 terms) | 3,139 | setup +1,021.9 ps WC and +1,419.4 ps BC, hold +36.3 ps WC and +22.6 ps BC | passed (7ead26b) |
| pdsp_cdc | `make pnr-cdc_carrier_bin` | pdsp_cdc_carrier_bin, window, accumulation, CORDIC and bin | 7,991 | setup +945.2 ps WC and +1,500.9 ps BC, hold +44.4 ps WC and +16.1 ps BC | passed (7ead26b) |
| pdsp_cdc | `make pnr-cdc_sdf_lane_fft0` | pdsp_cdc_sdf_lane, delay 2, DIF, forward | 1,010 | setup +1,233.9 ps WC and +1,529.1 ps BC, hold +28.1 ps WC and +17.8 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_sdf_lane_fft1` | pdsp_cdc_sdf_lane, delay 1, DIF, forward, scaled | 1,100 | setup +1,199.1 ps WC and +1,511.7 ps BC, hold +26.1 ps WC and +16.6 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_sdf_lane_ifft0` | pdsp_cdc_sdf_lane, delay 1, DIT, inverse | 912 | setup +1,184.5 ps WC and +1,509.0 ps BC, hold +26.1 ps WC and +16.8 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_sdf_lane_ifft1` | pdsp_cdc_sdf_lane, delay 2, DIT, inverse, scaled | 1,153 | setup +1,168.3 ps WC and +1,499.2 ps BC, hold +32.5 ps WC and +17.2 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_spatial_lane_45` | pdsp_cdc_spatial_lane, twiddle at 45° | 4,439 | setup +985.4 ps WC and +1,418.6 ps BC, hold +34.4 ps WC and +20.3 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_block_window` | pdsp_cdc_block_window, 6 samples | 387 | setup +1,480.5 ps WC and +1,633.3 ps BC, hold +38.3 ps WC and +21.9 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_block_feed` | pdsp_cdc_block_feed, 4 slots | 411 | setup +1,458.3 ps WC and +1,640.3 ps BC, hold +38.9 ps WC and +22.9 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_outbuf_round` | pdsp_cdc_outbuf_round | 121 | setup +697.1 ps WC and +851.4 ps BC, hold +300.8 ps WC and +254.1 ps BC | passed (4b04db4) |
| pdsp_cdc | `make pnr-cdc_outbuf_lane` | pdsp_cdc_outbuf_lane, 4 beats | 810 | setup +1,386.2 ps WC and +1,604.4 ps BC, hold +32.6 ps WC and +17.9 ps BC | passed (4b04db4) |
| pdsp_tr | `make pnr-tr_farrow` | pdsp_tr_farrow | 5,162 | setup +843.4 ps WC and +1,349.1 ps BC, hold +29.7 ps WC and +18.5 ps BC | passed (43a8a70) |
| pdsp_tr | `make pnr-tr_cordic` | pdsp_cordic_vec of the detector, 34-bit input | 12,447 | setup +145.9 ps WC and +1,041.1 ps BC, hold +55.9 ps WC and +17.4 ps BC | passed (53c0782) |
| pdsp_tr | `make pnr-tr_gearbox` | pdsp_tr_gearbox, LANES 16 | | | not run to the end here |
| pdsp_tr | `make pnr-tr_nco` | pdsp_tr_nco, LANES 48 | | | not run to the end here |
| pdsp_tr | `make pnr-tr_det_angle` | pdsp_tr_det_angle | | | not run to the end here |
| pdsp_tr | `make pnr-tr_det_norm` | pdsp_tr_det_norm | 15,423 | setup +124.3 ps WC and +1,024.7 ps BC, hold +51.2 ps WC and +17.8 ps BC | passed (53c0782) |
| pdsp_tr | `make pnr-tr_ted_element` | pdsp_tr_ted_element, products of one detector element | 15,321 | setup +345.9 ps WC and +1,087.0 ps BC, hold +50.1 ps WC and +44.4 ps BC | passed (53c0782) |
| pdsp_tr | `make pnr-tr_ted_sum` | pdsp_adder_tree, a word sum of pdsp_tr_ted (129 terms) | 13,926 | setup +817.9 ps WC and +1,347.9 ps BC, hold +49.0 ps WC and +19.3 ps BC | passed (53c0782) |
| pdsp_tr | `make pnr-tr_ted_1` | pdsp_tr_ted at one element | | | not run to the end here |
| pdsp_tr | `make pnr-tr_loop` | pdsp_tr_loop, loop filter, lock and metric | 4,138 | setup +567.7 ps WC and +1,232.4 ps BC, hold +26.2 ps WC and +18.1 ps BC | passed (1739904) |
| pdsp_tr | `make pnr-tr_select_8` | pdsp_tr_select, input window and tap select, LANES 8 | | | not run to the end here |
| pdsp_ingress | `make pnr-ingress_frac` | pdsp_ingress_frac | 10,162 | setup +712.4 ps WC and +1,296.0 ps BC, hold +44.4 ps WC and +15.3 ps BC | passed (43a8a70) |
| pdsp_ingress | `make pnr-ingress_orth` | pdsp_ingress_orth | 3,681 | setup +505.3 ps WC and +1,201.3 ps BC, hold +29.3 ps WC and +18.1 ps BC | passed (43a8a70) |
| pdsp_ingress | `make pnr-ingress_lane_1` | pdsp_ingress_lane, LANES 1 | 25,701 | setup +917.6 ps WC and +1,413.0 ps BC, hold +86.2 ps WC and +16.1 ps BC | passed (53c0782) |
| pdsp_ingress | `make pnr-ingress_loops_2` | pdsp_ingress_loops, LANES 2 | | | not run to the end here |
| pdsp_cpe | `make pnr-cpe_lane` | pdsp_cpe_lane, one polarization of one lane | 11,300 | setup +978.1 ps WC and +1,429.4 ps BC, hold +83.9 ps WC and +16.1 ps BC | passed (53c0782) |
| pdsp_cpe | `make pnr-cpe_lanes1` | pdsp_cpe, LANES 1 | 27,377 | setup +966.7 ps WC and +1,430.8 ps BC, hold +85.9 ps WC and +15.4 ps BC | passed (53c0782) |
| pdsp_mon | `make pnr-mon_evm` | pdsp_mon_evm, EVM terms of one symbol | 5,102 | setup +233.1 ps WC and +1,320.9 ps BC, hold +33.2 ps WC and +20.6 ps BC | passed (faf6dae) |
| pdsp_mon | `make pnr-mon_taps` | pdsp_mon_taps, CD and DGD tap moments | 22,397 | setup +363.7 ps WC and +1,506.8 ps BC, hold +75.7 ps WC and +17.6 ps BC | passed (53c0782) |
| pdsp_frame | `make pnr-frame_lock` | pdsp_frame_lock, LANES 80 | 3,006 | setup +109.2 ps WC and +658.0 ps BC, hold +30.1 ps WC and +18.4 ps BC | passed (cf77f64) |
| pdsp_frame | `make pnr-frame_corr_lanes4` | pdsp_frame_corr, LANES 4 | 31,294 | setup +571.2 ps WC and +1,304.3 ps BC, hold +89.2 ps WC and +17.0 ps BC | passed (53c0782) |
| pdsp_frame | `make pnr-frame_slip_lanes32` | pdsp_frame_slip, LANES 32, 32 records | 28,765 | setup +437.3 ps WC and +1,108.9 ps BC, hold +89.6 ps WC and +17.2 ps BC | passed (53c0782) |
| pdsp_frame | `make pnr-frame_align_lanes2` | pdsp_frame_align, LANES 2 | 20,321 | setup +230.6 ps WC and +648.7 ps BC, hold +67.8 ps WC and +15.7 ps BC | passed (53c0782) |
| pdsp_frame | `make pnr-frame_out_lanes16` | pdsp_frame_out, LANES 16 | 28,840 | setup +95.3 ps WC and +567.5 ps BC, hold +91.4 ps WC and +18.7 ps BC | passed (53c0782) |
| pdsp_frame | `make pnr-frame_delay` | pdsp_ram_1r1w, the delay line at 80 lanes (2,906 bits, 55 lines) | | | failed (53c0782): stopped in clock tree synthesis when the hold repair ran out of buffers (20,656 inserted), with WC setup at −322 ps on a macro's write data |
| pdsp_foe | `make pnr-foe_lanes2` | pdsp_foe, LANES 2 | | | not run to the end here |
| pdsp_foe | `make pnr-foe_step_sum` | pdsp_adder_tree, step sums (160 terms) | 4,870 | setup +865.8 ps WC and +1,355.4 ps BC, hold +32.0 ps WC and +22.3 ps BC | passed (a63a647) |
| pdsp_foe | `make pnr-foe_coarse_sum` | pdsp_adder_tree, coarse sum (160 terms) | 5,403 | setup +882.0 ps WC and +1,360.5 ps BC, hold +59.4 ps WC and +23.7 ps BC | passed (a63a647) |
| pdsp_foe | `make pnr-foe_delta_sum` | pdsp_adder_tree, delta sum (160 terms), 30% utilization | | | not run to the end here |
| pdsp_unwrap | `make pnr-unwrap_lanes2` | pdsp_unwrap, LANES 2 | 27,945 | setup +358.0 ps WC and +1,165.6 ps BC, hold +72.7 ps WC and +14.6 ps BC | passed (53c0782) |
| pdsp_unwrap | `make pnr-unwrap_prefix` | pdsp_unwrap_prefix, LANES 80 | 2,201 | setup +189.1 ps WC and +627.7 ps BC, hold +57.3 ps WC and +26.9 ps BC | passed (a63a647) |
| pdsp_unwrap | `make pnr-unwrap_dev_sum` | pdsp_adder_tree, deviation sum (320 terms), 15% utilization | | | not run to the end here |
| pdsp_egress | `make pnr-egress_lanes16` | pdsp_egress, LANES 16, DEPTH 80 | 22,418 | setup +103.3 ps WC and +665.2 ps BC, hold +91.7 ps WC and +18.3 ps BC | passed (53c0782) |
| pdsp_acq | `make pnr-acq` | pdsp_acq | 3,586 | setup +855.6 ps WC and +1,372.7 ps BC, hold +31.0 ps WC and +19.1 ps BC | passed (a63a647) |
| pdsp_csr | `make pnr-csr` | pdsp_csr, LANES 80 | 10,200 | setup +101.5 ps WC and +546.5 ps BC, hold +44.4 ps WC and +16.8 ps BC | passed (a63a647) |

`make pnr` has not run from start to end on one tree, and it fails at `frame_delay`.
Each run above ran alone through its own recipe on the commit it names, and the runs
marked "not run to the end here" were never started or were stopped to give the
machine to other runs. The modules of the runs on 53c0782 are unchanged on this tree.
For 20 of the runs made on earlier commits, the netlist that synthesis gives on 53c0782
was compared with that of the layout, as the test plan's "Layout of every unit" says,
and the others were not compared.

What stays outside every run:

- The wiring of the parents that hold no logic of their own (pdsp_cdc_coef, pdsp_cdc_carrier, pdsp_tr_det).
- pdsp_eq_adapt's 37 flip-flops in front of its output store, and the rounding, determinant and threshold logic of pdsp_eq, pdsp_eq_slice and pdsp_eq_check.
- The stage and buffer control of pdsp_cdc and of its transforms, banks, block and output buffer.
- pdsp_mon's EVM window, amplitude loop, counters and capture control.
- pdsp_tr's count pipeline, re-centre mark and detector history, pdsp_ingress's valid OR, and pdsp_frame's status word (45 cells at 2 lanes).

### Synthesis

`make synth` synthesizes and times pdsp_foe and pdsp_unwrap at 8 lanes, pdsp_cpe,
pdsp_mon and pdsp_frame at 2, pdsp_egress and pdsp_csr at 80 and pdsp_acq whole, the
structures whose depth grows with the lane count alone at 80 lanes, and the modules of
the layout runs of pdsp_eq, pdsp_cdc, pdsp_tr and pdsp_ingress, whose whole units take
hours at any size (pdsp_cdc at one lane and 64 points is 695,716 cells after 111
minutes). It fails on negative setup slack. `make synth-<run>` runs one of them, and
`SYNTH_PARAMS` sets another size.

| unit or module | size | cells | area (µm²) | worst setup slack | measured by |
| --- | --- | --- | --- | --- | --- |
| pdsp_foe | LANES 8 | 83,693 | 10,634 | +433 ps | `make synth-foe` (53c0782) |
| pdsp_unwrap | LANES 8 | 88,088 | 10,979 | +396 ps | `make synth-unwrap` (a63a647) |
| pdsp_egress | LANES 80, DEPTH 80 | 139,074 | 28,714 | +479 ps | `make synth-egress` (a63a647) |
| pdsp_cpe | LANES 2 | 49,786 | 6,423 | +1,157 ps | `make synth-cpe` (53c0782) |
| pdsp_mon | LANES 2 | 47,790 | 13,877 | +192 ps | `make synth-mon` (faf6dae, area with the capture RAM macros) |
| pdsp_frame | LANES 2 | 76,885 | 10,935 | +327 ps | `make synth-frame` (cf77f64) |
| pdsp_csr | LANES 80 | 10,200 | 1,432 | +482 ps | `make synth-csr` (53c0782) |
| pdsp_acq | full | 3,586 | 439 | +917 ps | `make synth-acq` (53c0782) |
| pdsp_frame_slip | LANES 80, 128 records | 105,174 | 11,948 | +302 ps | `make synth-frame_slip` (87384b0) |
| pdsp_frame_lock | LANES 80 | 3,006 | 348 | +64 ps | `make synth-frame_lock` (cf77f64) |
| pdsp_frame_corr | LANES 4 | 31,294 | 3,966 | +754 ps | `make synth-frame_corr_lanes4` (cf77f64) |
| pdsp_frame_slip | LANES 32, 32 records | 28,765 | 3,379 | +660 ps | `make synth-frame_slip_lanes32` (cf77f64) |
| pdsp_frame_align | LANES 2 | 20,321 | 2,420 | +409 ps | `make synth-frame_align_lanes2` (cf77f64) |
| pdsp_frame_out | LANES 16 | 28,840 | 3,232 | +391 ps | `make synth-frame_out_lanes16` (cf77f64) |
| pdsp_adder_tree (delta sum of pdsp_foe) | 160 terms | 12,066 | 1,687 | +509 ps | `make synth-foe_delta_sum` (53c0782) |
| pdsp_adder_tree (deviation sum of pdsp_unwrap) | 320 terms | 29,243 | 3,955 | +672 ps | `make synth-unwrap_dev_sum` (53c0782) |
| pdsp_adder_tree (erase sum of pdsp_mon) | 160 terms | 2,905 | 400 | +1,148 ps | `make synth-mon_erase_sum` (53c0782) |
| pdsp_adder_tree (EVM sums of pdsp_mon) | 160 terms | 18,301 | 2,581 | +714 ps | `make synth-mon_evm_sum` (53c0782) |
| pdsp_adder_tree (deviation sum of pdsp_mon) | 160 terms | 13,266 | 1,883 | +760 ps | `make synth-mon_dev_sum` (53c0782) |
| pdsp_adder_tree (coarse sum of pdsp_foe) | 160 terms | 5,403 | 733 | +855 ps | `make synth-foe_coarse_sum` (53c0782) |
| pdsp_adder_tree (step sums of pdsp_foe) | 160 terms | 4,870 | 651 | +818 ps | `make synth-foe_step_sum` (53c0782) |
| pdsp_unwrap_prefix | LANES 80 | 2,201 | 291 | +338 ps | `make synth-unwrap_prefix` (53c0782) |
| pdsp_tr_gearbox | LANES 80 | 169,864 | 19,896 | +1,211 ps | `make synth-tr_gearbox` (53c0782) |
| pdsp_tr_nco | LANES 80 | 42,381 | 6,545 | +1,116 ps | `make synth-tr_nco` (53c0782) |
| pdsp_tr_select | LANES 80 | 197,192 | 29,474 | +1,523 ps | `make synth-tr_select` (53c0782) |
| pdsp_tr_loop | full | 4,138 | 492 | +640 ps | `make synth-tr_loop` (53c0782) |
| pdsp_ingress_loops | LANES 80 | 70,217 | 8,685 | +262 ps | `make synth-ingress_loops` (53c0782) |
| pdsp_eq_tap | 8 update lanes | 35,141 | 4,214 | +271 ps | `make synth-eq_tap` (aead255) |
| pdsp_eq_rules | 15 taps | 18,927 | 1,835 | +132 ps | `make synth-eq_rules` (32153e4) |
| pdsp_eq_balance | 15 taps | 16,605 | 2,055 | +469 ps | `make synth-eq_balance` (32153e4) |
| pdsp_eq_update_lane | 15 taps | 12,215 | 1,575 | +1,051 ps | `make synth-eq_update_lane` (32153e4) |
| pdsp_cdc_coef_control | 256 points per clock | 13,406 | 1,624 | +244 ps | `make synth-cdc_coef_control` (9de226e) |
| pdsp_cdc_coef_writer | full | 8,888 | 1,041 | +393 ps | `make synth-cdc_coef_writer` (9de226e) |
| pdsp_cdc_carrier_product | full | 3,453 | 419 | +1,306 ps | `make synth-cdc_carrier_product` (19ae25c) |
| pdsp_cdc_carrier_bin | full | 7,991 | 950 | +1,090 ps | `make synth-cdc_carrier_bin` (19ae25c) |
| pdsp_adder_tree (component sum of the carrier products) | 32 terms | 3,139 | 439 | +978 ps | `make synth-cdc_carrier_sum` (19ae25c) |

## Known issues

Each line is a failing or unrun test, a missed or unmeasured target, a feature or
check not built, or a weakness, with its reason. Tests marked `known` in
`dv/tests.list` run in `make regress` and are reported without failing it. The test
plan's "Results and run notes" gives the runs behind these lines.

- Target 1 on this tree crosses BER 1e-3 0.10 to 0.33 dB later than before on every channel, and the part of that at IF 0 is not traced.
- Targets 1 and 3 at 80 lanes ran on the RTL of ed81aa1, before the equalizer step, the move level and foe's reset lock_on changed, and have not run since. First runs of 12 superframes per simulation found no float crossing on three channels for target 1 and gave target 3 +0.44 dB on 6 to 9 scored superframes per point, and the figures come from second runs of 16. A target point is used even when its simulation failed, which is only printed.
- The float model at 80 lanes prints superframe numbers out of order, with lines of superframe 0 whose every symbol is erased (seed 9, −20,000 ps/nm, IF ±3.5 GHz), and delivered nothing at some points of seed 8. Not traced.
- Target 2's recorded figures (75.3%, 57.7% and 69.0%) leave the oscillator steps out, while the requirements count every frequency step. None of the 18 oscillator steps of those runs was corrected by its second pilot (17 flagged, 1 missed), so the requirement is not met for them. `make target2` now counts them in its figure and has not run since.
- Target 2 is not met (75.3% at 16 lanes). 57 of the 60 transmit steps are flagged, because foe flags a followed step until its estimate settles and a step's span also takes in the receiver's own erasures until the estimate holds within 30 MHz, and one slip was corrected ahead of its pilot and one 21 symbols late.
- By the plan's rule the 80-lane measurement favours dropping foe's flag on the lag of a followed step (69.0% against 57.7%, five transmit steps missed against six, from one run of six seeds each way), but the reset value of FOE_FOLLOW still keeps it, because the bit-true model does not yet know the field.
- Target 2 at 80 lanes is 57.7%, with six transmit steps missed on rotated runs of 8 to 26 symbols in the lag of foe's estimate, one pilot slip corrected 32 symbols early, and 19 events not delivered because frame locked late in one simulation.
- The eight oscillator steps of 2 and 3.5 GHz at ±20,000 ps/nm (known) are back within the 328,704 symbols that the sequencer section states (after 297,808 symbols, or 166,736 for `top_lo_step_m3500_cdp` and `_p3500_cdm`). Six leave no wrong run and fail only because that outage erases 51% of the five superframes that the test scores, above the scoreboard's 50% bound, and the other two stop before their scoring because the run ends before a superframe after the stated time is scored, so the tests are too short to check the erasure after the recovery time.
- `eq_move_fraction` (known) moves the taps within 64 clocks of a jump that is not a whole number of samples, but makes six moves where the model makes two, so its trials run on for about 230 clocks and it ends 5.1 and 1.1 dB below the model. The trial cycle has no limit for such a jump.
- `eq_block_clean` (known) ends 0.4 dB below the model on a clean channel at the block lengths of the sweep, with no wrong decision. Not traced.
- At 10 dB the CMA error power of noise alone (about 10,000, a NumPy estimate) is above the 8,192 of the move rule's modulus level, so a carrier fault at that SNR can be taken for a move. The rate of false moves at 10 dB under the noise-following level is estimated from block statistics, and `eq_noise10` sees none in 12,000 beats.
- With `lock_on` at 52, foe locks while its estimate is still up to about 1.15 GHz off at 9.8 dB and 1.5 GHz at high SNR, so the sequencer can enter DD before the estimate has settled.
- At 10 dB and 16 lanes the receiver reaches tracking in 1.0 to 1.7 times the clocks of 11.5 to 12 dB, but the cover scoreboard erased 8.6% and 9.4% of the payload against its 2% bound. Those two runs had `lock_off` at 58, a value not kept.
- The float model's foe loses lock on one block above `lock_off`, where the RTL and the test plan take eight.
- The top-level tests of the metric window check the first metric within 2^12 words of the commit, as the fault was stated, and not the tighter 2^W + 16 words plus the detector latency of the tr section.
- The DGD tests (`top_mon_dgd_*`) average 24 reports, while the monitor section bounds the mean of 256, and their worst computed bias of 0.13 symbols leaves little room under 0.15. They read NUM and DEN in separate accesses, so a pair can come from two sweeps, and `top_mon_dgd_one` cannot see a scale fault because its expected figure is 0.
- pdsp_ingress does not reset `los_window_r`.
- The specification states no recovery time for a transmit laser step, so `top_tx_step_cd` and `top_tx_step_far_cd` print their outage without a bound.
- A chain of re-centres can move the output by up to 36 symbols, beyond frame's delay room, so frame then restarts, and at 80 lanes the second chain after a large carrier step can come after frame has relocked.
- The sequencer restarts timing on a frame loss only while timing lock is also lost, and a timing loss while frame stays locked is not acted on.
- Frame realigns a followed move of up to ±5 symbols only when a home disagreement among the seven references before the request bounds it, and otherwise erases it until the hold after the move. About 3·10⁻⁵ of realigned moves take data from before the move with them, a false move found by the search after a reference error is realigned too, and realigned intervals are neither localized nor checked by the ambiguity rule.
- The release of a realigned move rewrites its records without the bypass of the output lookup, so a beat read in that step leaves with its old record.
- Frame's alignment doubt misses a move whose seven references after the trusted one agree by chance (4^−7 per move), and at 16 lanes it reaches back about 12 intervals only.
- Frame and cdc share about ±10 symbols of delay room, so a carrier that drifts more than about 2 GHz at 20,000 ps/nm from where frame locked costs a relock.
- An injected 90° slip on a pilot leaves no unwrap jump, so it is never localized and three intervals are erased, and an injected slip with a weak symbol in its interval can still be corrected ahead of the pilot.
- Frame leaves the slip patterns of its "Limits" wrongly corrected and unflagged (a slip and a return inside one interval with no weak jump), so `chain_slip_back_iso` is known.
- A slip is no longer localized when another jump lies near its reference, which is nearly every interval above about 1 GHz of offset, and the cost of erasing those intervals whole is not measured.
- `frame_slips` erases 9.77% of its random superframes against its 10% criterion, a thin margin.
- `carrier_step_cost_80` (known) finds 1 to 6 beats off their rotation and unflagged later than the detector's stated latency after steps of ±500 and ±700 MHz, all inside frame's reach, so its check is stricter than the foe section.
- In a-posteriori mode foe's step flag comes up to 79 beats after a followed step, beyond frame's reach of 52 beats.
- `top_random_2` (known) passed in the regression of 9029495, after earlier runs erased 58.3% of its payload against its bound of 50% because foe restarts under equalization-enhanced phase noise, and in the regression of ba906a3 it ran out of samples before either of its two superframes was scored.
- `top_random_far_4` (known) erased 40.5% of its payload against its float bound of 33.5% in the regression of ba906a3, with ten receiver slips outside every span. Not traced.
- `top_random_far_5` (known) fails because the RTL and the float model deliver no superframe in common after its LOS, and its log shows nine unflagged receiver slips under 16 MHz of oscillator linewidth at 17,981 ps/nm.
- The random tests under strong oscillator linewidth leave 7 to 24 short receiver slips (rotated runs of 6 to 46 symbols) that turn back inside one interval, which the invariant of two intervals allows but target 2 would count as missed.
- The random tests at 80 lanes (`top_random_far_80`, `top_random_80_10`, `top_random_far_80_11`) run one seed each.
- `top_acq_scan_pos` (known) passed on 9029495 but asks for no erasure after the commit, stricter than the sequencer section, while half of its linewidth in the oscillator makes a lone pilot error erase two intervals in about one run in nine. The `_tx` variants check the commit on the targets' channel.
- The RTL's tap spread grows by 18% and 28% at the first two monitor points, 13 and 29 points above the section's computation, and passed the second point's +30% by about 1% while its retune came in superframe 4. Since the DGD check reads 256 reports first, the retune comes in superframe 7, and `top_mon_figures_1` (known) then grows by a factor of 2.39 against the computed 1.68 and the 1.17 to 2.18 allowed (+42%), with a spread before the retune of 0.91 to 0.96 against the 1.56 the section computes, as if the taps had not settled. Not traced. With a skew of 1 or 2 the section allows +50%, a bound taken from the computation with its margin, not from a measurement of the equalizer.
- The BER bound of the CI tests other than the monitor tests is read as a ratio, which at fewer than one expected error fails a receiver exactly at the bound in about a third of its runs.
- A 300 ps/nm retune in tracking raises foe's step flag for 8 to 44 clocks about 120 clocks after cdc takes the new bank, with no carrier move, and frame then erases 1,356 to 2,343 symbols per output (`top_mon_figures +trace`). Whether the beat's mean or the step detector flags it is not traced, and the test leaves those two superframes out of its figures.
- With half of the linewidth in the local oscillator, equalization-enhanced phase noise at 20,000 ps/nm leaves the float model at BER 0.24 to 0.26 with half of the symbols erased, a limit of the architecture, so the targets put the whole linewidth on the transmit laser.
- The float model does not re-centre the CD response and differs from the RTL as the test plan's "Float receiver model" lists, and where it fails, as in `top_random_1` and `_3`, the random tests' float bound tests nothing.
- cdc can re-centre in any sequencer stage, the scan included, and a retune of the dispersion that shares the bank of a waiting re-centre leaves its small fractional move unmarked.
- The carrier measurement adds 2^12 + 26 clocks to every acquisition (five superframes at 80 lanes), and the error from an ingress response that is not flat, which pulls it towards 0 Hz, is not measured.
- The timing loop at roll-off 0.05 and 12 dB can take over 12,000 clocks to lock at 16 lanes, because noise in its frequency pull-in can leave it tens of ppm off until the term runs again.
- That LOS erases the dark stretch in every build is worked out from the unit latencies, not measured at the top level.
- `ingress_frozen_clean` passes with a thin margin (−25.4 dB against −25 dB) on one seed.
- pdsp_egress supports at most 80 lanes, and `ENABLE_CDC` of 0 forces zero dispersion rather than a bit-exact delay.
- `make coverage` is not in CI and does not pass. No test of the CI set flags a slip on a pilot (one of 251 bins), and no test reaches two points whose exclusions were found false: the default arm of pdsp_acq's scan case, reached when a commit clears `skip_scan` while the sequencer settles on the carrier bank, and frame's bin of two corrections in one step, which a realignment can now count. The exclusions name their code by its text since then, and the line (97.9%) and branch (96.5%) figures of 9029495, read over three runs with exclusions keyed by line number, several of them on the wrong lines, have not been read again.
- Built for coverage, the 80-lane top-level testbench takes 6.8 GB in Verilator, beyond the 3 GB per job that `.ci/run` allows, and a cold `.ci/run` with coverage would take longer than the 41 minutes measured without it.
- `top_cover_low_poslow_snr_low` (known) erases 16% of its payload against 2% at 11.5 dB with six slips, because the first superframe that frame delivers is 93% erased, and the cause is not traced.
- `carrier_step_cost` passes without coverage (foe's step flag 11 beats after a ±700 MHz step, against the stated 12) and fails when built with coverage (21 beats after −700 MHz), so its outcome depends on the build's random initial state or stimulus and its margin is one beat. `make coverage` fails on it until that is traced.
- The saturation arms of the cdc functions and of tr's loop clamp still end in `return`, which Verilator never counts, so their coverage is unknown.
- `.ci/run` on a clean clone of 5c95811 with an empty HOME took about 39 minutes on eight cores with `JOBS=4` and a compiler cache warmed by a regression, with layout runs beside it (`make test` 2,016 s, lint and elab 2,142 s and formal 482 s beside it, mutants 643 s), over the aim of 30. From a cold compiler cache it took about 41 minutes on 29bb6b2. The unit testbench of pdsp_tr is built last and alone takes about 550 s, which holds back the mutants.
- `make elab` reads the whole builds at 4 lanes and 64 points only, pdsp_cpe (5.7 GB) is left out of `ELAB_UNITS`, and pdsp_eq and pdsp_cdc are not read alone at full size, all for memory.
- The egress order proof is bounded, the per-superframe count is checked in simulation only, the frame lock proof leaves moves out, and the acq proof holds its limits below 16.
- Mutant row 24 is waived, because its extra loop iteration writes past a per-lane array and the elaborated netlists are identical.
- `make gatesim` checks only the pdsp_csr and pdsp_egress netlists, outside CI, because the top does not synthesize here at its smallest size.
- `make pnr` fails, because `make pnr-frame_delay` fails, and it has not run from start to end on one tree. Every run in the layout table ran alone through its own recipe on the commit it names. The runs marked "not run to the end here" have no outcome, because the runs take longer than this machine had: `eq_check_energy`, `eq_rules`, `tr_gearbox`, `tr_nco`, `tr_det_angle`, `tr_ted_1`, `tr_select_8`, `ingress_loops_2`, `foe_lanes2`, `foe_delta_sum` and `unwrap_dev_sum`. So pdsp_foe has no whole layout, and the 320-term deviation sum of pdsp_unwrap has none.
- `make synth` has not run from start to end on one tree. Its runs that ran here passed, as the synthesis table gives with the commit of each. pdsp_unwrap, pdsp_egress, pdsp_frame, pdsp_frame_slip and pdsp_frame_lock were last synthesized on earlier commits, and the modules of the layout runs without an outcome were not synthesized on this tree.
- `make pnr-frame_delay` fails (best figure: WC setup −322 ps in clock tree synthesis on 53c0782). The delay line of pdsp_frame at 80 lanes takes its 2,906 write data bits from the input ports straight into 46 register-file macros, whose write data hold time is 50 ps. Against the 130 ps minimum input delay, the uncertainty and the hold margin, the hold repair ran out of buffers after 20,656, with the paths to the far macros 322 ps short of setup. Inside pdsp_frame the data comes from registers of pdsp_frame_align on the same clock tree, so whether the real path fails is not known. A register in front of the macros and a core utilization of 60% did not help, as the test plan's "Layout runs of 53c0782" gives.
- `eq_rules` has +132 ps at synthesis on a path from an input port to an output port and needs a core utilization of 9% for its 5,892 pins, so its layout is at risk.
- The module boundaries added for layout are timed only against the port delays of each side. The start values of the coefficient writers cross from pdsp_cdc_coef_control without a register, and at 80 lanes a path of frame runs from the lock's delay through the response moves of pdsp_frame_align and the move logic of pdsp_frame_lock into the records of pdsp_frame_slip. Both were last timed whole before the split, the first at +300 ps or more, the second only at 2 lanes.
- Children past about 30,000 cells are laid out at reduced sizes (pdsp_frame_corr at 4 lanes, pdsp_frame_slip at 32 with 32 records, pdsp_frame_out at 16, pdsp_frame_align at 2, pdsp_tr_gearbox at 16, pdsp_tr_nco at 48, pdsp_tr_select at 8, pdsp_ingress_loops at 2, pdsp_ingress_lane and pdsp_tr_ted at one lane or element), and pdsp_cpe, pdsp_foe and pdsp_unwrap whole at one or two lanes, a size that no simulation of pdsp_cpe has run.
- The split of pdsp_cdc_carrier into 32 products, two sums and the measurement does not make it smaller (about 124,800 cells in its parts), and the split of pdsp_cdc_coef adds about 2,000 cells, because the boundaries stop optimization across them.
- pdsp_frame_slip at 80 lanes and 128 records meets 384 MHz at synthesis (+302 ps) with its records placed by distance, while pdsp_frame whole at 80 lanes does not finish synthesis here.
