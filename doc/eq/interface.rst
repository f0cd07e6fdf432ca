Louth-EQ interface specification
================================

The equalizer takes two samples a symbol of both polarizations from the front
end and gives one symbol a symbol period per polarization. A 2x2 MIMO filter
is applied in the frequency domain by overlap-save, and a unitary 2x2
polarization tracker follows it in the time domain. Both adapt blind from the
same error term. The output format is the phase recovery's input format, so
the two blocks can be chained.

This document defines everything seen at the ports and registers, bit for
bit. The reference model implements it, and the tests compare every output
beat with the model.

Parameters
----------

========= ======= ===============================================================
Parameter Default Meaning
========= ======= ===============================================================
``LANES`` 128     Output symbols per polarization per beat. A power of two from
                  4 to 128. Other values stop elaboration.
========= ======= ===============================================================

Derived sizes:

=============== =================================== ==========================
Name            Value                               At ``LANES = 128``
=============== =================================== ==========================
``N``           ``4 * LANES`` (transform size)      512
``S``           ``log2(N)`` (forward columns)       9
``TAPS_MAX``    33 for ``LANES >= 16``, else        33
                ``2 * LANES + 1``
``C``           ``(TAPS_MAX - 1) / 2``              16
``LATENCY``     see `Flow and latency`_             37
``U``           ``N + 64``                          576
``D_J``         16                                  16
=============== =================================== ==========================

Ports
-----

All ports are synchronous to ``clk``. ``P`` is the polarization (0 is x, 1 is
y) and ``L`` the lane. A sample or symbol is a packed pair ``{re, im}`` of
signed 10-bit values, ``re`` in the upper half.

=================== ===== ============================ ===========================================
Port                Dir   Width                        Meaning
=================== ===== ============================ ===========================================
``clk``             in    1                            Core clock
``rst_n``           in    1                            Active-low reset, asserted asynchronously,
                                                       released synchronously
``in_valid``        in    1                            A beat is presented
``in_smp``          in    ``[2][2*LANES]`` x 20        ``in_smp[P][i]``: sample ``i`` of the beat,
                                                       ``i = 0`` earliest, T/2 spaced
``out_valid``       out   1                            An output beat is presented
``out_sym``         out   ``[2][LANES]`` x 20          ``out_sym[P][L]``: symbol ``L`` of the beat
``paddr``           in    12                           APB4 address (byte)
``psel``            in    1                            APB4 select
``penable``         in    1                            APB4 enable
``pwrite``          in    1                            APB4 write
``pwdata``          in    32                           APB4 write data
``pstrb``           in    4                            APB4 write strobes
``pprot``           in    3                            APB4 protection, ignored
``prdata``          out   32                           APB4 read data
``pready``          out   1                            Always 1
``pslverr``         out   1                            Error response
``irq``             out   1                            Level interrupt, ``|(STICKY & IRQ_MASK)``
=================== ===== ============================ ===========================================

Flow and latency
----------------

There is no backpressure. A beat is accepted in every cycle in which
``in_valid`` is 1, and ``in_valid`` may stay 0 for any number of cycles. Beats
are numbered ``k = 0, 1, 2, ...`` in the order they are accepted after reset.
Every accepted beat gives exactly one output beat, in order, presented exactly
``LATENCY`` cycles after the cycle in which it was accepted. ``out_valid`` is 1
in exactly those cycles. ``out_sym`` holds its value in other cycles.

The output of beat ``k`` depends only on beats ``k`` and ``k - 1``, the taps in
use and ``J``, so gaps in ``in_valid`` change no output value. Every loop and
period counts beats, never cycles.

``LATENCY = 1 + Lf + 3 + Li + 3`` with ``Lf = 2*S - 2`` (forward transform) and
``Li = 2*(S - 1) - 2`` (inverse transform):

========= ==== ==== ==== ==== ==== ====
``LANES`` 4    8    16   32   64   128
========= ==== ==== ==== ==== ==== ====
LATENCY   17   21   25   29   33   37
========= ==== ==== ==== ==== ==== ====

Reset
-----

``rst_n`` resets the whole block. While it is 0, ``out_valid`` is 0,
``irq`` is 0 and ``in_valid`` is ignored. APB transfers are refused: an access
phase in reset ends in its first cycle with ``pready`` at 1 and ``pslverr`` at
1, and a write stores nothing. ``prdata`` is 0 in every cycle of reset, and
``pslverr`` is 0 outside an access phase. From the first cycle after its
release, beats and APB transfers are accepted. Reset clears the beat count,
every register to its reset value, the active configuration, the loop queue,
``J`` to identity, the working taps, the load set and both banks to the
identity filter, the accumulators, the monitors and the counters. The
history is empty after reset: the first beat's block reads zero in its first
half. The output register is not reset, so ``out_sym`` is undefined from reset
until the first output beat.

Arithmetic conventions
----------------------

Values are integers. Complex values are pairs of integers and their products
and sums are exact, so ``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)`` and
``conj(a + jb) = a - jb``.

* ``rnd(v, s)`` for ``s >= 1`` is ``floor((v + 2**(s-1)) / 2**s)``, rounding
  halves upward. ``rnd(v, 0) = v``. On a complex value it acts on each
  component.
* ``sat(v, w)`` clamps each component to ``[-2**(w-1), 2**(w-1) - 1]``.
* ``>>`` on a non-negative value is a floor shift.
* ``TW(m)`` is the twiddle ``(round(2**16 * cos(2*pi*m/N)),
  round(-2**16 * sin(2*pi*m/N)))``, rounded to nearest with halves away from
  zero, for any integer ``m`` (taken modulo ``N``). ``TW(0) = (65536, 0)``.
  ``conj(TW(m))`` is the inverse twiddle.

Datapath
--------

Block
~~~~~

Beat ``k`` forms the ``N``-point block ``x_P[i]`` of each polarization:
``x_P[i] = in_smp[P][i]`` of beat ``k - 1`` for ``i < N/2`` and
``in_smp[P][i - N/2]`` of beat ``k`` for ``i >= N/2``. For beat 0 the first half
is zero.

Forward transform
~~~~~~~~~~~~~~~~~

Each polarization goes through a radix-2 decimation-in-frequency transform of
``S`` columns. The input is ``v[i] = 16 * x_P[i]`` (``IN_GUARD = 4``). Column
``s = 0 .. S-1`` has the half span ``h = N / 2**(s+1)`` and the scale
``c = 1`` if ``s >= 6``, else 0. For every group start ``g`` (a multiple of
``2h``) and ``j = 0 .. h-1``, with ``a = v[g + j]`` and ``b = v[g + j + h]``:

* ``v'[g + j]     = sat(rnd(a + b, c), 20)``
* ``v'[g + j + h] = sat(rnd((a - b) * TW(j * 2**s), 16 + c), 20)``

The result ``X_P`` is in bit-reversed order: position ``i`` holds bin
``k = bitrev_S(i)``.

Filter and fold
~~~~~~~~~~~~~~~

The bank in use holds four frequency-domain tap sets ``H_pq[k]``
(``p`` output polarization, ``q`` input polarization), 18 bits per component
with 16 fraction bits. For each bin ``k < N/2`` and ``k' = k + N/2``:

``Z_p[k] = sat(rnd(H_px[k] X_x[k] + H_py[k] X_y[k] + H_px[k'] X_x[k'] + H_py[k'] X_y[k'], 16 + f), 20)``

with ``f = filter_shift`` from the table below. Bins ``k`` and ``k'`` sit at
positions ``2i`` and ``2i + 1`` of the forward output, and ``Z_p[k]`` goes to
position ``i`` of the inverse input, which is bit-reversed order for ``N/2``
points.

Inverse transform
~~~~~~~~~~~~~~~~~

Each output polarization goes through a radix-2 decimation-in-time inverse
transform of ``S - 1`` columns on ``M = N/2`` points, taking bit-reversed
input and giving natural order. Column ``s = 0 .. S-2`` has the half span
``h = 2**s`` and the scale ``c = 1`` if ``s < inv_scaled``, else 0. For every
group start ``g`` (a multiple of ``2h``) and ``j = 0 .. h-1``, with
``a = v[g + j]``, ``b = v[g + j + h]`` and ``t = conj(TW(j * N / (2h)))``:

* ``v'[g + j]     = sat(rnd(a * 2**16 + b * t, 16 + c), 20)``
* ``v'[g + j + h] = sat(rnd(a * 2**16 - b * t, 16 + c), 20)``

The filter output of polarization ``p`` for symbol ``L`` of the beat is
``z_p[L] = v[LANES + L]`` of the result. It carries 4 fraction bits below the
output LSB.

========= ============== ================ ==============
``LANES`` ``S``          ``filter_shift`` ``inv_scaled``
========= ============== ================ ==============
4         4              1                3
8         5              1                4
16        6              1                5
32        7              0                6
64        8              0                6
128       9              0                6
========= ============== ================ ==============

With the identity filter the chain has unity gain, and output symbol ``L`` of
a beat is the block sample ``x_P[N/2 + 2L - C]``, an even sample, up to the
rounding of the transforms.

Polarization tracker
~~~~~~~~~~~~~~~~~~~~

Beat ``k`` is rotated by ``J_k = [a b; -conj(b) conj(a)]``, where ``a`` and
``b`` are complex with 18-bit components and 16 fraction bits. For every lane:

* ``wx = a z_x + b z_y`` and ``wy = -conj(b) z_x + conj(a) z_y``
* ``y_P = sat(rnd(w_P, 20), 10)``, the output symbol ``out_sym[P][L]``

A symbol whose ``re`` or ``im`` was clamped counts as a saturated output
sample.

Error
~~~~~

For every output symbol ``y`` of a polarization:

* ``pw = re(y)**2 + im(y)**2``
* ``R2 = RING[min(63, pw >> RING_SHIFT)]``
* ``d = pw - R2``
* ``e = sat(rnd(d * y, 12), 18)``

Tracker loop
~~~~~~~~~~~~

Beat ``k`` produces one step ``step_k = (sa, sb)`` from its symbols, its
errors and ``J_k``:

1. Gradient over all lanes:
   ``Ga = sum over L of (e_x conj(z_x) + conj(e_y) z_y)`` and
   ``Gb = sum over L of (e_x conj(z_y) - conj(e_y) z_x)``.
   If ``ADAPT_J`` is set, ``da = -rnd(Ga, MU_J)`` and ``db = -rnd(Gb, MU_J)``,
   else both are 0.
2. Norm: ``pj = re(a)**2 + im(a)**2 + re(b)**2 + im(b)**2``,
   ``ne = sat(rnd(pj - 2**32, 16), 20)``, ``na = -rnd(ne * a, 21)`` and
   ``nb = -rnd(ne * b, 21)``.
3. Relative phase, over lanes ``L = 0 .. 3``: ``u_P = rnd(y_P**2, 8)``,
   ``v_P = rnd(u_P**2, 12)`` (complex squares) and
   ``q = sum of im(v_x conj(v_y))``. The direction is ``r = -1`` for
   ``q > 0``, ``+1`` for ``q < 0`` and 0 for ``q = 0``, or 0 if ``PHASE_EN``
   is clear. Then ``pa = r * j * rnd(a, MU_P)`` and
   ``pb = r * j * rnd(b, MU_P)``, where ``j * (x + jy) = -y + jx``.
4. ``sa = sat(da + na + pa, 18)`` and ``sb = sat(db + nb + pb, 18)``.

``J_0`` is the identity (``a = 65536``, ``b = 0``). For ``k >= 1``,
``J_k = sat(J_(k-1) + step_(k - D_J), 18)`` on each component of ``a`` and
``b``, where a step of a beat before beat 0 is zero. The steps pass through a
queue that reset fills with ``D_J - 1`` zero steps, so every beat finds its
step, with or without gaps. A clamp of any component sets ``STICKY.J_SAT``.

The step on ``a`` and ``b`` by ``j * delta`` turns the x output by ``delta``
and the y output by ``-delta``, so the phase term drives the quarter-turn
relative phase of the two outputs to zero. It steps by about ``2**-MU_P``
radian a beat and needs no arctangent.

The norm term keeps ``J`` unitary. On its own it turns the norm error
``e = (|a|**2 + |b|**2) / 2**32 - 1`` into ``e_k = e_(k-1) - e_(k-D_J) / 16``,
which is stable for a loop gain below ``2 sin(pi / (4 D_J - 2))``, about
0.101. The gradient step scales the outputs as well as turning them, so it
adds a gain of ``LANES * E|y|**4 * 2**-(22 + MU_J)`` to the same loop, with
``y`` in output units. When the tap updates hold the output gain to the ring
(the mean of ``(|y|**2 - R2) |y|**2`` is zero), ``E|y|**4`` is at most
``R2**2``. A shift ``MU_J >= log2(LANES * R2**2) - 17`` then keeps the sum
below 0.094. Rings up to ``R2 = 2**14.5`` cover QPSK to 64-QAM at 128 output
units rms, which gives the operating range ``MU_J >= 12 + log2(LANES)`` in the
table below. One shift less makes the loop ring for 64-QAM, two less for QPSK.
Larger shifts are always stable.

Within the range, ``| |a|**2 + |b|**2 - 1 |`` must stay below ``B`` on every
beat from reset, for any rotation of the channel, ``MU_P >= 10``, an ESN0 of at
least 15 dB and the output gain held to the ring. ``B`` is the peak of the
loop's step response (22) times the largest mean push on the norm, which comes
from fully mixed polarizations while the loop is out of lock, plus six
standard deviations of the push of random data. The data term falls as
``1/sqrt(LANES)``.

========= ================== ======== ================ ================
``LANES`` Smallest ``MU_J``  ``B``    Measured, model  Measured, RTL
========= ================== ======== ================ ================
4         14                 0.60     0.26             0.23
8         15                 0.45     0.17             0.18
16        16                 0.35     0.15             0.12
32        17                 0.30     0.15             0.11
64        18                 0.25     0.15             0.09
128       19                 0.25     0.15             0.09
========= ================== ======== ================ ================

The model column is the largest deviation over three runs of 200,000 beats
of 64-QAM and one run of 100,000 beats of QPSK, both at an ESN0 of 15 dB,
starting fully mixed and turning by 5.2e-4 and 2e-3 radian a beat in turn.
The loop follows the first rate and loses lock at the second.

The RTL column comes from the tracker unit test ``norm_long_run``, which
drives 200,000 beats of the 64-QAM case through the tracker at the smallest
``MU_J`` and fails if the deviation of any beat is above ``B``. That shift
gives the largest step of the range and the largest gain in the norm loop,
so it is the case the bound must cover. A larger ``MU_J`` only lowers that
gain, and no run is made at the shifts above the range's smallest. It was run
with seeds 1 to 3 at ``LANES = 4`` and with seed 1 at 8 to 128 lanes. The
unit's own list holds 4, 8 and 16 lanes, so 32, 64 and 128 were built for
this.
The same test fails at ``MU_J = 12`` for ``LANES = 4``, two shifts below the
range, and passes at 13 with 0.56.

The unit's other tests were also run at 32 and 128 lanes, with seed 1 and
without the norm run. With the monitor results saturating as Monitors and
counters gives, all of them pass, the saturation test included. Before that
rule, ``no_adapt``, ``adapt_gaps`` and ``adapt_small`` failed at 32 lanes,
and ``no_adapt``, ``adapt_gaps``, ``clamp`` and ``reset_in_flight`` at 128
lanes, on ``MON_ERR_X`` and ``MON_ERR_Y``, where the register held the low
32 bits of a result above ``2**32 - 1``. The 64-lane build was not run again.

A gain error between the output and the ring is not covered. It pulls the
norm towards the gain that the ring asks for until the taps take it over. For
example, the model with the plant's input 1.4 times the ring's scale reaches
0.30 at ``LANES = 128`` during acquisition.

Tap engine
~~~~~~~~~~

The engine keeps the working time-domain taps ``h_pq[t]``, ``t = 0 ..
TAPS_MAX-1``, 24 bits per component with 20 fraction bits. The filter
convolves as ``z_p = sum over q, t of h_pq[t] x_q[. - t]``, so that
``h_pq[C] = 1`` passes input ``q`` to output ``p``. The window of the taps is
``|t - C| <= (NTAPS - 1) / 2``.

For every beat ``k``, the engine takes the errors of lanes ``n = 0 .. 3`` of
both polarizations and turns them back through ``J_k``:
``ez_x = sat(rnd(conj(a) e_x - b e_y, 16), 18)`` and
``ez_y = sat(rnd(conj(b) e_x + a e_y, 16), 18)``. It then adds, for every
``p``, ``q`` and ``t``,

``g_pq[t] += sum over n = 0 .. 3 of ez_p[n] conj(x_q[N/2 + 2n - t])``

where ``x_q`` is beat ``k``'s block. The accumulators are 48 bits per
component and clamp at their limits.

Periods are counted in beats. A counter starts at 0 after reset. Beat ``k``
ends a period when ``count + 1 >= UPDATE_PERIOD``, and the counter then
returns to 0, otherwise it counts up. At the end of a period, with the
configuration of its last beat ``k`` and after beat ``k``'s accumulation:

* If an initialization is pending, every working tap is replaced by its load
  set value, and the initialization is no longer pending.
* Otherwise, if ``ADAPT_H`` is set, every tap ``h_pq[t]`` inside the window
  becomes ``sat(h_pq[t] - rnd(g_pq[t], MU_H), 24)``, and ``CNT_UPDATES``
  counts one.
* Otherwise the taps stay as they are.
* In all three cases, every tap outside the window becomes 0, the accumulators
  clear, and a clamp of a tap sets ``STICKY.TAP_SAT``.

In the first two cases the new working taps are transformed into the bank that
the filter does not use:

``H_pq[k] = sat(rnd(sum over t of h_pq[t] TW(t * k), 20), 18)``

for every bin ``k < N``. The filter uses the new bank from beat ``k + U`` on,
``k`` being the period's last beat. A clamp in the transform sets
``STICKY.TAP_SAT`` no later than ``LATENCY + 16`` cycles after beat ``k + U``
is accepted. The third case transforms nothing and swaps nothing.
``UPDATE_PERIOD >= U`` keeps every transform and swap apart from the next.

An initialization is requested by ``CTRL.INIT``, which travels with a commit.
It becomes pending at the commit's marked beat and is served by the first
period end at or after that beat. The field table in `Registers`_ gives when
``STATUS.INIT_PENDING`` reads 1.

Monitors and counters
~~~~~~~~~~~~~~~~~~~~~

Monitor blocks count output beats. A counter starts at 0 after reset. Beat
``k`` ends a block when ``count + 1 >= 2**MON_BLOCK`` with ``MON_BLOCK`` of
beat ``k``, and the counter then returns to 0. Over the beats of a block the
monitors sum, for each polarization, ``pw`` and ``d**2`` of every symbol, and
``c = sum of y_x conj(y_y)`` over every lane. At the end of a block, with ``B =
MON_BLOCK`` of its last beat:

* ``MON_POW_P = (sum of pw) >> B``
* ``MON_ERR_P = (sum of d**2) >> (B + 16)``
* ``MON_XCORR = (|re(c)| + |im(c)|) >> B``, and ``STICKY.XCORR`` is set if it
  is above ``XCORR_THR``

Each of the three results saturates at ``2**32 - 1``, as the counters do. The
saturated value is the one that is held, read and compared with
``XCORR_THR``, so a saturated ``MON_XCORR`` sets ``STICKY.XCORR`` for every
threshold except ``2**32 - 1``. At up to 128 lanes a result saturates only
when a commit lowers ``MON_BLOCK`` while a block is open, because that block
then ends with more than ``2**B`` beats.

Each result is held until the next block ends. The following change no later
than ``LATENCY + 16`` cycles after the beat that changes them was accepted:

* the monitor results, the counters and ``J_*``
* the ``STICKY`` bits, except a ``TAP_SAT`` from a clamp in the tap transform,
  which `Tap engine`_ bounds
* the working taps read with ``TAP_SEL.SET = 0``, which a period's last beat
  changes
* ``STATUS.INIT_PENDING``, which falls after the last beat of the period that
  serves an initialization

Software that needs one beat's value reads after the input has paused for that
long. ``CNT_SAT_P`` counts saturated output samples of polarization ``P``, and
``CNT_UPDATES`` the tap updates.
Counters stop at ``2**32 - 1`` and clear when ``CTRL.CLEAR`` is written with 1.
``STICKY.OUT_SAT`` is set by any saturated output sample.

Configuration commit
--------------------

The configuration registers are shadows. Software writes them and then sets
``CTRL.COMMIT``. The commit is taken by the first beat accepted in a cycle
``t`` after the write, such that no earlier marked beat is still inside the
block. A marked beat is inside the block from the cycle it is accepted up to
and including the cycle ``LATENCY + 4`` cycles later, when its step and
accumulation have been formed. The taking beat becomes the marked beat. In
cycle ``t`` the shadows, as they stand at the start of cycle ``t``, become the
active configuration, and ``CTRL.COMMIT`` and ``CTRL.INIT`` clear. The marked
beat and every later beat use the new configuration everywhere, on both
polarizations, and every earlier beat uses the old.

The shadowed fields are those of ``ADAPT``, ``STEP``, ``NTAPS``, ``PERIOD``,
``MONITOR``, ``XCORR_THR``, ``RING`` and ``CTRL.INIT``. ``IRQ_MASK`` and
``TAP_SEL`` act at once, and a load-set write changes the load set at once.

Where two requests meet:

=============================================== ===================================================
Case                                            Outcome
=============================================== ===================================================
Commit with ``INIT`` while an update's          The update completes, its bank swaps at its
transform is running                            ``k + U``, and the initialization is served at the
                                                first period end at or after the marked beat
Initialization pending when a period ends       The initialization replaces the update: the
                                                accumulated correlation is dropped
Tap read while a period end changes the         The read returns the working taps as they stand at
working taps                                    the start of the access cycle
Load-set write after a commit with ``INIT``,    Order is free: the initialization takes either
before ``STATUS.INIT_PENDING`` clears           value, so software must not do this
Second ``COMMIT`` while one is pending          No effect, the pending commit stays
``CTRL`` write in the cycle a commit is taken   The write lands after the commit clears
                                                ``COMMIT`` and ``INIT``, so a write with
                                                ``COMMIT = 1`` requests the next commit and its
                                                ``INIT`` travels with that one
Shadow write while a commit is pending          The commit takes the shadows as they stand at the
                                                start of the cycle it is taken, so a write in that
                                                cycle waits for the next commit
Monitor or counter read in the cycle it changes Returns the previous value
``CTRL.CLEAR`` in the cycle a counter counts    The counter reads 0 afterwards
``STICKY`` write-one-to-clear with a new event  The new event wins, the bit stays 1
=============================================== ===================================================

Registers
---------

APB4 with no wait states. Only full-word accesses exist. An access with
``paddr[1:0] != 0``, a write with ``pstrb != 4'b1111``, a write to a read-only
register, a write of an illegal value, and any access to an unmapped address
complete with ``pslverr = 1``. Such a write changes nothing, and such a read
returns 0. Reserved bits read 0 and ignore writes. A write takes effect at
the end of its access cycle, and a read returns the value at the start of it.

======= ================= ====== =================================================
Offset  Register          Access Fields
======= ================= ====== =================================================
0x000   ``ID``            RO     ``0x4C544845``
0x004   ``BUILD``         RO     [15:0] ``LANES``, [23:16] ``TAPS_MAX``
0x008   ``TIMING``        RO     [7:0] ``LATENCY``, [15:8] ``D_J``,
                                 [31:16] ``U``
0x010   ``CTRL``          RW     [0] ``COMMIT``, [1] ``INIT``, [8] ``CLEAR``
0x014   ``STATUS``        RO     [0] ``INIT_PENDING``, [1] ``COMMIT_PENDING``
0x018   ``STICKY``        W1C    [0] ``TAP_SAT``, [1] ``XCORR``, [2] ``OUT_SAT``,
                                 [3] ``J_SAT``
0x01C   ``IRQ_MASK``      RW     [3:0], 1 enables the sticky bit onto ``irq``
0x020   ``ADAPT``         RW     [0] ``ADAPT_H``, [1] ``ADAPT_J``, [2] ``PHASE_EN``
0x024   ``STEP``          RW     [5:0] ``MU_H``, [13:8] ``MU_J``, [20:16]
                                 ``MU_P``, [27:24] ``RING_SHIFT``
0x028   ``NTAPS``         RW     [5:0] ``NTAPS``
0x02C   ``PERIOD``        RW     [15:0] ``UPDATE_PERIOD``
0x030   ``MONITOR``       RW     [3:0] ``MON_BLOCK``
0x034   ``XCORR_THR``     RW     [31:0]
0x040   ``TAP_SEL``       RW     [5:0] ``INDEX``, [9:8] ``FILTER``, [12] ``SET``
0x044   ``TAP_RE``        RW     [23:0] real part of the selected tap, signed
0x048   ``TAP_IM``        RW     [23:0] imaginary part, signed
0x050   ``J_A_RE``        RO     [17:0] ``re(a)`` of the last rotated beat, signed
0x054   ``J_A_IM``        RO     [17:0] ``im(a)``
0x058   ``J_B_RE``        RO     [17:0] ``re(b)``
0x05C   ``J_B_IM``        RO     [17:0] ``im(b)``
0x060   ``MON_POW_X``     RO     Last block's power, polarization x
0x064   ``MON_POW_Y``     RO     Polarization y
0x068   ``MON_ERR_X``     RO     Last block's squared error, polarization x
0x06C   ``MON_ERR_Y``     RO     Polarization y
0x070   ``MON_XCORR``     RO     Last block's cross-correlation
0x080   ``CNT_UPDATES``   RO     Tap updates
0x084   ``CNT_SAT_X``     RO     Saturated output samples, polarization x
0x088   ``CNT_SAT_Y``     RO     Polarization y
0x100   ``RING[i]``       RW     [19:0] ``R2``, ``i = 0 .. 63`` at ``0x100 + 4*i``
======= ================= ====== =================================================

Every ``CTRL`` write loads ``INIT`` from ``pwdata[1]``, so a ``CTRL`` write
with ``INIT = 0`` while a commit is pending withdraws the initialization
request. ``COMMIT`` is set by a write with ``pwdata[0] = 1`` and cleared only
by the commit. A refused write changes no field of its register, so a
``TAP_SEL`` write with ``INDEX >= TAPS_MAX`` also keeps ``FILTER`` and
``SET``. ``irq`` is formed from the ``STICKY`` and ``IRQ_MASK`` registers
without a further register, so it follows either of them from the cycle after
the access.

Signed read fields are sign-extended to 32 bits. A write of ``TAP_RE`` or
``TAP_IM`` takes bits [23:0].

================== ================= ===============================================
Field              Reset             Legal values and meaning
================== ================= ===============================================
``COMMIT``         0                 Write 1 to request a commit. Reads 1 while
                                     pending. Writing 0 has no effect.
``INIT``           0                 Travels with the next commit as an
                                     initialization request and clears when that
                                     commit is taken
``CLEAR``          0                 Write 1 clears the three counters. Reads 0.
``INIT_PENDING``   0                 1 while a pending commit carries ``INIT``,
                                     and from the cycle that commit is taken
                                     until the period end that serves it. A
                                     ``CTRL`` write that withdraws ``INIT``
                                     clears it, unless an earlier
                                     initialization still waits. ``INIT``
                                     written with no commit pending does not
                                     set it.
``COMMIT_PENDING`` 0                 ``COMMIT`` requested and not yet taken
``ADAPT_H``        0                 Tap updates at period ends
``ADAPT_J``        0                 Gradient step of the tracker
``PHASE_EN``       0                 Relative phase step of the tracker
``MU_H``           24                Any, right shift of the tap update
``MU_J``           32                Any, right shift of the tracker step.
                                     Operating range ``12 + log2(LANES)`` to
                                     63, see `Tracker loop`_
``MU_P``           14                Any, right shift of the phase step
``RING_SHIFT``     0                 Any, right shift of ``pw`` for the ring index
``NTAPS``          ``TAPS_MAX``      Odd, 1 to ``TAPS_MAX``
``UPDATE_PERIOD``  1024              ``U`` to 65535
``MON_BLOCK``      8                 Any, ``2**MON_BLOCK`` beats a block
``XCORR_THR``      0xFFFFFFFF        Any
``INDEX``          0                 0 to ``TAPS_MAX - 1``
``FILTER``         0                 0 ``xx``, 1 ``xy``, 2 ``yx``, 3 ``yy``
                                     (output, input)
``SET``            0                 0 the working taps (read only), 1 the load set
``TAP_RE/IM``      identity          A write with ``SET = 0`` is illegal
``RING[i]``        0                 Any
================== ================= ===============================================

The identity filter has ``h_xx[C] = h_yy[C] = 2**20`` and every other tap 0,
and the bank in use after reset holds its transform. The read-only registers
of the monitors and counters read 0 after reset.

Link settings
-------------

The ring table gives ``R2`` in the output scale, indexed by ``pw >>
RING_SHIFT``. For the constant-modulus error, every entry holds the
constellation's mean of ``|c|**4`` over its mean of ``|c|**2``, with ``c`` in
the output scale. For the radius-directed error, entry ``i`` holds the square
of the ring radius nearest to ``sqrt(pw)`` for the powers that index it.
Software starts with the constant-modulus table and loads the radius-directed
one once ``MON_ERR`` has settled.
