Converter front end (pdsp_ingress)
==================================

pdsp_ingress cleans up the four converter lanes before anything else sees
them. Each converter lane (XI, XQ, YI, YQ) has its own DC removal, skew
correction and gain loop. Each polarization then has a Gram-Schmidt stage that
makes Q orthogonal to I. The unit also watches the input power and reports loss
of signal.

We write ``N`` for ``2*LANES``, the samples per clock per lane. The converters
cannot stall, so the unit takes a word every clock and never produces a bubble.

Ports
-----

================  ===  =========================================================
port              dir  meaning
================  ===  =========================================================
``i_cfg``         in   ``ingress_cfg_t``, read every clock
``i_adc_xi`` ...  in   ``N`` × 8-bit two's complement per lane, element 0 oldest
``o_valid``       out  low in reset and for the first 9 clocks after it, then
                       high every clock
``o_x``, ``o_y``  out  ``N`` × ``sample_t``, ``re`` from the I lane, ``im``
                       from the Q lane, element 0 oldest
``o_status``      out  ``ingress_status_t``: ``los`` and ``power[4]``
================  ===  =========================================================

Lane index ``l`` runs 0 to 3 for XI, XQ, YI, YQ. It selects ``cfg.skew[l]`` and
``status.power[l]``.

Datapath
--------

Every sample passes the same chain. Widths are two's complement, and
``sat_n`` clamps to the range of an ``n``-bit signed number. A right shift is
arithmetic and truncates toward minus infinity. ``round_k(v)`` is
``(v + 2^(k-1)) >> k``.

#. DC removal. ``d = 4·x - dc_q``, 11 bits, in quarter LSBs. ``dc_q`` is
   ``round_14(dc)`` of the lane's DC register (below).
#. Integer skew and fractional filter. With ``s = clamp(cfg.skew[l], -128,
   128)``, the integer part is ``a = s >> 4`` (-8 to 8) and the fraction
   ``f = s & 15``. The output at sample time ``t`` is

   ``k = sat_12(round_10(sum_{i=0..8} c_f[i] · d(t - 8 - a - i)))``

   in quarter LSBs. The lane is delayed by ``12 + s/16`` samples against its own
   input, so a larger ``cfg.skew`` delays the lane. A lane with ``s = 0`` is a
   pure 12-sample delay because ``c_0`` is a unit impulse at ``i = 4``.
#. Orthogonalization, per polarization with ``I = k`` of the I lane and
   ``Q = k`` of the Q lane: ``q = sat_12(Q - round_15(rho · I))``, where
   ``rho`` is the upper 16 bits of the polarization's correlation register.
   ``I`` passes unchanged.
#. Gain. ``y = sat_10(round_14(v · g))`` with ``v`` the I or ``q`` value and
   ``g`` the lane's 16-bit gain (12 fraction bits, so 4096 is unity). ``y`` goes
   to ``o_x`` or ``o_y``.

The coefficient table ``c_f[i]`` holds 12-bit signed values with 10 fraction
bits. It is generated from a Hann-windowed sinc,

``h(i) = sinc(i - 4 - f/16) · (0.5 + 0.5·cos(2π(i - 4 - f/16)/10))``,

normalized to a sum of one and rounded to the nearest integer after scaling by
1024. Entry ``f = 0`` is exactly the impulse. The generator sits beside the
table and produces it bit for bit.

Latency
-------

A converter word presented in clock ``c`` leaves on ``o_x`` and ``o_y`` in clock
``c + 9``, with the filter delay of step 2 on top. In sample terms, output
element ``j`` of the word leaving in clock ``c + 9`` holds sample time
``t = c·N + j`` of the chain above. ``cfg.skew`` is taken with the word presented
in the same clock, and it selects the samples and coefficients of that word's
filter. Output samples whose filter spans a change can mix the old and new
setting.

Adaptive loops
--------------

Each loop updates once per clock from the first elements of a word. The gain and
correlation loops take ``P = 2^PL`` of them, with ``PL = min(4, floor(log2 N))``,
so ``P`` is 16 at 16 and 80 lanes. The DC loop takes ``P_DC = 2^PD`` with
``PD = floor(log2 N)``, 32 at 16 lanes and 128 at 80, because its estimate is
frozen with its noise and that noise then stays on the output as an offset.
Registers, formats and updates:

==========================  =====================  ==============================================
register                    format, reset          update per clock
==========================  =====================  ==============================================
``dc`` per lane             24 bits signed,        ``dc += (S_d << (14 - PD)) >> dc_shift``, saturating,
                            16 fraction bits, 0    ``S_d`` the sum of ``d`` over ``P_DC`` elements
``g`` per lane              24 bits unsigned,      ``g_acc += (E << 8) >> gain_shift``, clamped to 0 and
                            20 fraction bits, 1.0  ``2^24 - 1``, ``E = gain_target - (S_y >> PL)``,
                                                   ``S_y`` the sum of ``y²`` over ``P`` elements
``rho`` per polarization    24 bits signed,        ``rho_acc += (S_c << 9) >> iq_shift``, saturating,
                            23 fraction bits, 0    ``S_c`` the sum of ``y_I · y_Q`` over ``P``, shifted
                                                   right by ``PL``
==========================  =====================  ==============================================

The gain used in step 4 is ``g_acc >> 8`` and ``rho`` in step 3 is
``rho_acc >> 8``. Step 4 of the Q lane applies ``g`` to the orthogonal part
``q``, so the Q gain loop is the gain for the orthogonal part and no divider is
needed. The correlation loop drives the mean of ``y_I · y_Q`` to zero. With the
output at ``gain_target`` near 2^14 its loop gain is about ``2^-iq_shift``.

The statistics are taken from registered copies of the chain, so a loop acts
on a word a few clocks after the word it measured: the DC sum three clocks after
the subtractor, the gain and correlation sums four clocks after the output.
A model that ignores these delays tracks the RTL to within loop noise.

While ``cfg.freeze`` is set, ``dc``, ``g_acc`` and ``rho_acc`` hold. Power and LOS
keep running.

The sample pipeline is not reset, so every loop starts with the first word
presented after reset. ``dc`` first changes in the fourth clock after reset
ends, the gain and correlation loops in the thirteenth, and the first power
window opens in the fifth.

Power and loss of signal
------------------------

Every clock the lane power ``p_c = (sum over P of d²) >> (4 + PL)`` is taken
in converter LSB², before the gain, so it does not depend on the loops. It is
summed over a window of ``2^los_window`` clocks. At the end of each window

* ``status.power[l]`` becomes the window sum shifted right by ``los_window``,
  saturated to 16 bits,
* the mean of the four new lane powers, ``(sum of power[l]) >> 2``, is compared
  with the thresholds: below ``los_on`` sets ``los``, above ``los_off`` clears
  it, and in between ``los`` holds.

``los_on`` must be below ``los_off`` for the hysteresis to work. Windows run back
to back from reset. A change of ``los_window`` discards the window in progress,
and a window of the new length starts in the next clock. ``power`` and ``los``
keep their values until that window ends. ``los`` resets to 1, so LOS is reported until the first
window has shown power above ``los_off``. The power registers reset to zero.

Reset
-----

Reset clears ``dc``, ``rho_acc``, the window, ``power`` and ``o_valid``, sets
``g_acc`` to unity and ``los`` to 1. The sample pipeline is not reset. Its
contents are discarded because ``o_valid`` stays low until the first word
after reset has reached the output.
