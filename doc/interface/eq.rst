Equalizer (pdsp_eq)
-------------------

The equalizer is a 2x2 butterfly of four complex FIRs (XX, XY, YX, YY) with
``EQ_TAPS`` T/2-spaced taps each (15 by default). It takes two samples per
symbol from the timing recovery and gives one symbol per lane, ``LANES`` symbols
per beat and polarization. The taps adapt blind by CMA after a restart and by
decision-directed LMS once the sequencer allows it, using the carrier phase and
decisions that unwrap feeds back. Updates are block averaged and pair each error
with the stored input window of the same beat by its beat tag, so bubbles and
pipeline depths elsewhere do not matter.

We write ``N`` for ``EQ_TAPS``, ``L`` for ``LANES`` and ``U`` for
``EQ_UPDATE_LANES``. All shifts of signed values are arithmetic, and "round"
means adding half of the last kept bit before the shift (round half up).

Ports and parameters
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``i_cfg``
     - in
     - ``eq_cfg_t``
     - active configuration
   * - ``i_restart``
     - in
     - 1
     - centre-spike taps and CMA, in every clock it is high
   * - ``i_dd``
     - in
     - 1
     - decision-directed mode allowed
   * - ``i_freeze``
     - in
     - 1
     - no block tap writes and no divergence or singularity re-seeds, while
       ``i_restart`` still acts
   * - ``i_pol_same``
     - in
     - 1
     - pulse from frame: both outputs carry one transmit polarization
   * - ``i_valid``, ``i_x``, ``i_y``
     - in
     - 1, 2·L × ``sample_t``
     - input beat from tr
   * - ``i_move``
     - in
     - ``move_t``
     - re-centre mark of the input beat, from tr
   * - ``o_valid``, ``o_tag``, ``o_x``, ``o_y``
     - out
     - 1, ``tag_t``, L × ``eq_sample_t``
     - output beat and its tag
   * - ``o_move``
     - out
     - ``move_t``
     - re-centre mark of the output beat
   * - ``i_fb_valid``, ``i_fb_tag``, ``i_fb_x``, ``i_fb_y``
     - in
     - 1, ``tag_t``, L × ``fb_sym_t``
     - feedback of one earlier output beat
   * - ``o_taps``
     - out
     - [4][N] ``tap_t``
     - taps in use, index ``FILTER_XX`` to ``FILTER_YY``
   * - ``o_status``
     - out
     - ``eq_status_t``
     - mode, convergence and the last block's figures

The parameter ``EQ_UPDATE_LANES`` defaults to 8 when L is at least 8 and to L
otherwise. It must not exceed 8 or L. The update lanes are lanes
``j·⌊L/U⌋`` for ``j`` = 0 to U−1 (0, 10, ..., 70 at 80 lanes and 0, 2, ..., 14
at 16 lanes).

Filter
~~~~~~

Input samples are numbered by ``m`` over valid beats only, with ``m = 2·L·b + i``
for sample ``i`` of the ``b``-th valid beat. Samples before the first valid beat
after reset are zero. Symbol ``k`` is lane ``k mod L`` of output beat ``⌊k/L⌋``,
and its output is

   acc_x(k) = Σ\ :sub:`n=0..N−1` [ w_xx(n)·x(2k+1−n) + w_xy(n)·y(2k+1−n) ]

   out_x(k) = sat\ :sub:`12`\ ( round(acc_x(k) / 2\ :sup:`12`) )

and likewise ``out_y`` with ``w_yx`` and ``w_yy``. Complex products are exact,
the sum is exact, and saturation clips each component to −2,048 to 2,047. Taps
are ``tap_t`` in Q2.14 (16,384 is 1.0), so a single unit tap gives four times the
input sample. A centre-spike filter (tap ⌊N/2⌋ at 1.0, index 7 by default) passes
the even input sample ``2k−6``, so the output lags the input by three symbols
and by the pipeline.

Every beat is filtered with one set of taps. The window runs across beat
boundaries and bubbles, which carry no samples. ``o_valid`` follows ``i_valid``
by 6 clocks, and ``o_x``, ``o_y`` have no meaning while it is low. ``o_tag``
counts valid beats modulo 64 from 0 after reset and is never changed by a
restart.

A re-centre of pdsp_cdc arrives as ``i_move`` on lane ``p`` of an input beat,
that is on input sample ``m = 2·L·b + p``. It leaves on symbol
``k = ⌈(m + ⌊N/2⌋ − 1)/2⌉``, the first symbol whose centre input sample
``2k+1−⌊N/2⌋`` is the marked sample or a later one. ``o_move.lane`` is
``k mod L`` and ``o_move.symbols`` is ``i_move.symbols``, on the output beat
of symbol ``k``, which is the beat of sample ``m`` or the next valid one. The
mark does not depend on the taps, so it stays where it is when the taps
shift. ``o_move`` is 0 on every other beat.

Constellation and errors
~~~~~~~~~~~~~~~~~~~~~~~~

The decided symbol of feedback decision ``dec = {b1, b0}`` is
``A·((1−2·b0) + j(1−2·b1))`` with ``A`` = 256, so ``|d̂|²`` is 131,072. The
CMA target is ``R2 = 16·cma_radius`` (8,192 for this constellation).

For the update lanes only, each output symbol ``y`` gets a CMA error, formed
when the beat leaves the filter and stored with it:

   p = sat\ :sub:`16`\ ( (re² + im² − R2) >> 9 )

   e\ :sub:`CMA` = sat\ :sub:`13`\ ( round(y·p / 2\ :sup:`9`) )

and, when its feedback ``θ̂``, ``dec`` arrives, a DD error against the decided
symbol rotated by ``θ̂``. The angle ``φ = θ̂ + 128 + 256·q`` (mod 1,024) with
``q = {b1, b1 xor b0}`` is the angle of ``d̂·e^{jθ̂}``, and

   r(φ) = ( round(R·cos 2πφ/1024), round(R·sin 2πφ/1024) ),  R = 256·√2

   e\ :sub:`DD` = y − r(φ)  (13-bit, never saturates)

``r`` comes from a constant table that ``syn/gen/eq_ref_table.py`` generates.
The error of a beat is ``e_CMA`` in CMA mode and ``e_DD`` in DD mode, taking the
mode in force when the feedback arrives.

Gradient and block
~~~~~~~~~~~~~~~~~~

The feedback of a beat (``i_fb_valid`` with its tag) starts its gradient. The
input window and output of each update lane were stored by tag, so the
feedback must arrive at least 4 clocks after the beat left ``o_valid`` and
before 56 more beats have entered the filter. Feedback of each beat is expected
once, in beat order. For the update lane with output symbol ``k`` and errors
``e_x``, ``e_y``, the gradient terms are

   g_xx(n) = e_x·conj(x(2k+1−n)),  g_xy(n) = e_x·conj(y(2k+1−n))

   g_yx(n) = e_y·conj(x(2k+1−n)),  g_yy(n) = e_y·conj(y(2k+1−n))

summed exactly over the U update lanes of the beat. A block is ``2^b``
consecutive gradient beats, with ``b = min(block_shift, 4)`` latched at the start
of the block. The block sum ``G`` of every tap is exact (31 bits). The block's error
power is

   err_power = sat\ :sub:`16`\ ( Σ \|e\|² >> (b + ⌈log2 U⌉ + 1) )

over both polarizations and every update lane of the block, which is the mean
per symbol when U is a power of two.

Tap update
~~~~~~~~~~

Internally every tap component is held as a 24-bit value ``W`` in Q2.22, and the
filter uses ``w = W >> 8`` (truncation toward minus infinity). At the end of
each block, unless ``i_freeze`` is high, every tap is written once:

   s = max(0, μ − 7),  μ = ``mu_cma_shift`` in CMA mode, ``mu_dd_shift`` in DD mode

   Δ = sat\ :sub:`24`\ ( round(G / 2^s) )

   W ← sat\ :sub:`24`\ ( W − Δ − (W >> leak_shift) )

where the leakage term is zero when ``leak_shift`` is 0. Because ``G`` is a sum
over the block and ``s`` leaves out ``b``, the step per beat does not depend on
``block_shift``, and the step per block grows as 2^b. With the update landing up
to 32 clocks after the block, long blocks then make the loop unstable, so ``b``
stops at 4 (16 beats).

Centre-spike taps are ``W`` = 2\ :sup:`22` at index ⌊N/2⌋ of XX and YY and zero
elsewhere. They are loaded at reset, while ``i_restart`` is high and on a
divergence restart.

Re-seeds and discarded feedback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A re-seed is a restart (``i_restart``), a divergence restart, a singularity
re-seed or a move (see "Move"). In the clock of a re-seed the block in progress and every gradient beat
in the pipeline are dropped, and so is a tap write of that clock. Feedback
beats are then ignored up to the feedback of the first beat that enters at
``i_valid`` after the re-seed clock, because every earlier beat was filtered with
the old taps. The block count restarts with that beat. Reset counts as a
re-seed, so the first gradient beat after reset is tag 0.

Latency
~~~~~~~

New taps are used for every input beat at ``i_valid`` from 7 clocks after the
feedback that completes the block (the feedback in clock ``t`` is in use for the
product stage in clock ``t+8``). We assume the feedback of output beat ``k``
reaches ``i_fb_*`` at most 20 clocks after the next valid output beat. With no
bubble after the last beat of a block, new taps are then in use 29 clocks after
that beat left ``o_valid``, and 30 clocks with one bubble, inside the budget of
32. A simulation-only assertion in pdsp_eq measures this interval for every
block, from the output beat to the first clock in which its taps are used, and
fails above 32.

Mode, divergence and singularity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The mode is CMA after a re-seed of any kind but a singularity re-seed or a move,
which keep the mode. These rules are applied in order at the end of each block, on
the block's ``err_power`` and the ``tap_energy`` of the taps just written:

#. Divergence. A block is over its limit when ``tap_energy > tap_limit`` or
   ``err_power > err_limit``. When ``div_blocks`` blocks in a row are over it
   (``div_blocks`` of 0 disables the rule), a divergence restart is taken and
   ``diverged`` pulses.
#. Move, described below.
#. Singularity, when the taps are singular at DC or an ``i_pol_same`` pulse is
   pending (a pulse stays pending until the next re-seed of any kind). The Y
   taps are re-seeded from X, ``w_yy(n) = conj(w_xx(N−1−n))`` and
   ``w_yx(n) = −conj(w_xy(N−1−n))`` on the 24-bit values with saturation, and
   ``singular`` pulses.
#. Mode. The equalizer is in DD mode from the end of a block at which ``i_dd``
   is high and at least ``cma_blocks`` blocks have ended since the last restart
   (``i_restart`` or divergence), and falls back to CMA at a block end with
   ``i_dd`` low.

While ``i_freeze`` is high the first three rules take no action and their
counters hold. A restart clears the count of blocks over the limit and the count
of blocks for rule 4. A singularity re-seed or a move clears neither, so a state
that keeps re-seeding still ends in a divergence restart when it stays over a
limit.

``tap_energy`` is Σ\|w\|² over the four filters' 16-bit taps, shifted right by
18 and saturated to 16 bits (2,048 for centre-spike taps). For singularity we
form the DC gains ``h_f = (Σ_n w_f(n)) >> 4`` (16 bits, Q5.10),

   D = sat\ :sub:`16`\ ( (h_xx·h_yy − h_xy·h_yx) >> 12 )  per component, in units of 2^−8

   T = sat\ :sub:`16`\ ( (sing_thresh·tap_energy) >> 18 )

and the taps are singular at DC when ``D_re² + D_im² < T²``. ``sing_thresh`` is
a fraction of 2^16, and a value of 3,277 (0.05) means ``|det| < 0.05`` of the
tap energy, which is 2 for centre-spike taps.

.. list-table::
   :header-rows: 1

   * - status field
     - meaning
     - reset
   * - ``dd``
     - DD mode
     - 0
   * - ``converged``
     - at least ``cma_blocks`` blocks since the last restart and the last block
       not over its limit
     - 0
   * - ``diverged``
     - one-clock pulse at a divergence restart
     - 0
   * - ``singular``
     - one-clock pulse at a singularity re-seed
     - 0
   * - ``tap_energy``
     - at the last block end
     - 0
   * - ``err_power``
     - of the last block
     - 0

A block ends 5 clocks after its last feedback. The rules act 13 clocks after the
block end, and the status and any re-seeded taps show one clock later.

Move
~~~~

When the symbols move by an odd number of input samples, even samples land
between symbols and the taps in use are wrong by half a symbol. A step of the
local oscillator at high dispersion does this (see "Recovery from an oscillator
step"), and the timing loop cannot see it, because its error is blind to whole
samples. The move rule shifts every tap of the four filters by whole positions
until the error falls again. It looks only at DD blocks, blocks whose every
gradient beat had its error formed in DD mode. For each block it also forms
``mod_power``, the same sum as ``err_power`` taken over the CMA errors ``e_CMA`` of
the block's update lanes, which every beat has in either mode. The levels are:

* a block is calm when ``err_power`` is below 16,384 (an SNR of 9 dB against
  ``|d̂|²``),
* a block is high when ``err_power`` is above 20,480 (an SNR of 8 dB) and above
  ``2·P_n + ⌊P_n/2⌋``, and ``mod_power`` is above 8,192.

``P_n`` is the noise level of calm DD blocks. It is 16,384 after reset and after
a restart, and at the end of every calm DD block it becomes
``P_n + ((err_power − P_n) >> 4)``, after the block has been judged against the
level of the old ``P_n``. The high level is therefore about 2.5 times the noise,
about 32,000 on a 10 dB link. On a clean link it is 20,480, so that blocks
sampled between symbols are taken as high even after LMS has pulled their error
well below a quarter of ``|d̂|²``.

Outputs sampled between symbols lose their constant modulus, so ``mod_power``
rises from about 2,000 at 16 dB to 15,000 or more. A wrong carrier phase leaves
the modulus as it was, so a carrier fault is never taken for a move.

The rule is ready once 16 DD blocks in a row have been calm. It stays ready until
a restart or a block that is not a DD block, so the early DD blocks, which may
still be pulling in the phase, never move the taps. While ready, the second high
block in a row takes a move, and after a move two more high blocks in a row are
needed for the next one. A move takes every filter's 24-bit taps from ``m``
positions earlier, ``W(n) ← W(n − m)``, with zero where ``n − m`` lies outside 0
to N−1. The trials of a cycle are ``m = d``, ``m = −2d`` and ``m = d``, so the
third brings the taps back, and the cycle repeats while blocks stay high. ``d``
is fixed at the first trial of a cycle, +1 when

   B = Σ\ :sub:`f` ( Σ\ :sub:`n>⌊N/2⌋` − Σ\ :sub:`n<⌊N/2⌋` ) ( \|Re w_f(n)\| + \|Im w_f(n)\| )

over the 16-bit taps of the four filters, as they were on ``o_taps`` three clocks
before the move, is zero or negative, and −1 otherwise, so the taps move towards
their lighter side. A block that is not high starts the
cycle again from its first trial. A move is a re-seed (see "Re-seeds and
discarded feedback") and has no status pulse, and the new taps show on
``o_taps``.

With feedback 20 clocks after the next output beat, as in the unit tests, the
first move comes about 50 clocks after the first moved beat entered at
``i_valid``, and beats from then on are filtered with the moved taps.

Recovery from an oscillator step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step Δf of the local oscillator after a fibre of dispersion D moves the
compensated signal in time by D·λ²/c·Δf, because the step moves the whole
spectrum through cdc's filter, whose group delay grows linearly with frequency.
At 20,000 ps/nm a step of 300 MHz moves it by 48 ps, which is 2.95 input samples,
2.93 output samples of tr or 1.46 symbols. The direction follows the sign of
D·Δf, so a +300 MHz step at +20,000 ps/nm and a −300 MHz step at −20,000 ps/nm
move the signal the same way, by −2.95 input samples. The move is spread over the
filter's ±192 input samples, ±96 symbols around the step at 20,000 ps/nm. We count
the recovery of the chain from the step as follows.

* tr sees the move only modulo one output sample, as +0.07 sample, and the
  locked loop takes that in over tens of updates. Its sampling phase is barely
  disturbed and it keeps lock.
* eq sees three output samples less 0.07, an odd number, so even samples fall
  between symbols. The move rule shifts the taps by one position, which puts
  them back on symbol centres and moves the output symbols by 1 or 2. With the
  feedback latency of the budget above the first move comes about 50 clocks
  after the first moved beat, and we allow 64 clocks, that is 64·LANES symbols
  from the step.
* frame follows a move of 1 or 2 symbols within its relock time of
  1,024 + 5·LANES symbols (the frame section, "Position search").

Nothing in this count depends on the sign of the step or of D, because both give
the same move and either first trial of the move rule puts the samples back on
symbol centres. The recovery time of the whole chain, which also holds the
frequency estimator's flag of the followed step, is given in the sequencer section
("Recovery from an oscillator step"). Before the move rule the equalizer had to grow new taps by LMS on wrong
decisions, and the link was back 4,816 and 7,632 symbols after the step
(``top_lo_step_pos`` and ``top_lo_step_neg``, ``make regress``). The speed of that
walk depends on the taps and decisions of the moment, which differ between the two
tests, and what made the second one slower was not measured.

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - meaning
     - typical
   * - ``mu_cma_shift``, ``mu_dd_shift``
     - step μ of the tap update. A step per beat above that of the reset values
       (``mu_cma_shift`` 8, ``mu_dd_shift`` 9) is not supported.
     - 8, 9
   * - ``block_shift``
     - 2^b gradient beats per block, with ``b = min(block_shift, 4)``
     - 1
   * - ``leak_shift``
     - leakage 2^−L per block, 0 off
     - 0 or 20
   * - ``cma_radius``
     - R2 / 16
     - 8,192
   * - ``tap_limit``
     - on ``tap_energy``
     - 16,384
   * - ``err_limit``
     - on ``err_power``
     - 60,000
   * - ``div_blocks``
     - blocks over a limit before a restart, 0 off
     - 8
   * - ``sing_thresh``
     - Q0.16 fraction of the tap energy
     - 3,277
   * - ``cma_blocks``
     - CMA blocks before DD is taken
     - 8

Every field may change in any clock. ``block_shift`` is taken at a block start
and the rest when it is used. The fields that feed a wide shift or a multiply
(``mu_cma_shift``, ``mu_dd_shift``, ``leak_shift``, ``cma_radius`` and
``sing_thresh``) pass a register first, so a new value is used from one clock
after it is presented.

Stores and size
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - store
     - size
     - at 80 lanes, 15 taps
     - kept in
   * - input history
     - 2·(N−1) ``sample_t``
     - 560 bits
     - flip-flops
   * - input windows of the update lanes
     - 64 × 2·U·N ``sample_t``
     - 64 × 4,800 bits
     - RAM wrapper
   * - outputs and CMA errors of the update lanes
     - 64 × 100·U bits
     - 64 × 800 bits
     - RAM wrapper
   * - taps
     - 4·N × 2 × 24 bits
     - 2,880 bits
     - flip-flops
   * - block sums
     - 4·N × 2 × 31 bits
     - 3,720 bits
     - flip-flops

The history holds the last N−1 samples of each polarization, because the
window of lane 0 reaches back into the previous valid beat. The two stores
have one entry per beat tag, so feedback may arrive up to 56 beats late. Each
is written once and read once per clock, so the RAM wrapper holds them (eight
64x64 register-file macros at 2 lanes and 3 taps). Taps and block sums are
used by every lane in every clock and stay in flip-flops.

The size of the unit is set by its multipliers. A clock can carry both a new
beat and a feedback beat, and a block can be a single beat whose taps must be
in use within 32 clocks. The filter, the gradient, the step and write of every
tap and the checks therefore all work at full width in every clock, and none
of them can be shared over a block. There are 16·L·N real products in the
filter (16 by 10 bits), 16·U·N in the gradient (13 by 10), 8·U in the CMA
errors, 8·U in the two error powers and 8·N + 12 in the checks. At the reduced
layout size (2 lanes, 3 taps, U of 2) that is 260 multipliers, which alone are
well over the 40,000 cells aimed at for the reduced layout runs.

Unit tests
~~~~~~~~~~

The testbench (``tb_eq``) plays a channel from ``dv/unit/eq/eq_model.py`` into the
equalizer. The channel has root raised cosine pulses (roll-off 0.2) at two
samples per symbol, 50 ps of DGD on axes at 45°, a Jones matrix that may rotate,
white noise at Es/N0 = 16 dB, and 10-bit quantization at rms 64 per component.
The same script runs a floating-point model of the algorithm above on the same
samples, with the loop delay as a fixed 32 beats. The testbench returns feedback
20 clocks after the next valid output beat, with ``θ̂ = 0`` and ``d̂`` the hard
decision of the output, and inserts bubbles at random (one in eight, never two
in a row). Every case checks:

- every output sample bit for bit against the filter equation with the taps on
  ``o_taps``, and the output latency and tag order,
- the block rule, replayed from the feedback log: taps change only at a block
  write or a re-seed, at the clock the rule gives, and every block's taps are in
  use within 32 clocks of its last output beat,
- reset values in and after every reset, centre-spike taps after a divergence
  restart, the conjugate-reversed Y taps after a singularity re-seed, and after
  every move the old taps shifted by whole positions, by one towards the lighter
  side at the first move after a jump,
- the SNR of each output over the last 40% of the run against the known symbols,
  which must be within 0.3 dB of the model's, and distinct transmit
  polarizations on the two outputs in every 4,096-symbol segment from the lock
  point on,
- no tap move in a case whose input does not move.

.. list-table::
   :header-rows: 1

   * - case
     - what it adds
   * - ``static``
     - fixed polarization, CMA then DD
   * - ``rotate``
     - rotation at 100 krad/s over 8,000 beats, segments checked from 25% of
       the run
   * - ``singular``
     - the Y transmitter starts after 1,500 beats, so both outputs first lock to
       X and the DC determinant must re-seed Y, then a ``i_pol_same`` pulse must
       re-seed it again
   * - ``diverge``
     - feedback with random ``θ̂`` for 200 beats, then ``tap_limit`` below the
       tap energy for 100 beats, each must restart, and the testbench drops
       ``i_dd`` for 600 beats after a restart as the sequencer does
   * - ``ddswitch``
     - ``i_dd`` rises late, falls and rises again, and the mode must follow
       within 150 clocks
   * - ``latency``
     - one beat per block at the reset steps, a restart and a frozen stretch
   * - ``reset``
     - two resets and a restart under traffic, with an input beat in the first
       clock after each reset
   * - ``leak``
     - ``leak_shift`` of 10 throughout, then for the last 100 beats a step of
       2^−31 and ``leak_shift`` of 3, after which the tap energy must have
       fallen below 1/64 (scored up to 95% of the run, with the divergence rule
       off)
   * - ``move``
     - the input moves 3 samples earlier at beat 1,200 and 3 samples later at
       beat 1,800, in DD mode, and each jump must be followed by a tap move within
       64 clocks and by no block with ``err_power`` above 32,768 later than 160
       clocks after it (segments checked from 50% of the run)
   * - ``move_fraction``
     - no noise, and the input moves 2.6 samples earlier at beat 1,200 and 2.6
       samples later at beat 1,700, so the output is sampled 0.3 symbols off
       centre, and each jump must be followed by a tap move within 64 clocks
       (segments checked from 60% of the run)
   * - ``blockshift``
     - ``block_shift`` goes from 1 to 0 at beat 1,500, then to 4, 7 and 15 every
       800 beats, at the reset steps, and no output symbol may be decided wrong
       from beat 1,500 on
   * - ``blockshift_clean``
     - ``blockshift`` without noise
   * - ``noise10``
     - Es/N0 of 10 dB and rotation at 100 krad/s over 12,000 beats, segments
       checked from 25% of the run
   * - ``lanes80``
     - 80 lanes, rotation at 100 krad/s
   * - ``lanes4``
     - 4 lanes, so the window history spans two beats, rotation at 100 krad/s

The line ``eq_mark`` runs ``static`` and ``reset`` with ``+marks=5``. Every fifth
valid beat after reset carries a re-centre mark with a random move on a random
lane, and every output beat must carry exactly the mark that the rule under
Filter gives, or none. It checked 1,393 marks in ``make test``.

Results of ``make test`` and ``make regress`` (the lines ``eq_adapt``,
``eq_move``, ``eq_move_fraction``, ``eq_lanes80``, ``eq_lanes4``, ``eq_block``,
``eq_block80``, ``eq_block_clean`` and ``eq_noise10``). In ``move`` the first tap move came 49
and 50 clocks after the two jumps, and no block was above 32,768 after it. In
``move_fraction`` it came 58 and 50 clocks after the jumps, but after the first
jump the trials went on for about 230 clocks and the RTL ended 5.1 and 1.1 dB
below the model, so the case fails. ``blockshift_clean`` fails by 0.4 dB against
the model with no wrong decision, and the cause is not known. Both lines are
marked as known failures.

.. list-table::
   :header-rows: 1

   * - case
     - SNR X, Y (RTL)
     - SNR X, Y (model)
     - latest update
   * - ``static``
     - 15.38, 15.38 dB
     - 15.33, 15.35 dB
     - 30 clocks
   * - ``rotate``
     - 15.58, 15.58 dB
     - 15.55, 15.54 dB
     - 30 clocks
   * - ``singular``
     - 15.56, 15.56 dB
     - 15.52, 15.52 dB
     - 30 clocks
   * - ``diverge``
     - 15.24, 15.22 dB
     - 15.04, 15.08 dB
     - 30 clocks
   * - ``ddswitch``
     - 15.46, 15.56 dB
     - 15.42, 15.53 dB
     - 30 clocks
   * - ``latency``
     - 14.96, 14.94 dB
     - 14.88, 14.98 dB
     - 30 clocks
   * - ``reset``
     - 15.38, 15.01 dB
     - 15.33, 15.22 dB
     - 30 clocks
   * - ``leak``
     - 15.56, 15.53 dB
     - 15.53, 15.51 dB
     - 30 clocks
   * - ``lanes80``
     - 15.02, 14.97 dB
     - 14.98, 14.94 dB
     - 30 clocks
   * - ``lanes4``
     - 15.33, 15.29 dB
     - 15.32, 15.28 dB
     - 30 clocks
   * - ``move``
     - 15.48, 15.57 dB
     - 15.45, 15.53 dB
     - 30 clocks
   * - ``move_fraction``
     - 28.84, 32.53 dB
     - 33.94, 33.59 dB
     - 30 clocks
   * - ``blockshift``
     - 15.42, 15.38 dB
     - 15.28, 15.16 dB
     - 30 clocks
   * - ``blockshift`` at 80 lanes
     - 15.38, 15.39 dB
     - 15.31, 15.26 dB
     - 30 clocks
   * - ``blockshift_clean``
     - 33.64, 33.63 dB
     - 34.05, 34.08 dB
     - 30 clocks
   * - ``noise10``
     - 9.61, 9.63 dB
     - 9.51, 9.49 dB
     - 30 clocks

These runs measure the equalizer alone. The penalty under rotation with DGD
against the receiver's float model (target 3) is measured at the top level.
