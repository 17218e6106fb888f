Monitor (pdsp_mon)
------------------

The monitor watches the stream without changing it. It estimates the EVM from the
carrier phase estimator's output, takes moments of the equalizer taps, counts
slips and erased symbols, and captures 4,096 consecutive symbols of a selectable
tap point. With ``ENABLE_MON`` at 0 the unit is absent and its status reads as
zero. The monitor is reset by both resets.

EVM
~~~

Every symbol at the cpe output is scored against its nearest constellation point.
The angle from that point is

.. math::

   \Delta = ((\psi - \hat\varphi - 128) \bmod 256) - 256 \cdot [\,\ge 128\,]

in 10-bit angle units, so Δ lies in [−128, 127]. The quarter-wave table that
pdsp_sincos shares with the carrier path gives c = round(255·cos(2π|Δ|/1024)) and
s = round(255·sin(2π|Δ|/1024)). With the magnitude m from the symbol record, the
in-phase and quadrature parts carry four fraction bits:

- I = ⌊m·c / 16⌋
- Q = ⌊m·s / 16⌋, negated when Δ < 0

The table's scale of 255 puts a gain of 255/256 on both parts. The amplitude
below absorbs it, and the ratio of the two powers does not depend on it.

A running amplitude A (16 bits, four fraction bits, reset 0) gives the error
e = I − A. Per symbol the error term is ⌊(e² + Q²) / 256⌋ and the signal term is
⌊(I² + Q²) / 256⌋, each kept to 24 bits. After every valid beat the amplitude
moves by the beat's summed error, A ← A + ⌊Σe / 2^(⌈log2(2·LANES)⌉ + 4)⌋, clamped to
[0, 65,535].

The update is pipelined, so a beat does not see the updates of the beats just
before it. The errors of a beat that reaches the monitor in clock t use A after
the updates of every valid beat that reached it in clock t − 5 or earlier, at
every lane count.

Both terms are summed over the 2·LANES symbols of a beat and accumulated over
2^``accum_shift`` valid beats in 48-bit accumulators. At the end of each window
``err_power`` and ``sig_power`` take the accumulators shifted right by 16 and
saturated to 32 bits, and the accumulators restart. Software forms the EVM SNR as
``sig_power / err_power``. The first windows after a reset are taken while A is
still settling and read low.

A window ends with the first valid beat that brings its count to 2^``accum_shift``
or more. The beat that reaches the monitor in clock t is judged against the
``accum_shift`` of clock t + 6, when its sums reach the accumulators. When a commit
lowers ``accum_shift`` below the count of the window in progress, that window
therefore ends with the next valid beat, and the windows after it have the new
length. A raised ``accum_shift`` lengthens the window in progress.

Tap moments
~~~~~~~~~~~

The monitor visits one equalizer tap per clock, filter by filter (XX, XY, YX, YY)
and tap n = 0 to TAPS−1 as they appear on the equalizer's tap output. A sweep reads
tap 0 of XX first and tap TAPS−1 of YY last, on 4·TAPS consecutive clocks. For each
tap w = re + j·im, p = re² + im² and o = n − (TAPS−1)/2. Over one sweep:

- E = Σ p over all filters
- M2 = Σ o²·p over all filters
- S0 = Σ w and S1 = Σ o·w over the taps of each filter, as complex sums
- G = Re(S1)·Re(S0) + Im(S1)·Im(S0) and P = Re(S0)² + Im(S0)² of each filter
- D = G\ :sub:`XX` + G\ :sub:`XY` − G\ :sub:`YX` − G\ :sub:`YY`, and P\ :sub:`all`
  the sum of P over all filters

At the end of each sweep ``cd_num`` = M2, ``cd_den`` = E, ``dgd_num`` = D and
``dgd_den`` = P\ :sub:`all`, each shifted right by 16 and saturated to 32 bits (signed
for the numerators). The four registers take the same sweep in the same clock and
refresh every 4·TAPS clocks.

sqrt(cd_num / cd_den) is the RMS spread of the taps in half-symbol units, which grows
with residual dispersion.

S0 of a filter is its response at the band centre and Re(S1 / S0) its group delay
there in taps, because tap n weights input sample 2k+1−n. dgd_num / dgd_den is
therefore the difference of the group delays of output X and output Y in symbols,
each filter weighted by its gain at the band centre. An equalizer that undoes a
rotation and a DGD has a scaled unitary response at the band centre. The figure is
then the difference of the diagonal entries of the delay operator S1·S0⁻¹, and a
polarization rotation between the channel and the equalizer leaves it unchanged.

The taps are read while the equalizer runs, so a sweep that spans a tap update mixes
old and new taps, and software that needs a clean figure averages a few reports.

Accuracy
~~~~~~~~

The figures below hold against the channel's own values for Es/N0 of 10 to 16 dB,
dispersion within ±20,000 ps/nm compensated by pdsp_cdc, DGD up to 50 ps and a
linewidth up to 0.001 of the symbol rate shared in any way between the transmit
laser and the local oscillator, with the register reset values. They follow from
the formulas above.

*EVM SNR.* With γ the channel's Es/N0 and a unit mean amplitude, the signal term
holds 1 + 1/γ. The error term holds the radial noise 1/(2γ) and the tangential
noise t/(2γ), and the phase walk of the lasers adds r·2πΔνT (Δν the sum of both
linewidths). The tangential part is below 1/(2γ) because the phase window of
pdsp_cpe holds the symbol itself with weight w0 = 8 out of W = 30 and so follows
part of its noise:

- t = 1 − 2·w0/W + Σw²/W² = 0.607 (Σw² = 126 over the 11 taps),
- r = Σ (tail sums of the weights)²/W² = 382/900 = 0.424, the variance that the
  window leaves of a random walk of unit variance per symbol.

The local oscillator's share Δν_LO of the linewidth enters ahead of the dispersion
compensation, which turns it into phase and amplitude noise that no carrier
estimate after it can follow (equalization-enhanced phase noise). It adds

``e = π·λ²·|D|·Δν_LO / (2·c·T)``

to the error term, with D the channel's dispersion and λ = 1,550 nm. The expected
reading is therefore

``10·log10((1 + 1/γ) / ((1 + t)/(2γ) + r·2πΔνT + e))``

With 3.05 MHz on the transmit laser it is 12.26 dB at 11 dB, 15.08 dB at 14 dB and
17.00 dB at 16 dB. With the same linewidth split equally, e is 0.0117 at
20,000 ps/nm and 0.0059 at 10,000 ps/nm, which gives 11.54 dB at 11 dB and
20,000 ps/nm and 15.91 dB at 16 dB and 10,000 ps/nm. The reading may lie up to
1.0 dB below the expected value, because the equalizer's 15 taps, its adaptation
noise and the timing jitter add error that the formula leaves out, and up to 0.3 dB
above it for the linearized phase terms.

One window holds 2^10 beats of 2·LANES symbols, 32,768 symbols at 16 lanes. The
error term of a symbol has a relative spread of about 1.03 (two Gaussian parts of
variance 1/(2γ) and t/(2γ)), and the phase window correlates neighbouring tangential
errors, which adds about 5% to the variance of their sum. A window therefore reads
within about ±0.6% of its mean power at one standard deviation, ±0.05 dB at two.
The oscillator term is shared by both polarizations and correlated over the
dispersion's memory (about 160 symbols at 20,000 ps/nm), so where e is a large part
of the error a single window spreads more, about ±0.1 dB at one standard deviation
at 11 dB and 20,000 ps/nm with the split above. The correlation time is taken from
the memory and was not measured.

*Residual CD.* Residual dispersion D is an all-pass quadratic phase, so it leaves the
centroid of the taps in place and raises cd_num / cd_den by its group-delay spread,

``(D·λ²/c·f_rms / (T/2))²`` half-symbols squared,

with λ = 1,550 nm, T the symbol period and f_rms the RMS frequency of the raised-cosine
power spectrum of the channel's roll-off (8.83 GHz for 0.1 at 30.5 GBaud). A residual of
300 ps/nm raises it by 1.68. Against the same channel at zero residual the growth lies
within −30% and +30% of the formula when frame reports no skew between the outputs,
and within −30% and +50% with a skew of ±1 or ±2 symbols. A larger skew, or a residual
above about 600 ps/nm, takes the taps past their ends, and the figure is then not
specified.

The bounds come from the 15-tap Wiener equalizer of the channel (``tap_growth.py`` in
the monitor's testbench folder, arguments SNR, DGD, residual and update count). It
models the root-raised-cosine response with its DGD on four axes, the cubic
interpolator of pdsp_tr averaged over its fraction, both tap phases that the timing
ambiguity leaves (symbol centres on the centre tap or one tap later) and the skew
split between the two outputs. The equalizer's tails are cut at ±7 taps, and a skew
or a DGD path off the centre cuts one side more, which raises the growth. The computed
growth lies against the formula as follows:

.. list-table::
   :header-rows: 1

   * - channel
     - no skew
     - skew ±1
     - skew ±2
   * - 14 dB, no DGD
     - +3% to +5%
     - +4% to +10%
     - +6% to +10%
   * - 11 dB, 16 ps
     - −3% to −1%
     - −2% to +1%
     - −3% to +2%
   * - 16 dB, 40 ps
     - +9% to +11%
     - +10% to +28%
     - +7% to +27%

The figures include the LMS noise of the equalizer at its reset step (``mu_dd_shift``
of 9, with the input at the ingress gain target of 4,096 per component), which puts
μ·J_min/2 on every one of the 60 taps. That raises both readings alike, and the
growth falls by less than 1%. The slowest mode of the tap update has a time constant
of 1,900 to 5,400 update terms at these points, so the growth read 20,000 terms after
the retune (40,000 symbols at 16 lanes and 200,000 at 80 lanes, with 8 update lanes)
is within 0.5% of its settled value. The bounds leave about 20% above the worst
computed case for what the computation leaves out, such as quantization, the phase
window's share in the DD error and cdc's mask and taper. These figures were computed,
not measured.

*DGD.* dgd_num / dgd_den reads n·τ/T + skew, where τ is the DGD, n = |v\ :sub:`Y`|² −
|v\ :sub:`X`|² for the slow principal state (v\ :sub:`X`, v\ :sub:`Y`) of the channel in
the transmitter's polarizations, and skew is the X field of FRAME_SKEW. A delay of tx Y
against tx X therefore has n = 1. With the outputs swapped by frame the figure reads
−(n·τ/T + skew). The figure leaves out the whole symbols that frame takes as skew,
because they never reach the taps, so a delay of 1.0 symbol of tx Y against tx X
reads 0 with a skew of −1.

The mean of 256 consecutive reports lies within ±0.15 symbols of n·τ/T + skew (of
its negative when swapped) for Es/N0 of 10 to 16 dB, DGD up to 50 ps, a skew of up to
±2 and any polarization rotation after the DGD. We computed this from the 15-tap Wiener
equalizer of ``tap_growth.py`` over both tap phases, eight DGD axes and DGD of 0.25 to
1.525 symbols:

- The figure of the Wiener taps lies within 0.13 symbols of n·τ/T + skew. The worst
  cases are 50 ps on an axis near 45° with a skew of ±1.
- On a clean link the band edges stay near the centre-spike start for a long time.
  The mean LMS taps after 20,000 to 1,000,000 update terms from that start read within
  0.12 symbols.
- The LMS noise of the taps at the reset step spreads a single report by 0.12 symbols
  rms at 10 dB and 0.06 at 16 dB. The noise decorrelates within a few reports, so the
  mean of 24 reports spreads by 0.03 and 0.015, and the mean of 256 by less than 0.01.

These bounds were computed, not measured. The unit test ``mon_dgd`` checks the figure
against n·τ/T + skew on the taps of seven such channels from ``dgd_taps.py`` beside it.

*Frequency offset.* FOE_FREQ times the symbol rate over 65,536 is the offset of the
transmit laser from the local oscillator. In tracking it stays within the fast-mode
threshold of the channel's offset, 4·``fast_thresh`` steps (119 MHz at reset), or of
its alias by ±π/2T.

The test ``top_mon_figures`` and its variants ``_1`` and ``_2`` check every figure at
three channel points: 14 dB, no dispersion and no DGD; 11 dB, 20,000 ps/nm and 16 ps;
16 dB, −10,000 ps/nm and 40 ps, each with half of a 3.05 MHz linewidth in the local
oscillator. Each one also retunes pdsp_cdc by 300 ps/nm towards
zero and checks the growth of cd_num / cd_den.

Frequency offset
~~~~~~~~~~~~~~~~

The monitor keeps no copy of the frequency offset. Software reads ``foe.freq`` in
FOE_FREQ, which is present in every build.

Counters
~~~~~~~~

``slips`` counts the frame unit's slip pulses per polarization (16 bits) and
``erased`` counts delivered symbols (keep = 1) that leave frame with erase = 1 (32
bits). Both saturate.

Capture
~~~~~~~

The capture RAM holds ⌈4,096 / LANES⌉ beats of both polarizations, one word per
valid beat at the tap point chosen by ``tap_point``. Each symbol is stored as two
10-bit fields a and b:

.. list-table::
   :header-rows: 1

   * - tap_point
     - source
     - a
     - b
   * - 0
     - equalizer output
     - I, top 10 of 12 bits
     - Q, top 10 of 12 bits
   * - 1
     - cpe output
     - ψ
     - φ̂, zero-extended
   * - 2
     - unwrap output
     - LLR of bit 0, sign-extended
     - LLR of bit 1, sign-extended
   * - 3
     - frame output
     - {keep, erase, LLR of bit 0}
     - {keep, erase, LLR of bit 1}

An arm pulse clears the capture and waits for the trigger chosen by ``trigger``
(0 at once, 1 a slip, 2 a nonzero ``erased`` status of frame, 3 frame lock found). From the trigger
on, the next ⌈4,096 / LANES⌉ valid beats at the tap point are written, and then
``cap_done`` is set until the next arm. A new arm restarts the capture at any time.

A read pulse with address {pol, index} (bit 12 selects Y, bits 11:0 the symbol
index from the first captured symbol) returns ``cap_data`` = {12'b0, a, b} in the
clock after the pulse and holds it until the next accepted read. A read while the
capture is running is ignored, and ``cap_data`` is undefined while the capture
writes.
