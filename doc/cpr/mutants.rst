Mutants
=======

The mutants are deliberate test bugs. Each row of ``dv/cpr/mutants/mutants.tsv``
changes one operator on one line of a unit's RTL, and ``make mutants`` plants
that fault in a copy of the repository and runs the row's test there. A test
that still passes with the fault in place has a hole. The faults exist only in
those copies and are never part of the product, and the RTL is never switched,
parameterized or weakened to make a fault easier to catch.

The table holds 30 rows, 15 on control lines and 15 on datapath lines, with at
least three in each of the seven units. It is committed before it is ever run.
A row is removed only when its mutant does not build or its line has gone from
the RTL, and a later draw only adds rows under new ids.

Drawing
-------

``scripts/mutants_draw.py`` lists the candidate lines of the unit files. A
candidate is a statement line that holds one of the operators below. We leave
out comments, declarations, port and parameter lists, instance parameters,
generate and loop headers, the ``if (!rst_n)`` lines and assertions. The
generated trig table is not a unit file.

A line is control when it is an ``if``, ``case`` or ``while`` condition, or when
the signal it assigns is a valid, mark, enable, reset value, state, counter,
pointer, carry, flag or register decode (for example ``valid_s24``,
``queue_write_ptr``, ``carry_quad`` or ``write_ok``). Every other line is
datapath. The class is a name heuristic, and it is written into the table so
that it can be read and argued with.

The candidates are sorted and then shuffled once with ``shuf``, fed by the
seed committed in ``dv/cpr/mutants/draw.txt``. The draw walks the shuffled
list, first taking three lines of every unit and then filling 15 control and
15 datapath lines.

The draw file holds everything that belongs to the phase recovery: the seed,
the row counts and the unit minimum, the units with their files, and the test
of each file, unit and build option. Another block keeps its own file in
``dv/<block>/mutants/draw.txt`` and draws into its own table with
``scripts/mutants_draw.py --block <block>``, which leaves our rows alone.

The fault of a line is fixed by the line alone. We take the first operator of
this list that occurs on the line outside an index, or inside an index when
there is none outside, and change its first occurrence.

.. list-table::
   :header-rows: 1

   * - Operator
     - Becomes
   * - ``==``, ``!=``
     - ``!=``, ``==``
   * - ``&&``, ``||``
     - ``||``, ``&&``
   * - ``<=`` (compare), ``>=``
     - ``<``, ``>``
   * - ``<``, ``>``
     - ``<=``, ``>=``
   * - ``>>>``
     - ``>>``
   * - ``+``, ``-``
     - ``-``, ``+``
   * - ``&``, ``|``, ``^``
     - ``|``, ``&``, ``|``
   * - ``!``, ``~``
     - removed
   * - ``1'b1``, ``1'b0``
     - ``1'b0``, ``1'b1``
   * - ``<<``, ``>>``
     - ``>>``, ``<<``
   * - constant index ``[N]``
     - ``[N+1]``

Bounds of a ``[msb:lsb]`` range are never changed, so that a fault does not
turn into a width change or a reversed range, which would only fail to build.
A lint sink (``unused_*``) is skipped because a fault there cannot be seen.

A later draw adds rows, for example after a row was removed:
``scripts/mutants_draw.py --unit slip --control 1 --datapath 0`` draws the next
unused line of the slip unit from the same shuffled list.

Tests
-----

Every row names one quick run of its unit's own testbench, with one build and
one seed, as the draw file assigns it. The unit Makefiles take their variant lists from the command line,
so ``make test`` in the unit folder is unchanged. The ingress has no unit
testbench, and its rows run one top-level test at ``LANES = 4``. A line in the
branch that a build option turns off is only built without that option, so
its row runs the matching build instead. Rows m05 and m06 run the tracker
testbench's ``l8_no_tracker``, and m22 runs the stage-2 testbench's ``no_ml``.

.. list-table::
   :header-rows: 1

   * - Files
     - Test of the row
   * - ``lth_ingress.sv``
     - top level ``l4``, test ``gaps`` (``commit`` for mark lines), seed 1
   * - ``lth_freq_tracker.sv``
     - tracker testbench, ``l8``
   * - ``lth_stage1.sv``, ``lth_stage1_term.sv``, ``lth_cordic_vector.sv``,
       ``lth_cordic_stages.sv``
     - stage-1 testbench, ``LANES = 4``
   * - ``lth_window_sum.sv``
     - window-sum testbench, ``LANES = 8``, stage-1 widths
   * - ``lth_unwrap.sv``, ``lth_unwrap_prefix.sv``
     - unwrapper testbench, ``LANES = 8``, seed 1
   * - ``lth_stage2.sv``, ``lth_stage2_cfg.sv``, ``lth_cordic_rotate.sv``,
       ``lth_cordic_paired.sv``
     - stage-2 testbench, ``lanes4``
   * - ``lth_slicer.sv``, ``lth_slicer_thresholds.sv``
     - slicer testbench
   * - ``lth_slip.sv``, ``lth_slip_scan.sv``
     - slip testbench, ``lanes8_cross1``, seed 1
   * - ``lth_regs.sv``, ``lth_regs_stats.sv``
     - register testbench, default build

Running
-------

``make mutants`` calls ``scripts/mutants.sh build/mutants`` and then runs the
equalizer's table in the same way, as its Mutants document describes. Only the
rows of units listed in ``dv/cpr/mutants/units.txt`` run. A unit joins that
list in the change where its own tests first pass, without waiting for the top
level.

For every row the script copies ``rtl``, ``dv``, ``scripts``, ``sw`` and the
Makefile into ``build/mutants/<id>``, checks that the old text is still on the
line, plants the new text and runs the test in the copy. If the old text has
moved but occurs exactly once in the file, the fault goes there. Each distinct
test is also run once without a fault, and a row whose test fails unmutated is
not run. Rows run in parallel, up to ``nproc`` at a time, with two build jobs
each. The copies are compiled without C++ optimization, which makes a build
about three times faster and costs little on runs this short. Under ``make ci``
the mutants run beside the test suites, one row for every four cores
(``MUTANTS_JOBS``).

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
     - Counted as
   * - killed
     - the test built, ran and failed, including by a testbench watchdog
     - killed
   * - survived
     - the test passed with the fault in place
     - survived, and unwaived unless waived
   * - no build
     - Verilator or the C++ compiler rejected the copy
     - without a verdict and unwaived, row to be removed
   * - gone
     - the old text is no longer in the file
     - without a verdict and unwaived, row to be removed
   * - timeout
     - the wall-clock limit (``MUTANTS_TIMEOUT``, 600 s) ran out
     - without a verdict and unwaived
   * - not run
     - the unmutated test fails
     - without a verdict and unwaived

The closing line counts the rows, for example
``mutants: 29 killed, 1 survived (1 waived with a passing proof), 0 unwaived``.
It adds the rows without a verdict when there are any. A waiver proof that
does not pass counts as one more unwaived row. The script exits non-zero
unless the unwaived count is zero. The line is worded so that it is never
read as a test runner's ``N passed, N failed``.

A survivor gets a new or stronger test in its unit testbench, or it is shown
equivalent and waived. At most two rows may be waived, each in
``dv/cpr/mutants/waivers.txt`` with its reason. A waived row may carry a proof in
``proofs/<id>.sby`` beside the table. The script runs every such proof after the
rows, and a proof that does not pass fails the run, so the waiver holds only
while its proof does.

Results
-------

The committed table was run in full by ``make mutants`` inside ``.ci/run``
on 8 cores, 2 parallel rows beside the test suites, in 703 s of wall time.
Every row built and found its text at its line.

======== ==== ====== ========
Unit     Rows Killed Survived
======== ==== ====== ========
ingress  3    3      0
tracker  3    3      0
stage1   5    5      0
unwrap   3    3      0
stage2   8    7      1
slip     5    5      0
regs     3    3      0
======== ==== ====== ========

No row failed to build, no line had gone, and no row timed out. The survivor
is m22, which makes the stage-2 reduced build's beat hold read the valid copy
of polarization 1 instead of polarization 0. The two copies come from
identical CORDIC valid pipelines fed by one input, so they are equal in every
reachable state, and a design that reads either one behaves the same.

We prove that equality rather than argue it. ``dv/cpr/mutants/proofs/m22.sby``
builds ``lth_stage2`` without the ML stage at ``LANES = 4`` and proves with
``abc pdr``, from reset and for any input, that ``x1_valid_s29[1][0]`` equals
``x1_valid_s29[0][0]`` in every cycle. The proof is unbounded and takes a few
seconds. The stage-2 checker asserts the same for all copies in every
simulation. m22 is the only waived row.

An eqy proof against the unmutated module was tried at the same size and did
not finish. eqy cut the module into about 31,000 partitions and had proved a
few hundred after five minutes. It also matches state by name, so the two
valid copies are separate cut points, and their equality is a fact about the
reachable states that its partitions cannot see. Mapping one copy onto the
other is refused, because the copy of polarization 0 is then matched twice.

Rows follow their text when a change moves it. When the three CORDICs began
to share their valid pipeline and stage registers (``lth_cordic_stages.sv``),
the enable line of m09 moved into that module with its text unchanged, and
the row kept its stage-1 test. The fault now reaches the pipelines of all
three CORDICs, although only the stage-1 testbench runs it. The rows of the
ingress, the tracker, stage 2 and the slip corrector moved with later changes
in the same way, and no row has left the table.
