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

=================== ========================================= ============== ======================= ========= ======
Proof               Property                                  Size           Method                  Engine    Time
=================== ========================================= ============== ======================= ========= ======
``loop_queue``      The step that ``lth_eq_tracker_loop``     ``LANES = 4``  unbounded, k-induction  smtbmc    24 s
                    pushes for beat k is the one that beat k                 depth 4                 yices
                    + ``D_J`` - 1 adds into ``J``, so it forms
                    ``J`` of beat k + ``D_J``. The first
                    ``D_J`` - 1 beats add zero steps, ``J``
                    changes only when a beat pops, and every
                    step is in the queue before the beat that
                    needs it
``bank_swap``       ``lth_eq_adapt`` with ``lth_eq_filter``:  ``LANES = 4``  unbounded, k-induction  smtbmc    101 s
                    every beat reads the taps of the last                    depth 4                 bitwuzla
                    transform whose swap beat it has reached,
                    a transform takes effect exactly at beat
                    b + ``U``, and the engine writes a bin
                    only while its transform is open and not
                    yet armed
``commit``          ``lth_eq_regs``, ``lth_eq_pol_tracker``   ``LANES = 4``  unbounded, k-induction  smtbmc    41 s
                    and ``lth_eq_adapt``: at every stage that                depth 2                 yices
                    keeps its own copy of the configuration,
                    a beat reads the old configuration if a
                    marked beat was accepted after it, and
                    the active one otherwise
``fft8_columns``    Columns 0 and 1 of the inverse transform  ``M = 8``      unbounded, k-induction  smtbmc z3 34 s
                    of ``LANES = 4`` equal the                (``LANES =     depth 2
                    specification's columns on their own      4``)
                    inputs, and valid and mark come out 4
                    cycles after they went in
``fft8_last``       Column 2, the one with general twiddles,  ``M = 8``      k-induction depth 2,    smtbmc z3 600 s,
                    equals the specification's column                        not decided, fails                fails
=================== ========================================= ============== ======================= ========= ======

Times are wall times of one run of the four equalizer targets side by side
(``make -k -j4 formal-eq-loop_queue formal-eq-bank_swap formal-eq-commit
formal-eq-fft8``) on 8 cores shared with other work. Every task of a proof
runs at the same time as the others.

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
Column 2 has the general twiddles ``conj(TW(2))`` and ``conj(TW(6))``, and
there the design multiplies offset-binary operands and keeps the product
from bit 15 up with a sticky bit below, while the reference multiplies the
signed value at full width. The ``last`` task adds lemmas that tie the
column's middle registers to the exact product, so that the rounding and the
products can be shown apart. Bitwuzla, Yices and Boolector did not decide a
single 20-bit product of this kind within minutes. Z3 decides a lone product
at once, but not the sum of two that each output component needs, and the
task runs into its limit of 600 seconds (``PROOF_TIMEOUT`` in its Makefile)
and fails. The column-2 arithmetic is therefore checked only in simulation,
by the fft checker, in every test.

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

Limits
------

The proofs run at ``LANES = 4`` only. The bank proof does not check the tap
values that the engine computes, and the commit proof replaces the transforms
and the filter by a delay line, whose latency their own checkers assert. The
commit proof takes the active configuration of the registers as the reference,
so it shows that the stages follow the registers and not that the registers
follow the commit rule. The ``regs`` unit tests cover that rule. The cover
statements in the harnesses are not run by ``make formal``.
