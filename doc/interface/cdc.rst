Chromatic dispersion compensation (pdsp_cdc)
=============================================

pdsp_cdc removes chromatic dispersion from both polarizations with an
overlap-save filter in the frequency domain. Every block of ``POINTS``
samples holds the last ``OVERLAP`` samples of the previous block and
``NEW`` fresh ones, goes through a fixed-point FFT, is multiplied bin by
bin with a dispersion response, and comes back through an IFFT. The last
``NEW`` samples of each block are kept. Both polarizations share one set of
coefficients, which the unit generates itself from the dispersion value.

The response is centred on the carrier, not on 0 Hz. Before the CD scan the
unit measures where the carrier lies in the band, as a bin number ``k0``.
The group delays of the response then spread evenly about the carrier, so a
signal at an IF of ±3.5 GHz keeps the same part of its band as one at 0 Hz.
While tracking, the unit keeps measuring and re-centres the response when the
carrier has drifted or stepped away from ``k0``. Each re-centre moves the
output by a whole number of symbols, and the first output beat of the new
response carries that move.

Sizes
-----

=============  ==============================  ===================
name           value                           at 80 lanes, 1,024
=============  ==============================  ===================
``S``          samples per beat, ``2*LANES``   160
``OVERLAP``    ``3*POINTS/8``                  384
``NEW``        ``5*POINTS/8``                  640
``C``          beats per block, ``NEW/S``      4
``FFT_PAR``    smallest power of two with      256
               ``FFT_PAR*C >= POINTS``
``T``          clocks per transform,           4
               ``POINTS/FFT_PAR``
=============  ==============================  ===================

``POINTS`` must be 64, 256 or 1,024, and ``NEW`` must be a whole number of
beats. At 16 lanes ``FFT_PAR`` is 64, so a transform is busy 16 of every 20
clocks. The reduced layout build uses ``POINTS`` 64 (overlap 24, new 40)
with ``LANES`` 1, 2 or 4.

Ports
-----

=====================  ====  ===================================================
port                   dir   meaning
=====================  ====  ===================================================
``i_cfg.disp``         in    programmed dispersion, signed ps/nm
``i_cfg.bypass``       in    forces a dispersion of zero (see Bypass)
``i_cfg.recentre``     in    carrier distance that starts a re-centre, in bins
                             of 60 MHz, 0 disables (see "Re-centring")
``i_use_scan``         in    take ``i_scan_disp`` in place of ``i_cfg.disp``
``i_scan_disp``        in    scan result from the sequencer, signed ps/nm
``i_scan_mask``        in    dispersion whose mask goes with ``i_scan_disp``
``i_carrier_start``    in    pulse that starts a carrier measurement
``i_valid``            in    input beat, ``S`` samples per polarization
``i_x, i_y``           in    ``sample_t``, lane 0 oldest
``o_valid``            out   output beat
``o_x, o_y``           out   ``sample_t``, lane 0 oldest
``o_move``             out   ``move_t``, the move of a re-centre on the first
                             beat of the new response (see "Re-centring")
``o_status``           out   ``swap`` pulse, ``active_disp``, ``active_mask``
                             and ``active_carrier`` (see "Banks and retuning"),
                             ``carrier_done`` pulse and ``carrier_bin`` (see
                             "Carrier bin")
=====================  ====  ===================================================

The dispersion the unit works towards, and the dispersion ``D_m`` whose
group delay sets the mask (see "Mask and taper"), are

* 0 and 0 while ``i_cfg.bypass`` is set,
* otherwise ``i_scan_disp`` and ``i_scan_mask`` while ``i_use_scan`` is high,
* otherwise ``i_cfg.disp`` and ``i_cfg.disp``.

The sequencer gives every candidate of a scan the same mask and the scan
result its own, so outside a scan ``D_m`` equals the dispersion.

cdc only reads these inputs. The scan result is owned by the sequencer, and
a configuration commit does not touch it.

Filter
------

We number the input samples of one polarization ``x[m]`` from the first
valid beat after reset (lane ``l`` of beat ``j`` is ``m = S*j + l``). Block
``b`` covers ``x[NEW*b - OVERLAP]`` to ``x[NEW*b + NEW - 1]`` in time order,
positions ``n = 0 .. POINTS-1``. Its output positions ``OVERLAP`` to
``POINTS-1`` are kept and leave as ``y[NEW*b]`` to ``y[NEW*b + NEW - 1]``.

The response ``H[k]`` for signed bin ``k`` (``-POINTS/2 .. POINTS/2-1``,
bin ``k`` of the FFT is ``k mod POINTS``) is

.. math::

   H[k] = a(k)\,\exp\big(j(K D (k - k_0)^2 - K D k_0^2
          - 2\pi d k / \mathrm{POINTS})\big)

with ``D`` the dispersion in ps/nm, ``k0`` the carrier bin of the bank (see
"Carrier bin"), ``d = OVERLAP/2`` (192) and

.. math::

   K = \frac{\pi \lambda^2 \Delta f^2}{c} \cdot 10^{-3}, \quad
   \lambda = 1550\ \mathrm{nm}, \quad \Delta f = 61.44\ \mathrm{GHz}/\mathrm{POINTS}

(``c`` = 299,792,458 m/s, 1 ps/nm is 10⁻³ s/m). At 1,024 points
``K`` = 9.0635·10⁻⁸ rad per ps/nm. The phase compensates a channel whose
response is ``exp(-j K D (k - k_c)^2)`` about its optical carrier at bin
``k_c``, so a positive ``D`` undoes a positive accumulated dispersion. With
``k0 = 0`` the phase is ``K D k^2 - 2 pi d k / POINTS`` as before.

The group delay of bin ``k`` is ``d - 2 K D (k - k0) POINTS / (2 pi)``
samples. The mask below keeps only bins where it lies in ``0 .. OVERLAP``,
so the whole response sits in positions ``0`` to ``OVERLAP`` of the block
for every ``k0``. An output position ``n`` needs inputs ``n - OVERLAP`` to
``n``, which is why exactly the last ``NEW`` positions are kept. Keeping
positions ``d`` to ``d + NEW - 1`` would be correct only without the
linear term.

With the dispersion matched, the compensated signal is delayed by

.. math::

   d + \frac{2 K D\,\mathrm{POINTS}}{2\pi}\,(k_0 - k_c)\ \text{samples}

relative to the input, that is ``d`` for a carrier on bin ``k0``, and
0.59 samples per bin of ``k0 - k_c`` at 20,000 ps/nm and 1,024 points. A
re-centre adds a trim of less than half a symbol to this delay (see
"Re-centring"). The
constant phase ``-K D k0^2`` is removed by the carrier recovery like any
other carrier phase. Two consequences follow:

* A retune of ``D`` with ``k0`` unchanged moves the signal by only
  ``2 K ΔD POINTS (k0 - k_c) / (2 pi)`` samples, 0.29 samples for a ``ΔD``
  of 20,000 ps/nm and half a bin between ``k0`` and ``k_c``, so it stays
  hitless for the timing loop.
* A change of ``k0`` by one bin moves the signal by 0.59 samples at
  20,000 ps/nm, which the timing loop would see as a step. This is why
  ``k0`` changes freely only at the start of an acquisition, and while
  tracking only by a re-centre, whose linear term is trimmed so that the
  move is a whole number of symbols.

The float reference for tests is the linear convolution of the whole
stream with ``h = IDFT(H)`` taken as a ``POINTS``-tap filter,
``y[m] = sum(h[i] x[m-i], i = 0 .. POINTS-1)``, with ``H`` built from the
phase above and the mask below. After a re-centre ``H`` also carries the
linear phase ``-2 pi r k / 2^32`` of the trim ``r``.

Mask and taper
--------------

A bin whose group delay reaches past the overlap would wrap, so its
coefficient is reduced and then zeroed. The rule works on integers so that
the hardware and every model pick the same bins:

* ``KD = (D * K_Q * (1024/POINTS)^2 + 2^23) >> 24`` (arithmetic shift,
  32-bit signed result) with ``K_Q`` = 1,039,429,302. ``KD`` is ``K*D`` in
  units of 2⁻³² turn.
* ``M(k) = |KD_m| * |k - k0|``, where ``KD_m`` is ``KD`` computed from
  ``D_m`` in place of ``D`` and ``k`` is the signed bin
  (``-POINTS/2 .. POINTS/2-1``, with no wrap of ``k - k0``). ``M`` is
  proportional to the group delay of bin ``k`` about the carrier bin at
  ``D_m`` and equals ``3*2^27`` where that delay reaches ``d``.
* ``z(k)`` counts the thresholds ``3*2^21*(48 + i)``, ``i = 0 .. 15``,
  that ``M(k)`` exceeds (strictly).
* ``a(k) = (1 + cos(pi*z/16))/2``, so bins up to 3/4 of the half width keep
  full amplitude, the next quarter falls in 16 raised-cosine steps, and
  ``z = 16`` gives zero.

A mask dispersion of larger magnitude than ``D`` cuts more of the band than
``D`` needs, and one of smaller magnitude lets the edge of the response wrap.

At 20,000 ps/nm and 1,024 points the response keeps full amplitude to
±14.58 GHz (243 bins) about the carrier bin and is zero from ±19.2 GHz (320
bins) about it. The signal spans ±16.78 GHz about its carrier at 30.5 GBaud
and a roll-off of 0.1, so the mask cuts the same outer part of the roll-off
band at every IF, and the clock tone of the timing detector survives at an
IF of ±3.5 GHz as it does at 0 Hz. We chose the
taper length for the wrap of the float overlap-save itself, which is about
-39 dB of the signal power for a full-band input at ±20,000 ps/nm and
1,024 points.

Carrier bin
-----------

The carrier is found from the lag-one autocorrelation of the input,

.. math::

   R = \sum x[m]\,x^*[m-1]

summed over both polarizations. For a power spectrum symmetric about a
carrier at ``f_c``, ``R`` is ``exp(j 2 pi f_c / f_s)`` times a real factor.
That factor is positive for our signal (0.64 of the signal power for a
raised-cosine spectrum of roll-off 0.1 at 30.5 GBaud and 61.44 GS/s), and
white noise adds nothing to it. Dispersion and any other all-pass response
leave the power spectrum unchanged, and DGD and polarization rotation leave
the sum of the two polarizations' spectra unchanged, so none of them moves
the estimate. Ingress runs first, so the measurement sees its output.

The measurement works on the input samples of the unit exactly as follows:

* ``P = min(16, S/2)`` products per polarization per beat, at lanes
  ``l = 1 + j*S/P`` for ``j = 0 .. P-1``. Each product is
  ``x[l] * conj(x[l-1])`` of the same beat, in exact integers from the
  10-bit components.
* A pulse on ``i_carrier_start`` in clock ``t`` starts a measurement. It sums
  the products of both polarizations over the first ``2^12`` valid beats
  that arrive after clock ``t`` into ``R``. A new pulse during a
  measurement starts it over.
* ``R`` is scaled for the angle. With ``h`` the position of the highest set
  bit of ``|Re R| | |Im R|`` (0 when both are zero) and
  ``s = max(0, h - 13)``, the components ``Re R >>> s`` and
  ``Im R >>> s`` (arithmetic) go to the vectoring CORDIC of the pdsp_foe
  section "Angles and magnitudes", with 16-bit inputs.
* With ``z`` the final 14-bit angle of that CORDIC read as signed
  (``-8192 .. 8191``) and ``SH = 14 - log2(POINTS)``, the measured bin is
  ``k_m = (z + 2^(SH-1)) >>> SH``, clamped to ``-POINTS/16 .. POINTS/16``
  (±3.84 GHz at every size).
* The measurement ends at most 24 clocks after its last beat. When a pulse
  on ``i_carrier_start`` started it, ``k0`` becomes ``k_m`` and the trim
  ``r`` (see "Re-centring") becomes 0 in the clock after the end, and
  ``o_status.carrier_done`` is high for that one clock. A reset clears
  ``k0`` and ``r`` to 0 and stops a measurement.

``k_m`` is within one bin of ``round(arg(R) * POINTS / (2 pi))`` (clamped in
the same way), the difference coming from the CORDIC's residual angle, its
rounded angle table and the scaling. The bins are 60 MHz wide at 1,024
points. An acquisition takes ``k_m`` without hysteresis, because it takes it
only once.

At 16 products per polarization a measurement holds 131,072 products and
lasts ``2^12`` valid beats (10.7 µs). At an Es/N0 of 10 dB, with the noise
white over the sample rate, the rms error of ``arg(R)`` for a 30.5 GBaud
QPSK signal is below one bin at 1,024 points, so a test may expect
``|k_m - k_c| <= 3`` bins there. The mask tolerates far
more. The carrier has to move by about 40 bins (2.4 GHz) against ``k0``
before its band reaches the zero region of the mask at 20,000 ps/nm.

Acquisition
~~~~~~~~~~~

The sequencer pulses ``i_carrier_start`` when it enters its scan stage and
waits there for ``carrier_done`` before its first scan candidate. When the
scan is skipped, it waits for the bank with the new carrier bin and a
settling time before it moves to timing. The scan stage is entered after
reset, when the signal returns after LOS, and when a failed acquisition
starts over from the scan (see the pdsp_acq section on the CD scan). The
timing loop is held at its nominal ratio in that stage, so the step of a
new ``k0`` lands before timing acquisition. A scan that starts over within
the scan stage keeps ``k0``. Software cannot set or read ``k0``.

The carrier bin that the unit works towards, ``k0`` in the formulas above,
is the stored value, or 0 while ``i_cfg.bypass`` is set. It is shown in
``o_status.carrier_bin``, and ``o_status.active_carrier`` shows that of the
bank in use. Without pdsp_cdc (``ENABLE_CDC`` 0) nothing is measured and
the sequencer does not wait.

Re-centring
~~~~~~~~~~~

From the end of the first acquisition measurement after reset, the unit
measures again on its own, back to back. Each of these tracking
measurements starts in the clock after the previous measurement ended and
follows the rule above, but it neither pulses ``carrier_done`` nor sets
``k0`` directly. A pulse on ``i_carrier_start`` during a tracking
measurement starts an acquisition measurement in its place.

At the end of every tracking measurement the unit re-centres the response
when all of the following hold:

* ``i_cfg.recentre`` (``R`` below) is not 0 and ``i_cfg.bypass`` is clear.
* The bank in use has the target dispersion, ``D_m``, ``k0`` and ``r``, so
  no fill is running or waiting, and no earlier re-centre waits for its swap.
* ``|k_m - k0| * 1024 / POINTS > R``.

A re-centre works on integers, with ``KD`` from the target dispersion as in
"Mask and taper" and one symbol of linear phase
``SYM = round(2^32 * (61.44 / 30.5) / POINTS)`` (8,449,116 at 1,024 points):

* ``n`` is the largest integer from 0 to ``|k_m - k0|`` with
  ``2 * |KD| * n <= 4 * SYM``, and ``Δ = n * sign(k_m - k0)``. Nothing
  happens when ``n`` is 0.
* ``t = 2 * KD * Δ - r``.
* ``m`` is ``t / SYM`` rounded to the nearest integer, halves away from
  zero, and clamped to ``-4 .. 4``.
* ``k0`` becomes ``k0 + Δ`` and ``r`` becomes ``r + m * SYM - 2 * KD * Δ``.

The new ``k0`` and ``r`` go into the idle bank like any retune (see "Banks
and retuning"), so the response changes at a block boundary. ``r`` stays
within ``±SYM/2``, that is half a symbol (1.007 samples), so the response
still ends inside the overlap. The reset value of ``R`` is 13, so a carrier
more than 0.78 GHz from ``k0`` is re-centred. At 20,000 ps/nm and 1,024
points one re-centre moves ``k0`` by at most 13 bins.

A carrier further away is reached by a chain of re-centres from the same
measurement. The unit keeps ``k_m`` of the latest tracking measurement, and
after a re-centre it looks again once its bank is in use: when the rule above
holds for that ``k_m`` against the new ``k0`` and ``r``, it re-centres again.
So a chain takes one fill and one block boundary per re-centre, and the next
tracking measurement replaces ``k_m`` for the rest of the chain. An
acquisition measurement, ``i_cfg.bypass`` or a cleared ``R`` ends a chain.

A carrier step is therefore followed by the chains at the ends of the first
two tracking measurements that end after it, since the first of them can hold
part of the step. At 16 lanes that is within about two superframes of the
step, and at 80 lanes within about ten. A step from −3.5 to +3.5 GHz at
20,000 ps/nm (117 bins) takes up to nine re-centres and moves the output by
up to 36 symbols in all. Until the chain has brought ``k0`` within about 40
bins of the carrier, the mask cuts the upper or lower edge of its band, and
with it the clock tone of the timing recovery.

The move
~~~~~~~~

The linear term of the new bank exceeds that of the old one by exactly
``m * SYM``, so the output moves by ``m * SYM * POINTS / 2^32`` samples,
which is ``m`` symbols at 30.5 GBaud to within 3·10⁻⁸ samples. A
transmitter 100 ppm off nominal sees ``m`` symbols to within 4·10⁻⁴ of a
symbol. A positive ``m`` delays the output, so ``m`` symbols arrive again,
and a negative ``m`` skips ``-m`` symbols. The timing loop and the
equalizer see no fractional step.

The first output block multiplied with the new bank carries the move. Its
first beat has ``o_move.valid`` high, ``o_move.symbols`` equal to ``m`` and
``o_move.lane`` 0, because lane 0 of that beat holds ``y[NEW*b]``, the first
output sample of the new response. Every earlier output sample comes from
the old bank and every later one from the new bank, so the move is exact at
the output of the unit. ``o_move`` is 0 on every other beat, and a
re-centre with ``m`` 0 marks nothing. An acquisition result or
``i_cfg.bypass`` that comes before the new bank is swapped in drops the
mark. A retune of ``D`` in that time goes into the same bank, and its mark
then leaves the fractional move of the retune (see Filter) unmarked.

pdsp_tr and pdsp_eq carry the mark to the symbol that pdsp_foe receives
(see their sections). It is the first symbol whose centre tap holds an
interpolated sample built on the first sample of the new response or a
later one. The interpolator's four taps and the equalizer's fifteen taps
spread the change of alignment. Symbols up to the sixth before the marked
symbol are filtered from old samples only, and from the fourth after it on
from new samples only. The nine symbols between mix both alignments.

Coefficient generation
----------------------

Coefficients come from a quadratic phase recursion on 32-bit accumulators
(units of 2⁻³² turn, wrapping). With ``L = d * 2^32 / POINTS`` (3·2²⁸ for
every size) and ``L' = (L + 2*KD*k0 + r) mod 2^32`` the phase of bin ``k``
is ``theta(k) = KD*k^2 - L'*k``, all modulo 2³². This is the phase of
``H[k]`` above up to the rounding of ``KD``, and because ``KD``, ``k0`` and
``r`` are integers the recursion reproduces it exactly whatever the wraps. Eight
recursion lanes run side by side, 128 clocks at 1,024 points:

==========  ==============  =========================  ====================
lane        bins            start ``theta``            start ``delta``
==========  ==============  =========================  ====================
up ``g``    ``4*j + g``     ``KD*g^2 - L'*g``          ``KD*(8g+16) - 4L'``
down ``g``  ``-(4*j+g+1)``  ``KD*(g+1)^2 + L'*(g+1)``  ``KD*(8g+24) + 4L'``
==========  ==============  =========================  ====================

for ``g = 0 .. 3`` and ``j = 0 .. POINTS/8 - 1``. Every step adds
``delta`` to ``theta`` and ``32*KD`` to ``delta``. The linear term and
``k0`` sit only in the start values. Beside each lane runs the signed
measure ``G = |KD_m| * (k - k0)`` (41 bits), which starts at ``|KD_m|``
times the lane's first ``k - k0`` and steps by ``4*|KD_m|`` on up lanes and
by ``-4*|KD_m|`` on down lanes. ``z`` counts the thresholds that ``G``
exceeds or that ``-G`` exceeds, which is the rule on ``M = |G|`` without
forming ``|G|``.

The top 16 bits of ``theta`` (``e``, in units of 2⁻¹⁶ turn) go through the
shared sine and cosine table, pdsp_sincos with ``ANGLE_W`` 16 and ``OUT_W``
14, and the result is scaled by the taper:

* ``T(j) = round(8191*cos(pi*j/512))`` for ``j = 0 .. 256``, the table of
  the pdsp_cpe section "Sine and cosine table" at 13 bits.
* ``e = 16384*Q + 64*i + r`` with ``i`` in 0..255 and ``r`` in 0..63.
* ``c = T(i) - ((T(256-i)*r*6434 + 2^25) >> 26)`` and
  ``s = T(256-i) + ((T(i)*r*6434 + 2^25) >> 26)``, each clamped to
  0..8,191. This is a first-order step from the table angle, with 2π held as
  6434/1024.
* ``(C, S)`` follows from ``c`` and ``s`` by the quadrant table of that
  section, with ``c`` in place of ``T(i)`` and ``s`` in place of
  ``T(256-i)``.
* ``A(z) = round(a(z) * 2047/8191 * 2^14)``, 4,094 at full amplitude.
* The coefficient is ``(C*A(z) + 2^13) >> 14`` and ``(S*A(z) + 2^13) >> 14``,
  each saturated to ±2,047.

At its default widths of 10 and 9 bits pdsp_sincos is exactly that table,
with no step. The full scale of a coefficient is 2,047,
and every coefficient lies within 4 LSB (complex magnitude) of
``2047 * a(k) * exp(j*(K*D*k^2 - 2*pi*d*k/POINTS))`` computed in floating
point. The sine and cosine alone lie within 1.63 LSB (complex magnitude) of
8191·e^{j2πe/65536}, from half an LSB of table rounding and half an LSB of
step rounding per part and 0.15 LSB of second-order step error.

Banks and retuning
------------------

Two coefficient banks are kept in flip-flops. One is in use and the other
is idle. Bin ``k`` is stored in word ``bitrev(k mod T)``, lane
``(k mod POINTS) div T``, which is the order in which the FFT delivers it.

* A bank is known by its dispersion, ``D_m``, carrier bin and trim ``r``,
  and "differs" below means that any of the four differs. The text below calls
  them the pair, after the two that a scan changes.
* Whenever the target pair differs from that of the idle bank (filled
  or being filled) and from that of the bank in use, the generator starts
  filling the idle bank. A change during a fill restarts it.
* A fill takes at most ``POINTS/8 + 32`` clocks.
* A filled idle bank whose pair differs from the bank in use is
  swapped in after the last FFT slot of a block, so every block is
  multiplied with one bank only. ``o_status.swap`` is high for the one
  clock after the swap, and ``o_status.active_disp``,
  ``o_status.active_mask`` and ``o_status.active_carrier`` show the new
  pair from that clock on. Without input traffic there is no block boundary
  and a filled bank waits.
* A change of the target back to the value in use while a fill runs drops
  that fill, and nothing swaps.
* Retuning is hitless. Each output block of ``NEW`` samples comes entirely
  from the old or entirely from the new coefficients.

After reset no bank is valid. The first fill starts at once, and its bank is
swapped in as soon as it is full, without waiting for a block boundary. A
block whose first slot reaches the multiplier while no bank is valid is
dropped whole.

Number formats
--------------

* Inputs are placed in 16-bit signed components with 4 fraction bits.
* The FFT is radix 2 in ``log2(POINTS)`` stages. Every second stage (the
  second, fourth, and so on) divides by 2 with round-half-up, and every
  stage saturates to 16 bits. The forward and inverse transforms are
  therefore both scaled by ``1/sqrt(POINTS)`` and the unit has a gain of
  2047/2048.
* Twiddles are 16-bit with 1.0 as 2¹⁴, products rounded half up.
* The bin product with the 12-bit coefficient is rounded half up by 2¹¹
  and saturated to 16 bits.
* The output is the IFFT result divided by 16, rounded half up and
  saturated to ``-512 .. 511``.

The internal headroom is 2 bits above a full-scale 10-bit input, enough
for a Gaussian-like input of up to about 250 LSB rms per component.

Accuracy
--------

The 0.3 dB implementation penalty at 9.8 dB SNR allows about -21 dB of
added noise for the whole receiver. cdc takes a small share of it:

* Each transform alone (forward or inverse, against ``scipy.fft`` with
  ``norm="ortho"``) is within -45 dB rms of the reference in every block.
* Against the block-wise float overlap-save of the same response, the rms
  error of all kept samples is at most -35 dB of the reference rms.
* Against the linear convolution of the stream, the rms error is at most
  -30 dB of the reference rms, for all kept samples together and separately
  for the first 16 and the last 16 positions of every block. At 64 and 256
  points a dispersion that fills the window wraps more than that in float,
  so there the bound is the float overlap-save's own error plus 1 dB when
  that is larger. The tests at 64 points scale the dispersion values by
  ``POINTS/1024`` so that the response fills the window as it does at
  1,024 points.
* At zero dispersion (and in bypass) every output component is within one
  LSB of ``x[m - d]``.

These bounds hold for inputs of up to about 100 LSB rms per component with a
white spectrum, which is the test signal.

Latency
-------

Output ``y[m]`` leaves in lane ``m mod S`` of the beat that comes ``LAT``
clocks after the input beat carrying ``x[m]``, with

.. math::

   \mathrm{LAT} = C + 3T + 6 + 6\log_2(\mathrm{POINTS})

(82 clocks at 80 lanes, 134 at 16 lanes, both at 1,024 points). This is
block assembly (``C``), the feed (``T``), two transforms (``T + 1 + 3
log2(POINTS)`` each), the bin product (3) and the output buffer (``T +
1``). The filter's own delay ``d`` comes on top, as stated under Filter.

Bubbles and reset
-----------------

The input is expected valid on every clock after reset. A clock with
``i_valid`` low holds block assembly, so the block that contains it and all
later ones come one clock later and the output shows one clock with
``o_valid`` low between two blocks. No sample is lost or repeated.

Reset (``i_rst_n`` low for at least one clock) clears ``o_valid``, ``o_move``,
``o_status.swap``, ``o_status.active_disp``, ``o_status.active_mask``,
``o_status.active_carrier``, ``o_status.carrier_bin`` and
``o_status.carrier_done`` (0), stops a carrier measurement, marks both banks
invalid and empties the pipeline. Input beats during reset are dropped.
Sample numbering restarts at the first valid beat after reset. Block 0
after reset has no full window and is never output, so the first output
sample is ``y[NEW]`` or a later block start, depending on when the first
fill ends. From then on ``o_valid`` is high on every clock while the input
is.

Bypass
------

``i_cfg.bypass`` makes the target dispersion and carrier bin zero. The bank
then holds the pure delay ``d`` without a mask, so the output is the input delayed by
``LAT`` clocks plus ``d`` samples, within one LSB per component from the
rounding of the transforms. Bypass and its release are retunes, so they
are hitless and pulse ``swap``. We chose this over a bit-exact delay line,
which would need ``LAT * 2 * S * 20`` bits of storage.

Frequency steps
---------------

A local-oscillator step moves the whole spectrum against the fixed
response, whose carrier bin stays where it was measured, and the quadratic
phase then acts as a linear phase, that is a delay. When the carrier in the baseband moves by ``Δf`` at dispersion ``D``
(s/m), the compensated output moves by

.. math::

   \Delta n = -\frac{f_s \lambda^2 D\,\Delta f}{c}\ \text{samples}

which is -2.95 samples (earlier) for +300 MHz at 20,000 ps/nm. The
sequencer and frame lock must tolerate this step in timing. cdc does not
undo it. A step that takes the carrier more than ``R`` bins from ``k0``
leads to a re-centre at the end of the first measurement that finds it
there, at the latest the first one that starts after the step, and that
re-centre moves the mask towards the carrier by whole symbols.

Stores and size
---------------

================================  ============================  ==========  ==========
store                             size                          80 lanes,   2 lanes,
                                                                1,024       64
================================  ============================  ==========  ==========
window, per polarization          ``POINTS - S`` samples        17,280      1,200
feed, per polarization            ``POINTS`` samples            20,480      1,280
delay lines, per transform        ``(T - 1) * FFT_PAR`` values  24,576      1,792
coefficient banks, shared         ``2 * POINTS`` coefficients   49,152      3,072
output buffer, per polarization   ``2 * NEW`` samples           25,600      1,600
================================  ============================  ==========  ==========

Sizes are in bits, with 20 bits per sample, 32 per transform value and 24
per coefficient. Every store is in flip-flops, because none is a single read
and a single write per clock. The window shifts by a whole beat, the feed is
loaded at once and shifts ``FFT_PAR`` values per clock, the delay lines move
``FFT_PAR`` values per clock, a bank is written by eight generator lanes and
read a slot at a time, and the output buffer is written by slot and read by
beat. The window and the feed are separate because the feed hands a block to
the FFT while the window collects the next one.

The size of the unit is set by its multipliers. Each transform has a general
complex multiplier per lane in every time stage with more than two twiddles
and in the twiddle step between the time and lane stages, and the bin product
has one per lane, all at one block per ``C`` clocks. At 2 lanes and 64 points
(``FFT_PAR`` 8) that is 40 complex multipliers per polarization, 320 real
products of 16 by 16 or 16 by 12 bits in all, besides the constant twiddles
of the lane stages and the coefficient generator. That alone is well over the
40,000 cells aimed at for the reduced layout runs. The coefficient banks come
next, because every entry compares the word, lane and bank of all eight
generator lanes.

Every general complex multiplier, in the bin product and in each twiddle step
that takes its twiddle from a table, is an instance of one module
(pdsp_cdc_cmul), and every stage of the lane network is a module of its own.
Hierarchical synthesis then maps each multiplier as a small module of its own.
With the multipliers written inline, Yosys spent over an hour on the unit at 2
lanes and 64 points and was stopped in the mapping of the top module, which
alone held 110,661 gates.

The coefficient generator has no sine and cosine of its own. Each of its
eight lanes is a pdsp_cdc_coef_writer, which holds the lane's recursion and
taper, a pdsp_sincos at 16 and 14 bits (two 257-entry tables and two small
multipliers for the step), and a 14 by 13 bit multiplier per part for the
taper, whose largest amplitude of 4,094 fits 12 bits. The sine stage sits
between its angle and output registers in pdsp_sincos_reg, so that it can be
laid out on its own.

Everything else sits in pdsp_cdc_coef_control: the bank control, the
products with ``K``, the carrier terms, the write addresses and the start
values and steps of all eight lanes. The writers are therefore one module
with no parameter, and a single layout run covers all of them.
pdsp_cdc_coef itself only connects the two, so it holds no logic beyond
its children. The start values are not registered, because ``L'`` is ready
only in the clock in which the writers load them.

Verification
------------

The unit tests are run by ``make test``. ``cdc_ref.py`` writes the
stimulus, computes the references with ``scipy.fft`` and a linear
convolution of the whole stream, and compares what the testbench recorded.
The input is white Gaussian noise of 100 LSB rms per component.

========================  ==================================================
test                      what it checks
========================  ==================================================
``cdc_transform_16``      forward and inverse transform alone, 12 blocks
                          with and without idle clocks between them
``cdc_coef_16``           every coefficient of 20 fills against the float
                          formula, five of them with a mask dispersion of
                          their own and six with a carrier bin of its own
                          (±58, ±64 and 17), bank order, one write per
                          entry, swap, ``active_disp``, ``active_mask`` and
                          ``active_carrier``, a restarted and a dropped fill
``cdc_carrier_16``        the carrier measurement alone on QPSK at IF 0,
                          ±1.7 and ±3.5 GHz, 20,000 ps/nm and 10 dB SNR:
                          ``R`` exact against the rule, ``k0`` within one
                          bin of ``arg(R)`` and within 3 bins of the carrier,
                          the clamp, a restarted measurement and a reset
``cdc_unit_16``           the whole unit at 0, ±5,000 and ±20,000 ps/nm, the
                          scan value, bypass, retunes during traffic (every
                          block old or new, each retune within the fill
                          time), and three resets under traffic
``cdc_unit_carrier_*``    the whole unit on noise with the line spectrum at
                          IF +3.5, -3.5 and +4.5 GHz, a measurement after
                          each change, bypass and -20,000 ps/nm between,
                          against references built on the measured bin
                          (16 lanes, and 2 lanes at 64 points)
``cdc_unit_recentre_16``  re-centring with ``R`` 13 on the line spectrum,
                          acquired at IF 0 and stepped to +2.0 GHz at
                          +20,000 ps/nm, then acquired at -1.0 GHz and
                          stepped to +1.0 GHz at -20,000 ps/nm. Every
                          tracking measurement within one bin of
                          ``arg(R)``, every block against the linear
                          reference of the ``D``, ``k0`` and ``r`` that the
                          rule gives, the mark on the first beat of the
                          first block of each new bank, and the delay
                          between the old and the new response measured
                          from the output against ``m`` symbols
``cdc_unit_80``           the whole unit at 80 lanes, 0, 20,000 and
                          -5,000 ps/nm
``*_p64`` (five tests)    the reduced build (64 points at 4, 2 and 1 lanes)
                          with the same checks and the dispersion scaled by
                          ``POINTS/1024``
``sincos_*`` (two)        every angle of the shared pdsp_sincos at 10 and
                          9 bits (``sincos_default``) and at 16 and 14 bits
                          (``sincos_wide``), exact against the table rule and
                          within 0.71 and 1.63 LSB of floating point
========================  ==================================================

Results at 1,024 points (worst dispersion value of each row, errors relative
to the reference rms). The 16-lane column comes from ``make test`` and the
80-lane column from ``make regress`` (``cdc_unit_80``):

=================================  ==========  ==========  =====
quantity                           16 lanes    80 lanes    bound
=================================  ==========  ==========  =====
transform alone, worst block       -63.0 dB    not run     -45
against float overlap-save         -47.6 dB    -47.6 dB    -35
against linear, all kept           -38.6 dB    -38.6 dB    -30
against linear, first 16           -36.4 dB    -36.5 dB    -30
against linear, last 16            -42.8 dB    -42.7 dB    -30
zero dispersion, largest error     1 LSB       1 LSB       1
coefficient error                  1.11 LSB    not run     4
carrier bin against the rule       exact       not run     exact
carrier bin from the carrier       1 bin       not run     3
re-centred blocks against linear   -40.6 dB    not run     -30
move of a re-centre, measured      8.058       not run     8.058
                                   samples                 ± 0.05
=================================  ==========  ==========  =====

The last two rows come from ``cdc_unit_recentre_16``. Its four re-centres
moved ``k0`` by 13 bins each and the output by 4 symbols each, twice each
way (``m`` of +4 at +20,000 ps/nm and -4 at -20,000 ps/nm). Every block
matched the reference of the bank that the rule gives, and every mark came
on the first beat of the new bank.

The float overlap-save itself is -39.2 dB from the linear convolution at
20,000 ps/nm, so most of the error against the linear convolution comes
from the truncated response and not from the arithmetic.
