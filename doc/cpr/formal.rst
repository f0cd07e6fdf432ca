Formal proofs
=============

``make formal`` runs the SymbiYosys proofs below at small sizes. Each proof
has its own folder under ``dv/cpr/formal`` with a harness, an sby file and a
Makefile, and a task counts as passed only when sby reports PASS. A failed,
undecided or timed-out task fails the target, and a task still running after
``PROOF_TIMEOUT`` seconds (1800 by default) is stopped and fails. Every property apart
from the two-tracker comparison of ``copies_tracker`` is also written as a
concurrent assertion in the bound checker of its unit, so the same rule is
checked in every Verilator simulation at the shipped sizes.

Harnesses start in reset and leave every input free, apart from the
assumptions listed with each proof. Gaps of any length are allowed wherever a
valid input appears.

Proofs
------

================= =============================================== ================ ======================= ============== ======
Proof             Property                                        Size             Method                  Engine         Time
================= =============================================== ================ ======================= ============== ======
``unwrap``        ``lth_unwrap`` equals the serial unwrapper      ``LANES = 4``    unbounded               abc pdr        46 s
``window_sum``    ``lth_window_sum`` equals a direct centred sum  ``LANES = 4``,   unbounded, k-induction  smtbmc         65 s
                  of the stream, 4 cycles after the next beat,    3-bit terms,     depth 3                 bitwuzla
                  for any ``h`` per beat                          5-bit sums
``history_hold``  ``lth_beat_hold`` releases the previous beat    3 bits           unbounded               abc pdr        2 s
                  with the next one
``history_line*`` ``lth_delay_mem`` delays valid and data by      3 bits, depth    unbounded               abc pdr        2 s each
                  exactly ``DEPTH`` cycles                        1, 2 and 5
``history_``      ``lth_ingress`` hands every beat once, in       ``LANES = 4``,   unbounded, k-induction  smtbmc yices   26 s
``ingress``       order and with its mark, to stage 1 and the     delay line of    depth 4
                  tracker at cycle 1, to stage 2 at cycle 4 of    40 cycles
                  the next beat and to the slip corrector at
                  cycle 44 (NCO words) and 45 (flags) of the
                  beat after that
``slip_vote``     ``lth_slip_scan`` equals the serial pilot vote  ``LANES = 4``    unbounded, k-induction  smtbmc         50 s
                  lane by lane, with ``VOTE`` and ``PILOT_SEQ``                    depth 6                 bitwuzla
                  taken from the marked beat on
``commit``        ``lth_regs`` marks exactly the beat the commit  ``LANES = 4``    unbounded               abc pdr        36 s
                  rule names, ``VOTE``, ``MOD``, ``JOINT`` and
                  ``CTRL.PRELOAD`` reach the active copy at that
                  beat, the active copy changes at no other
                  cycle, and ``CTRL`` reads back the request
``copies_stage1`` ``lth_stage1`` gives every beat the ``WEIGHT``  ``LANES = 4``    unbounded, k-induction  smtbmc         147 s
                  table and ``RSHIFT`` it entered under at cycle                   depth 12                bitwuzla
                  8, and its h1 and ``JOINT`` at cycle 11. Each
                  copy changes only as a marked beat reaches
                  that cycle
``copies_stage2`` ``lth_stage2_cfg`` gives every beat, at any     ``LANES = 4``    unbounded, k-induction  smtbmc         93 s,
                  later read, the h2, ``JOINT``, ``MOD`` and      and 8, one lane  depth 3 and 1           bitwuzla       81 s
                  slicer thresholds of the last marked beat at    group
                  or before it
``copies_link``   The active configuration of ``lth_regs``        ``LANES = 4``    unbounded               abc pdr        18 s
                  changes only in the cycle in which
                  ``lth_ingress`` hands a marked beat to the
                  tracker
``copies_``       Two ``lth_freq_tracker`` copies whose           ``LANES = 4``    unbounded, k-induction  smtbmc         30 s
``tracker``       configurations agree in cycle 1 of every beat,                   depth 1                 bitwuzla
                  except for the preload on a beat without the
                  mark, give the same outputs
================= =============================================== ================ ======================= ============== ======

Times are wall times of one run of ``make formal`` in ``.ci/run`` on 8 cores,
where every task runs at the same time as the others and as ``make
coverage``.

The ingress proof follows one beat that the solver picks. Because the pick is
free, the proof covers every beat, while the state to track stays small. The
commit harness replaces the rest of the block by an environment that presents
the marked beat at any later cycle, so the result holds for every latency and
gap pattern. Its only assumption is that the marked beat is not presented
before it has been accepted. The slip vote harness assumes a legal ``VOTE``
and an active configuration that holds while the marked beat takes its
copies, which the commit proof shows.

The copy proofs take the configuration as a free input and follow one beat,
picked by the solver, with the configuration it entered under. The reset
configuration is the one the specification gives (``N1 = min(17, NMAX1)`` and
``N2 = min(15, NMAX2)``), the expected h1 and h2 are ``(N - 1) / 2``, and the
expected thresholds are ``2 * j * DS12`` with ``DS12`` computed from
``SPACING`` by the specification's formula. The harnesses assume what
``lth_regs`` and ``lth_ingress`` guarantee:

- the mark only comes with a valid beat,
- a committed ``N1`` or ``N2`` is odd and within the specification's limit,
- in the stage-1 harness, the configuration changes only in cycle 1 of a
  marked beat (``copies_link`` proves this for the real registers), and marks
  are at least 11 cycles apart,
- in the stage-2 harness, marks are more than two cycles apart and at most one
  mark follows the followed beat while it is inside.

The last two are far weaker than the real rule, because a commit waits until
the previous marked beat has left the block. The stage-2 harness reads the
banks with the epoch of the followed beat at any cycle after its cycle 4, and
``MOD`` and the thresholds from its cycle 8 on. The real pipeline reads them
at cycles 29, 30 and 35 of its schedule.

The tracker keeps no copy. It reads ``regs_all_cfg`` in cycle 1 of every beat,
so we split the claim in two. ``copies_link`` shows that the active
configuration changes only in cycle 1 of a marked beat, and the ``commit``
proof shows what it changes to. ``copies_tracker`` runs two trackers on the
same beats with configurations that may differ between beats, and in the
preload fields on a beat without the mark. Equal outputs mean that the tracker
takes its configuration in cycle 1 of a beat only, and the preload only from
the marked beat. The queue memory has no reset, so both trackers start with
the same queue contents.

The induction proofs carry lemmas that tie each register of the design to
the reference: the carry-save prefixes, the running base and the look-behind
vectors of the window sum, the position of the followed beat in the ingress
registers and in the delay memory, the vote state and pilot index of the
slip scan, the stage-1 copies against the configuration while no marked beat
is on its way to them, the two stage-2
banks against the last two committed configurations, and the state of the two
trackers against each other. The lemmas are assertions, so they are proved
too.

In simulation, the stage-1 checker compares the weight and window copies at
cycles 8 and 11 with the configuration at the beat's cycle 1, and checks that
they change only as a marked beat reaches those cycles. The stage-2 bank
checker (``lth_stage2_cfg_checker``) keeps the configuration committed for
each epoch and checks every read against it, apart from the slicer copies of
an epoch in the two cycles in which they load. The tracker checker asserts
that the active configuration changes only in cycle 1 of a marked beat, and
that a preload on the marked beat sets ``W``. The two-tracker comparison has
no single-run counterpart.

Fault trials
------------

Each proof was run once against a copy of the RTL with one planted fault, and
each failed. The faults were a beat hold that releases the first beat, a
delay line that wraps one entry early, an ingress register loaded one stage
early, a window sum that drops the carry word or releases the first window,
a vote that needs one pilot more, a pilot index that skips one entry, a
commit taken while a marked beat is inside, a stage-2 build whose two
valid copies differ, stage-1 weight and window copies loaded one cycle early,
a stage-2 bank written at the old epoch, a preload taken on every beat, and
an active copy that follows the shadows while a commit is pending. Where the
induction step failed first, a bounded run of 20 cycles gave a trace.

Limits
------

The stage-2 copy proof runs at ``LANES = 4`` and ``LANES = 8``. At 4 lanes
it first failed in the base case, one cycle after reset: ``lth_stage2_cfg``
reset both banks from the package value ``N2 = 15`` (h2 = 7), while the
specification and ``lth_regs`` reset ``N2`` to ``min(15, NMAX2) = 7`` (h2 = 3).
The banks now take the clamped value, and the top-level ``reset`` test runs in
the three ``LANES = 4`` builds, where it stopped on the window sum's range
assertion before the change.

The proofs follow the stage-1 copies to the points where the terms and the
window sums read them, and not into those datapaths. The cover statements in
the harnesses are not run by ``make formal``.
