Design review
=============

Rows E1 to E5 are faults found in the equalizer's plan before design work,
each shown by a concrete case worked through the plan against the
requirements.
Building the register file against the interface specification added E6 and
E7, both about rules the specification left open. A fault found in the RTL
later added E8. The table keeps each
failing case, its severity, the fix, and the test or run that covers it.

Tests named ``top:<name>`` are the top-level tests of
``dv/eq/tests/cases/top_tests.txt``, and ``perf:<name>`` are the target
measurements of ``perf_tests.txt`` beside it. Both run in ``make test``. The
figures quoted for the target measurements come from its ``eq_perf`` suites
(``make -C dv/eq/tb test-perf``), as the README's equalizer results give them,
and the performance document holds their specification. Unit tests are named
by their folder in ``dv/eq/unit`` and the test inside it. A test listed in
``dv/eq/tests/known_failures.txt`` is called a known failure here. A check
marked ``planned`` does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A tracker that applies one matrix to every frequency, placed behind
       the filter, cannot undo a polarization rotation that sits on the
       receiver side of the differential group delay. On top of that, taps
       that change once every 704 beats and learn from a single beat of data
       lag by radians when the rotation turns at 50 krad/s.
     - high
     - The engine accumulates the gradient on every beat over a group of
       lanes. The tracking targets say where the rotation sits: ahead of a
       0.1-symbol delay at 50 and 500 krad/s, and behind it at 50 krad/s.
     - ``perf:track_ahead_50k`` (0.009 dB below the static reference, no
       mapping change) and ``perf:track_behind_50k`` (0.052 dB), both at
       ``LANES = 128`` from taps loaded for the channel.
       ``perf:track_ahead_500k`` is a known failure, so the row is open at
       500 krad/s. It loses 12.76 dB against 0.5 dB and changes its mapping in
       2,281 blocks, because ``J`` at the largest step of the operating
       range turns more slowly than the channel (see the README's known
       issues)
   * - E2
     - The update of ``J`` did not fit one clock. The add, four squares,
       ``3 - p``, a multiply and the rounding all sat on the path from one
       beat to the next.
     - high
     - The step and a norm correction ``-gamma (p - 1) J`` are formed in the
       delayed part of the loop and pass through the queue, so the ``J``
       register needs one add a beat. With ``gamma = 1/32`` the loop is
       stable at ``D_J = 16``.
     - the ``tracker`` unit test ``norm_long_run`` (200,000 beats at the
       largest step of the operating range at ``LANES`` 4, 8 and 16, within
       the specification's bound, for example 0.235 against 0.60 at 4 lanes
       in ``make test``), the proof ``loop_queue`` (the queued step of beat k
       reaches beat k + ``D_J``, unbounded), and
       the ``tracker_8`` job of ``make synth-eq``, whose worst path into the
       ``J`` register has +655.8 ps at 480 MHz
   * - E3
     - Taps indexed from zero moved the centre of the filter with
       ``NTAPS``. With 31 taps the identity fell on odd samples, half a
       symbol off. Narrowing from 31 to 15 taps kept taps 0 to 14 and
       dropped the main tap. The engine also added the gradient, which
       climbs the cost instead of descending it.
     - medium
     - Taps sit around a fixed even centre ``C = (TAPS_MAX - 1) / 2``,
       ``NTAPS`` selects a window symmetric about it, and the update
       subtracts the gradient.
     - ``top:ntaps_narrow`` (a filter converged by constant-modulus updates,
       then narrowed in ``NTAPS`` step by step down to one tap, bit-true at
       ``LANES`` 8 and 16), ``top:ring_ntaps`` (``NTAPS`` and the ring table
       changed while beats flow, constant modulus and radius directed in
       turn, at ``LANES`` 8 and 16), ``top:identity`` (every output symbol
       checked against the even input sample it passes, at ``LANES`` 8 and
       16, and in the model self-test at every ``LANES``), ``perf:acquisition_16qam``
       and ``perf:acquisition_64qam`` (20 channels, each within 0.5 dB of its
       converged SNR by update 77 at the latest), and ``perf:narrow_16qam``
       (0.31 dB after narrowing to 17 taps). ``perf:narrow_64qam`` is a known
       failure. It loses 1.43 dB against the static target of 1.0 dB, and the
       real-arithmetic path loses the same, which the README's known issues
       put down to the slow recovery of the taps after the cut
   * - E4
     - The blind errors do not see the relative phase of the two outputs, so
       ``J`` drifts along ``diag(e^{j psi}, e^{-j psi})``. When the relative
       phase reaches pi/4 the joint sum of the phase recovery cancels.
     - medium
     - A slow loop on the differential phase, taken from the fourth powers
       of the two outputs, adds ``j * delta * (a, b)`` to the queued step.
       It is a sign loop with a step of ``2**-MU_P`` radian, so it needs no
       arctangent.
     - ``perf:static_16qam`` and ``perf:static_64qam`` on two channels
       each (relative phase 0.0035 to 0.0082 rad rms against 0.01 rad). The
       README's known issues note that this figure is noisy and two channels per
       modulation are a thin sample. Planned: a chain test with the phase
       recovery in joint mode
   * - E5
     - The previous-beat register was not reset. Starting from X, the first
       step makes ``J`` unknown for good, and after a reset in mid-traffic
       the first block carries samples from before the reset.
     - medium
     - The history starts at zero with a flag that reset clears, and the
       delay line of the gradient samples is qualified the same way.
     - ``top:reset`` (reset in mid-traffic with a beat and an APB access in
       the first cycle after release, compared with the model started at
       that beat), the ``ingress`` unit test (zero history after reset and
       after resets in mid-traffic, at ``LANES`` 4, 8 and 16), and random
       initial state in every testbench build. Planned: a gate-level X check
       of the equalizer (``make gate`` covers the phase recovery only)
   * - E6
     - The specification clears ``COMMIT`` and ``INIT`` in the cycle of the
       mark and lets a write take effect at the end of its cycle, but does
       not say which wins when ``CTRL`` is written in the mark cycle. Take a
       write of ``COMMIT | INIT`` in the cycle a pending commit is taken. If
       the clear wins, or the write counts as a second ``COMMIT`` while one
       is pending, ``INIT`` is lost or left behind without a commit, and
       ``STATUS`` shows nothing pending, so software believes the
       initialization went out. The same question arises for a shadow write
       in that cycle, which the table of meeting requests describes as taken
       "as they stand in the cycle it is taken".
     - medium
     - Writes land after the clear. A ``CTRL`` write in the mark cycle
       requests a new commit, and its ``INIT`` travels with that one. The
       commit takes the shadows as they stand at the start of the mark
       cycle, so a shadow write in that cycle waits for the next commit.
       The interface specification's section Configuration commit now
       states both rules, in its text and in its table of meeting requests.
     - ``regs`` unit tests ``commit_cycle_writes`` and ``random`` at
       ``LANES`` 4, 16 and 128, both checked in every cycle against the
       bench's register model
   * - E7
     - ``STATUS.INIT_PENDING`` must read 1 from the request until the
       period end that serves it, but the specification does not say how
       the registers learn when the marked beat has reached the engine. If
       the engine shows its own pending flag two cycles after it takes the
       marked beat, while the registers stop counting the beat as on its
       way after ``LATENCY + 4`` cycles, ``INIT_PENDING`` reads 0 for one
       cycle in mid-flight and software may load the next load set too
       early.
     - low
     - The registers count the marked beat as on its way through cycle
       ``t + LATENCY + 4``. The engine raises ``adapt_regs_init_pending``
       from the next cycle until the serving period end, and never raises
       it when the marked beat itself ends the period. The architecture
       document now gives this timing for the engine.
     - ``regs`` unit test ``init_flow`` (``STATUS`` read in every cycle, an
       engine stand-in serving 0, 1, 3 and 20 cycles after the beat
       arrives, at ``LANES`` 4, 16 and 128), and ``top:init_status`` at
       ``LANES`` 8 and 16
   * - E8
     - ``rst_n`` falls in mid-traffic and stays low while software writes
       ``ADAPT`` (``0x020``) or reads ``STATUS`` (``0x014``). The access
       phase ended with ``pready = 1`` and ``pslverr = 0``, and the write
       was dropped, so software learned nothing of it. The register checker
       asserted ``pslverr = 0`` in reset.
     - medium
     - An access phase in reset ends with ``pslverr = 1``, as the interface
       specification's section Reset states, and the checker's
       ``a_refused_in_reset`` asserts that rule.
     - ``top:reset_apb`` at ``LANES`` 8 and 16, and the ``regs`` unit tests
       ``access_in_reset`` and ``reset_mid_traffic``. All three fail on the
       RTL before the fix.
