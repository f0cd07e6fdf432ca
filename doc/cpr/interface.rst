Louth-CPR interface specification
=================================

Louth-CPR is a carrier phase recovery block for the two polarizations of a
coherent receiver. Every clock it can take one beat of ``LANES`` symbols per
polarization, estimate the carrier phase of every symbol, and present the
derotated symbols, their hard decisions and their phases. This document
defines what is seen at the ports and in the registers, bit for bit, so that
the block can be verified from it alone. The internal structure is described
in the architecture document.

Throughout, symbol ``k`` of a polarization is lane ``k mod LANES`` of the beat
``k div LANES``, counted from the first beat accepted after reset. Lane 0 is
the earliest symbol of a beat.

Parameters
----------

=============== ======= ================================================================
Parameter       Default Meaning
=============== ======= ================================================================
``LANES``       128     Symbols per polarization per beat, a power of two from 4 to 128.
``HAS_ML``      1       Stage-2 maximum-likelihood refinement is built.
``HAS_CROSS``   1       The 32QAM and 128QAM slicers are built.
``HAS_TRACKER`` 1       The frequency tracker and NCO are built.
=============== ======= ================================================================

The shipped builds are the default build and the three builds with exactly one
of ``HAS_ML``, ``HAS_CROSS`` and ``HAS_TRACKER`` set to 0.

Ports
-----

All ports are synchronous to ``clk``. ``P`` is the polarization index (0 or 1)
and ``L`` the lane index. Symbol arrays are packed as
``[POLS-1:0][LANES-1:0]`` of the packed structures of ``lth_pkg``, with the
real part in the upper half.

=================== ===== ============================== =========================================
Port                Dir   Width                          Meaning
=================== ===== ============================== =========================================
``clk``             in    1                              Core clock, 480 MHz
``rst_n``           in    1                              Active-low reset, asynchronous assert,
                                                         synchronous release
``in_valid``        in    1                              A beat is presented this cycle
``in_sym``          in    2 x LANES x (10 + 10)          I and Q, signed two's complement
``in_pilot``        in    2 x LANES                      The symbol is a pilot
``in_frame_start``  in    1                              Lane 0 of this beat starts a frame
``out_valid``       out   1                              A beat is presented this cycle
``out_sym``         out   2 x LANES x (10 + 10)          Derotated symbol, signed, within +/-511
``out_dec``         out   2 x LANES x (5 + 5)            Hard decision, odd level per axis
``out_phase``       out   2 x LANES x 14                 Phase applied to the symbol, binary angle
``out_pilot``       out   2 x LANES                      ``in_pilot`` of the same symbol
``out_frame_start`` out   1                              ``in_frame_start`` of the same beat
``paddr``           in    12                             APB4 address (byte address)
``psel``            in    1                              APB4 select
``penable``         in    1                              APB4 enable
``pwrite``          in    1                              APB4 write
``pwdata``          in    32                             APB4 write data
``pstrb``           in    4                              APB4 write strobes
``pprot``           in    3                              APB4 protection, ignored
``prdata``          out   32                             APB4 read data
``pready``          out   1                              Always 1
``pslverr``         out   1                              Error response
``irq``             out   1                              Level interrupt, ``|(STATUS & IRQ_MASK)``
=================== ===== ============================== =========================================

Flow and latency
----------------

A beat is accepted in every cycle in which ``in_valid`` is 1. There is no
backpressure. ``in_valid`` may stay low for any number of cycles, and such a
gap changes no value at the outputs.

The block emits every accepted beat exactly once and in order, with
``out_valid`` set for one cycle. Because the two estimation windows are centered,
the output of beat ``n`` depends on input beats up to ``n+2``. The latency rule
is:

  Beat ``n`` is presented at the outputs exactly ``LATENCY - 2`` cycles after
  the cycle in which input beat ``n+2`` is accepted.

``LATENCY`` is 54 in every build and every mode, and is readable in the
``TIMING`` register. With continuous input every beat leaves ``LATENCY``
cycles after it was accepted. The last two beats before a gap wait for the gap
to end. ``out_valid`` is 0 in every cycle that presents no beat, and the data outputs
are then undefined. ``out_frame_start`` is 0 from reset until the first beat is
presented and then holds the flag of the last beat presented.

Reset
-----

``rst_n`` is asserted asynchronously and must be released synchronously to
``clk`` by a reset synchronizer outside the block. While it is low the block
ignores ``in_valid``, and ``out_valid``, ``out_frame_start`` and ``irq`` are 0.
APB transfers are refused: an access phase in reset ends in its first cycle
with ``pready`` at 1 and ``pslverr`` at 1, and a write stores nothing.
``prdata`` is 0 in every cycle of reset, and ``pslverr`` is 0 outside an access
phase. In the first cycle after release the block accepts an input beat and an
APB transfer.

Reset returns all state to its reset value: the configuration (shadow and
active copies), the counters and status, the tracker (``base``, integrator,
measurement queue, lock), the unwrapper carries, the slip corrector, and every
window. Beats in flight at reset are lost. After reset the block behaves as if
it had just been powered on. There is one clock domain, so there is no partial
reset.

Arithmetic conventions
----------------------

All arithmetic below is on unbounded integers unless a width is given.
``a >>> s`` is an arithmetic shift right, that is ``floor(a / 2**s)``.
``wrapB(a)`` is ``a`` reduced modulo ``2**B`` into ``[-2**(B-1), 2**(B-1))``.
``round`` in a constant table means nearest, halves away from zero.

Angles are binary angles. An A24 angle has ``2*pi = 2**24``, an A18 angle
``2**18``, and the output phase is 14 bits, ``2*pi = 16384``. Symbol values
inside the block carry 4 fraction bits (one LSB of an input symbol is 16).

CORDIC
~~~~~~

Every CORDIC uses the angle constants
``atan_i = round(atan(2**-i) * 2**24 / (2*pi))`` for ``i = 0 .. 15``:

  2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
  10430, 5215, 2608, 1304, 652, 326, 163, 81

and the gains ``K_n = prod_{i<n} sqrt(1 + 2**(-2*i))`` (``K_12``, ``K_14``,
``K_15``, ``K_16`` are all 1.64676 to six digits). A CORDIC has a number of
iterations ``n`` and a number of appended fraction bits ``G``: its inputs are
multiplied by ``2**G`` first. The datapath is wide enough that nothing overflows.

Vectoring CORDIC ``vec(X, Y; n, G)``:

1. ``x = X * 2**G``, ``y = Y * 2**G``, ``z = 0``.
2. Fold: if ``x < 0``, then ``x = -x``, ``y = -y``, ``z = 2**23``.
3. For ``i = 0 .. n-1``: if ``y >= 0``, then
   ``(x, y, z) = (x + (y >>> i), y - (x >>> i), z + atan_i)``, else
   ``(x, y, z) = (x - (y >>> i), y + (x >>> i), z - atan_i)``. Both new values
   are computed from the old ``x`` and ``y``.
4. The results are the angle ``wrap24(z)`` and the magnitude ``x``.

The sequence of directions taken in step 3, and the fold, are the CORDIC's
direction bits.

Rotation CORDIC ``rot(X, Y, t; n, G, F)`` turns ``(X, Y)`` by the A24 angle
``t`` (positive is counter-clockwise):

1. ``x = X * 2**G``, ``y = Y * 2**G``, ``z = wrap24(t)``.
2. Fold, only where ``F`` is set: if ``z < -2**22`` or ``z >= 2**22``, then
   ``x = -x``, ``y = -y``, ``z = wrap24(z - 2**23)``.
3. For ``i = 0 .. n-1``: if ``z >= 0``, then
   ``(x, y, z) = (x - (y >>> i), y + (x >>> i), z - atan_i)``, else
   ``(x, y, z) = (x + (y >>> i), y - (x >>> i), z + atan_i)``.
4. The result is ``(x, y)``, carrying ``G`` more fraction bits than the input.

Normalization
~~~~~~~~~~~~~

``sb(v)`` is the number of magnitude bits of a two's complement value:
``bitlength(v)`` for ``v >= 0`` and ``bitlength(-v - 1)`` for ``v < 0``.
``norm(X, Y; B)`` shifts a vector so that its larger component has exactly
``B`` magnitude bits. With ``e = max(sb(X), sb(Y)) - B``, the result is
``(X >>> e, Y >>> e)`` when ``e >= 0`` and ``(X * 2**-e, Y * 2**-e)`` when
``e < 0``. The zero vector stays zero. Only the direction of a normalized
vector is used.

Datapath
--------

The following defines, for every accepted symbol, the values at the outputs.
Every per-symbol step uses the configuration of that symbol's beat (see
`Configuration commit`_). A window sum for symbol ``n`` uses the window length
of symbol ``n`` and the terms as each was computed under its own beat's
configuration. Terms of symbols before the first symbol after reset are zero.
Windows run across frame starts and across gaps.

NCO
~~~

Each beat ``k`` has a base ``base(k)`` (24 bits) and a frequency word ``W(k)``
(signed 16 bits, A24 per symbol), produced by the tracker below. After reset
``base(0) = 0``, and ``base(k+1) = (base(k) + LANES * W(k)) mod 2**24``. The
NCO angle of lane ``i`` of beat ``k`` is
``nco(k, i) = (base(k) + i * W(k)) mod 2**24``. In a build without the tracker,
``base`` and ``W`` are always 0.

Stage 1
~~~~~~~

For each symbol ``x = (I, Q)`` of each polarization:

1. Polar form: ``(a, r) = vec(I, Q; 14, 8)``, except that ``I = Q = 0`` gives
   ``a = 0`` and ``r = 0``.
2. Fourth-harmonic angle: ``h = (a - nco) mod 2**22``. Four times the angle
   ``a - nco`` is the A24 angle ``4 * h``, so ``h`` is the fourth-harmonic
   angle with ``2*pi = 2**22``. It splits into a table index ``u`` and a signed
   remainder ``e``:

     ``u = ((h + 2**13) >>> 14) mod 256`` and
     ``e = ((h + 2**13) mod 2**14) - 2**13``,

   so that ``h = (u * 2**14 + e) mod 2**22`` and ``-2**13 <= e < 2**13``.
3. Remainder in radians: ``d = (e * 201 + 2**9) >>> 10``. This is the
   remainder ``e * 2*pi / 2**22`` in radians times ``2**17``, with ``pi``
   taken as ``201 / 64``, and ``-1608 <= d <= 1608``.
4. Table: ``cosT(u) = round(4095 * cos(2*pi*u/256))`` and
   ``sinT(u) = round(4095 * sin(2*pi*u/256))``, each in ``[-4095, 4095]``.
5. First-order correction, which turns the table point by ``d * 2**-17``
   radians:

     ``C = (cosT(u) * 2**17 - sinT(u) * d + 2**16) >>> 17`` and
     ``S = (sinT(u) * 2**17 + cosT(u) * d + 2**16) >>> 17``.

   Both lie in ``[-4095, 4095]`` for every ``h``.
6. Weight: ``w = WEIGHT[min(31, r >>> (RSHIFT + 8))]``, signed 8 bits.
7. Term: ``T = ((w * C + 2) >>> 2, (w * S + 2) >>> 2)``. Each component
   lies in ``[-131040, 131040]`` and fits 18 bits.

The angle of ``(C, S)`` is within 3.0e-4 rad of ``2*pi*h / 2**22`` for every
``h``, which is 0.19 LSB of the 14-bit output phase once divided by four, and
its magnitude is within 0.04% of 4095. For a symbol of magnitude 50 input
LSBs or more, the polar angle ``a`` of step 1 is within 0.76 output LSB of
the exact argument.

For symbol ``n`` with ``h1 = (N1 - 1) / 2``, the window sum is
``S1(n) = sum of T(k) for k = n - h1 .. n + h1`` (each component fits 26 bits).
With ``JOINT`` set, ``F(n) = S1_pol0(n) + S1_pol1(n)`` for both polarizations.
Otherwise ``F(n) = S1(n)`` of the symbol's own polarization.
Then ``(Fx, Fy) = norm(F; 14)`` and ``A = vec(Fx, Fy; 12, 2)`` angle, with
``A = 0`` for the zero vector. The stage-1 phase is the A18 angle

  ``theta1(n) = wrap16((A + 128) >>> 8)``,

which lies in ``[-2**15, 2**15)``, a quarter turn being ``2**16``.

Unwrapper
~~~~~~~~~

Each polarization has its own serial unwrapper over the stream of its
``theta1`` (in joint mode both streams carry the shared value):

  ``d = theta1(n) - theta1(n-1)``;
  ``q(n) = +1`` if ``d < -2**15``, ``-1`` if ``d >= 2**15``, else ``0``;
  ``m(n) = (m(n-1) + q(n)) mod 4``.

At the boundaries, a difference of exactly ``-2**15`` gives no step and a
difference of exactly ``+2**15`` gives ``-1``. Before the first
symbol after reset ``theta1 = 0`` and ``m = 0``. The unwrapped stage-1 phase
is the A18 angle ``U(n) = (theta1(n) + m(n) * 2**16) mod 2**18``. Toggling
``JOINT`` never resets the chains.

Frequency tracker
~~~~~~~~~~~~~~~~~

The slope of beat ``k >= 1`` sums the beat-to-beat advance of ``U`` on the
lanes ``J = {0, LANES/4, LANES/2, 3*LANES/4}`` of both polarizations:

  ``Delta(k) = sum over p in {0,1}, j in J of wrap18(U_p(k, j) - U_p(k-1, j))``.

``Delta(0) = 0`` (the first beat has no predecessor), and ``Delta(k) = 0`` for
``k < 0``. The loop uses the slope of ``D = 32`` beats earlier. For each beat
``k`` in order, with that beat's ``TRK_EN``, ``KI``, ``KP`` and ``PRELOAD``:

1. If beat ``k`` is the marked beat of a commit that carries a preload request:
   ``I = PRELOAD * 2**16`` and ``W(k) = PRELOAD``, and steps 2 and 3 are
   skipped.
2. If ``TRK_EN``: ``I = sat32(I + ((Delta(k - D) * 2**16) >>> KI))``.
3. ``p = (Delta(k - D) * 2**16) >>> KP`` if ``TRK_EN`` and ``KP != 0``,
   else ``p = 0``. Then ``W(k) = sat16((I + p) >>> 16)``.

``I`` is a signed 32-bit integrator, 0 after reset. ``sat32`` and ``sat16``
clamp to the signed range of that width. A clamp in step 2 or 3 sets the
sticky status bit ``TRK_SAT``.

The tracker is built for a residual offset within +/-100 MHz after the
coarse estimation upstream. At 61.44 GBaud that is ``|W| <= 27307``, well
inside the 16-bit range of ``W``.

The lock detector averages the slopes that the loop uses over blocks of 256
beats. A slope ``Delta(j)`` is measured when ``j >= 1``, that is when it was
computed from two accepted beats. ``Delta(0)`` and the 32 zero entries that fill
the queue after reset are not measured. The detector keeps a signed sum and a
count, both 0 after reset, and ``LOCK``, also 0 after reset. For each beat ``k``
in order, with that beat's configuration:

1. If ``TRK_EN`` is 0, or beat ``k`` is the marked beat of a commit that
   carries a preload request, the sum and the count return to 0 and
   ``LOCK = 0``.
2. Otherwise, if ``k - D >= 1``, ``sum = sum + Delta(k - D)`` and
   ``count = count + 1``. When the count reaches 256, ``LOCK`` becomes 1 if
   ``|sum >>> 8| <= LOCK_THR`` and 0 if not, and the sum and the count return
   to 0.
3. Otherwise the popped slope is not measured, and the sum, the count and
   ``LOCK`` are unchanged.

A beat that takes ``LOCK`` from 1 to 0 sets the sticky status bit
``TRK_UNLOCK``. Because ``-2**20 <= Delta < 2**20``, the sum fits in 29 bits,
signed.

The reset value of ``LOCK_THR`` is chosen for ``LANES = 128``. The block sum
telescopes to the phase change of the 8 tap lanes over 256 * 128 = 32768
symbols. With the random walk of step variance ``2*pi*dnu*T`` at the largest
linewidth of the operating points (1e-4), one lane moves by
sqrt(32768 * 2*pi * 1e-4) = 4.54 rad rms over a block, which is 189,000 A18
units, or 1.51e6 for the 8 lanes. The block average ``sum >>> 8`` then has a
standard deviation of about 5,900, and 30000 is about 5 standard deviations.
It stands for a residual offset of 30000 / (8 * 128) A18 units per symbol,
about 6.9 MHz at 61.44 GBaud, well below a loop that has not pulled in (an
offset of +80 MHz gives a block average of about 350,000). The block average
of a given offset scales with ``LANES``, so in narrower builds the same value
stands for a larger offset (55 MHz at ``LANES = 16``). Software scales it as
given in `Tracker gains and lock threshold`_.

With the loop closed at zero offset (``KI = 11``, ``KP = 7``) and 32 blocks per
point, ``make -C dv/cpr/model test`` measures these block averages at
``LANES = 128``:

=============================== ================== =======================
Operating point                 Standard deviation Largest ``|sum >>> 8|``
=============================== ================== =======================
16QAM, 18.4 dB, 1e-4, N1 17     5250               12914
32QAM, 20.8 dB, 2.3e-5, N1 61   1916               3333
64QAM, 24.5 dB, 1.3e-5, N1 51   1319               2906
128QAM, 26.6 dB, 1.7e-6, N1 221 384                789
=============================== ================== =======================

Stage 2
~~~~~~~

For each symbol ``x`` of beat ``n``, lane ``i``:

1. NCO removal: ``y = rot(I, Q, -nco(n, i); 16, 10, fold)``, then each
   component is rounded to 4 fraction bits: ``y = (y + 32) >>> 6``.
2. Stage-1 derotation: ``x1 = rot(y, -theta1 * 64; 12, 2, no fold)``, then
   ``x1 = (x1 + 2) >>> 2``.
3. Decision ``d = slice(x1, DS12)`` with the scaled spacing
   ``DS12 = (SPACING * 11108 + 2**11) >>> 12``.
4. Term ``t = conj(d) * y * j**m``, where ``m`` is the symbol's unwrap quadrant
   and ``j**m`` turns by ``m`` quarter turns: ``(a, b) * j = (-b, a)``.

For symbol ``n`` with ``h2 = (N2 - 1) / 2``,
``S2(n) = sum of t(k) for k = n - h2 .. n + h2``, turned back by the symbol's
own quadrant: ``S2'(n) = S2(n) * j**(-m(n))``. With ``JOINT`` set,
``V(n) = S2'_pol0(n) + S2'_pol1(n)`` for both polarizations, otherwise
``V(n) = S2'(n)``.

The paired CORDIC takes ``(Vx, Vy) = norm(V; 16)`` and computes
``vec(Vx, Vy; 15, 3)``, giving the angle ``P`` (A24). The same fold and the same
direction bits turn ``y`` clockwise by ``P``: ``y`` is scaled by ``2**2``, negated
where the fold applies, and at iteration ``i`` turned by ``(x + (y >>> i),
y - (x >>> i))`` where the vectoring took ``y >= 0`` and by
``(x - (y >>> i), y + (x >>> i))`` otherwise. The result, rounded back to 4
fraction bits by ``(v + 2) >>> 2``, is ``x2``.

The paired CORDIC has no zero-vector rule. A window of zero-amplitude symbols
gives ``V = 0``, for which the iterations run as written and ``P`` is the sum of
all angle constants.

In a build without the ML stage, ``x2 = x1`` and ``P = theta1 * 64``.

Output
~~~~~~

For each symbol:

1. Gain: each component of ``x2`` gives ``sat511((v * 6042 + 2**17) >>> 18)``,
   where ``sat511`` clamps to ``[-511, 511]``. This is ``x_g``.
2. Quadrant: ``x_m = x_g * j**(-m)``.
3. Slip: ``out_sym = x_m * j**(-s)``, with ``s`` from the slip corrector.
4. ``out_dec = slice(16 * out_sym, SPACING)``.
5. ``out_phase = ((nco + P + (m + s) * 2**22 + 2**9) >>> 10) mod 2**14``.

Slicer
~~~~~~

``slice(v, DS)`` decides each component ``c`` of ``v`` (4 fraction bits)
against the thresholds ``2 * j * DS`` for ``j = -5 .. 5``. With ``cnt`` the number
of thresholds that ``c`` is greater than or equal to, the level is
``2 * cnt - 11``, clamped to ``+/-Lmax``: 3 for 16QAM, 5 for 32QAM, 7 for
64QAM and 11 for 128QAM. A value on a threshold takes the upper level.

32QAM and 128QAM remove the corners of the square grid. When both levels fall
in a removed corner (both magnitudes 5 for 32QAM, both at least 9 for
128QAM), the component with the smaller magnitude ``|c|`` is pulled in to the
largest level inside the corner (3 for 32QAM, 7 for 128QAM), keeping its sign.
When the magnitudes are equal the imaginary level is pulled in.

Slip corrector
~~~~~~~~~~~~~~

Each polarization has its own corrector with state ``s`` (2 bits), a run
length and a run value, all 0 after reset. Pilots are compared only after the
first accepted beat with ``in_frame_start`` set. Before it, ``s``, the run and
the pilot index stay 0 and no pilot, pilot error or slip is counted.

The pilot index counts pilots from a frame start. The first pilot at or after
lane 0 of a frame-start beat has index 0, and the pilot with index ``c`` is
compared with ``PILOT_SEQ[c mod 64]``. Every pilot advances the index,
whether it is compared or not. An entry ``e`` stands for the QPSK point
in quadrant ``e``. The quadrant of a value is 0 for ``re >= 0, im >= 0``, 1 for
``re < 0, im >= 0``, 2 for ``re < 0, im < 0`` and 3 for ``re >= 0, im < 0``.

The pilots of a beat are taken in lane order, at most eight per polarization.
For each, with the current ``s``:

1. ``err = (quadrant(x_m) - s - PILOT_SEQ[index]) mod 4``.
2. If ``err = 0`` the run length returns to 0. Otherwise, if the run length is
   nonzero and ``err`` equals the run value, the run length increments, and if
   not, the run length becomes 1 and the run value ``err``.
3. When the run length reaches ``VOTE`` or more, ``s = (s + err) mod 4``, the run length
   returns to 0, and the slip counter and the sticky status bit ``SLIP`` are
   set as below.

A symbol's ``s`` is the value after all pilots at lanes up to and including its
own. Pilots beyond the eighth of a beat are passed to ``out_pilot`` but not
compared or counted, and set the sticky status bit ``PILOT_DENSE``. Pilot
spacing below 16 symbols is outside the input contract. The state carries into
the next beat.

Statistics
~~~~~~~~~~

Per polarization, 32-bit counters that saturate at ``2**32 - 1``: ``SLIP_CNT``
counts corrections, ``PILOT_CNT`` compared pilots, and ``PILOT_ERR``
compared pilots with ``err != 0``. An event that meets a counter already at
``2**32 - 1`` sets the sticky status bit ``CNT_SAT``. ``VAR`` saturates
without setting it.

The phase-error monitor uses lane 0 of every beat of each polarization. With
``o = out_sym`` and ``d = out_dec``, the cross product
``c = d.re * o.im - d.im * o.re`` is squared and accumulated over
``2**VAR_LOG2`` beats. At the end of each such period the sum, saturated to 32
bits, is copied to ``VAR`` and the accumulator restarts. ``VAR`` divided by
``2**VAR_LOG2`` and by the mean ``|d|**2 * |o|**2`` estimates the variance of
the phase error in radians squared.

Build options
~~~~~~~~~~~~~

Without ``HAS_ML``, stage 2 is reduced as stated above, and ``N2`` has no
effect, is not checked on a write and reads 0. Without ``HAS_CROSS``, ``MOD``
values 1 and 3 are refused. Without ``HAS_TRACKER``, ``base`` and ``W`` are 0,
``MODE.TRK_EN`` reads 0 and a write of 1 to it is refused, and the registers
``LOOP``, ``PRELOAD``, ``LOCK_THR`` and ``FREQ`` are unmapped.
``CTRL.PRELOAD`` then reads 0 and ignores writes.

Configuration commit
--------------------

The configuration registers are shadows. Software writes them and then sets
``CTRL.COMMIT``. The commit is taken by the first beat accepted with
``in_frame_start`` set, in a cycle ``t`` such that no earlier marked beat is
still inside the block. A marked beat is inside the block from the cycle it is
accepted up to and including the cycle in which it is presented at the
outputs. The taking beat becomes the marked beat of the commit. In cycle ``t``
the shadows, as they stand at the start of cycle ``t``, are copied to the
active configuration, and ``CTRL.COMMIT`` and ``CTRL.PRELOAD`` clear. The
marked beat and every later beat, on both polarizations, use the new
configuration everywhere, and every earlier beat uses the old.

The weight table and the pilot sequence are shadowed and committed in the same
way. The shadowed fields are ``MODE``, ``WINDOW``, ``SLICER``, ``LOOP``,
``PRELOAD``, ``LOCK_THR``, ``VOTE``, ``WEIGHT``, ``PILOT_SEQ`` and
``CTRL.PRELOAD``. ``IRQ_MASK`` and ``VAR_CTRL`` act at once.

Status and counters change at fixed points, counted from the cycle in which
the beat is accepted (cycle 0). ``FREQ`` and its ``LOCK`` bit change at the end
of cycle 1, and ``TRK_SAT`` and ``TRK_UNLOCK`` at the end of cycle 2. The
counters, ``VAR``, and the status bits ``SLIP``, ``CNT_SAT`` and
``PILOT_DENSE`` change at the end of the cycle in which the beat is presented
at the outputs. The ``VAR`` period counts output beats and ends with the beat
that brings the count to ``2**VAR_LOG2`` (or beyond, after ``VAR_LOG2`` was
lowered).

Where two requests meet:

================================================ ==========================================
Case                                             Outcome
================================================ ==========================================
APB write to a shadow in the commit cycle ``t``  The copy takes the old value, the write
                                                 lands in the shadow for the next commit
Write of ``CTRL.COMMIT = 1`` in cycle ``t``      The current commit is taken, and a new one
                                                 is pending
Frame start while a marked beat is inside        Not taken, the commit stays pending
Write to a shadow while a commit is pending      Lands in the shadow, and is copied if the
                                                 write completes before cycle ``t``
Counter read in the cycle it changes             Returns the value before the change
``CTRL.CLEAR_STATS`` in a cycle with an event    The clear wins, the event is not counted
STATUS write-one-to-clear with a new event       The new event wins, the bit stays 1
VAR read in the cycle of its update              Returns the previous value
``VAR_CTRL`` write while a beat is presented     That beat's period check uses the old
                                                 ``VAR_LOG2``
================================================ ==========================================

Registers
---------

APB4 with no wait states. Only full-word accesses exist. An access with
``paddr[1:0] != 0``, a write with ``pstrb != 4'b1111``, a write to a read-only
register, a write of an illegal value, and any access to an unmapped address
complete with ``pslverr = 1``. Such a write changes nothing, and such a read
returns 0. Reserved bits read 0 and ignore writes. A write takes effect at
the end of its access cycle, and a read returns the value at the start of it.

======= ================ ====== ==================================================
Offset  Register         Access Fields
======= ================ ====== ==================================================
0x000   ``ID``           RO     ``0x4C544843``
0x004   ``BUILD``        RO     [0] ``HAS_ML``, [1] ``HAS_CROSS``,
                                [2] ``HAS_TRACKER``, [31:16] ``LANES``
0x008   ``TIMING``       RO     [7:0] ``LATENCY``, [15:8] ``D`` (32)
0x010   ``CTRL``         RW     [0] ``COMMIT``, [1] ``PRELOAD``,
                                [8] ``CLEAR_STATS``
0x014   ``MODE``         RW     [1:0] ``MOD``, [4] ``JOINT``, [8] ``TRK_EN``
0x018   ``WINDOW``       RW     [7:0] ``N1``, [21:16] ``N2``
0x01C   ``SLICER``       RW     [13:0] ``SPACING``, [18:16] ``RSHIFT``
0x020   ``LOOP``         RW     [4:0] ``KI``, [12:8] ``KP``
0x024   ``PRELOAD``      RW     [15:0] ``PRELOAD``, signed
0x028   ``LOCK_THR``     RW     [15:0] ``LOCK_THR``
0x02C   ``VOTE``         RW     [2:0] ``VOTE``
0x030   ``STATUS``       W1C    [0] ``SLIP``, [1] ``TRK_SAT``,
                                [2] ``TRK_UNLOCK``, [3] ``CNT_SAT``,
                                [4] ``PILOT_DENSE``
0x034   ``IRQ_MASK``     RW     [4:0], 1 enables the status bit onto ``irq``
0x038   ``VAR_CTRL``     RW     [4:0] ``VAR_LOG2``
0x040   ``FREQ``         RO     [15:0] ``W`` of the last beat through the NCO,
                                [16] ``LOCK``
0x080   ``WEIGHT[i]``    RW     [7:0] signed weight, ``i = 0 .. 31`` at
                                ``0x080 + 4*i``
0x100   ``PILOT_SEQ[i]`` RW     [1:0] quadrant, ``i = 0 .. 63`` at ``0x100 + 4*i``
0x200   ``SLIP_CNT0``    RO     Polarization 0 corrections
0x204   ``PILOT_CNT0``   RO     Polarization 0 compared pilots
0x208   ``PILOT_ERR0``   RO     Polarization 0 pilot errors
0x20C   ``VAR0``         RO     Polarization 0 phase-error sum
0x220   ``SLIP_CNT1``    RO     Polarization 1, as above
0x224   ``PILOT_CNT1``   RO
0x228   ``PILOT_ERR1``   RO
0x22C   ``VAR1``         RO
======= ================ ====== ==================================================

Field values, reset values and legal ranges (``NMAX1 = min(255, 2*LANES - 1)``
and ``NMAX2 = min(63, 2*LANES - 1)``):

================ ======= ========================================================
Field            Reset   Legal values and meaning
================ ======= ========================================================
``COMMIT``       0       Write 1 to request a commit. Reads 1 while pending.
                         Writing 0 has no effect.
``PRELOAD``      0       Travels with the next commit as a preload
                         request and clears when that commit is taken.
                         Every ``CTRL`` write loads it from ``pwdata[1]``,
                         so a ``CTRL`` write with bit 1 at 0, such as a
                         ``CLEAR_STATS`` write, withdraws a pending request.
``CLEAR_STATS``  0       Write 1 clears every counter, ``VAR``, the
                         accumulator and its beat count, and reads 0
``MOD``          0       0 16QAM, 1 32QAM, 2 64QAM, 3 128QAM
``JOINT``        0       Both polarizations share one estimate
``TRK_EN``       0       The tracker loop runs. When 0, the integrator holds
``N1``           17 (1)  Odd, 1 to ``NMAX1``
``N2``           15 (1)  Odd, 1 to ``NMAX2``
``SPACING``      1024    Grid half-spacing of the input constellation, in
                         input LSBs with 4 fraction bits, 16 to 16383
``RSHIFT``       4       0 to 7
``KI``           10      ``log2(LANES) + 3`` to 24
``KP``           0       0 (no proportional path), or ``max(1, log2(LANES) - 2)``
                         to 24
``PRELOAD``      0       Any
``LOCK_THR``     30000   Any, unsigned
``VOTE``         2       1 to 4
``IRQ_MASK``     0       Any
``VAR_LOG2``     10      0 to 20
``WEIGHT[i]``    0       Any
``PILOT_SEQ[i]`` 0       Any
================ ======= ========================================================

(1) The reset values of ``N1`` and ``N2`` are ``min(17, NMAX1)`` and
``min(15, NMAX2)``, so they are legal for every ``LANES``.

``STATUS``, ``FREQ`` and the counters ``SLIP_CNT``, ``PILOT_CNT``,
``PILOT_ERR`` and ``VAR`` of both polarizations are 0 after reset.

A write of ``MODE``, ``WINDOW``, ``SLICER``, ``LOOP``, ``VOTE`` or ``VAR_CTRL``
with any illegal field is refused whole. The ``KI`` and ``KP`` limits keep the
loop's integral gain at or below 1/64 and its proportional gain at or below
1/2 with the 32-beat delay, which leaves a clear stability margin.

The grid half-spacing is the distance of the innermost level from zero. For
example, a 16QAM symbol at level (3, -1) has ``in_sym = (3, -1) * SPACING / 16``.

Link settings
-------------

The block takes any legal value of ``WEIGHT``, ``RSHIFT``, ``N1``, ``N2``,
``KI``, ``KP`` and ``LOCK_THR``. This section gives the rules by which software
derives them for a link and a build, and the tests use the same rules. ``SPACING`` is the grid half-spacing of the link and
``sigma`` the noise standard deviation per axis in input LSBs, from the link's
Es/N0 and the mean symbol energy of the format at that spacing.

Radius shift
~~~~~~~~~~~~

Stage 1 puts a symbol of magnitude ``|x|`` (input LSBs) in bin
``floor(|x| * K_14 / 2**RSHIFT)``, and bin 31 also takes everything beyond.
The rules below use ``K_12``, which differs from ``K_14`` by 4e-8.
``RSHIFT`` is the smallest value for which the outer ring of the format plus
four ``sigma`` stays below bin 31, that is
``(R_outer + 4 * sigma) * K_12 < 31 * 2**RSHIFT``. The outer rings are
``sqrt(18)``, ``sqrt(34)``, ``sqrt(98)`` and ``sqrt(170)`` grid half-spacings
for 16, 32, 64 and 128QAM. For example 128QAM at ``SPACING = 608`` (38 input
LSBs) and 26.6 dB has ``R_outer = 495.5`` and ``sigma = 11.4``, which gives
``RSHIFT = 5``.

Weight table
~~~~~~~~~~~~

The table follows one of two rules, chosen by the format:

======  ==========  =============================
Format  Rule        Es/N0 used
======  ==========  =============================
16QAM   A4          the link's
32QAM   ratio       the link's, capped at 40 dB
64QAM   ratio       the link's, capped at 40 dB
128QAM  ratio       the link's, capped at 40 dB
======  ==========  =============================

16QAM uses the A4 table because it spreads the weight over all three rings,
which keeps the stage-1 cycle-slip rate of its short window (``N1 = 17``) low.
A spurious step of the stage-1 unwrapper turns the decisions of its
polarization a quarter turn until ``VOTE`` pilots have outvoted it, and with
the ratio table one such step cancelled an injected slip before a pilot saw
it. In 300 million symbols of the model at 18.4 dB and zero linewidth, with a
pilot at level ``(1, 1)`` every 64 symbols, stage 1 at ``N1 = 17`` made 106
steps with the ratio table and 7 with the A4 table (``make step-rate-cpr``).

In the build without the ML stage, 16QAM keeps the A4 table only on a link
with phase noise, whose window follows the linewidth, and an Es/N0 below the
cap. A link at zero linewidth and a noiseless input use the ratio table
instead. There stage 1 gives the final phase, and the A4 weight of the middle
ring, whose points (3, 1) and (1, 3) have fourth harmonics on either side of
the carrier's, turns the estimate toward whichever of them the window holds
more of. On a
noiseless constant phase this is worth up to about 500 LSB of ``out_phase``.
The ratio table of the cap leaves that ring at 0. With phase noise the A4
table stays, because of the step rate of the ratio table at ``N1 = 17``.

**A4 rule.** Bin ``i`` has the centre radius
``r_i = (i + 0.5) * 2**RSHIFT / K_12`` in input LSBs. Its weight follows the
fourth circular harmonic of the log-likelihood on that circle,

  ``a_i = (1 / pi) * integral over phi of L(r_i * exp(j * phi)) * cos(4 * phi)``,

where ``L(x) = log(sum over points c of exp(-|x - c|**2 / N0))``, the sum runs
over every point of the format and ``N0 = 2 * sigma**2``. With ``a_max`` the
largest ``|a_i|``, ``WEIGHT[i] = round(127 * a_i / a_max)``. The reference model
evaluates the integral at 1440 equally spaced angles (``a4_weights``). For
16QAM at ``SPACING = 1520``, 18.4 dB and ``RSHIFT = 5`` the inner, middle and
outer rings fall in bins 6, 15 and 20, which get -15, 11 and -24. The largest
entry (-127) is bin 31, beyond the outer ring.

**Ratio rule.** Each bin's weight is the mean of the fourth harmonic of the
symbols that fall in it, divided by the variance of its quadrature part. With
the carrier at phase 0, every point of the format equally likely, and complex
Gaussian noise of ``sigma`` per axis added, the received value ``x`` gives for
bin ``i``:

  ``c_i = E[cos(4 * arg x); x in bin i]`` and
  ``v_i = E[sin(4 * arg x)**2; x in bin i]``,

both taken over all received values. The ratio is ``q_i = c_i / v_i`` for a
bin that receives at least 0.1% of the symbols, and 0 for any other bin, whose
ratio would come from the far tails of the noise alone. With ``q_max`` the
largest ``|q_i|``, ``WEIGHT[i] = round(127 * q_i / q_max)``. A noiseless link
uses the table of the 40 dB cap. Toward the cap the table is dominated by the
rings whose points all lie on the diagonals (levels ``(a, a)``), and the other
rings are left with a few LSBs at most.

We weight this way because the window sum of a bin has mean ``c_i`` along the
carrier's fourth harmonic and noise ``v_i`` across it, and weights in
proportion to ``c_i / v_i`` give the sum the largest ratio of the two. A ring
whose points all have ``4 * arg`` at a multiple of ``pi``, such as ``(1, 1)`` and
``(3, 3)``, adds no noise of its own, while a ring such as ``(3, 1)`` adds the
spread of its points' fourth harmonics. The A4 table grows without bound
outside the constellation and is scaled to its largest bin, so at 64 and
128QAM it leaves the occupied rings with a few LSBs of weight.

The reference model evaluates the expectations on a grid of ``0.1 * sigma``
over ``+/-6 * sigma`` around every point (``radius_weights``), and
``link_weights`` picks the rule by format.

Windows
~~~~~~~

With phase noise, ``N1`` follows the operating point (17, 61, 51 and 221 for
16, 32, 64 and 128QAM at the linewidths of the requirements) and
``N2 = min(N1, NMAX2)``. The operating points name even windows (16, 60, 50
and 220), and a centered window must be odd, so we take each one symbol
longer. With no phase noise, a longer window only lowers the estimator noise
and the rate of stage-1 steps, so every format sets both windows to their
largest legal values (``N1 = NMAX1``, ``N2 = NMAX2``). 16QAM keeps its A4
table there, and without the ML stage it loads the ratio table. One stage-1
step costs 16QAM more bit errors than its noise does in half a million bits.
For example, the input of ``zero_lw_ber_16qam`` at its seed makes stage 1 step
at ``N1 = 17``, and the test then counts 208 bit errors in 518,112 bits, where
erfc theory gives 39. At ``N1 = 255`` it counts 44. In the 300 million
symbols of each setting of ``make step-rate-cpr`` at 16 lanes or more,
neither table made a step at ``N1 = 255``, and the A4 table made none at the
longest windows of 64 and 16 lanes (127 and 31). At ``LANES = 4``, where
``N1`` is at most 7, the A4 table made 5,868 steps in 100 million symbols, so
we expect the zero-linewidth BER of that build to stay well above erfc theory.
No test measures it.

Tracker gains and lock threshold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An offset of ``f`` A24 units per symbol gives a slope of ``LANES * f / 8`` per
beat, so the integral path moves ``W`` by ``2**-KI / 8`` of the remaining offset
per symbol in every build. With the integral path alone the loop settles with
a time constant of ``2**(KI + 3)`` symbols, or ``2**(KI + 3) / LANES`` beats.
Software that carries a loop setting to another ``LANES`` therefore keeps
``KI``, and the pull-in then takes the same number of symbols, that is a
number of beats in inverse proportion to ``LANES``. The limit ``KI >= log2(LANES) + 3`` always
allows this toward a narrower build, but toward a wider one only while ``KI``
stays legal.

The proportional path adds ``Delta * 2**-KP`` to ``W``, a gain of
``LANES * 2**-KP / 8`` on the remaining offset, which
``KP + log2(LANES_new / LANES_old)`` would keep. Below 16 lanes we leave
``KP`` at 0 instead. That path passes the slope of every beat to ``W``
unfiltered, and a narrow build measures the slope over few symbols with a short
stage-1 window (``N1`` is at most 7 at ``LANES = 4``), so its noise reaches
``W`` several times larger. With ``KP = 2`` the pull-in test
``trk_scaled_pos`` at ``LANES = 4`` ended with ``W`` 8,304 from the offset
(``make -C dv/cpr/tb run VARIANT=l4_noml TEST=trk_scaled_pos SEED=61
PLUSARGS=+KP=2``). The integral path sums the slopes, whose noise cancels from
beat to beat. Without the proportional path the ``D``-beat delay must stay
short against the time constant, as it does for ``KI = 8`` at ``LANES = 4``
(32 of 512 beats).

The block average of an offset ``f`` is also ``LANES * f / 8``, so
``LOCK_THR`` must scale with ``LANES`` to stand for the same offset. Software
sets ``LOCK_THR = 1875 * LANES / 8``, rounded down. This is the reset value at
``LANES = 128`` and stands for 1875 A24 units per symbol in every build.

=========  ==========================  ============  ============
``LANES``  Time constant (beats)       Smallest KI   ``LOCK_THR``
=========  ==========================  ============  ============
4          ``2**(KI + 1)``             5             937
16         ``2**(KI - 1)``             7             3750
128        ``2**(KI - 4)``             10            30000
=========  ==========================  ============  ============

For example, the pull-in tests at ``LANES = 16`` use ``KI = 8``, ``KP = 4``
and 1600 beats, and the same pull-in at ``LANES = 4`` (``trk_scaled_pos`` and
``trk_scaled_neg``) uses ``KI = 8``, ``KP = 0`` and 6400 beats.

``LOCK`` rises at the end of the first block whose average is within the
threshold. With a time constant longer than a block (256 beats) that can happen
while ``W`` is still about 1875 units from the offset. Note also that the
phase-noise part of the block average grows only as the square root of
``LANES``. Scaled by ``sqrt(4 / 128)`` from the ``LANES = 128`` table above,
the 16QAM operating point has a standard deviation of about 930 at
``LANES = 4``, as large as the threshold there, so ``LOCK`` will drop in many
blocks at that point.

Constant-phase accuracy
~~~~~~~~~~~~~~~~~~~~~~~

With a noiseless input at a constant phase and the settings above,
``out_phase`` of a symbol must be within one LSB of the phase that the
quantized samples carry. That reference is the argument of the sum of
``conj(c_k) * x_k`` over the symbol's own window, where ``c_k`` is the
transmitted point and ``x_k`` the quantized input, in real arithmetic and
rounded to 14 bits. The window is ``N2`` in the default build and ``N1`` in a
build without the ML stage. Only symbols are held to it whose window, and with
the ML stage the stage-1 windows of every symbol in it, lie at one phase.

This accuracy and the performance targets of the requirements hold at
``LANES = 128``, the width the requirements ask for, and the tests measure them
there only. A narrower build has windows of at most ``2 * LANES - 1`` symbols,
too short for the 128QAM operating point (``N1 = 221``) below 111 lanes, and
is not held to these targets. At 16 lanes or fewer the windows hold too few
points of the weighted rings for the one-LSB accuracy. For example, at ``LANES = 4``, where ``N1`` and ``N2`` are at most 7, short runs
of the reference model outside ``make test`` put noiseless 32, 64 and 128QAM
at a constant phase hundreds to thousands of LSB from the reference, with the
ML stage and without it.

The 16QAM constant-phase test loads the A4 table of its operating point
(18.4 dB), and the other formats load the table of the cap. Without the ML
stage 16QAM loads the table of the cap too.

A build without the ML stage is held to the same reference, and stage 1 alone
does not reach it. The ratio table at the cap gives almost all its weight
to the rings whose points all lie on the diagonals, so the estimate follows the quantization of
those few points instead of all of them. The error grows as the window holds
fewer of them. At 128QAM only the rings ``(1, 1)`` and ``(3, 3)`` get more
than a few LSBs of weight, and they hold one data point in sixteen. A pilot
sent at level ``(3, 3)``, as in the tests, falls on one of those rings, so
sparser pilots widen the miss of a short window and of 128QAM. A short window
with sparse pilots can hold none of those points, and then the weighted sum
has little or no phase to follow and ``out_phase`` can be more than a
thousand LSB off.
The arithmetic of stage 1 adds little to that. In a Python model of stage 1
alone on noiseless 16 to 128QAM at a constant phase, with the windows and
tables above, ``theta1`` rounded to 14 bits was within 1.2 output LSB of the
same estimator in real arithmetic (0.4 LSB rms), of which 0.5 LSB is the
rounding itself.

