Timing recovery (pdsp_tr)
=========================

pdsp_tr resamples both polarizations from 61.44 GS/s to two samples per
symbol. An NCO steps through the input at ``T`` input samples per output
sample, a cubic Farrow interpolator computes each output, and a gearbox packs
the outputs into full words. The timing error comes from the 2x2 clock-tone
matrix of both polarizations, and a proportional-integral loop sets ``T``.

We write ``N`` for ``2*LANES``. Fixed-point step values are in units of 2^-32
input samples.

Ports
-----

=================  ===  ========================================================
port               dir  meaning
=================  ===  ========================================================
``i_cfg``          in   ``tr_cfg_t``, read every clock
``i_restart``      in   level, clears the loop (below)
``i_hold``         in   level, holds the step at ``T_NOM``
``i_valid``        in   input word, ``N`` samples per polarization
``i_x``, ``i_y``   in   ``sample_t``, element 0 oldest
``i_move``         in   ``move_t``, re-centre mark of pdsp_cdc on lane 0
``o_valid``        out  output word, low for a bubble
``o_x``, ``o_y``   out  ``N`` × ``sample_t``, element 0 oldest
``o_move``         out  ``move_t``, the mark moved to its output lane
``o_status``       out  ``tr_status_t``: ``lock``, ``ratio_offset``, ``metric``,
                        ``metric_valid``
=================  ===  ========================================================

Constants
---------

===============  ==============  ================================================
name             value           meaning
===============  ==============  ================================================
``T_NOM``        4,325,947,388   ``round(2^32 · 61.44/61.0)``
``T_LIMIT``      1,297,784       ``round(T_NOM · 300e-6)``, clamp on ``T - T_NOM``
``D``            ``min(128, N)`` detector elements per output word
``BLOCK``        16              output words per detector block
``AVERAGE``      see below       detector blocks per loop update
``LATENCY``      9               clocks from input word to gearbox output
===============  ==============  ================================================

NCO
---

Valid input words are numbered ``w = 0, 1, ...`` and input sample ``n = w·N + i``
is element ``i`` of word ``w``. Output sample ``m`` lies at input position
``τ(m) = τ(m-1) + T``, where ``T`` is the step in force when its word is
processed. The NCO keeps the position of the next output within the current
word as ``p``, 33 bits with 32 fraction bits, below the step that produced it.

Word ``w`` is processed in the clock in which word ``w + 1`` arrives, because the
interpolator needs two samples of the next word. In that clock

* the word has ``K`` outputs, the number of ``j >= 0`` with ``p + j·T < N``,
* output ``j < K`` has base ``b = floor(p + j·T)`` and fraction
  ``μ = floor(frac(p + j·T) · 2^10)``, 10 bits,
* ``p`` becomes ``p + K·T - N``.

``T`` clamped to ``T_NOM ± T_LIMIT`` gives ``K`` of 158 or 159 at 80 lanes
and 31 or 32 at 16 lanes, never more than ``N``. The arithmetic is exact, so the
output count follows from the sequence of ``T`` alone. The first valid word
after reset yields no output (it has no successor yet), ``p`` resets to zero,
and a clock with ``i_valid`` low changes nothing. Input sample ``-1`` (before
word 0) is taken as zero.

``status.ratio_offset`` is ``T - T_NOM`` of the step used in the same clock. A
transmitter that is fast by ``δ`` drives it towards ``-δ · T_NOM`` (in 2^-32
units), so +100 ppm reads about -432,600.

Interpolator
------------

Every output is a cubic Lagrange interpolation of the four samples
``x(b-1) .. x(b+2)`` around its position, computed per component in Farrow
form. With ``u = x(b-1)``, ``v = x(b)``, ``w = x(b+1)``, ``z = x(b+2)``:

* ``c3 = -u + 3v - 3w + z``, ``c2 = 3u - 6v + 3w``, ``c1 = -2u - 3v + 6w - z``
  (these are six times the polynomial coefficients),
* ``h3 = round_10(c3 · μ)``, ``h2 = round_10((h3 + c2) · μ)``,
  ``h1 = round_10((h2 + c1) · μ)``,
* ``y = sat_10(v + round_16(h1 · 10923))``, where 10923 is ``round(2^16/6)``.

``round_k(v)`` is ``(v + 2^(k-1)) >> k`` with an arithmetic shift and ``sat_10``
clamps to ±511 and -512. The interpolation alone has an error against the
band-limited signal that grows towards the band edge. Verification bounds
include that error through a floating-point cubic interpolator.

Gearbox
-------

The ``K`` outputs of a word enter the gearbox in time order behind the ``o``
outputs it already holds. When ``o + K >= N`` the oldest ``N`` leave as one word
with ``o_valid`` high and ``o`` becomes ``o + K - N``. Otherwise the clock is a
bubble and ``o`` becomes ``o + K``. ``o`` resets to zero and never exceeds
``N - 1``. The first output after reset is sample 0, and words hold exactly
``N`` samples, so every word starts on an even output sample and the symbol
phase within a word is fixed. The word made of outputs from input word ``w``
leaves ``LATENCY`` clocks after word ``w + 1`` arrived.

Re-centre mark
--------------

pdsp_cdc marks element 0 of an input word with ``i_move.valid`` when its
response has moved by whole symbols (see the pdsp_cdc section
"Re-centring"). The mark goes to the first output of that word, which is the
first interpolated sample whose base sample ``x(b)`` is the marked sample or
a later one. If the gearbox held ``o`` outputs when that output entered, the
mark leaves with the word that holds it, with ``o_move.lane`` equal to ``o``
and ``o_move.symbols`` equal to ``i_move.symbols``. ``o_move`` is 0 on every
other word and while ``o_valid`` is low. A mark on an element other than 0
is not supported, because pdsp_cdc never makes one.

Timing detector
---------------

The detector reads the gearbox output. The clock tone comes only from the
roll-off band, so every component of every sample first passes a band-edge
prefilter that weights the band edges at a quarter of the output rate and
suppresses the band centre, which carries noise and pattern noise but no tone.
With ``r(n)`` the gearbox output samples in time order across valid words (zero
before the first word after reset), the filtered sample is

* ``f(n) = sat_10(round_2(r(n) - 2·r(n-2) + r(n-4)))``,

whose gain is one at the band edge. The carrier is not yet recovered at this
point, so an offset of up to 3.5 GHz moves both band edges by up to 0.11 of the
symbol rate. This filter is wide enough to lose only about 1 dB of tone there. A
narrower band-edge filter would remove more noise at zero offset, but at such an
offset it no longer passes both band edges and the tone is lost.

The prefilter delays by two samples, which leaves every sum below as it would be
without the delay. In every valid word the detector uses the filtered elements 0
to ``D - 1`` and the filtered element before element 0, which counts as element
-1. Restart does not clear the samples that the prefilter holds. With
``s(m) = (-1)^m`` and ``x(m)``, ``y(m)`` the filtered X and Y samples, it sums
over ``BLOCK`` valid words

* ``A_xx = Σ s(m)·2|x(m)|²`` and ``A_yy`` likewise, over ``m = 0 .. D-1``,
* ``Z = Σ s(m)·2 x(m) y*(m)``, over ``m = 0 .. D-1``,
* ``L_xx = Σ s(m)·2 Re{x(m) x*(m+1)}`` and ``L_yy`` likewise, over ``m = -1 .. D-2``,
* ``L = Σ s(m)·(x(m) y*(m+1) + x(m+1) y*(m))``, over ``m = -1 .. D-2``,

as exact integers. The clock-tone matrix of the block is

===========  ===================================  ==================================
entry        real part                            imaginary part
===========  ===================================  ==================================
``M_xx``     ``A_xx``                             ``-L_xx``
``M_xy``     ``Re Z + Im L``                      ``Im Z - Re L``
``M_yx``     ``Re Z - Im L``                      ``-Im Z - Re L``
``M_yy``     ``A_yy``                             ``-L_yy``
===========  ===================================  ==================================

The loop does not take the angle of every block. The matrices of ``AVERAGE``
consecutive blocks are summed as exact integers, with ``AVERAGE =
2^max(0, 6 - ceil(log2 LANES))`` (16 at 4 lanes, 4 at 16 lanes, 1 from 33 lanes
up), and one angle is taken per group. A group then holds 2,048 detector samples
at 4, 16, 64 and 80 lanes, and spans between 1,024 and 2,560 output samples at
every lane count up to 80. A single block is too short at a roll-off of 0.05,
where its angle is close to uniform. A longer group would let the phase drift by
more than the half turn that the frequency term below can resolve at 100 ppm.
Groups are counted from reset or restart, and a restart drops a partly summed
group.

The eight parts of the group sum are shifted right together by the smallest
``r >= 0`` that brings all of them into 16-bit signed range. The determinant
``M_xx M_yy - M_xy M_yx`` of the shifted entries is taken exactly, and the
shared vectoring CORDIC (pdsp_cordic_vec) gives its angle, bit for bit as
follows.

* With ``x`` and ``y`` four times the real and imaginary parts, a negative real
  part negates both and starts the angle ``z`` at half a turn. Otherwise ``z``
  starts at zero.
* Iterations ``i = 0 .. 9`` each take the values before the iteration. When
  ``y >= 0``, ``x += y >> i``, ``y -= x >> i`` and ``z += a_i``, and otherwise
  the three signs are reversed. ``a_i`` is ``atan(2^-i)`` in units of 2^-14
  turn: 2,048, 1,209, 639, 324, 163, 81, 41, 20, 10 and 5.
* ``z`` is 14 bits and wraps, and ``x`` and ``y`` never overflow.
* The timing error is ``e = (z + 2) >> 2``, 12 bits signed, in units of 2^-12
  turn.

One turn of ``e`` is one output sample of timing error, and a positive ``e``
means the outputs are late. With a determinant magnitude of 512 or more, ``e`` is
within 2.3 LSB of the exact angle. A zero determinant has no angle. Such a group has no
clock tone (silence, or one polarization copied onto the other), gives
``e = 0`` and is marked toneless, and the loop below skips it. The rule is
coarse below a magnitude of 512 (up to 111 LSB off for a magnitude of 1), which
only a group with almost no clock tone produces.
``e`` is zero with even output samples on symbol centres or on midpoints, and
the equalizer absorbs which of the two it is.

The determinant does not fade with DGD, which the trace of ``M`` (a Gardner
detector summed over X and Y) would. Its phase is independent of the
polarization state.

Loop
----

The loop updates once per group. With ``E = e · 2^20``, ``I`` the 34-bit signed
integrator, ``F`` the frequency term below and ``G = log2 AVERAGE``:

* ``I = clamp(I - (E >> (ki_shift + gear)) - F, ±T_LIMIT)``,
* ``T = T_NOM + clamp(I - (E >> (kp_shift + G + gear)), ±T_LIMIT)``,

where ``gear`` (0 to 2) is the number of lock windows in a row that ended locked,
counted from 0 at reset, restart and every window that ends unlocked and held at 2,
as it was in the clock before the update. Each gear halves both gains. The first
gear lets the phase settle at half the bandwidth, and the second takes the loop to a
quarter of it with a damping of about 0.35, which takes most of the detector noise
off ``T`` (from a spread of about ±10 ppm to about ±3 ppm at a roll-off of 0.05
and 12 dB). The sums ``kp_shift + G + gear`` and ``ki_shift + gear`` are registered,
so a change of either shift takes effect one clock later.

In the first 32 updates after reset, restart or hold, and only while ``lock`` is
low, ``F = ((e - e_prev) · 2^20) >> FLL_SHIFT``, where ``e_prev`` is the error of
the previous update, the difference is taken in 12 bits (so it wraps to half a
turn) and ``FLL_SHIFT = ceil(log2(N · BLOCK)) + G + 3``. ``F`` is zero in every
other update, and in the first update after reset, restart, hold or a toneless
group. The difference measures the frequency error even while the phase still
slips. At 80 lanes the phase drifts by 0.26 samples per update at 100 ppm, which
the proportional path alone cannot hold within the loop delay. The term removes
about 1/8 of the frequency error per update, so 32 updates leave a few ppm to the
integrator. Left on longer, it reads the decaying phase error as a frequency
error and works against the integrator, which delays the lock by thousands of
clocks at 16 lanes.

With a weak tone the noise of those 32 updates can leave the loop tens of ppm off,
and the proportional-integral loop does not pull in from there. The term therefore
runs again for 32 updates, counted from the next update, whenever 8 lock windows
in a row (128 updates) since it last stopped have begun and ended with ``lock``
low. ``I`` is kept. Reset, restart and hold clear the count of those windows.

A smaller shift is a larger gain. The proportional path corrects
``N · BLOCK · 2^-kp_shift`` of the timing error per update, so ``kp_shift``
resets to ``floor(log2(N · BLOCK)) + 3`` (14 at 80 lanes, 12 at 16 and 10 at 4),
which keeps that fraction between 1/8 and 1/4 at every lane count. ``ki_shift``
resets to 18 and is not scaled with the group, which keeps the loop's damping
near 0.7 at every lane count because a group spans about the same number of
output samples everywhere.

A toneless group leaves ``I``, ``T`` and ``e_prev`` as they were.

The error of a group is ready 18 clocks after the last word of its last block was
on ``o_x``. ``I`` and the proportional term take it at the end of that clock, and
``status.ratio_offset`` shows the new ``T`` five clocks later, when the NCO
starts to use it.

While ``i_hold`` is high, ``I`` is held at zero and ``T`` at ``T_NOM``, and the
detector and metric keep running. While ``i_restart`` is high, ``I`` is zero,
``T`` is ``T_NOM``, the block sums, the lock window and the metric window are
cleared and a block in flight is dropped. Neither input touches ``p``, the
gearbox or the output stream.

Lock
----

``|e|`` is summed over 16 loop updates, with 2,048 (half a sample) in place of
``|e|`` for a toneless group. At the end of each 16, ``lock`` is set if the sum is
below ``lock_thresh``, kept if it was set and the sum is below ``2·lock_thresh``,
and cleared otherwise, so silence clears it. A ``lock_thresh`` of 3,277 is a mean
``|e|`` of 0.05 sample. The wider threshold for keeping lock is there because a
weak tone gives a mean ``|e|`` close to ``lock_thresh``, and a lock that toggled
would keep dropping the loop back to its noisy first gear.

The register resets to 6,554 (0.1 sample), which leaves room for the detector
noise of a weak tone. With the transmitter's root-raised-cosine spectrum, which
is what reaches tr in the receiver, the loop locks at ±100 ppm with a roll-off
of 0.05, 12 dB, 40 ps DGD, 300 ps/nm and a carrier offset of ±3.5 GHz, at 16 lanes
(``tr_channel_if_pos`` and ``tr_channel_if_neg``, ``make test``) and at 80 lanes
(``tr_lanes80_rolloff_pos`` and ``tr_lanes80_rolloff_neg``, ``make regress``).

A raised-cosine spectrum, as after a matched filter, carries less tone in a
roll-off band of 0.05. At 12 dB and −83 ppm the mean ``|e|`` of a locked loop is
about 0.11 sample at 16 lanes, so lock comes late, and the step reads within the
10 ppm that the test allows (``tr_channel_neg``, ``make test``: lock at 8,280
clocks and 77.8 ppm against 83 at 12,000 clocks, before the second gear has
settled). On that channel the first run of the frequency term can leave the loop
unlocked, which the second run, 8 lock windows later, corrects, so lock can take
more than 12,000 clocks there.

Clock-tone metric
-----------------

For each block the metric takes every one of the eight real parts of ``M``,
which come from the prefiltered samples, shifts it right by 10, saturates it to
16 bits signed, and adds the squares. This is the squared Frobenius norm of ``M``
at a fixed scale. The block values are summed over ``2^(W-4)`` blocks with
``W = max(metric_window, 4)``, which is ``2^W`` valid words, in a 48-bit register
that saturates. At the end of the window ``status.metric`` is the sum shifted right by ``W - 4`` (the mean per
block), saturated to 32 bits, and ``metric_valid`` pulses for one clock. Windows
run back to back. The norm is squared because the sequencer only compares
metrics.

Each block is summed with the ``metric_window`` in force in the clock that adds
it, so a commit acts on the window in progress:

* A window longer than the blocks already summed ends the window in progress at
  the new length.
* A window of no more blocks than are already summed ends it at the next block
  without a metric, and that block is not summed, because the sum would read high
  against the other metrics of the scan. The next window starts with the block
  after it.

The first metric after a commit therefore comes at most ``2^W + 16`` valid words
after it, with ``W`` the new length, plus the latency of the detector.

Reset
-----

Reset clears ``p``, ``o``, ``I``, the detector sums, the lock and metric windows,
every mark in flight and all status, sets ``T`` to ``T_NOM`` and holds
``o_valid`` and ``o_move`` low. The sample
pipeline is not reset. Input sample -1 and the output samples that the detector
prefilter reaches before the first word are zero after reset.
