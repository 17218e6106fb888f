Frequency estimator (pdsp_foe)
------------------------------

The frequency estimator sits between the equalizer and pdsp_cpe. It turns every
equalized symbol into a 10-bit angle ψ and a magnitude, passes both downstream with the
beat, and runs the recursive angle-difference estimator of the reference paper
("Frequency and Phase Estimation for Coherent QPSK Transmission With Unlocked DFB
Lasers", Section II) over both polarizations. Each beat leaves with the estimate ω̂T
that pdsp_cpe and pdsp_unwrap apply to it, and with a step flag that tells pdsp_frame
which beats carry an estimate that foe cannot vouch for.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - i_cfg
     - in
     - foe_cfg_t
     - live configuration, fields below
   * - i_restart
     - in
     - logic
     - one-clock request to restart the estimator while the stream flows
   * - i_valid, i_tag, i_x, i_y
     - in
     - logic, tag_t, eq_sample_t [LANES]
     - equalizer beat, lane 0 oldest
   * - i_fb_valid, i_fb_x, i_fb_y
     - in
     - logic, fb_sym_t [LANES]
     - θ̂ per symbol from pdsp_unwrap, one feedback beat per beat of foe, in order
   * - o_valid, o_side, o_x, o_y
     - out
     - logic, beat_side_t, polar_t [LANES]
     - ψ and magnitude per symbol, tag, ω̂T and step flag per beat
   * - o_status
     - out
     - foe_status_t
     - estimate, lock and event pulses

The configuration fields are used as follows. Angles are in units of 2π/1024.

.. list-table::
   :header-rows: 1

   * - field
     - use
   * - m
     - loop gain 2^−m
   * - m_fast
     - loop gain 2^−m_fast while the innovation is above fast_thresh
   * - fast_thresh
     - innovation threshold of the fast mode, in units of 2π/16384
   * - bound_updates
     - consecutive updates at the bound before a restart, 0 disables the restart
   * - lock_on, lock_off
     - mean \|δ\| below lock_on locks, above lock_off unlocks
   * - step_thresh
     - step level of the step flag, for one beat's mean δ and for the innovation
   * - aposteriori
     - take the measurement from the fed-back θ̂ instead of ψ
   * - follow_level
     - lag up to which a followed step leaves the settling flag low, in the units of
       fast_thresh, 0 flags every settling beat

Angles and magnitudes
~~~~~~~~~~~~~~~~~~~~~

Every symbol (re, im) goes through one vectoring CORDIC with 10 iterations. The
working registers x and y are signed and 4 bits wider than the input, the input is
scaled by 4, and the angle accumulator z has 14 bits per turn and wraps modulo 2^14.

* Pre-rotation. If re < 0 then x0 = −4·re, y0 = −4·im, z0 = 8192, otherwise x0 = 4·re,
  y0 = 4·im, z0 = 0.
* Iteration i = 0..9. If y ≥ 0 then x += y >>> i, y −= x >>> i, z += a_i, otherwise
  x −= y >>> i, y += x >>> i, z −= a_i. Both shifts use the values from before the
  iteration and are arithmetic (floor).
* a_i = 2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5, which is atan(2^−i) in units of
  2π/2^14, rounded.
* ψ = ((z10 + 8) >> 4) mod 1024.
* mag = x10 >> 3. The CORDIC gain of 1.6468 makes this 0.8234·\|Z\|, at most 2,385, so
  it never saturates.

The same module, with a 14-bit input, is used by pdsp_cpe.

Stream and latency
~~~~~~~~~~~~~~~~~~

A beat at the input in clock t leaves in clock t+6 with its ψ and magnitude per symbol,
its own tag, its ω̂T (o_side.freq) and its step flag. Bubbles pass through as bubbles,
so the output is the input delayed by 6 clocks. The freq field is the estimate in force
when the beat was accepted, and it is the value used for that beat's own δ.

Angle differences
~~~~~~~~~~~~~~~~~

Symbol k of a beat has the predecessor k−1 in the stream of valid beats, so lane 0
takes the last symbol of the previous valid beat on the same polarization, however
many bubbles lie between. After reset there is no predecessor, and lane 0 of the first
beat has δ = 0. A restart does not clear the predecessor. With w the freq of the
beat (16 bits per turn), the difference about the estimate is, in units of 2π/65536,

  δ(k) = ((64·(ψ(k) − ψ(k−1)) − w + 8192) mod 16384) − 8192

which lies in [−8192, 8191] and equals the reference paper's angle difference for
w = 0.

Estimation blocks
~~~~~~~~~~~~~~~~~

Accepted beats are counted from reset and from every restart. Block j holds beats
16j to 16j+15, and every beat of a block carries the same freq because the estimate
changes only at block starts. For each block foe forms a measurement M_j in units of
2^−24 turn per symbol.

* A-priori mode. S_j is the sum of δ over both polarizations and the 16 beats
  (32·LANES terms), and M_j = 256·w_j + mean(S_j), where w_j is the freq of block j.
* A-posteriori mode. The difference is the wrapped step of the fed-back phase,
  d(k) = 64·((θ̂(k) − θ̂(k−1) + 512) mod 1024 − 512), with lane 0 taking the last θ̂ of
  the previous feedback beat, and d = 0 in lane 0 of the first feedback beat after
  reset. S_j is the
  sum of d over the feedback beats of block j, and M_j = mean(S_j). θ̂ is already
  unwrapped with the bias, so its step needs no estimate to centre it.

The mean uses a constant reciprocal and no divider:

  mean(S) = (S·R + 2^(RS−9)) >>> (RS−8),  RS = 16 + ⌈log2(32·LANES)⌉,  R = round(2^RS / (32·LANES))

R is 65,536 for 4 and 16 lanes and 104,858 for 80 lanes. S is held in
17 + ⌈log2(32·LANES)⌉ bits, so no sum overflows.

Update
~~~~~~

The estimate est is a signed register in units of 2^−24 turn per symbol, and
freq = est >>> 8. It starts at zero. The update of block j takes effect at the first
beat of block j+2 in a-priori mode and of block j+4 in a-posteriori mode, so blocks 0
and 1 (0 to 3) after a restart run at est = 0. At that beat:

* D = M_j − est.
* The fast mode applies when \|D\| > fast_thresh·2^10, or when the estimate is
  settling (see "Step flag") and \|D\| > fast_thresh·2^9, and then the shift is
  m_fast, otherwise m. fast_thresh is therefore in units of 2π/16384 per symbol, so
  the reset value of 64 is 1/256 turn per symbol (119 MHz at 30.5 GBaud).
* est' = est + (D >>> shift), saturated to ±8191·256 (FREQ_LIMIT·256).
* The update is at the bound when \|est'\| = 8191·256. A counter of consecutive updates
  at the bound is cleared by any other update. When it reaches bound_updates (nonzero),
  foe restarts instead of taking est' (bound restart below).

The beat at which the update takes effect carries the new freq. The configuration
is read one clock before that beat.

Frequency steps up to ±300 MHz must be followed in fast mode at the reset
configuration. Such a step is 10.1 angle steps per symbol, so D exceeds the reset
threshold of 4 angle steps (119 MHz) from the first block that holds the step. At the
reset m_fast of 1 every fast update halves the lag, so the estimate is within the
threshold of the new offset one or two updates after the first block that holds the
step, and the normal gain removes the rest. The beats from the update that sees
the step until two updates in a row are taken at normal gain carry the step flag (see
"Following a step").

Step flag
~~~~~~~~~

o_side.step marks a beat whose rotation the carrier path cannot vouch for. A step below
the step level of the innovation is followed without a flag, and cpe, unwrap and the
pilots of pdsp_frame correct what it does to the phase. The flag is raised on a beat
when any of the following holds:

* the beat's own mean difference exceeds step_thresh in magnitude,
* its freq is ±FREQ_LIMIT,
* the estimate is settling, as defined below,
* the step detector flags it (see "Step detector").

To keep the flag on its own beat within the 6-clock latency, the difference is taken
from the coarse angle after six CORDIC iterations, ψ8 = z6 >> 6 (256 steps per turn,
truncated):

  δ8(k) = ((ψ8(k) − ψ8(k−1) − w8 + 32) mod 64) − 32,  w8 = (w + 128) >>> 8

with the same predecessor rule as δ. The mean-difference condition holds when
4·\|Σ δ8\| > step_thresh·2·LANES, the sum running over both polarizations of the beat.

The estimate is settling from reset, from every restart and from every update whose
innovation is above the step level, \|D\| > 3·step_thresh·2^9, until the second of
two updates in a row that are taken at gain 2^−m with est' inside the bound, that is
with \|D\| ≤ fast_thresh·2^9 and \|est'\| < 8191·256 while settling. The beat at
which that second update takes effect is the first one not flagged for settling. An
update above the step level makes the estimate settling from its own beat, whatever
its gain, and counts as neither of the two. A restart and a bound restart clear the
count.

* A bound restart makes the estimate settling from its own beat on.
* The beat accepted in the clock of i_restart still carries the old estimate and is
  not flagged for settling, and every beat accepted after that clock is.

The step level of the innovation is 3/32 of the beat level, so at the reset value of
64 a beat is flagged by its own mean above 64 angle steps per symbol (1.9 GHz at
30.5 GBaud), and an update by an innovation above 6 angle steps (179 MHz). The beat
level is high because a single difference wrapped by π/2 moves the mean of a 16-lane
beat by 8 angle steps, so noise alone must not reach it. The mean of 16 beats is far
quieter, and its level sits half way between the fast threshold and the 300 MHz
step that a full block must show above it. Settling ends only at half the fast
threshold (60 MHz), so noise about an estimate that has just settled does not raise
the flag again. A step larger than π/4T drives the estimate towards its alias, 90° per
symbol away, which references 64 symbols apart cannot see. Such a step is flagged
from the update that sees it until the bound restart and the new capture have
settled, so no beat with an aliased estimate after that update leaves unflagged.
fast_thresh must stay below 1.5·step_thresh, so that the step level lies above the
fast threshold.

With follow_level at 0 (reset) every settling beat is flagged as above. With a
nonzero follow_level a settling beat is flagged only while its episode is loud, so a
small followed step can be left to cpe, unwrap and the pilots, and target 2 can be
measured with and without the flag on the lag.

* An episode starts at the update that makes a settled estimate settling, and its
  base is the estimate held before that update.
* The episode is loud from the beat of an update whose measurement lies more than
  follow_level·2^10 from the base, that is ``|M_j − base| > follow_level·2^10``,
  until the estimate has settled.
* Reset, i_restart and a bound restart start a loud episode, because the estimate
  then starts from zero.

The gain, the end of settling, the beat's own mean, the bound and the step detector
are the same as at 0. The first update that holds a whole block of a step measures
the whole step against the base, so a step beyond the level is flagged within the
47 beats below. At 192 (357 MHz) a followed step of ±300 MHz is left unflagged and
one of ±500 MHz is flagged (``carrier_step_quiet``).

The update that sees a step takes effect two to three blocks after it, which is up
to 47 beats. The beat condition alone does not cover that time, because the wrap of
noisy differences pulls a beat's mean towards zero. The step detector below flags
such a step within a few beats, and the settling flag takes over once the update has
seen it.

pdsp_frame erases from the first flagged beat until its pilots confirm the rotation
after the last flagged beat, and a rising edge of the flag also erases the beats that
frame still holds before it (see the frame section). At the top level a loss of
frequency lock by the detector makes pdsp_acq restart foe, which raises the flag
through i_restart.

Step detector
~~~~~~~~~~~~~

The detector estimates the carrier from a short window of beats and flags a beat when
that carrier is far from the beat's estimate or beyond the range. It works on the
coarse angles ψ8 of the step flag, but takes their plain difference without the
estimate, so its result does not depend on the estimate in force.

* Each symbol gives j(k) = (ψ8(k) − ψ8(k−1)) mod 64, with the predecessor rule of δ8,
  and j = 0 in lane 0 of the first beat after reset.
* Its term is (T(j), T((j − 16) mod 64)) with T(j) = round(15·cos(2π·j/64)), which is
  e^(j4Δψ) scaled to 15. The beat sum (C_n, S_n) runs over both polarizations.
* The window of beat n is V_n = Σ (C_i, S_i) over the beats n−W+1 to n, with
  W = ⌈128/LANES⌉ (8 at 16 lanes, 2 at 80 lanes). Beats before reset count as zero.
* a_n is the angle z of V_n after six iterations of the vectoring CORDIC above (same
  pre-rotation, inputs scaled by 4), 14 bits per turn. Because the window angle is
  four times the carrier phase step, a_n is the carrier modulo π/2 per symbol in
  freq units.

Beats are counted in valid beats, so the delays below hold whatever the bubbles.
Beat n, with freq w_n, takes the window of beat n−4:

  r = ((a_(n−4) − w_n + 8192) mod 16384) − 8192,  c = w_n + r

and has a hit when \|r\| > 24·step_thresh or \|c\| > FREQ_LIMIT. The first four beats
after reset have no hit. The detector flags beat n when any of the beats n−W+1 to n
had a hit, so a hit holds the flag for W beats.

The residual level of 24·step_thresh is 1,536 (715 MHz) at the reset value. It sits
between the ±300 MHz step that must stay unflagged and a 1 GHz step, with more than
five standard deviations of the window's noise on each side at 11 dB. The range
condition catches the steps that alias. A step that keeps the carrier within
±3.5 GHz but moves it by more than π/4T reads as its alias, and the alias lies beyond
±(7.625 − 3.5) GHz = ±4.1 GHz, while every carrier inside the range lies within
3.5 GHz. FREQ_LIMIT (3.81 GHz) is half way between. A step of 7 GHz, which aliases to
a residual of only 625 MHz, is caught this way.

The latency L is the number of beats from the beat holding the first symbol after a
step to the first flagged beat. Frame erases the R beats before a rising edge of the
flag, so a step is covered when L ≤ R. At the targets' operating point (11.1 dB,
linewidth 0.001 of the symbol rate) the detector must flag every step of 1 to 7 GHz
that keeps the carrier within ±3.5 GHz, either way, within the L given in the table
of "Following a step".

The window's decision takes four beats (the window register and three CORDIC stages),
and the window itself needs about half its length of the new carrier. After the
first hit the flag is held by further hits and the hold and then by the settling flag
of the update that sees the step. Where the residual falls through the level before
that update, a few beats can be left unflagged, and frame's reach from the next
rising edge covers them when they are fewer than R. A step between 300 MHz and 1 GHz
may be missed by the detector, since its residual is near the level. Such a step is
flagged from the update that sees it.

Following a step
~~~~~~~~~~~~~~~~

While the estimate lags a step, pdsp_cpe compensates every window tap with the old
estimate. Tap n of the window of symbol k is then turned by four times the lag times
k − n, which is 71° at the outer taps for a lag of 300 MHz, the window sum shrinks and
the receiver slips far more often than at a settled estimate. The lag moves the
biased difference of pdsp_unwrap by only 3.5° per symbol against its π/4 decision, so
the window causes most of these slips. Many of them are a slip and its return inside
one pilot interval, which the pilots cannot see (see the frame section's "Limits").
With m_fast = 4 and before this rule, ``carrier_slip_probe`` counted 5 and 6 rotation
changes in the 400 beats after a 300 MHz step at the targets' operating point, against
0.8 in 400 beats before it. At the reset values it counts 3 and 1, all of them inside
the erasure.

foe therefore flags a step that it follows. The update that sees a step above the
step level of the innovation (179 MHz at the reset values) makes the estimate
settling, and the flag stays until two updates in a row are taken at normal gain,
with the estimate within half of fast_thresh of the carrier (60 MHz at the reset
values). The fast gain applies down to that level while the estimate is settling, so
the flag falls closer to the carrier than an ordinary fast mode would leave it. One
update can fall below the level by noise alone while the estimate still lags, which
is why two are needed.

The update of block j takes effect at the first beat of block j+2, and the first
block that holds only beats after the step starts at most 15 beats after it. A step
whose innovation over a whole block is above the step level is therefore flagged at
most 47 beats after its first symbol in a-priori mode. In a-posteriori mode the
update takes effect two blocks later, so the flag comes up to 79 beats after the step,
beyond the reach of frame, and the beats before it are left to the pilots.

.. list-table::
   :header-rows: 1

   * - LANES
     - W of the detector
     - L of the detector, steps of 1 to 7 GHz
     - L of a followed step, 300 MHz and up, a-priori mode
     - R of frame
   * - 16
     - 8
     - 12 beats (192 symbols)
     - 47 beats (752 symbols)
     - 52 beats (832 symbols)
   * - 80
     - 2
     - 6 beats (480 symbols)
     - 47 beats (3,760 symbols)
     - 52 beats (4,160 symbols)

The reach leaves a margin of 5 beats over a followed step and of 40 beats (16 lanes)
and 46 beats (80 lanes) over the detector.

Every followed step costs erased symbols. Frame erases the flagged beats, the R beats
before the first one and one to two intervals after the last. With S the step and F
half the fast threshold in the same units, the estimate is within F after about
ln(S/F)/ln(2^m_fast/(2^m_fast − 1)) fast updates of 16 beats each, counted from the
update that sees the step, and two updates at normal gain end the flag. The table
gives the flagged beats that ``carrier_slip_probe`` measured on a step from zero at
16 lanes, 11.1 dB and the reset values except m_fast (``+step_mhz`` and ``+m_fast``
on the test's command line, both polarities), and the erased symbols per
polarization that follow from them as (flagged beats + R)·LANES.

.. list-table::
   :header-rows: 1

   * - step
     - m_fast
     - flagged beats
     - erased symbols, 16 lanes
     - erased symbols, 80 lanes
   * - 300 MHz
     - 1 (reset)
     - 64
     - 1,856
     - 9,280
   * - 500 MHz
     - 1 (reset)
     - 64 to 80
     - 1,856 to 2,112
     - 9,280 to 10,560
   * - 300 MHz
     - 2
     - 80 to 112
     - 2,112 to 2,624
     - 10,560 to 13,120
   * - 700 MHz
     - 2
     - 230 (one polarity)
     - 4,512
     - 22,560
   * - 300 MHz
     - 4
     - 384 to 416
     - 7,008 to 7,488
     - 35,040 to 37,440
   * - 500 MHz
     - 4
     - 432 to 464
     - 7,744 to 8,256
     - 38,720 to 41,280
   * - 700 MHz
     - 4
     - 710 (one polarity)
     - 12,192
     - 60,960

In the rows with one polarity the probe stopped after the first one, because it fails
on any beat off its rotation and one such beat came before the flag. At the reset
m_fast of 1 the flag falls about six times sooner after a 300 MHz step than at
m_fast = 4. The 80-lane column assumes the flagged beats of 16 lanes, since the
flagged time is set in beats by the block count.

Steps above 300 MHz that keep the carrier inside the range are flagged as well, by the
step detector from about 700 MHz on and by the settling estimate below that. The
larger the step, the more updates the estimate takes, because the wrap of noisy
differences pulls the block mean towards zero while the lag is large. The table gives
what ``carrier_step_cost`` (16 lanes) and ``carrier_step_cost_80`` measured at 11.1 dB
and the reset values, on steps from zero of either sign. The span runs from the first
flagged beat to the last one of the episode, and the erased symbols per polarization
are (span + R)·LANES, to which frame adds one to two intervals after the span.

.. list-table::
   :header-rows: 1

   * - step
     - LANES
     - flag latency
     - flagged span
     - erased symbols
   * - ±500 MHz
     - 16
     - 24 beats
     - 96 to 128 beats
     - 2,368 to 2,880
   * - ±700 MHz
     - 16
     - 11 beats
     - 141 beats
     - 3,088
   * - ±1 GHz
     - 16
     - 8 to 9 beats
     - 127 to 144 beats
     - 2,864 to 3,136
   * - ±1.5 GHz
     - 16
     - 7 beats
     - 161 beats
     - 3,408
   * - ±2 GHz
     - 16
     - 6 beats
     - 162 to 290 beats
     - 3,424 to 5,472
   * - ±3 GHz
     - 16
     - 7 beats
     - 209 to 257 beats
     - 4,176 to 4,944
   * - ±500 MHz
     - 80
     - 24 beats
     - 96 to 112 beats
     - 11,840 to 13,120
   * - ±700 MHz
     - 80
     - 5 beats
     - 131 beats
     - 14,640
   * - ±1 GHz
     - 80
     - 5 beats
     - 131 to 147 beats
     - 14,640 to 15,920
   * - ±1.5 GHz
     - 80
     - 4 beats
     - 164 to 180 beats
     - 17,280 to 18,560
   * - ±2 GHz
     - 80
     - 4 beats
     - 164 to 180 beats
     - 17,280 to 18,560
   * - ±3 GHz
     - 80
     - 4 beats
     - 212 to 244 beats
     - 21,120 to 23,680

At 16 lanes the test found no beat off its rotation left unflagged after the
detector's latency and no rotation change outside the erasure. At 80 lanes no rotation
change fell outside the erasure either, but ``carrier_step_cost_80`` fails on the
steps of 500 and 700 MHz, where one to six beats off their rotation were left
unflagged later than the detector's 6 beats. They lie in the gap between the
detector's hold and the settling flag, or before the settling flag of a step that the
detector does not see, and the reach of the next rising edge erases them. The check
is stricter than the reach that this section allows, and the test is kept as a known
failure.

After the flag falls the estimate is still up to half of fast_thresh from the
carrier, and the normal gain removes the rest over about 2^m blocks. Receiver slips
in that time are left to the slip decisions of frame. ``carrier_slip_probe`` counts the rotation
changes after the flag episode at the rate before the step: 15 and 17 in about 7,900
beats after the 300 MHz steps, against 16 and 15 in 7,700 beats before them.

Lock detector
~~~~~~~~~~~~~

A_j is the sum of \|δ\| (a-priori δ, in both modes) over block j. When A_j is complete,
foe locks if it is unlocked and A_j < lock_on·2048·LANES. While locked, foe counts the
blocks in a row with A_j > lock_off·2048·LANES, and it unlocks at the eighth, with a
one-clock lock_lost pulse. A block with A_j at or below that level, a restart and a
bound restart clear the count, and the count stays zero while foe is unlocked. The
new state shows 6 clocks after the block's last beat leaves foe.

Note that the mean \|δ\| is set mostly by the noise and the linewidth, so lock_on
must sit above its value at the lowest SNR to be served and below the 64 of noise
alone. The table gives the mean for QPSK in white noise with a laser linewidth of
0.001 of the symbol rate (a Wiener phase of variance 2π·0.001 per symbol), taken
from the distribution of the folded angle difference by numerical integration,
and the standard deviation of the block mean with 10-bit angles (from a simulation
of the same channel).

.. list-table::
   :header-rows: 1

   * - Es/N0
     - mean \|δ\|
     - block deviation, 16 lanes
     - block deviation, 80 lanes
   * - 9.8 dB
     - 43.4
     - 1.6
     - 0.7
   * - 10 dB
     - 42.5
     - 1.6
     - 0.7
   * - 12 dB
     - 34.6
     -
     -
   * - 14 dB
     - 28.1
     -
     -
   * - noise alone
     - 64.0
     - 1.6
     - 0.7

The reset values follow from these figures. lock_on is 52, more than five block
deviations above the mean at 9.8 dB and seven below noise alone at 16 lanes, so
the lowest SNR served locks at the first block once the estimate has settled, and
noise alone does not lock. lock_off is 56, above lock_on and more than four block
deviations below noise alone at 16 lanes, so a block of noise alone almost always
counts towards a loss.

A frequency error adds to \|δ\| (at 9.8 dB the mean reaches 52 with an error of about
39 angle units, 1.15 GHz), so lock can rise while the estimate is still settling.

The eight blocks (128 beats) let foe ride through a burst of unusable input. A step
of the local oscillator at 20,000 ps/nm moves the compensated signal by three
samples, and the equalizer output reads as noise alone until the equalizer moves its
taps, which its section allows 64 clocks (see "Recovery from an oscillator step" in
the equalizer section). With a rule of one block, foe lost its lock about 200 clocks
after the step in ``top_lo_step_pos`` and ``top_lo_step_neg``, and the sequencer
restarted it, so it captured the new offset from zero instead of following the
step. Eight blocks cover twice the allowance. The cost is that a lasting loss is
reported 112 beats later than a single block would report it. ``carrier_step_burst``
puts 64 beats of noise on a 300 MHz step, which holds at least three blocks above
lock_off, and checks that the lock holds and the step is followed and flagged.

Restarts and reset
~~~~~~~~~~~~~~~~~~

A restart sets est to zero, clears the bound counter, drops every measurement not yet
applied, discards blocks in progress, clears the lock and makes the estimate settling
(see the step flag). It also latches
cfg.aposteriori, which is read only at reset and at restarts. There are two kinds:

* i_restart in clock t. Beats accepted in clock t or earlier belong to no block, and
  the first beat accepted after clock t is beat 0 of block 0 with freq 0. No lock_lost
  pulse is given.
* Bound restart, decided at the first beat of a block. That beat carries freq 0 and
  is beat 0 of block 0 of the new count. bound_restart pulses, and lock_lost pulses if
  foe was locked.

Feedback beats of beats accepted before a restart are skipped and start no
a-posteriori block. foe counts accepted beats against feedback beats for this, which
is why it expects exactly one feedback beat per beat, in order. In a-posteriori mode
the feedback of a block's last beat must arrive at least 9 clocks before the first
beat of the block that applies it, and an assertion checks this. At the top level the
feedback returns 18 clocks after the beat LA beats later has entered foe (LA as defined
for pdsp_cpe), which leaves at least one clock to spare for every lane count.

i_rst_n clears everything above and the predecessors, and leaves the estimate settling.
o_valid is low during reset.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - freq
     - est >>> 8, the estimate in force
   * - lock
     - lock detector state
   * - lock_lost
     - pulse, lock lost by the detector or by a bound restart
   * - bound_restart
     - pulse, bound restart taken

The estimate never leaves ±FREQ_LIMIT, which an assertion in the unit checks every
clock.
