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

Tap moments
~~~~~~~~~~~

The monitor visits one equalizer tap per clock, filter by filter (XX, XY, YX, YY)
and tap n = 0 to TAPS−1 as they appear on the equalizer's tap output. For each
tap p = re² + im² and o = n − (TAPS−1)/2. Over one sweep of 4·TAPS taps:

- E = Σ p over all filters
- M1X = Σ o·p over XX and XY, M1Y = Σ o·p over YX and YY
- M2 = Σ o²·p over all filters

At the end of each sweep ``cd_num`` = M2, ``cd_den`` = E, ``dgd_num`` = M1X − M1Y
and ``dgd_den`` = E, each shifted right by 16 and saturated to 32 bits (signed for
the numerators). sqrt(cd_num / cd_den) is the RMS spread of the taps in half-symbol
units, which grows with residual dispersion. dgd_num / dgd_den is the difference of
the centroids of the filters feeding output X and output Y in half-symbol units,
which equals the DGD when the principal states are aligned with the outputs and is
smaller otherwise. The registers refresh every 4·TAPS clocks. The taps are read
while the equalizer runs, so a sweep that spans a tap update mixes old and new
taps, and software that needs a clean figure averages a few reports.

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
(0 at once, 1 a slip, 2 an erased interval, 3 frame lock found). From the trigger
on, the next ⌈4,096 / LANES⌉ valid beats at the tap point are written, and then
``cap_done`` is set until the next arm. A new arm restarts the capture at any time.

A read pulse with address {pol, index} (bit 12 selects Y, bits 11:0 the symbol
index from the first captured symbol) returns ``cap_data`` = {12'b0, a, b} in the
clock after the pulse and holds it until the next accepted read. A read while the
capture is running is ignored, and ``cap_data`` is undefined while the capture
writes.
