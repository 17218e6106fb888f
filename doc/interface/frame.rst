Frame (pdsp_frame)
------------------

The frame unit finds the superframe in the two unwrapped symbol streams, undoes a
polarization swap, aligns the two polarizations to one superframe index, corrects
quadrant slips from known symbols and marks with erasure flags whatever it cannot
correct. It hands egress one index per beat and, per symbol, two LLRs, an erasure
flag and a keep flag. Egress removes header and pilots itself, so the frame unit
delivers every symbol of a superframe, from ``s = 0`` to ``s = 65,535``.

We name the equalizer outputs by their input port (output X on ``i_x``, output Y on
``i_y``) and the transmitted polarizations tx X and tx Y. From the alignment stage
on, and on ``o_x`` and ``o_y``, streams are named by transmit polarization.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - description
   * - ``i_clk``, ``i_rst_n``
     - in
     - logic
     - clock, synchronous active-low reset
   * - ``i_cfg``
     - in
     - ``frame_cfg_t``
     - live configuration, read in every clock
   * - ``i_restart``
     - in
     - logic
     - restart the superframe search, the stream keeps flowing
   * - ``i_valid``, ``i_side``, ``i_x``, ``i_y``
     - in
     - logic, ``beat_side_t``, LANES × ``soft_sym_t``
     - unwrap output beat, only ``i_side.step`` and ``i_side.move`` are used
   * - ``o_valid``
     - out
     - logic
     - ``i_valid`` delayed by one clock
   * - ``o_index``
     - out
     - ``sf_index_t``
     - ``s`` of lane 0, lane i has ``s = (o_index + i) mod 65,536``
   * - ``o_x``, ``o_y``
     - out
     - LANES × ``frame_sym_t``
     - tx X and tx Y symbols
   * - ``o_status``
     - out
     - ``frame_status_t``
     - lock state and event pulses

Configuration
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - width
     - meaning
   * - ``hdr_thresh``
     - 8
     - a header hit needs a correlation of at least this (unsigned, out of 128)
   * - ``miss_limit``
     - 4
     - consecutive missed headers that end lock, 0 acts as 1
   * - ``rel_thresh``
     - 8
     - a symbol is weak when its ``rel`` is below this
   * - ``erase_half``
     - 4
     - symbols erased on each side of a localized slip
   * - ``loc_margin``
     - 8
     - a weak symbol is taken as the slip position only when every other symbol of
       its interval has a ``rel`` at least this far above its own

Software sets ``loc_margin`` in the register FRAME_LOC, whose reset value 32 is
``FRAME_LOC_MARGIN`` in the package. A larger margin erases more intervals whole and
localizes fewer slips. At 255 a slip is localized only at a symbol with ``rel`` 0
in an interval whose other symbols all have ``rel`` 255.

The unit tests run with ``hdr_thresh`` 96, ``rel_thresh`` 40, ``erase_half`` 4 and
``loc_margin`` 32, except where a test names another value.

Known symbols and quadrant error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The header and pilot symbols follow the section "Line frame and LLR convention".
We number LFSR symbols from 0 at the seed, so header symbol ``s`` is LFSR symbol
``s`` and the pilot at ``s ≥ 128`` is LFSR symbol ``128 + (s − 128) / 64``.

Slip tracking treats every ``s`` with ``s mod 64 = 63`` as a reference symbol,
header symbols 63 and 127 included, so references are exactly 64 symbols apart
across superframe boundaries too. Reference ``m`` sits at ``s = 64·m + 63``
(``m`` from 0 to 1,023) and closes interval ``m``, the 64 symbols with
``s / 64 = m`` (integer division).

The quadrant of a decision ``{b1, b0}`` is ``{b1, b1 XOR b0}``, so the points
1+j, −1+j, −1−j and 1−j have quadrants 0 to 3. The quadrant error of a received
symbol against a known one is ``(quadrant(received) − quadrant(known)) mod 4``.
An error ``e`` means the received symbol is the known one turned by ``e·90°``
counterclockwise.

A symbol with error ``e`` is corrected by turning it back. With ``neg(v)`` equal to
``−v`` for ``v > −128`` and 127 for ``v = −128``:

.. list-table::
   :header-rows: 1

   * - ``e``
     - corrected ``llr0``
     - corrected ``llr1``
   * - 0
     - ``llr0``
     - ``llr1``
   * - 1
     - ``llr1``
     - ``neg(llr0)``
   * - 2
     - ``neg(llr0)``
     - ``neg(llr1)``
   * - 3
     - ``neg(llr1)``
     - ``llr0``

Seeds
~~~~~

The header correlation ``C`` defined below reaches 128 for a header against itself
at lag 0 and rotation 0. Over every lag from −127 to 127 (symbols outside the
128-symbol overlap do not count) and every rotation, the seeds 0x6E01 and 0x5EED
give at most 23 for any other lag or rotation of a header against itself, and for
any lag or rotation of one header against the other. The test ``frame_seeds``
(run by ``make test``) builds both headers from the LFSR definition, checks the package functions against
them and fails when any of these values exceeds 32.

Beat steps
~~~~~~~~~~

Every register on the data path moves only with an input beat, so bubbles pass
through and the output is a function of the sequence of valid beats alone. Beats
are numbered ``n = 0, 1, ...`` in order of arrival after reset, and the work done
in the clock of beat ``n`` is called step ``n``. The raw position of a symbol is
its count on its input port since reset, modulo 65,536, so lane i of beat ``n`` is
at raw position ``(n·LANES + i) mod 65,536``.

``o_valid`` follows ``i_valid`` by one clock. The output beat of step ``n`` carries
aligned beat ``n − K`` with

``K = max(floor((LANES + 190) / LANES) + 6, 55)``

that is 55 beats for every lane count from 4 to 80 (880 symbols at 16 lanes, 4,400
at 80 lanes). The first term covers two intervals, one more interval for the erasure
of the interval before a change, and the pipeline. The floor of 55 beats sets the
reach of a step mark (see "Step erasure"), which must cover the 47 beats that the
frequency estimator can take to flag a step that it follows. The table lists which
beat each part of step ``n`` works on. A register written in step ``n`` is seen
from step ``n + 1`` on.

.. list-table::
   :header-rows: 1

   * - part
     - works in step ``n`` on
   * - header correlation, hits for the lock machine
     - input beat ``n − 4``
   * - alignment (deskew, swap, index)
     - input beat ``n − 1`` and the symbols before it, forming aligned beat ``n − 1``
   * - position search
     - aligned beat ``n − 3``
   * - slip decisions
     - aligned beat ``n − 5``
   * - record lookup of the slip decisions
     - aligned beat ``n + 1 − K``, the output beat of step ``n + 1``
   * - output
     - aligned beat ``n − K``

The records of the slip decisions are read a step ahead of the output, together
with ``erase_half``, and the results are registered. A decision made in the step of
the read can still erase records of that beat (the interval before a change, or the
intervals after the trusted reference, see "Alignment doubt" and "Realignment"). These erasures are
registered beside the results and added at the output, so a record written in step
``n`` is seen from step ``n + 1`` on, as every other register is. The one other record
write, the decision of an interval, is always made before the step that reads its
record (see "Slip decisions"). The release of a realigned move rewrites the records
of intervals ``B + 1`` to ``m`` without a bypass, so a beat of them read in the step
of the release leaves with its old record, erased or not.

The delay line is a 1R1W RAM of ``K`` beats. Each line holds an aligned beat and
the first ``FRAME_SHIFT_MAX`` symbols of the aligned beat after it, which the
realignment of a move needs (see "Realignment"). The first ``K`` output beats after
reset carry ``keep = 0`` on every lane.

Header correlation
~~~~~~~~~~~~~~~~~~

For every lane of every beat, output X and output Y are each correlated with the
128 header symbols of both transmit polarizations. The window ending at raw
position ``t`` holds the decisions at raw positions ``t − 127`` to ``t`` of that
output. For transmit polarization ``q`` let ``n_r`` be the number of window symbols
``j`` whose quadrant error against header symbol ``j`` of ``q`` is ``r``. The
correlation at rotation ``r`` is

``C(t, q, r) = n_r − n_{(r+2) mod 4}``

which lies in −128 to 128. For each output and beat only the best candidate is
kept: the largest ``C`` over the lanes, both ``q`` and the four ``r``, with ties
going to the lowest lane, then the lower ``q`` (tx X), then the lower ``r``. The
beat has a hit on that output when this ``C`` is at least ``hdr_thresh``. A hit
carries its end position ``t`` and ``q``. The rotation only ranks candidates,
because the slip state finds the rotation from the reference symbols. The lock
machine ignores the hits of input beats 0 to ``ceil(127 / LANES) − 1`` after reset,
whose windows reach back before it.

Lock machine
~~~~~~~~~~~~

The lock machine has three states: hunt (0, after reset), confirm (1) and locked
(2). In step ``n`` it takes the hits of beat ``n − 4``, whose lane 0 is at raw
position ``p0``.

In hunt, each output keeps its latest hit. A kept hit is dropped when
``(p0 − t) mod 65,536 > 8`` before this beat's hits are taken, and a hit of this
beat replaces the kept one. A pair is formed when both outputs then hold a hit, at
least one of them from this beat, and the signed difference ``t_Y − t_X`` (16-bit,
wrapping) lies in −8 to 8:

* When ``q_X = q_Y`` the pair is dropped, both kept hits are cleared and
  ``pol_same`` pulses. The equalizer uses it to re-seed its Y filters.
* Otherwise the machine goes to confirm and records the expected end positions
  ``T_X = t_X`` and ``T_Y = t_Y`` and the assignment ``q_X``. The later of the two
  is ``T_L`` (``T_X`` when ``t_Y − t_X ≤ 0``, else ``T_Y``).

In confirm and locked the machine checks the header of each superframe. In the beat
that contains ``T_X`` (the beat with ``(T_X − p0) mod 65,536 < LANES``), output X
passes when its hit has ``t = T_X`` and ``q = q_X``, and likewise output Y with
``T_Y`` and ``q_Y = 1 − q_X``. In the beat that contains ``T_L`` the header is
judged. It is found when both outputs passed, otherwise it is missed.

.. list-table::
   :header-rows: 1

   * - state
     - header found
     - header missed
   * - confirm
     - locked, miss count 0, ``lock_found`` pulse
     - hunt
   * - locked
     - miss count 0
     - miss count + 1, and hunt with a ``lock_lost`` pulse when it reaches
       ``miss_limit``

The register ``header_ok`` takes the result of every judgement (1 found, 0 missed).
Entering hunt clears it, along with the kept hits. Hits elsewhere in confirm and
locked are ignored, and expected positions never move while locked.

``i_restart`` sends the machine to hunt at the end of its clock, whether or not
``i_valid`` is high, and pulses ``lock_lost`` when it was locked. Nothing else is
cleared by a restart, so the stream, the alignment and the slip state run on.

Alignment
~~~~~~~~~

Entering confirm sets the alignment, which then stays until the next entry to
confirm, apart from moves (see "Position search"). Reset values are no swap and no
delay, and the aligned beat formed in step 0, which holds no symbol, has index 0.
Aligned beat ``b`` therefore has index ``(b + 1)·LANES`` until the first entry to
confirm.

* ``swapped`` is ``q_X``, and tx X is taken from output Y when it is set.
* The output with the later header end is delayed by ``2·FRAME_SHIFT_MAX`` symbols
  (10) and the other by ``10 + T_L − T_early`` symbols (10 to 18). The 10 symbols
  leave room for two moves of the position either way (see "Position search").
  ``skew`` of tx X is its end position
  minus that of tx Y (signed, −8 to 8), and ``skew`` of tx Y is the negative.
* The aligned beat formed in the next step gets the index
  ``(p0 + 4·LANES − T_L + 117) mod 65,536`` for lane 0, and each later aligned beat
  gets ``LANES`` more.

Lane i of aligned beat ``b`` for tx polarization ``k`` is then the symbol at raw
position ``b·LANES + i − d_k`` of its output, with ``d_k`` the delay (0 to
``FRAME_DELAY_MAX``, which is 28). A
step flag marks every symbol of its input beat on both outputs, and the mark moves
with the symbol through the deskew.

Response moves
~~~~~~~~~~~~~~

When cdc re-centres its response on the carrier, the symbols move by a whole
number of positions, and cdc says so in ``i_side.move`` of the input beat that holds
the first symbol filtered by the new response. We call its raw position ``p0``
(the beat's raw position plus ``move.lane``) and the move ``n`` (``move.symbols``,
−8 to 7, positive when the symbols arrive ``n`` positions later). Frame applies the
move exactly, without a search, on both tx polarizations and in every lock state:

* The switch of tx ``k`` is the aligned position ``a_k = p0 + d_k − max(n, 0)``.
  Aligned lanes before ``a_k`` keep the delay ``d_k`` and lanes from ``a_k`` on take
  ``d_k − n``, so from ``p0`` on the superframe index of every symbol steps back by
  ``n``. For ``n > 0`` the ``n`` symbols that arrive again are dropped, and for
  ``n < 0`` the ``|n|`` positions that never arrive are filled with copies.
* The aligned positions ``a_k − 5`` to ``a_k + 4 + |n|`` of tx ``k`` are erased at
  the output (``10 + |n|`` symbols).
* In confirm and locked, the expected header end of both outputs moves by ``n``.

The erased window covers every symbol that the equalizer formed from samples of
both responses. Its 15 taps at T/2 reach 3.5 symbols either side of the centre tap,
and the cubic interpolator of the timing recovery reaches two more samples, so an
output within 4.5 symbols of ``p0`` can mix the two. The window adds the ``|n|``
positions that are dropped or copied.

A move that would take either delay outside 0 to ``FRAME_DELAY_MAX`` is not applied
on either tx polarization. Both delays are checked in the step that takes the input
beat of ``p0``. Frame then acts as on ``i_restart`` in the clock after the step that
would have formed the later of its two switches. The delay room at lock is 10 symbols either
way (see "Alignment") and is shared by response moves and search moves, so a carrier
that drifts further than about 2 GHz at 20,000 ps/nm from where frame locked costs
a relock.

The switch of a move is formed in the step that forms the aligned beat holding
``a_k``, at most ``1 + FRAME_DELAY_MAX / LANES`` steps after the step that takes the
input beat of ``p0``, and the window can start up to 5 positions before that
beat. A second move must not arrive before the switch of the one before has been
formed on both tx polarizations, and an assertion checks it.

Position search
~~~~~~~~~~~~~~~

A local-oscillator step of ``Δf`` at dispersion ``D`` moves the symbols in time by
``D·λ²·Δf/c`` once CD is compensated. At 20,000 ps/nm and 30.5 GBaud that is 1.47
symbols for 300 MHz and 4.89 symbols for 1 GHz. Frame follows a move of up to
``FRAME_SHIFT_MAX`` (5) symbols either way from the pilots while it stays locked, so
the superframe keeps its position and its index.

Each tx polarization compares every reference with the symbols at the offsets
``d`` = −5 to 5 around it. The error at offset ``d`` of reference ``m`` is the
quadrant error of the symbol at ``s = 64·m + 63 + d`` against reference ``m``. At
``d = 0`` it is the reference error of the slip decisions. For every offset we keep
the latest error and a run, the number of references in a row whose error equals
the one before (0 to 15, saturating). Errors and runs reset to 0 and are updated at
every reference, in lane order. At fewer lanes than ``FRAME_SHIFT_MAX`` the offsets
are limited to ``±LANES``, because the search sees only the beats on either side.
No test runs frame at such a size.

After a reference, a move is asked for when the run at ``d = 0`` is below
``FRAME_MOVE_RUN`` (10) and the run at another offset has reached it. The smallest
``|d|`` wins, then the negative one. Every run becomes 0, and no further move is
asked for until the aligned beat that carries the mark of the move (see
"Realignment") has reached the position search. References of that beat before the
mark count as references before the switch.
A moved stream gives the home position random errors, and the pilots then agree at
the offset, so about 11 references after the move the run there reaches 10.

On an unmoved stream the ten data offsets see random errors. One of them reaches 10
by chance at about one reference in 105,000 (10·4^−10), and only while the home
run is short, which is for about 11 references after each reference error or slip.
At a reference error ratio of 2·10^−3 (QPSK at BER 10^−3) we expect one false move
per polarization in about 4.8 million references, or 4,700 superframes. That is 2.5
times the rate of a search over ±2. A false move of ``d`` is followed back from
offset ``−d`` by the same search, because the delay keeps room for two moves either
way. It costs about the relock time in erased symbols, the superframe when a
header ends in that time, and now and then an interval of moved data left unerased
(see "Limits"). We keep one run length for every offset. A longer run at
the far offsets would bring the rate back near that of ±2, but it would add two
intervals to the relock time of exactly the large moves that a 1 GHz step causes.

The suspicion rule of the slip decisions (see "Slip decisions") looks at all ten
offsets. While the home run is 0 it finds a longer run at 94% of decisions
against 68% with the four data offsets of ±2, so a slip or a reference error costs somewhat more
erased intervals than before.

The lock machine takes a request from tx polarization ``k`` for offset ``d`` in the
clock after it, when it is locked and ``d_k − d`` lies in 0 to ``FRAME_DELAY_MAX``.
The delay of tx ``k`` becomes ``d_k − d``, the expected header end of its output
moves by ``d``, and ``T_L`` is taken again as the later of the two. Otherwise
nothing changes. ``skew`` keeps the value set on entering confirm. The new delay
takes effect at the switch position in the first aligned beat formed after that
clock (see "Realignment"), and the mark of the move is carried on tx ``k`` alone
from there to the end of that beat, whether or not the delay changed. Unless the
move is realigned, its mark acts as a step mark of that polarization (see "Step
erasure"), and the decision at the reference that asked for the move holds as well.

``FRAME_DELAY_MAX = 8 + 4·FRAME_SHIFT_MAX`` covers the skew of 8 and two moves of 5
either way from both starting delays. The delay line of ``K`` beats, the records of
the slip decisions and egress count from the aligned beat, so none of them depends
on the delay range. ``K`` stays 55 beats and the reach ``R`` stays 52 beats (see
"Step erasure").

The relock time that a user can rely on is ``1,024 + 5·LANES`` symbols (1,104 at
16 lanes, 1,424 at 80 lanes). When the symbols of a polarization move by 1 to 5
while the machine is locked, and no header ends in that time after the move, lock
is kept and every payload symbol from that time after the move on leaves at its
own index, corrected and not erased by the move. The time adds up from the run of
10 agreeing references after the first moved one (704 symbols), the beats already
past the position search when the move is taken (5 beats), the interval of the marked
beat and the two references that settle the hold, and one interval that a
suspected move can still erase. The run length is the same at every offset, so the
time does not grow with the size of the move. It holds for a move that is not
realigned. A realigned move normally ends its erasure about four intervals after the
move (see "Realignment"). A header that ends inside the erasure is missed, and its
superframe is erased whole (see "Delivery").

A larger move, or one that the delay range cannot take, is not followed. Its
headers are missed, every superframe from the next header on is erased whole, lock
is lost after ``miss_limit`` headers, and the first superframe delivered again is
the one of the second header after the loss. Between the move and its next header
the references at the home position are random, and the doubt of the alignment
(see "Alignment doubt") erases them.

Each reference takes 11 two-bit comparisons and 11 run counters per tx polarization
(5 with ±2), and the search keeps 66 bits of errors and runs. The lane select of
every offset is made a step ahead, beside the select of the reference itself, so
the search step only compares, counts and picks. The one lane select left in it
takes the offsets that reach into the next beat, from its first five lanes. The
alignment keeps ``FRAME_DELAY_MAX`` symbols of each output and
selects from 29 positions per lane (17 with ±2).

Alignment doubt
~~~~~~~~~~~~~~~

After a move that has not been followed yet, the symbols at the home position are
data of other positions, and each reference matches the accepted rotation by chance
at one in four. An interval whose two references both match leaves at a wrong
position, so frame must see that its alignment is gone and erase until it is back.

Each tx polarization keeps, from the references at ``d = 0`` in lane order, the
errors of the two references before the latest one and whether each of the last
three differed from the one before it (a change). A reference is garbled when

* it and the reference before it are both changes and its error differs from the
  one two references back, so three references in a row carry three different
  errors, or
* it and the two references before it are all changes.

A single slip gives one change, and a single reference error gives two changes
that return to the old error, so neither is garbled. The history is cleared when the
position search asks for a move, because the references on either side of it sit at
different positions.

Doubt is a flag ``Q`` of the slip state, together with a trusted reference ``T`` and
a probation count ``P`` (all reset to 0). A decision of interval ``m`` outside doubt
and hold, with ``P = 0``, whose reference ``m + 1`` has a home run of at least 6 and
matches ``A`` sets ``T = m − 5``, the first of seven references in a row on ``A``. A
decision whose reference ``m + 1`` is garbled, or differs from ``A`` while ``P`` is
not 0, raises ``Q`` when it would not be a hold decision
without it (``H`` and ``Q`` clear, no mark in interval ``m`` and no move asked for at
reference ``m + 1``). Every interval from ``T + 1`` to ``m`` is then erased whole, as
far as it has not begun to leave. Under a step flag the hold does the erasing, and
``T`` is not updated, so a doubt raised after the hold has settled reaches back to
before the flag.

While ``Q`` is set every decision is a hold decision (see "Step erasure"), and it
settles only when the home run at reference ``m + 1`` has reached 3, so that four
references in a row agree. The decision that settles a doubt sets ``P`` to 8, and
every later decision outside hold takes 1 from it. A move that is asked for clears
``Q``, and the hold of its mark takes over. The decision at which a move is asked for also erases every
interval from ``T + 1`` to ``m``, as a raised doubt does, because a move found by the
search can follow references that matched by chance and raised no doubt. When the
lock machine does not take the move, the references stay garbled and raise ``Q``
again. The decision that raises ``Q`` counts one
erasure, as every decision that erases its interval whole does. A realigned move
(see "Realignment") erases from ``T + 1`` to its bound ``B`` instead.

So a move, followed or not, is erased from the last reference that is trusted
before it. A followed move (up to ±5) is realigned, or when that is not possible
released by the hold after the move, and an unfollowed one is released when four
home references agree again, normally after the lock machine has relocked.

On moved data four references agree by chance at about one reference in 64, and the
doubt then ends early. ``A`` takes the chance value and ``T`` stays where it was.
During the probation every reference that does not match ``A`` raises ``Q`` again
and erases back to the same ``T``, so the intervals released in between are erased
as well, because eight intervals have not begun to leave at 16 lanes and more. Moved
data passes the probation only when eight more references match by chance
(``4⁻⁸``). We end a doubt on a run of 3 rather than 10 to keep false doubts cheap,
and the retained ``T`` with the probation keeps that safe. A false doubt on an
aligned stream is raised again in the probation only by a reference error there
(about ``8·p``, 1.6%).

We take the reference error probability at the operating point as ``p = 2·10⁻³``
(QPSK at BER 10⁻³, where nearly every symbol error is to a neighbouring quadrant)
and the receiver slip probability per interval as ``s = 6.4·10⁻³`` (10⁻⁴ per
symbol). On an aligned stream a reference is garbled only after two events in
three references:

* two reference errors in a row to different quadrants, ``p²/2 = 2·10⁻⁶``,
* two reference errors two references apart, ``p² = 4·10⁻⁶``,
* a slip next to a reference error to a third quadrant, about ``s·p = 1.3·10⁻⁵``,
* two slips in consecutive intervals where the second does not turn back, about
  ``s²·2/3 = 2.7·10⁻⁵``.

That is about ``5·10⁻⁵`` per reference, or one false doubt per polarization in about
20 superframes. A false doubt erases the intervals from ``T + 1``, about six before
the event, to the home run of 3 after it, about 11 intervals (700 symbols), which is
under 0.06% of the payload. On moved data a reference is garbled with probability 3/8
by the first rule alone. The trusted reference lies in moved data only when the
seven references after the move all match ``A`` by chance, ``4⁻⁷`` (one move in
16,000).

A decision of aligned beat ``b`` is made in step ``b + 5``, while the output carries
aligned beat ``b + 5 − K``, so the erasure reaches back about ``49·LANES`` symbols
(12 intervals at 16 lanes, 61 at 80 lanes). On moved data no garbled reference in
the first 12 references after the move has a probability below
``(5/8)^12 = 4·10⁻³`` by the first rule alone and lower with the second. At 80
lanes, where the erasure reaches back 61 intervals, the probability is negligible.

Realignment
~~~~~~~~~~~

A move found by the search is asked for about ten references after it, while the
symbols between the move and the switch are still in the delay line at the old
alignment. Frame bounds the move between two references, erases the intervals that
may hold it, and sends the rest of those symbols out from the position where each
one now sits, at its own index.

**Switch.** The first aligned beat formed after the clock that takes a move of ``d``
on tx ``k`` (see "Position search") has the index ``s_b`` at lane 0. Its switch
position is ``a = s_b + c``, with ``c = d − (s_b mod 64)`` when ``d > 0`` and
``s_b mod 64 < d``, and ``c = 0`` otherwise. Lanes before ``c`` keep the delay
``d_k`` and lanes from ``c`` on take ``d_k − d``, so every aligned position from
``a`` on is at the new alignment. For ``d > 0`` the symbols with ``s`` from
``a − d`` to ``a − 1`` never arrive at the new alignment, and ``c`` keeps a
reference out of them. The mark of the move starts at lane ``c`` (lane 0 when the
move is not taken).

**Search up to the switch.** After a move is asked for, the references of tx ``k``
after the one that asked and before the mark of the move are left out of the
position search. They update no error, run or garbled history. While ``W`` is set
(see below), the slip decisions take their error at offset ``d`` as their reference
error. In the clock that takes the move, the home run becomes 3 and the
home error takes the error that offset ``d`` had at the request, while the other
runs stay 0. A home run of 3 stops the suspicion rule from erasing the intervals
after the switch, and the trusted reference still needs three more references at
the new alignment. A move that is not taken changes none of this.

**Bounds.** Each tx polarization keeps, for its last seven decisions, the error at
``d = 0`` of the reference that closed the decision (its home error) and whether the
interval decided held a step mark. At the decision of interval ``m`` whose reference
``m + 1`` asked for a move of ``d`` that was taken, references ``m − 9`` to
``m + 1`` all have the error ``e_d`` at offset ``d``. We take as bound ``B``

* the first reference from ``m − 6`` to ``m`` whose home error differs from
  ``e_d``,
* or, when an interval after it up to ``m`` holds a step mark, the latest such
  interval.

When references ``m − 6`` to ``m`` all have the home error ``e_d``, there is no
bound.

The move then lies at or before reference ``B``, and intervals from ``B + 1`` on
hold moved data. References before the move match at offset ``d`` only by chance,
and before the move the home error is the rotation that the references at ``d``
carry after it. The four references ``m − 9`` to ``m − 6`` ahead of ``B`` keep a
reference error or a slip just before the move from being taken for the move (see
"Limits"). The home errors are compared with ``e_d`` and not with ``A``, because the
doubt can leave ``A`` at a value that moved data matched by chance.

The move is realigned when ``B`` exists and a realignment range of tx ``k`` is free
(see below). The decision of interval ``m`` then

* erases intervals ``T + 1`` to ``B`` whole, in place of ``T + 1`` to ``m``,
* releases intervals ``B + 1`` to ``m`` with rotation ``e_d``, neither erased nor
  localized,
* sets ``A`` and ``e_last`` to ``e_d``, ``T`` to ``B`` and the realignment flag
  ``W`` (reset 0), and clears ``H``, ``Q``, ``u``, ``h`` and the erasure of the
  next interval, while ``P`` is kept,
* counts one erasure, and a slip when ``A`` changed.

A move that is not realigned, taken or not, is handled by the doubt and the hold as
described in "Alignment doubt" and "Step erasure".

**Decisions up to the switch.** While ``W`` is set, the decision of interval ``r``
at reference ``r + 1`` releases interval ``r`` with rotation ``A`` when
``e_last = A``, ``e = A``, the interval holds no step mark and it is not ambiguous.
Otherwise it is a hold decision, and ``W`` is cleared. These decisions replace the
rules of "Slip decisions" and "Alignment doubt" and leave ``T`` and ``P`` as they
are. The decision at the first reference at or after ``a`` is the last one made
this way, and it clears ``W``. The mark of a realigned move is no step mark, so
ordinary decisions carry on from there.

**Output.** Each tx polarization has two realignment ranges. A realigned move
fills a free one with ``f = 64·(B + 1)``, its switch position ``a`` and ``d``. The
range is free again when the output beat holding ``a − 1`` has left, and every
range is cleared in a clock in which the lock machine is not locked. A symbol of
tx ``k`` with ``s`` from ``f`` to ``a − 1`` leaves from aligned position ``s + d``
in place of ``s``, with the window bit of that position (see "Response moves") and
the rotation and erasure of its own slip decision. Of these symbols

* those with ``s`` from ``f`` to ``f + 4 + |d|`` are erased, because the equalizer
  mixes the two alignments for about 4.5 symbols either side of the move,
* for ``d > 0``, those with ``s`` from ``a − d`` to ``a − 1`` are erased, because
  the switch dropped them.

The decision that realigns is made while the output carries aligned beat
``b − 50`` for the aligned beat ``b`` that holds reference ``m + 1``, and ``f``
lies at most 447 symbols before the first symbol of beat ``b``, so at 10 lanes or
more no symbol of the range has left. At fewer lanes those that have left went out erased.

**Recovery.** For a move just ahead of reference ``M``, the first one at the new
position, the run at ``d`` reaches 10 at reference ``M + 10`` unless references
before ``M`` match at ``d`` by chance. ``B`` is then ``M + 3``, or ``M + 3 + j``
with probability about ``4^−j`` when the home references after ``M + 3`` match
``e_d`` by chance, and the erasure of the move ends ``5 + |d|`` symbols into interval
``B + 1``, about four intervals after the move. Chance matches at ``d`` ahead of
``M`` make the request earlier and ``B`` smaller, down to ``M``. The time that a
user can rely on stays the relock time of "Position search", which also holds for a
move that is not realigned.

**Cost.** Each line of the delay line carries the first five symbols of the next
aligned beat, the output stage keeps the last five of the beat before, and each
output lane selects among 11 positions. At 80 lanes that is 170 more bits per line
(2,906 for 2,736, 9,350 bits in all), 170 flip-flops and an 11-way select of 17 bits
on each of the 160 lanes, and the RAM keeps its one read and one write port. The
slip state of each polarization adds 26 bits and the output stage two ranges of 37
bits.

Slip decisions
~~~~~~~~~~~~~~

Each tx polarization has its own slip state: the accepted rotation ``A`` (shown as
``rotation``), the error ``e_last`` of the latest reference, the flag ``u`` and its
value at the decision before, whether the interval decided before held a weak
symbol, the flag ``h`` (a localized change waits for its third reference), the
hold flag ``H`` of the step erasure and the header agreement ``G`` of the delivery.
All of them reset to 0. They run whether or not the machine is locked, on the index
of the aligned beats.

For localization every symbol has the 9-bit key ``{rel, NOT jump}``. The smallest
key of an interval marks its candidate slip position, ties going to the lowest
``s``, and the offset ``k`` (0 to 63) of that symbol in its interval is kept with
the key. ``r1`` is the ``rel`` of the candidate and ``r2`` the smallest ``rel`` of
the other 63 symbols. A symbol is weak when ``rel < rel_thresh``. An interval is

* weak when ``r1 < rel_thresh``,
* single when it holds exactly one weak symbol and ``r2 ≥ r1 + loc_margin``
  (9-bit sum),
* ambiguous when it is weak and not single.

When reference ``m + 1`` arrives with error ``e`` (references of one beat are
taken in lane order), interval ``m`` is decided:

* ``dis = (e_last ≠ A)``, ``conf = dis AND (e = e_last)``, ``unc = dis AND NOT conf``,
  ``late = h AND (e ≠ A)``.
* With ``conf``, the slip is localized at ``k`` when all of these hold: interval
  ``m`` is single, intervals ``m − 1`` and ``m + 1`` are not weak, interval ``m + 1``
  holds no mark, ``u`` is 0, ``u`` was 0 at the decision before, and no jump lies
  near reference ``m`` apart from the candidate. Near means the last five symbols of
  interval ``m`` (offsets 59 to 63, the reference included) and the first five of
  interval ``m + 1``, the half width of the carrier window. Symbols with
  offset below ``k`` are corrected
  with ``A`` and the others with ``e_last``, and offsets ``k − erase_half`` to
  ``k + erase_half − 1`` within the interval are erased. A change that is not
  localized corrects every symbol of interval ``m`` with ``e_last`` and erases it,
  and it also erases interval ``m − 1`` whole, because a slip there can hide
  behind an error on reference ``m − 1``. ``A`` becomes ``e_last`` and the decision
  counts a slip.
* Without ``conf`` every symbol of interval ``m`` is corrected with ``A``.
* With ``late`` the change localized at the decision before is contradicted by
  its third reference. It may have been two reference errors with the same
  quadrant error, so interval ``m − 1`` is erased whole after all.
* The whole interval is also erased when ``unc`` is set (a lone disagreeing
  reference at its end), when ``u`` is set, when ``late`` is set, when the
  interval is ambiguous, or when a move is suspected without ``conf``. A slip and
  a slip back inside one interval leave both references agreeing, and the rule
  for ambiguous intervals is what catches it. Every decision that erases its
  interval whole counts an erasure.
* A move is suspected when, after reference ``m + 1`` has updated the runs of the
  position search, the run at ``d = 0`` is below 3 and the run at some other offset
  is longer than it. References of a moved stream match the accepted rotation by
  chance at one in four, so two of them in a row would let an interval of moved
  data leave. The offset where the pilots now sit builds its run from the move on
  and casts doubt on those intervals long before the move is taken. A decision
  with ``conf`` is left alone, so that a slip can still be localized. After an
  ordinary slip the home run is 3 again at the decision of the interval after the
  second following reference, so that interval is never erased by this rule. The
  rule costs about one more interval around a slip or a reference error, mostly
  the interval before it.
* Then ``u`` becomes ``unc OR (conf AND NOT localized) OR late``, ``h`` becomes
  ``localized`` and ``e_last`` becomes ``e``. The next interval is erased whole
  after a lone disagreeing reference, after a change that is not localized,
  because two consecutive reference errors with the same quadrant error look like
  a slip and a slip back, and after ``late``.

A hold decision (see "Step erasure") replaces the rules above, and so does a
decision of the realignment (see "Realignment").

Decisions of aligned beat ``b`` are made in step ``b + 5``, two steps after its
position search, because the localization of a beat takes three steps (segment
membership, then the lower and the upper levels of the merge trees). They are
still made before the first symbol of interval ``m − 1`` leaves in step
``b_first + K``, at the latest in step ``b_first + K − 1``. That is the step that reads
its record, and the erasure of interval ``m − 1`` reaches the output through the
erasures added there (see "Beat steps"). The decision of interval ``m`` itself
comes at least a step before its record is read. At 64 lanes or fewer interval ``m``
starts at least a beat after interval ``m − 1``, and at more lanes ``K`` is far longer
than the pipeline. A kept symbol that is not erased and meets the record of another
interval fails an assertion of the unit, which would catch a record written late.
At more than 64 lanes one beat can hold two references, so ``slip[k]`` and
``erased[k]`` carry a number (see "Status"), not a pulse.

Step erasure
~~~~~~~~~~~~

A beat flagged with ``i_side.step`` means that the carrier estimate may be wrong in
a way the references cannot follow, for example an estimate on an alias, which
turns the data by 90° per symbol, or an estimate restarting from zero. Its symbols
carry a step mark (see "Alignment"), and the marks act through the slip decisions
alone. The stream, the lock machine and the superframe position run on.

The decision of interval ``m`` is a hold decision when ``H`` or ``Q`` is set, when
interval ``m`` holds a mark, when a move is asked for at reference ``m + 1`` and not
realigned, or when it raises ``Q`` (see "Alignment doubt"). Here and below a mark is
a step mark or the mark of a move that is not realigned. A hold decision

* erases interval ``m`` whole and counts an erasure,
* settles when intervals ``m`` and ``m + 1`` hold no mark, no move is pending,
  ``e = e_last``, and either ``Q`` is clear or the home run at reference ``m + 1``
  has reached 3. ``A`` becomes ``e_last``, ``H`` and ``Q`` become 0, and the
  decision counts a slip when ``A`` changed,
* otherwise sets ``H``,
* sets ``u`` and ``h`` to 0 and updates ``e_last`` and the weak flag as an ordinary
  decision does. ``late`` erases interval ``m − 1`` as in an ordinary decision, but
  ``conf`` accepts no change.

From the interval that holds the first marked symbol, every interval is therefore
erased up to the first interval whose own reference and the next one come after
the last mark and agree. That pair of references fixes the rotation, whatever
happened under the flag, and payload leaves again from the interval after it. The
cost is the flagged time plus one to two intervals, and the position of the
superframe is kept.

The carrier path raises the flag a few beats after the first beat that it turns
(see the frequency estimator's "Step flag"), so a mark also reaches back. An aligned
beat that carries a step mark on either tx polarization, after an aligned beat that
carries none, is a rising mark. The mark of a move (see "Position search") does not
count here. With ``s_b`` the index of its lane 0, every
symbol of both tx polarizations with ``s`` from ``s_b − R·LANES`` to
``s_b + LANES − 1`` (modulo 65,536) is erased at the output, with

``R = K − 3``

that is 52 beats at 4 to 80 lanes (832 symbols at 16 lanes, 4,160 symbols at 80
lanes).
R is frame's delay from the oldest beat that a flag can still erase to the flagged
beat. The rising mark is seen in the step after its aligned beat is formed, and the
oldest beat still in the delay line then is the one ``R`` beats before it, so the
reach needs no longer delay line. The range runs to the end of the rising beat,
because the deskew puts up to ``FRAME_DELAY_MAX`` unflagged symbols ahead of the
first marked one in that beat, and a reference between them would leave them
outside every marked interval. A flag that comes at most ``R`` beats after the
beat holding the first turned symbol therefore leaves no turned symbol unerased.
The reach acts at the output alone and changes no slip state, and the hold decisions
run from the first marked interval as above. A rising mark counts one erasure on
both tx polarizations in the step in which it is seen, so every episode of erased
output shows in ``erased``. The monitor's symbol count (MON_ERASED) counts the
erased symbols themselves, the reach included. Every flag episode, including those
after a restart of the estimator, costs up to ``R·LANES`` more erased symbols ahead
of its first flagged beat. The range of a rising mark starts at the next beat to
leave, so the hardware keeps one range, and a new rising mark replaces it while
covering whatever was left of it.

Under the flag, frame guarantees the following on both tx polarizations. We call a
run of flagged input beats whose gaps are at most ``R`` beats an episode.

* Every symbol of a flagged input beat is erased.
* Every symbol of a gap inside an episode is erased.
* Of the symbols ahead of the first flagged input beat, at least the
  ``(R − 1)·LANES`` raw positions before it are erased (``R·LANES`` at
  ``LANES > FRAME_DELAY_MAX``). No symbol more than ``R·LANES + FRAME_DELAY_MAX``
  raw positions before it is erased by the reach.
* After the last flagged input beat, payload leaves again from the interval after
  the first interval whose own reference and the next one come after the last mark
  and agree, unless a slip decision of its own erases it.

A gap longer than ``R`` beats can release payload between two flagged beats, after
the two agreeing references that settle the hold.

This needs the flag on every beat whose carrier rotation is not constant from one
pilot to the next. An alias turns the data by the same multiple of 90° at
references 64 symbols apart, so two references agree on it and cannot see it.
Pilots find a single slip once the flag has dropped, but they cannot find a
rotation that still changes from symbol to symbol. The estimator also flags a step
that it follows at fast gain, because the receiver slips while its estimate lags.
A step below the step level of the estimator's innovation (179 MHz at the reset
values) is followed without a flag and left to the ordinary slip decisions.

Delivery
~~~~~~~~

The delivery flag ``D`` and the missed-header flag ``N`` (both reset 0) are updated
at the output in lane order. At ``s = 0``, ``D`` becomes 1 when the lock machine is
locked, else 0, and ``N`` becomes 1 when ``header_ok`` is 0 and ``G`` is 0 on either
tx polarization, else 0. ``G`` (reset 0) belongs to the slip state of each tx
polarization and takes ``e = e_last`` at every decision of interval 1, that is when
the references at ``s = 127`` and ``s = 191`` agree. That decision is made before
``s = 0`` of its superframe reaches the output. Every symbol with ``D = 1`` has
``keep = 1``, so a superframe is delivered whole or not at all.
Every symbol with ``N = 1`` is erased. When the lock machine is not locked while
``D`` is 1, the rest of the superframe is still delivered with every symbol erased.
Loss is judged in the beat of ``T_L``, which reaches the output before ``s = 0`` of
that superframe, so the superframe whose header ends lock is never delivered.

``N`` erases a delivered superframe whose own header was judged missed while the
machine stayed locked and whose references after the header disagree. Such a
superframe may have moved further than the position search covers, and the
references of a moved stream let about one interval in 16 through, so the
superframe is erased rather than left to the references. A moved stream still
gives agreeing references on both polarizations at about one superframe in 16. A
slip inside a header misses the header but leaves the references after it in
agreement, so it costs only what the slip decisions erase, and target 2 keeps the
other slips of that superframe.

The same timing applies to lock found. The header that takes the machine from
confirm to locked is judged before its own ``s = 0`` reaches the output, so the
first superframe delivered after hunt is the one whose header confirmed lock, from
its ``s = 0`` on. Its first kept beat is the output beat that holds ``s = 0``. Lanes
before ``s = 0`` in that beat have ``keep = 0``, and ``o_index`` is the ``s`` of lane
0 taken from the delay line, ``(65,536 − i) mod 65,536`` when ``s = 0`` falls in
lane i.

The output stage takes ``s`` of lane 0 from the delay line, except while ``D`` is 1
at the start of a beat. It then counts on by ``LANES`` from the previous beat,
because a new alignment can be set in hunt while the erased rest of a superframe
is still leaving. The index of the next beat is formed a step ahead for the record
lookup, from ``D`` at the end of the current beat and the index that each line of the
delay line stores for the line written after it, and it is registered for the next
step. The alignment reaches ``o_index`` once that superframe has
ended. The records of the slip decisions and the delivery use this ``s``.

Output symbols
~~~~~~~~~~~~~~

For a symbol with ``keep = 1`` the LLRs are corrected with the rotation of its slip
decision, and ``erase`` is the OR of the slip decision, ``N`` and lost lock.
An erased symbol carries zero LLRs. A symbol with ``keep = 0`` has zero LLRs and
``erase = 0``. ``o_index`` is defined only for beats with a kept symbol.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``lock``
     - the lock machine is locked
   * - ``lock_found``, ``lock_lost``
     - one-clock pulses on entering and leaving locked
   * - ``swapped``
     - tx X is taken from output Y
   * - ``pol_same``
     - one-clock pulse, both outputs hit on the same transmit polarization
   * - ``slip[k]``
     - per tx polarization (index 0 is tx X), the number of decisions of a step
       that accepted a change, 0 to 2, shown in the clock after the step (with
       ``o_valid``) and 0 in clocks with ``o_valid`` low
   * - ``erased[k]``
     - per tx polarization, the number of decisions of a step that erased their
       interval whole, plus 1 when a rising mark is seen in the step (0 to 3),
       with the timing of ``slip[k]``
   * - ``rotation[k]``
     - accepted rotation ``A``
   * - ``skew[k]``
     - header end position of tx k relative to the other, signed symbols

Every status field resets to 0.

Reset
~~~~~

``i_rst_n`` returns every state named above to its reset value and restarts the
beat count, so the raw position starts again at 0. The input, correlation history,
deskew and delay-line registers hold data only and are not reset, apart from the step
marks, which reset to 0 because a rising mark counts an erasure. Beats that
arrive while ``i_rst_n`` is low are not counted. Their data can reach only the
ignored hits, slip decisions taken long before any superframe is delivered, and
the first ``K`` output beats, which carry no kept symbol.

Limits
~~~~~~

A case the rules cannot decide is erased, so the slip patterns below are the ones
left. Each one leaves payload wrongly corrected and unflagged.

* A slip at a jump whose ``rel`` is at least ``loc_margin`` above that of the only
  weak symbol of its interval, when the neighbouring intervals hold no weak symbol
  and no other jump lies near the reference. The slip is localized at the weak
  symbol. A slip on a reference, or within five symbols of it, shows its jump near
  the reference, so it is corrected at the reference or its interval is erased
  whole, and it is never localized ahead of the reference.
* A slip and a slip back inside one interval where neither jump is weak, or where
  only one is and the other has a ``rel`` at least ``loc_margin`` above it.
  The jump record cannot single out such a pair from routine jumps, see below.
* Three consecutive reference errors with the same quadrant error.
* A quadrant rotation that builds up over many symbols without any jump decision,
  when it ends in an interval whose only weak symbol passes the margin.
* A rotation that still changes between pilots after the step flag has dropped,
  or one that changes from symbol to symbol more than ``R`` beats before the flag
  is raised.
* Moved data at a wrong position leaves unerased when the seven references after
  the move all match the accepted rotation by chance (about one move in 16,000), so
  that the trusted reference lies after the move, when no reference is garbled
  before the intervals of moved data have begun to leave (12 intervals at 16 lanes,
  61 at 80 lanes), or when a doubt ends by chance and eight more references match
  by chance. See "Alignment doubt" for the rates.
* A realigned move leaves data from before the move at the new position when
  references ``m − 9`` to ``m − 6`` all lie before the move (each matching at
  ``d`` by chance, ``4⁻⁴`` together) and a reference error or a slip gives one of
  the references from ``m − 6`` to the move another home error (about ``p + s``
  each). That is about ``3·10⁻⁵`` per move.
* A false move of the search on an aligned stream (see "Position search") is
  realigned when a recent reference error left a home error other than ``e_d``, so
  intervals ``B + 1`` to the switch leave at a wrong position unless the doubt
  raised after the switch reaches back to them (12 intervals at 16 lanes, 61 at 80
  lanes).
* Inside a realigned interval no slip is localized and the rule on nearby jumps is
  not applied, and intervals ``B + 1`` to ``m`` are not checked for ambiguity, so a
  slip that returns before the next reference leaves unflagged there.
* A cdc move that does not match the symbols (a move stated wrongly by cdc) is
  applied as stated. The data is then at a wrong position and is left to the
  doubt and the position search.

We looked at erasing an interval whose references agree but whose jump record
holds a jump and its return. Routine jumps are frequent. Away from zero offset φ̂
wraps once every (π/2)/(ω̂T) symbols, always in one direction, and near zero offset
it dithers about a quadrant boundary, giving pairs of opposite jumps. The float
model of the same algorithms on clean traffic at 11 dB and 20,000 ps/nm, with the
whole linewidth of 0.001 of the symbol rate on the transmit laser, gives the
following over four superframes and both polarizations (``jump_pairs.py`` in the
frame unit's testbench folder, arguments SNR, dispersion, offset, superframes and
seed):

.. list-table::
   :header-rows: 1

   * - offset, seed
     - jumps per symbol
     - intervals with two or more jumps
     - intervals with jumps of both signs
   * - 0 Hz, 3
     - 0.031
     - 42.2%
     - 42.1%
   * - +1 GHz, 1
     - 0.13
     - 100%
     - 0.72%
   * - −2.5 GHz, 2
     - 0.33
     - 100%
     - 0.07%

A rule on two jumps would erase every interval at an offset of 1 GHz or more. A rule
on two opposite jumps needs the sign of each jump, which the unwrap does not pass on,
and it would still erase about 42% of the payload near zero offset. Neither rule is
built, and a slip with its return inside one interval stays a limit of the frame
unit.

The test ``frame_moves`` (run by ``make test``) moves the stream of a locked frame
by −1, +1, −2 and +2 symbols, and by +2 with a flagged beat, and checks that lock is
kept, that no payload from the relock time after the move on is erased or wrong, and
that no wrong unflagged run is longer than two intervals. It then corrupts one
header with a reference error at ``s = 127`` and checks that its superframe is
erased whole while lock is kept, and puts a slip inside a header and checks that
its superframe is delivered.
``frame_moves_80`` runs the same at 80 lanes.

The test ``frame_moves_wide`` (run by ``make test``) moves the stream by −3, +3,
−4, +4, −5 and +5 symbols, and by −5 with a flagged beat, with the checks of
``frame_moves``. It then moves the stream by +6, which must not be followed, and
checks that superframe 3 is erased whole, that lock is lost once, at header 4,
and that superframe 6 is the first one delivered again. The wrong unflagged
symbols between that move and header 3 are counted and printed, not failed.
``frame_moves_wide_80`` runs +3, −4, +5, −5 with a flagged beat and −6 at 80 lanes.

The test ``frame_doubt`` (run by ``make test``) moves the stream by −3, +4, −5, +6
and −8 symbols and fails on any payload symbol that leaves wrong and unflagged,
anywhere. The moves of 3 to 5 must be followed as in ``frame_moves``, and those of 6
and 8 must erase superframe 3 whole and relock as in ``frame_moves_wide``. A last
case places a move of −3 where the two references after it match the accepted
rotation by chance on both polarizations (on tx X alone when no such place comes
first), which the earlier rules let through. ``frame_doubt_80`` runs +3, −4, +5, −6,
+8 and a chance case of +4 at 80 lanes.

The test ``frame_realign`` (run by ``make test``) moves the stream by −1, +1, −2,
+3, −4, +4, −5 and +5 symbols, at lanes 0, 7, 9 and ``LANES − 1`` of the input
beat. For each move it works out ``B`` from the references of its own stimulus by
the rules of "Realignment", with ``A`` taken before the move. It fails on any wrong
unflagged payload symbol anywhere, on a payload symbol of the settle window that is
not erased, and on any erased payload symbol from the end of the settle window to
the end of the next superframe, apart from the ``d`` symbols that the switch of a
move of ``d > 0`` drops. ``frame_realign_80`` runs −1, +2, −3, +4, −5 and +5 at
lanes 0, 33, 40 and 79 at 80 lanes. The moves of ±6 and 8 and the case of two
references matching by chance stay in ``frame_doubt``.

The test ``frame_cdc_moves`` (run by ``make test``) drives ``i_side.move`` with moves
of ±1 to ±4 at lanes 0, 7, 9 and ``LANES − 1``, while the channel moves the symbols
by the same amount at that symbol and garbles the nine symbols around it as the
equalizer would. It fails on any wrong unflagged payload symbol, on a loss of lock,
on a window with fewer than six erased payload symbols per polarization, and on any
payload erased from three intervals after the move on. A last case makes three moves
of +4, 2,000 symbols apart, so that the third leaves the delay room. It checks that
lock is lost exactly once, that no wrong symbol leaves unflagged, that superframe 3
is not delivered and that superframe 4 is. ``frame_cdc_moves_80`` runs six single
moves at 80 lanes, at lanes 0, 40, 79 and ``LANES − 1``, and the same last case.

The test ``frame_pilot_slip`` (run by ``make test``) places a slip with a reliable
jump (``rel`` 200) on a reference of tx X, with a weak symbol 26 symbols ahead of
it, and one three symbols ahead of a reference of tx Y, with a weak symbol 30 ahead
of that. Both would be localized at the weak symbol without the rule on nearby
jumps. The test compares every symbol with the test's own model of these rules and
checks that no payload is erased in the second interval after the one holding the
slip.
``frame_pilot_slip_80`` runs the same at 80 lanes.

The test ``frame_patterns`` (run by ``make test``) produces three patterns at the
edge of these limits and checks that every symbol they would leave rotated is
erased: a slip at ``rel = rel_thresh + 1`` with a weak symbol at ``rel`` 10 in its
interval, two alike reference errors closing an interval with one weak symbol,
and a slip and slip back at ``rel`` 10 and ``rel_thresh + 1``. It checks a weak
slip beside them that is still localized. The same test then sets ``loc_margin`` to
45 and places two weak slips, at ``rel`` 5 and 6, each in an interval whose
runner-up has ``rel`` 50. The first must be localized and the second erased with
its whole interval.

The test ``frame_reach`` (run by ``make test``) turns the data by 90° per symbol for
3,001 symbols or ``R + 70`` beats and one symbol, whichever is longer, as an
aliasing step does, so that the data ends one quadrant on,
and raises the flag exactly ``R`` beats after the beat that holds the first turned
symbol. The turn starts where every reference carries rotation 0, so that no slip
decision erases the turned data and only the reach covers it. With the flag one beat
later (``+alias_lag=53``) the test fails on the first turned symbols, as it should.
A second case drops the flag for one or two beats at a time, so that rising marks
follow each other every five beats while the range of the one before is still
leaving. It checks that every turned payload symbol is erased, that nothing is
erased from two agreeing references after the last flagged beat on, and that
``erased`` counts every rising mark along with the erasing decisions. It also runs
the alias and foe restart cases with the reach.
``frame_reach_80`` runs the same at 80 lanes.
