Carrier phase estimator (pdsp_cpe)
----------------------------------

The carrier phase estimator follows Section III of the reference paper ("Frequency and
Phase Estimation for Coherent QPSK Transmission With Unlocked DFB Lasers"). Per
polarization it removes the modulation with p = 0, Y(n) = e^{j4ψ(n)}, averages Y over
an 11-symbol window with weights 8, 4, 3, 2, 1, 1 and with each tap rotated back by
the frequency estimate, and takes φ̂ = arg(−⟨Y⟩)/4 mod π/2. The negation places the
decision regions of pdsp_unwrap around the QPSK points, since Y = −1 for every symbol
at zero carrier phase.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - i_valid, i_side, i_x, i_y
     - in
     - logic, beat_side_t, polar_t [LANES]
     - beat from pdsp_foe
   * - o_valid, o_side, o_x, o_y
     - out
     - logic, beat_side_t, cpe_sym_t [LANES]
     - the same beat with φ̂ per symbol, side data unchanged

pdsp_cpe has no configuration and no status.

Window
~~~~~~

The window of symbol k covers k−5 to k+5 in the stream of valid beats of its own
polarization, so it reaches across beat boundaries and bubbles. Beat b is released
when beat b+LA arrives, with LA = ⌈5/LANES⌉ (1 for 5 lanes or more, 2 for 4 lanes).
Symbols that precede the first beat after reset are taken as ψ = 0.

For output symbol k and tap n, with d = n − k and w the freq of the beat holding k:

* c_d = (w·d + 32) >>> 6, the tap's frequency compensation in units of 2π/256.
* u = (ψ(n) − c_d) mod 256. Since 4ψ in units of 2π/1024 equals ψ mod 256 in units of
  2π/256, u is the angle of Y(n)·e^{j4ω̂T(k−n)}.
* (C, S) = CS(4u), the table below.
* ΣC = Σ g_d·C, ΣS = Σ g_d·S over d = −5..5 with g_0 = 8, g_±1 = 4, g_±2 = 3,
  g_±3 = 2, g_±4 = g_±5 = 1. Both sums fit 14 bits signed (\|Σ\| ≤ 7,650).
* (−ΣC, −ΣS) goes through the vectoring CORDIC described for pdsp_foe, with a 14-bit
  input, and φ̂ = ((z10 + 32) >> 6) mod 256, in units of 2π/1024 over [0, π/2).

No multiplier or derotator is used per tap. The 1/11 normalization of the paper is
left out because only the angle is used.

Sine and cosine table
~~~~~~~~~~~~~~~~~~~~~

The table is shared with pdsp_unwrap. T(j) = round(255·cos(πj/512)) for j = 0..256,
unsigned 8 bits (T(0) = 255, T(256) = 0). No entry is within 0.001 of a rounding tie.
For a 10-bit angle e = 256·Q + i with i in 0..255, the signed 9-bit pair (C, S) is:

.. list-table::
   :header-rows: 1

   * - Q
     - C
     - S
   * - 0
     - T(i)
     - T(256−i)
   * - 1
     - −T(256−i)
     - T(i)
   * - 2
     - −T(i)
     - −T(256−i)
   * - 3
     - T(256−i)
     - −T(i)

The RTL computes the table at elaboration.

Latency
~~~~~~~

Beat b leaves 9 clocks after the clock in which beat b+LA arrives, with ψ and the
magnitude unchanged and its own side data. The output therefore lags the input by LA
valid beats plus 9 clocks, and the last LA beats before a long gap wait for the next
valid beat. Bubbles are preserved in that one output beat is released per input beat
after the first LA.

Reset
~~~~~

i_rst_n clears the held beats and the stored angles to zero. The first LA beats after
reset produce no output. o_valid is low during reset.
