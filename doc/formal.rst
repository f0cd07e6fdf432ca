Formal proofs
=============

``make formal`` runs the SymbiYosys proofs below at small sizes. Each proof
has its own folder under ``dv/formal`` with a harness, an sby file and a
Makefile, and a task counts as passed only when sby reports PASS. A failed,
undecided or timed-out task fails the target. Every property is also written
as a concurrent assertion in the bound checker of its unit, so the same rule
is checked in every Verilator simulation at the shipped sizes.

Harnesses start in reset and leave every input free, apart from the
assumptions listed with each proof. Gaps of any length are allowed wherever a
valid input appears.

Proofs
------

================= =============================================== ================ ======================= ============== ======
Proof             Property                                        Size             Method                  Engine         Time
================= =============================================== ================ ======================= ============== ======
``unwrap``        ``lth_unwrap`` equals the serial unwrapper      ``LANES = 4``    unbounded               abc pdr        50 s
``window_sum``    ``lth_window_sum`` equals a direct centred sum  ``LANES = 4``,   unbounded, k-induction  smtbmc         63 s
                  of the stream, 4 cycles after the next beat,    3-bit terms,     depth 3                 bitwuzla
                  for any ``h`` per beat                          5-bit sums
``history_hold``  ``lth_beat_hold`` releases the previous beat    3 bits           unbounded               abc pdr        1 s
                  with the next one
``history_line*`` ``lth_delay_mem`` delays valid and data by      3 bits, depth    unbounded               abc pdr        1 s each
                  exactly ``DEPTH`` cycles                        1, 2 and 5
``history_``      ``lth_ingress`` hands every beat once, in       ``LANES = 4``,   unbounded, k-induction  smtbmc yices   14 s
``ingress``       order and with its mark, to stage 1 and the     delay line of    depth 4
                  tracker at cycle 1, to stage 2 at cycle 4 of    40 cycles
                  the next beat and to the slip corrector at
                  cycle 44 (NCO words) and 45 (flags) of the
                  beat after that
``slip_vote``     ``lth_slip_scan`` equals the serial pilot vote  ``LANES = 4``    unbounded, k-induction  smtbmc         37 s
                  lane by lane, with ``VOTE`` and ``PILOT_SEQ``                    depth 6                 bitwuzla
                  taken from the marked beat on
``commit``        ``lth_regs`` marks exactly the beat the commit  ``LANES = 4``    unbounded               abc pdr        25 s
                  rule names, ``VOTE``, ``MOD``, ``JOINT`` and
                  ``CTRL.PRELOAD`` reach the active copy at that
                  beat, the active copy changes at no other
                  cycle, and ``CTRL`` reads back the request
================= =============================================== ================ ======================= ============== ======

Times are wall times of one run on a shared machine, 3 minutes 14 seconds in
all.

The ingress proof follows one beat that the solver picks. Because the pick is
free, the proof covers every beat, while the state to track stays small. The
commit harness replaces the rest of the block by an environment that presents
the marked beat at any later cycle, so the result holds for every latency and
gap pattern. Its only assumption is that the marked beat is not presented
before it has been accepted. The slip vote harness assumes a legal ``VOTE``
and an active configuration that holds while the marked beat takes its
copies, which the commit proof shows.

The induction proofs carry lemmas that tie each register of the design to
the reference: the carry-save prefixes, the running base and the look-behind
vectors of the window sum, the position of the followed beat in the ingress
registers and in the delay memory, and the vote state and pilot index of the
slip scan. The lemmas are assertions, so they are proved too.

Fault trials
------------

Each proof was run once against a copy of the RTL with one planted fault, and
each failed. The faults were a beat hold that releases the first beat, a
delay line that wraps one entry early, an ingress register loaded one stage
early, a window sum that drops the carry word or releases the first window,
a vote that needs one pilot more, a pilot index that skips one entry, a
commit taken while a marked beat is inside, and a stage-2 build whose two
valid copies differ. Where the induction step failed first, a bounded run of
20 cycles gave a trace.

Limits
------

The proofs do not cover how ``lth_stage1``, ``lth_stage2`` and
``lth_freq_tracker`` copy their fields at the marked beat. The ingress proof
shows that the mark reaches each of them with its own beat, and the slip vote
proof covers the copies of the slip scan. The cover statements in the
harnesses are not run by ``make formal``.
