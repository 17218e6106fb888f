polska-dsp architecture
=======================

The receiver is a single-clock pipeline of units joined by valid-only streams. Four
converter lanes enter at 61.44 GS/s as 160 samples per lane per clock at 384 MHz.
Two polarizations of 30.5 GBaud QPSK leave as soft decisions on an AXI4-Stream.
The carrier path follows "Frequency and Phase Estimation for Coherent QPSK
Transmission With Unlocked DFB Lasers" (Sections II and III), and the
specification in the interface document fixes every number.

.. code-block:: text

    ADC x4 -> ingress -> cdc -> tr -> eq -> foe -> cpe -> unwrap -> frame -> egress -> AXI4-Stream
                                 |     ^             ^       |  |                        |
                                 |     +--- theta, decision, tag +  |                        |
                                 |                   +---------------+ (a-posteriori)      |
                 acq  <-- status of every unit, restarts and modes to every unit          |
                 csr  <-> APB4, shadowed configuration, counters, interrupt               |
                 mon  <-- equalizer taps, errors, counters, capture RAM                   |

Rates
-----

.. list-table::
   :header-rows: 1

   * - quantity
     - value at 80 lanes
   * - converter samples per clock per lane
     - 160
   * - symbols per clock per polarization at 30.5 GBaud
     - 79.43 (79.44 at +100 ppm)
   * - timing recovery output
     - 2 samples per symbol, 158.86 per clock, packed into 160-sample words with
       about one bubble in 140 clocks
   * - superframe
     - 65,536 symbols, 825.1 clocks
   * - payload per superframe per polarization
     - 64,386 symbols
   * - stream beats per superframe
     - 805 (804 full, one of 66 symbols)
   * - payload rate, both polarizations
     - 119.85 Gb/s

Datapath
--------

- **pdsp_ingress** removes DC per converter lane, corrects skew by whole samples
  and a 9-tap fractional filter, levels each lane to a target power, and
  orthogonalizes Q against I per polarization with an LMS estimate of their
  correlation. A windowed power with hysteresis gives loss of signal.
- **pdsp_cdc** compensates chromatic dispersion by overlap-save in the frequency
  domain. Its per-bin coefficients are made in hardware from the dispersion value
  by a quadratic phase recursion into the idle one of two banks, which swap only at
  a block boundary.
- **pdsp_tr** resamples to 2 samples per symbol with a cubic Farrow interpolator.
  The timing error is the phase of the determinant of a 2x2 clock-tone matrix,
  which keeps its gain under DGD in any polarization state. A gearbox packs the
  output into full words and inserts whole-clock bubbles.
- **pdsp_eq** is a 2x2 butterfly of T/2-spaced complex FIRs. It starts with CMA and
  moves to decision-directed LMS with the error derotated by the fed-back carrier
  phase. Errors are paired with stored input windows by a beat tag.
- **pdsp_foe** measures every symbol's angle with a vectoring CORDIC and runs the
  angle-difference frequency estimator, taken about its own current estimate.
- **pdsp_cpe** estimates the carrier phase with the weighted 11-symbol window of
  fourth-power terms, each tap rotated by the frequency estimate instead of a
  separate derotator.
- **pdsp_unwrap** removes the π/2 ambiguity with biased jump numbers and a parallel
  prefix sum that equals the serial recursion bit for bit, then makes angle-based
  decisions and LLRs.
- **pdsp_frame** finds the superframe header, locks, compares pilots and corrects or
  erases quadrant slips before symbols leave.
- **pdsp_egress** drops header and pilots, quantizes LLRs to 5 bits, compacts
  payload into full beats and drives the stream through an elastic buffer.

Control
-------

- **pdsp_csr** is the APB4 register file. Configuration is written to shadow
  registers and copied to the active set by a commit. Each unit takes the active
  values at its own safe boundary.
- **pdsp_acq** sequences acquisition: CD scan on the clock-tone metric, timing,
  CMA, frequency lock, decision-directed mode, frame lock and tracking. Its
  watchdogs restart only the stage that failed.
- **pdsp_mon** accumulates EVM, estimates residual CD and DGD from the taps, counts
  slips and erasures and holds a 4,096-symbol capture RAM.

Budgets
-------

- The clock period is 2,604 ps. A pipeline stage holds one 16x16 multiply, two
  wide adds or about two CORDIC iterations. Every recursive loop closes in one
  clock or runs at a lower rate on a multicycle schedule.
- The equalizer must use new taps at most 32 clocks after the last symbol of an
  update block leaves its filter. The round trip is shared out as foe 6 clocks,
  cpe 9 clocks after the next valid beat, unwrap 3 clocks to the feedback, and the
  rest for the equalizer's error, gradient and tap write.
- Every unit accepts a beat every clock. Egress drains up to one beat per clock
  against an average fill of 0.976 beats per clock.
- At 80 lanes the design is about 15 to 18 million ASAP7 cells. Per-lane logic sits
  in small modules instantiated by generate, so synthesis can run hierarchically.
  No reduced size of pdsp_cdc or pdsp_eq comes near 40,000 cells at the specified
  throughput, so layout takes both units module by module at the shipped sizes.
