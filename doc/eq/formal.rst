Formal proofs
=============

``make formal`` runs the equalizer's SymbiYosys proofs beside those of the
phase recovery. Each proof has its own folder under ``dv/eq/formal`` with a
harness, an sby file and a Makefile that uses the phase recovery's
``proof.mk``, so the rules are the same: a task counts as passed only when sby
reports PASS, and a failed, undecided or timed-out task fails the target. The
targets are ``formal-eq-<proof>``, and a proof's closing line is
``eq_<proof>_formal: N passed, M failed``.

The harnesses start in reset and leave every input free apart from the
assumptions listed with each proof. Gaps of any length are allowed wherever a
valid input appears. Every property is also written as a concurrent assertion
in a bound checker, so it is checked in every simulation at the shipped sizes.

Proofs
------

======================= ========================================= ============== ======================= ========= ======
Proof                   Property                                  Size           Method                  Engine    Time
======================= ========================================= ============== ======================= ========= ======
``loop_queue``          The step that ``lth_eq_tracker_loop``     ``LANES = 4``  unbounded, k-induction  smtbmc    24 s
                        pushes for beat k is the one that beat k                 depth 4                 yices
                        + ``D_J`` - 1 adds into ``J``, so it
                        forms ``J`` of beat k + ``D_J``. The
                        first ``D_J`` - 1 beats add zero steps.
                        ``J`` changes only when a beat pops, and
                        every
                        step is in the queue before the beat that
                        needs it
``bank_swap``           ``lth_eq_adapt`` with ``lth_eq_filter``:  ``LANES = 4``  unbounded, k-induction  smtbmc    101 s
                        every beat reads the taps of the last                    depth 4                 bitwuzla
                        transform whose swap beat it has reached,
                        a transform takes effect exactly at beat
                        b + ``U``, and the engine writes a bin
                        only while its transform is open and not
                        yet armed
``commit``              ``lth_eq_regs``, ``lth_eq_pol_tracker``   ``LANES = 4``  unbounded, k-induction  smtbmc    41 s
                        and ``lth_eq_adapt``: at every stage that                depth 2                 yices
                        keeps its own copy of the configuration,
                        a beat reads the old configuration if a
                        marked beat was accepted after it, and
                        the active one otherwise
``fft8_columns``        Columns 0 and 1 of the inverse transform  ``M = 8``      unbounded, k-induction  smtbmc z3 32 s
                        of ``LANES = 4`` equal the                (``LANES =     depth 2
                        specification's columns on their own      4``)
                        inputs, and valid and mark come out 4
                        cycles after they went in
``fft8_last``           Column 2, the one with general twiddles,  ``M = 8``      unbounded, k-induction  smtbmc z3 70 s
                        equals the specification's column built                  depth 2
                        on the same twiddle products, for any
                        products below ``2**38``
``fft8_product_sum``    Every twiddle product of column 2 adds    ``M = 8``      bounded, depth 1 (no    smtbmc z3 18 s
                        up over the real and imaginary parts of                  state)
                        its input
``fft8_product_single`` Every twiddle product of column 2 with    ``M = 8``      bounded, depth 1 (no    smtbmc z3 46 s
                        one part of its input cleared equals the                 state)
                        reference product and is below ``2**37``
``fft8_product_whole``  From the two facts above, every twiddle   ``M = 8``      bounded, depth 1 (no    smtbmc z3 27 s
                        product of column 2 equals the reference                 state)
                        product and is below ``2**38``
======================= ========================================= ============== ======================= ========= ======

Times are wall times of one run of the four equalizer targets side by side
(``make -k -j4 formal-eq-loop_queue formal-eq-bank_swap formal-eq-commit
formal-eq-fft8``) on 8 cores shared with other work. The ``fft8`` times come
from one run of ``make formal-eq-fft8`` alone, with its five tasks side by
side, on the same shared machine. Every task of a proof runs at the same
time as the others.

Loop queue
----------

The harness drives ``beat_valid`` as the polarization tracker does, with
free lane gradients, phase terms and configuration. The solver picks one beat
as it enters, and the harness takes the step that the loop holds for it
``s_push(LANES)`` cycles later (10 at ``LANES = 4``), where the checker's push
timing puts it. It then asserts that the beat that follows ``D_J - 2`` beats
behind it (beat k + ``D_J`` - 1) finds that step at the head of the queue, and
that ``J`` of the next beat is ``sat(J + step, 18)`` on each component. For the
first ``D_J - 1`` beats the step is zero. Because the pick is free, the proof
covers every beat.

The queue memory has no reset and starts with free contents. The lemmas tie
the queue fill (preloaded zeros, write and read pointers) to the beats between
pop and push, and the followed step to its slot and to the count of beats
behind it.

Bank swap
---------

The engine's beats arrive ``t_error - t_filter_in`` cycles (14 at ``LANES =
4``) after the same beats reach the filter, and the harness follows one tap
of one bin of one filter, picked by the solver. The tap values of the
transform are cut to free values with ``cutpoint``, so the proof does not
depend on the data the engine computes, only on which bank a beat reads.

The harness counts periods as the specification does (``count + 1 >=
UPDATE_PERIOD``, with ``UPDATE_PERIOD`` and ``ADAPT_H`` from the marked
beat and an initialization pending from a marked beat with ``INIT`` to the
next period end). A period end with a pending initialization or ``ADAPT_H``
opens a transform with swap beat b + ``U``. From then on the harness keeps the
value written for the followed bin. A beat before b + ``U`` must read the old
value and beat b + ``U`` and later the new one, which can only hold if every
bin was written before b + ``U`` reached the filter and no bin after. Before
the first swap the tap holds the identity filter's transform, ``TW(C k)`` for
``xx`` and ``yy`` and 0 for ``xy`` and ``yx``. The one assumption is that a
committed ``UPDATE_PERIOD`` is at least ``U``, which the registers enforce.

The lemmas tie the beat counts of the filter and the engine to each other and
to the harness, the engine's period count and configuration to the
specification's, and the transform's progress to the cycles since its period
end: the period end in the five stages down to the update, the transform
start, the bin counter of each stage of the tap transform, the written bins
and the swap request. Because a period is at least ``U`` beats, the next period
end comes only after the filter has taken the swap beat.

A bin pair registers its bins and the bank exchange, so a beat's products
read the active bank one cycle after the beat enters the filter. The read
check is made in that cycle against the tap the harness expected when the
beat entered, and the lemmas on the banks follow the swap state of the
previous cycle.

Commit
------

The registers are the real ones with free APB traffic, and a delay line of
``t_tracker_in`` cycles stands in for the transforms and the filter, so the
marked beat reaches the tracker and, through the tracker's own stages, the
engine. The specification says that the marked beat and every later beat use
the new configuration and every earlier beat the old. The harness keeps the
active configuration and the one before the last commit, and for a beat of a
given age it expects the old one exactly when a marked beat was accepted after
it. It compares every copy as a beat reads it:

=================================== ==================================================
Copy                                Fields
=================================== ==================================================
Tracker loop, stages 1 to 6         ``ADAPT_J``, ``PHASE_EN``, ``MU_J``, ``MU_P``
Tracker ring table, stage 3         ``RING`` (one entry picked by the solver),
                                    ``RING_SHIFT``
Monitors, stage 3                   ``MON_BLOCK``, ``XCORR_THR``
Tap engine, at its input            ``ADAPT_H``, ``MU_H``, ``NTAPS``, ``UPDATE_PERIOD``
=================================== ==================================================

Each stage keeps one copy, which serves both polarizations: the lanes of x
and y read the same ring table, the monitors sum both polarizations under one
``MON_BLOCK``, and the engine applies one ``NTAPS`` window to all four
filters. So a commit changes the configuration of both polarizations on the
same beat at every stage. The lemmas say that at most one marked beat is
inside, that the registers count it, and that each copy holds the previous
configuration until the marked beat reaches it. A first version followed one
beat picked by the solver with its recorded configuration, and its induction
step did not finish in 20 minutes, while this form proves in seconds.

Inverse transform
-----------------

The inverse transform of ``LANES = 4`` has 8 points and 3 columns, all
halved. The harness computes each column from the specification's rule with
64-bit integers, twiddles ``conj(TW(j N / 2h))`` from ``cos`` and ``sin`` at
elaboration, ``rnd`` and ``sat``, and compares the column's output with the
reference applied to the column's input. The columns compose to the whole
transform.

Columns 0 and 1 have only the twiddles 1 and ``-j`` and prove in seconds.
Column 2 takes two cycles in all four of its butterflies, whose twiddles are
``conj(TW(0))``, ``conj(TW(2))``, ``conj(TW(4))`` and ``conj(TW(6))``. There
the design multiplies offset-binary operands and keeps the product from bit
15 up with a sticky bit below, while the reference multiplies the signed value
at full width. No solver we tried decides this column in one piece. Z3,
Bitwuzla and ABC PDR each ran the whole column into the limit of 600 seconds
(``PROOF_TIMEOUT`` in the Makefile).

We therefore cut column 2 at the product wire of each butterfly (``product``
in ``g_inverse``, 42 bits per component) and prove the two sides apart:

1. The ``last`` task replaces the four products by free values with
   ``cutpoint`` and assumes only that each is below ``2**38`` in magnitude.
   It proves the column output equal to the reference column built on the
   same products, so it holds for any products in that range and in
   particular for the reference products ``b conj(t)``. The solver is left
   with the cut at bit 15, the sticky bit, rounding and saturation. Its
   lemmas tie the middle registers to the top input and to the product.
2. The three ``product`` tasks prove that the design's products are the
   reference products and below ``2**38``, for every input of column 2,
   which is instantiated on its own with the same parameters. They hold no
   state, so a bounded run of depth 1 covers every input.

Z3 decides a product of one 20-bit part with a constant twiddle in seconds,
but not the sum of two that each component needs, which ran past 600 seconds
for ``conj(TW(6))``. The product harness therefore holds four copies of the
column. Copy 0 takes the free input, and copies 1, 2 and 3 take it with the
imaginary part, the real part or both parts of every bottom input cleared.
With P\ :sub:`k` the design's product of copy k, the tasks are:

=================== ==========================================================
Task                Property, for every butterfly and both components
=================== ==========================================================
``product_sum``     P\ :sub:`0` + P\ :sub:`3` = P\ :sub:`1` + P\ :sub:`2`
                    modulo ``2**42``
``product_single``  P\ :sub:`1`, P\ :sub:`2` and P\ :sub:`3` equal the
                    reference products of their own inputs and are below
                    ``2**37``
``product_whole``   With all products cut to free values and the two rows
                    above assumed, P\ :sub:`0` equals the reference product
                    and is below ``2**38``
=================== ==========================================================

For butterfly 1, for example, the twiddle is ``conj(TW(2))`` = (46341 +
46341 j) / 2\ :sup:`16`, and the real component of P\ :sub:`0` is 46341
(b.re - b.im). Copy 1 gives 46341 b.re, copy 2 gives -46341 b.im and copy 3
gives 0. The reference products are taken modulo ``2**42``, which is exact
because a product of a 20-bit value and a twiddle is below ``2**37`` in
magnitude.

Because the cut is combinational and the product facts hold in every cycle,
the two sides compose. The column computes from the design's products, the
``product`` tasks show those equal to the reference products and inside the
bound, and the ``last`` task shows that the column then equals the reference
column. An earlier form of ``last`` also tied each cut product to the
reference product of its bottom input, and it proved in 78 s against 44 s for
this one, measured alone.

Checkers
--------

The same rules are asserted in simulation:

================================== ========================================================
Checker                            Assertions
================================== ========================================================
``lth_eq_tracker_loop_checker``    ``a_step_reaches_beat`` (the pop of beat m reads the step
                                   pushed by beat m + 1 - ``D_J``, or a zero step),
                                   ``a_j_takes_step``, ``a_j_held``
``lth_eq_filter_checker``          ``a_new_bank_at_armed_beat``,
                                   ``a_old_bank_before_armed_beat``,
                                   ``a_exchange_for_armed_beat``
``lth_eq_adapt_checker``           ``a_swap_beat`` (the armed beat is the period's last beat
                                   plus ``U``)
``lth_eq_checker``                 ``a_loop_cfg_of_beat``, ``a_ring_cfg_of_beat``,
                                   ``a_engine_cfg_of_beat``, and an elaboration check that
                                   the halved columns are the specification's
``lth_eq_fft_checker``             ``a_column_arithmetic``, forward and inverse, every column
================================== ========================================================

The fft checker halves a column as its instance's ``SCALED`` says, because
the unit tests also build other halvings. The top checker keeps the
configuration of every beat in flight by beat number, 64 of them, and compares
each stage's copy with the configuration of the beat that reads it. The filter
checker sees the bank exchange and not the taps of each bin pair, and the bin
pair's checker asserts that the taps in use change only at an exchange. A
write in the cycle of an exchange is legal at the filter's ports and goes into
the bank that the armed beat will read. The engine makes none, because it
requests the swap in the cycle after its last bin.

Fault trials
------------

Each proof was run against a copy of the RTL with one planted fault, and
each run failed. The faults were a queue preloaded with ``D_J - 2`` zero steps,
a read pointer that skips one entry, a pop that leaves the read pointer in
place once, a swap beat of b + ``U`` - 1, a filter that exchanges its banks one
beat early, a swap requested with the last bin instead of after it, a ring
table loaded one stage late, a commit allowed one cycle before the marked beat
has left, and a quarter-turn butterfly that rounds one bit too far. Most
failed in the induction step, because the base case of a short proof does not
reach a period end or a marked beat. Bounded runs gave traces on the
properties themselves for the short preload (at cycle 16, without the
lemmas), the late ring table (cycle 20) and the butterfly (cycle 2).

Two faults were planted in column 2 after the split. An offset constant one
too large in the product made ``product_single`` fail at once. A difference
that leaves out the sticky bit made ``last`` fail in the induction step, and a
bounded run of depth 7 gave a trace on the column output at step 5.

Limits
------

The proofs run at ``LANES = 4`` only. The bank proof does not check the tap
values that the engine computes, and the commit proof replaces the transforms
and the filter by a delay line, whose latency their own checkers assert. The
commit proof takes the active configuration of the registers as the reference,
so it shows that the stages follow the registers and not that the registers
follow the commit rule. The ``regs`` unit tests cover that rule. The cover
statements in the harnesses are not run by ``make formal``.

The split of column 2 holds only while the butterfly reaches its product
through the ``product`` wire, which the ``last`` task cuts by name. The
``product_whole`` step is proved with the products as free values, so it
shows that the product facts imply the result and not that the design meets
them, which the other two product tasks do. In simulation the fft checker
asserts the column results, and the products are not asserted on their own.
