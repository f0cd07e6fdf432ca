Design review
=============

The first rows are faults found in the plan before design work, each shown by
a concrete case worked through the plan against the requirements. A second
reading of the plan added three more cases (S1 to S3), and a later change of
the lock detector added S4. A reading of the RTL against the specification
before release added D1 and D2, and faults found after release added D3 to
D5. The table keeps each failing case, its severity, the fix, and the test or
run that covers it. A row whose check does not exist yet, or does not pass,
says so and is in the known-issues list of the README.

Tests named ``top:<name>`` are top-level tests in ``dv/cpr/tb`` and
``perf:<name>`` are the target measurements beside them, all run by
``make test`` against the reference model. Unit tests are named by their
folder in ``dv/cpr/unit``, and proofs (``make formal``) by their names in the
formal document.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Beats 0 to 99 followed by 1,000 idle cycles. A pipeline that froze on
       gaps held beats 54 to 99 for over 1,000 cycles, although only beats
       98 and 99 depend on later input.
     - high
     - Free-running pipeline with valid bits, only state is qualified, and
       each window point holds one beat. Beat n leaves ``LATENCY - 2``
       cycles after beat n+2 is accepted.
     - ``top:gaps`` (same input with and without random gaps, identical
       outputs, latency rule on every beat). The latency-rule check runs in
       every top-level test, and the ``history_ingress`` proof shows that the
       history hands on every beat once and in order.
   * - R2
     - Two carry-propagate adds of 21 to 26 bits in one 2.083 ns cycle
       (2 x 1.1 ns). At one add a cycle the old latency table reached 75.
     - high
     - Carry-save prefix with one resolving add, normalization before each
       arg (14 magnitude bits in stage 1, 16 in stage 2), table-driven
       fourth-harmonic term, two CORDIC iterations a cycle only on narrow
       data. The latency budget ends at cycle 52 counted from beat n+2,
       which is 54 cycles with continuous input.
     - ``make synth-flat`` job ``cpr_default_4`` (``lth_cpr`` at ``LANES = 4``
       with its units kept, 480 MHz on ASAP7, slow corner) meets timing with
       a worst slack of +303.3 ps. It ran on older RTL, before the slip
       corrector's early NCO ramp, the tracker's shared lock sum, the stage-2
       bank reset and the present stage-1 term. The flat jobs of the three
       reduced builds, which also predate the present stage-1 term, meet
       timing as well. The thirteen ``make pnr`` layouts of the README are
       of the present RTL, among them the paired-CORDIC lane, the window sum
       at 8 lanes and the slip corrector with its early ramp at
       ``LANES = 4``, and have positive setup and hold slack at both corners.
       ``make synth`` maps the full size module by module, and every leaf
       module meets timing there, but stage 1, stage 2, the slip corrector
       and the top are spoiled by unbuffered fan-out across module
       boundaries, so timing of the whole block at 480 MHz is listed in the
       known issues.
   * - R3
     - Stage 2 and the output used the live NCO phase instead of the beat's
       own. With W of 10 LSB a symbol, x1 was 22.5 degrees off and 16QAM
       corners sliced wrongly.
     - high
     - Each beat carries its NCO base and W through the history, and stage
       2 and the output rebuild ``base + i*W`` from them.
     - ``top:trk_lock50`` (tracker locked at 50 MHz, bit-true symbols,
       decisions and phases).
   * - R4
     - The one-LSB invariant was missed by the iteration counts of the old
       plan. With 10-bit inputs, two phases 4.8 LSB apart give identical
       16QAM samples, so the applied angle cannot be the reference.
     - high
     - 16-iteration NCO rotation with 10 guard bits, 15-iteration paired
       CORDIC on a 17-bit normalized vector, A24 angle constants, a single
       rounding. The reference is the phase the quantized samples carry.
     - ``perf:const_phase_16qam``, ``_32qam``, ``_64qam`` and ``_128qam``
       at the operating points' windows and ``perf:const_phase_zero_lw_*``
       at the windows of a link without phase noise pass (worst 1 LSB
       against the sample phase) with the weight tables of the Link
       settings of the specification.
   * - R5
     - Every pilot of a beat was compared against the correction at beat
       entry. One quarter-turn step at lane 5 with pilots every 16 symbols
       gave three corrections and six counts.
     - medium
     - Serial scan over up to eight pilots of a beat against the running
       correction. The run restarts after each correction, and the state
       carries into the next beat.
     - ``perf:slips_16``, ``perf:slips_64`` and ``perf:slips_256`` (200 slips
       each, all corrected within four pilot periods, one count each), the
       ``slip`` unit test and the ``slip_vote`` proof.
   * - R6
     - A commit overwrote the active copy while the previous marked beat was
       still in the later stages. With 46-beat frames, one frame got its
       stage-2 decisions from one mode and its final decisions from
       another.
     - medium
     - The active copy holds until the marked beat has left the block, and
       a commit pending before then waits for the next frame start.
     - ``top:commit`` (back-to-back commits on short frames, mode and table
       changes, bit-true on both polarizations), the ``regs`` unit test and
       the ``commit`` proof.
   * - R7
     - Toggling joint mode moved one polarization by a quarter turn,
       because the shared chain continued with one polarization's count.
     - medium
     - Both unwrap chains and carries always run. In joint mode stage 1
       hands both the shared theta1, and each counts against its own carry.
     - ``top:joint`` (joint toggled at frame starts near pi/4, bit-true).
   * - R8
     - The loop delay counted only the forward path. With the return path
       it is 32 beats or more, where gains derived for 25 beats oscillate.
     - medium
     - A fixed delay of D = 32 beats through a queue preloaded with zeros,
       gain limits derived for D, and an assertion that the queue never runs
       empty.
     - ``top:trk_pullin_pos``, ``top:trk_pullin_neg``, ``top:trk_ramp``,
       ``top:trk_gain`` (largest legal gains), ``top:trk_scaled_pos`` and
       ``top:trk_scaled_neg`` (the pull-in carried to ``LANES = 4``) and the
       ``tracker`` unit test.
   * - R9
     - In the first cycles after reset an internal synchronizer dropped a
       beat, the first slope compared against a reset value and fed a false
       53 MHz error, and look-behind registers held stale data.
     - medium
     - Reset is released synchronously outside the block, and the block
       accepts from the first cycle. The first slope is not used, and bases and
       look-behind registers reset to zero.
     - ``top:reset`` (reset in mid-traffic, a beat and an APB access in the
       first cycle after release), at ``LANES = 16`` and in the three
       ``LANES = 4`` builds.
   * - R10
     - The stage-2 window step put a log shifter, a 22-bit subtract and the
       joint add in one cycle (about 2.25 ns).
     - medium
     - Window select and subtract in one cycle, joint sum and normalization
       in their own.
     - ``make pnr`` layout ``window_sum`` (8 lanes) with +682.9 ps of setup
       slack at the slow corner after routing, and ``make synth-lane``,
       which times one component of the stage-2 window sum at 128 lanes
       with +267.6 ps. ``make synth`` maps the 128-lane window sums of
       both stages on their own, at 339,165 and 313,240 cells with +242.7
       and +236.2 ps.
   * - R11
     - Without gain compensation x2 carried the square of the CORDIC gain
       (about 2.71), so a 300-LSB symbol saturated.
     - medium
     - Slicer thresholds scaled by the gain at configuration time, and x2
       multiplied by the constant inverse gain before the output.
     - ``top:extremes`` (saturated symbols, bit-true), and
       ``perf:evm_16qam``, ``_32qam``, ``_64qam`` and ``_128qam`` pass with
       a pilot every 64 symbols. With one every 256 symbols 128QAM misses
       the EVM target in some runs outside ``make test``, which the README
       lists as a known issue of the algorithm.
   * - R12
     - The build without the ML stage takes its phase from stage 1 alone
       and misses the one-LSB invariant in every format. The table of the
       cap gives almost all its weight to the rings whose points all lie on
       the diagonals, and the pilots lie on one of them, so theta1 follows
       the rounding of those few points rather than that of the whole
       window. A short window with sparse pilots can hold none of them.
     - medium
     - No RTL change, because the arithmetic of stage 1 is not the limit.
       The build is held to the same reference as the others, and its
       misses are listed.
     - ``perf:const_phase_noml_16qam``, ``_32qam``, ``_64qam`` and
       ``_128qam`` at the operating points' windows, and
       ``perf:const_phase_zero_lw_noml_*`` at the windows of a link without
       phase noise, miss and are listed in
       ``dv/cpr/tests/known_failures.txt``. ``make sweep-noml`` runs them
       over seeds, windows and pilot spacings, and its figures are in the
       README's Known issues, in the row "The build without the ML stage
       misses the 1-LSB invariant and the EVM target for 32 and 128QAM".
   * - S1
     - Stage 2 summed ``conj(d) * x1`` with each term in its own stage-1
       frame, so the output phase carried ``theta1(n) - mean(theta1)``.
       Noiseless 16QAM at N1 = 17 gave about 12 LSB rms at N2 = 11.
     - high
     - Stage 2 sums ``conj(d) * y * j**m``, with only the NCO removed from
       ``y`` and each term turned by its own quadrant, turns the sum back by
       the centre's quadrant, and turns the centre ``y`` by the sum's
       argument.
     - Model self-test ``constant phase``, ``perf:const_phase_16qam``
       (N1 = 17, worst 1 LSB) and ``top:mods`` (bit-true).
   * - S2
     - A commit that changed N1 also reloaded the frequency preload, so a
       tracker locked at +100 MHz fell back to W = 0 and could not
       reacquire at N1 = 221.
     - medium
     - The preload is loaded only by a commit that carries the preload
       request bit (``CTRL.PRELOAD``). Every other commit leaves W, the
       integrator and the NCO phase alone.
     - ``tracker`` unit test ``preload`` (a later commit without the request
       keeps W, bit-exact against the reference loop) and ``top:commit``,
       whose random commits carry ``CTRL.PRELOAD`` in some cases and not in
       others, bit-true against the model.
   * - S3
     - After a reset in mid-frame, pilots were compared against the wrong
       sequence entries, giving false corrections and counts until the next
       frame start.
     - medium
     - Pilots are ignored until the first frame start after reset. Until
       then s and the run stay 0 and nothing is counted.
     - ``slip`` unit test (reset in mid-traffic with pilots before the first
       frame start, bit-exact), ``top:reset`` and the model self-test
       ``slip corrector, hand-worked``.
   * - S4
     - The lock counter took the 32 zero entries that fill the slope queue
       after reset as in band, so ``LOCK`` rose 64 beats after the loop was
       enabled with no measurement behind it. It also judged single slopes:
       at ``LANES = 128`` and a linewidth of 1e-4 the per-beat slope has a
       standard deviation near 80,000, beyond any 16-bit ``LOCK_THR``, so a
       run of 64 in-band beats never came.
     - medium
     - Only measured slopes (from beat 1 on) count. The detector averages
       them over blocks of 256 beats and compares the average with
       ``LOCK_THR``, whose reset value of 30000 is derived in the
       specification from the slope noise.
     - ``top:trk_lock80`` (loop enabled at +80 MHz with the reset
       ``LOCK_THR``, ``LOCK`` low until pull-in), ``top:trk_lock_thr``
       (the threshold scaled to ``LANES = 16`` and ``4`` against held
       offsets of 1.5 and 0.5 times its offset), the ``tracker`` unit tests
       ``lock_unlock`` and ``lock_floor``, and the model self-tests ``lock
       detector blocks, threshold, preload and TRK_EN`` and ``slope noise at
       the operating points against LOCK_THR``.
   * - D1
     - ``lth_cpr`` took any ``LANES``. At ``LANES = 2`` it linted clean,
       with the tracker taps on lanes 0, 0, 1 and 1 and a smallest ``KI``
       of 4. At ``LANES = 12`` lint only warned about a stage-1 weight copy
       index, and the NCO base would step by 16 W a beat instead of 12 W.
     - low
     - The top stops elaboration with an error unless ``LANES`` is a power
       of two from 4 to 128. It stops ``make lint`` and, since D2, every
       testbench build.
     - Verilator lint with the flags and checkers of ``make lint`` fails on
       the check at ``LANES = 2`` and ``12``, and is clean at 4, 8, 16, 32
       and 64 in all four builds. ``make lint`` itself runs at the default
       ``LANES`` only, so CI does not try an illegal value.
   * - D2
     - The elaboration checks of the RTL (the stage-2 schedule, the CORDIC
       stage counts and the ``LANES`` check of D1) do not stop a Verilator
       testbench build. Verilator 5.052 reports ``$error`` and ``$fatal``
       during elaboration as the warnings ``USERERROR`` and ``USERFATAL``,
       and the testbenches build with ``-Wno-fatal``. A lint-only run at
       ``LANES = 2`` with the top-level testbench's warning flags printed
       the D1 message and finished with status 0.
     - low
     - The testbench Makefiles of ``dv/cpr/tb`` and ``dv/cpr/unit`` add
       ``-Werror-USERERROR -Werror-USERFATAL`` after ``-Wno-fatal``.
     - A top-level testbench build at ``LANES = 12`` stops with
       ``%Error-USERERROR`` on the D1 check and status 2 from make. The
       legal builds still build and pass in ``make test``.
   * - D3
     - ``rst_n`` falls in mid-traffic and stays low. In the next cycle a
       write of ``MODE`` (``0x014``, ``pwdata = 2``, ``pstrb = 4'b1111``)
       makes its setup phase, and its access phase follows in reset. The
       block answered with ``pready = 1`` and ``pslverr = 0``, stored
       nothing, and ``MODE`` read 0 after release. Reads in reset ended OKAY
       as well. A driver that configures the block while a reset controller
       still holds it got no error, and the block left reset in 16QAM with
       an empty weight table.
     - medium
     - An access phase in reset ends with ``pslverr = 1``
       (``pslverr = access & (~rst_n | error)``), as the interface
       specification's section Reset states. The register checker's
       ``a_refused_in_reset`` asserts it, and ``prdata = 0``, in every reset
       cycle.
     - ``top:reset_apb`` at ``LANES = 16`` and in the ``LANES = 4`` build
       without the ML stage, and the ``regs`` unit cases ``reset_access``
       and ``reset_mid_traffic``. All three fail on the RTL before the fix.
   * - D4
     - Every SDC gave inputs and outputs alike a minimum delay of +0.05 T
       (104 ps). An output's hold requirement was then -104 ps, while the
       unit on the other side of the boundary assumed that its inputs change
       no earlier than +104 ps. A flop that drives an output port through an
       inverter arrives 34 ps after the edge at BC, so about 70 ps of the
       hold margin that the receiving unit was credited with was checked by
       no layout.
     - medium
     - The minimum output delay is -0.05 T in ``syn/pnr/constraint.sdc``,
       ``syn/constraint.sdc`` and ``syn/lane/constraint.sdc``, so every
       output is held to change no earlier than its neighbour assumes.
     - ``make pnr``: the layouts of the README's table, run with the changed
       constraints.
   * - D5
     - 16QAM at 18.4 dB, zero linewidth and a constant carrier, with the
       Link settings then given for a link without phase noise (A4 table,
       ``N1 = 17``, ``N2 = 63``, ``VOTE = 2``) and a pilot at level
       ``(1, 1)`` every 64 symbols. Stage 1 made a spurious quarter-turn
       unwrap step, and the decisions of one polarization stayed turned
       until two pilots had disagreed. Seed 822 of ``perf:zero_lw_ber_16qam``
       counted 208 bit errors from beat 4, where the erfc interval is 20 to
       61, and its EVM was 0.273 dB below the input.
     - high
     - Every format takes ``N1 = NMAX1`` on a link without phase noise, and
       16QAM keeps its A4 table there. In 300 million symbols of
       ``make step-rate-cpr`` the A4 table made 7 steps at ``N1 = 17`` and
       none at ``N1 = 255``. At ``LANES = 4`` the longest window is 7
       symbols, and the step rate there stays in the README's known issues.
     - ``perf:zero_lw_ber_16qam`` with ``perf:erfc_zero_lw_ber_16qam``, and
       the same pair in the no-cross and no-tracker builds, all at seed 822.
       With ``+N1=17`` all three fail as above, and at ``N1 = 255`` each
       counts 44 errors.
