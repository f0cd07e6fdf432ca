Mutants
=======

The equalizer's mutants are deliberate test bugs. Each row of
``dv/eq/mutants/mutants.tsv`` changes one operator on one line of a unit's RTL,
and ``make mutants`` plants that fault in a copy of the repository and runs the
row's test there. A test that still passes with the fault in place has a hole.
The faults exist only in those copies and are never part of the product, and
the RTL is never switched, parameterized or weakened to make a fault easier to
catch.

The table holds 30 rows, 15 on control lines and 15 on datapath lines, with at
least three in each of the six units. It was committed before it was ever run.
A row is removed only when its mutant does not build or its line has gone from
the RTL, and a later draw only adds rows under new ids.

Drawing
-------

The rows were drawn by ``scripts/mutants_draw.py --block eq`` from
``dv/eq/mutants/draw.txt``, which holds the seed, the row counts and the unit
minimum, the units with their files, and the test of each unit. The candidate
lines, the control and datapath classes, the shuffle and the operator list are
those of the phase recovery, described in the section Drawing of the phase
recovery's Mutants document. The twiddle table and the packages are not unit
files.

========= ==================================================================================
Unit      Files
========= ==================================================================================
ingress   ``lth_eq_ingress.sv``
fft       ``lth_eq_fft.sv``, ``lth_eq_fft_column.sv``, ``lth_eq_fft_butterfly.sv``
filter    ``lth_eq_filter.sv``, ``lth_eq_filter_bin.sv``
tracker   ``lth_eq_pol_tracker.sv``, ``lth_eq_tracker_lane.sv``, ``lth_eq_tracker_loop.sv``,
          ``lth_eq_sum_tree.sv``, ``lth_eq_monitor.sv``
adapt     ``lth_eq_adapt.sv``, ``lth_eq_adapt_acc.sv``, ``lth_eq_adapt_dft.sv``
regs      ``lth_eq_regs.sv``, ``lth_eq_regs_stats.sv``
========= ==================================================================================

Tests
-----

Every row names one quick run of its unit's own testbench, with one build and
one seed. The unit Makefiles take their variant lists from the command line, so
``make test`` in a unit folder is unchanged. The transform's testbench builds
one direction at a time, and the offset product of the butterfly serves only
the inverse, so a line holding ``offset.`` runs the inverse build instead.

Two runs are left out of the rows. Of the unit's files, the accumulator clamp
bench (``ACC=0``) compiles only ``lth_eq_adapt_acc.sv``, which holds no row,
so it cannot fail on any of them, and it took most of each tap engine row. The tracker's norm
run (``NORM_BEATS=0``) would add 200,000 beats to every tracker row, and the
tracker rows are killed by the tests before it. It runs last in its
testbench, so those tests keep their stimulus without it.

============ ======================================================================
Unit         Test of the row
============ ======================================================================
ingress      ingress testbench, ``LANES = 4``, seed 1
fft          transform testbench, 32 points forward, or 16 points inverse for the
             offset product
filter       filter testbench, ``LANES = 4``
tracker      tracker testbench, ``l4``, without the norm run
adapt        tap engine testbench, ``LANES = 4``, seed 1
regs         register testbench, ``lanes4``
============ ======================================================================

Running
-------

``make mutants`` runs the phase recovery's table into ``build/mutants`` and then
this table into ``build/mutants_eq``, with ``MUTANTS_TABLE``,
``MUTANTS_UNITS_FILE`` and ``MUTANTS_LABEL`` set for the equalizer. Each block
ends with its own closing line, the equalizer's beginning with ``mutants eq:``.
The target runs both blocks even when the first fails, and it fails if either
block has an unwaived row. Only the rows of units listed in
``dv/eq/mutants/units.txt`` run, and all six units are listed. The verdicts are
those of the phase recovery. A row is killed when its test builds, runs and
fails, including by an assertion or a testbench watchdog. A build error, a
wall-clock time-out or an unmutated test that fails gives no verdict and counts
as unwaived.

Results
-------

The committed table was run in full with the equalizer's line of
``make mutants`` on the RTL as it stood before the clamp functions were
rewritten to assign a result (rows m04, m05, m09 and m19 to m22 sit in
those files), three rows at a time
(``MUTANTS_JOBS=3``, ``MUTANTS_BUILD_JOBS=1``). The machine has 8 cores and
was shared, with a load average of 17 to 20 throughout. The share took 1,781 s
of wall time, the 113 s of its waiver proof included, and its rows and
baselines took 3,961 s together. Every row built and found its text at its
line, no row timed out, and every unmutated test passed. The closing line was
``mutants eq: 29 killed, 1 survived (1 waived with a passing proof), 0 unwaived``.
A later run in ``.ci/run``, with the clamp functions rewritten and a filter
whose bins registered their inputs, gave the same closing line in 871 s on 2
jobs. When the registered bins came back, only the three filter rows were run
again (``MUTANTS_ONLY="m07 m08 m09"``, one job), and each was killed with the
first failure given in the table. The ``.ci/run`` pre-check of commit
7657fad ran the whole table again and gave the same closing line in 1,389 s
on 2 jobs, the waiver proof passing in 59 s.

======== ==== ====== ======== ===========
Unit     Rows Killed Survived No verdict
======== ==== ====== ======== ===========
ingress  3    3      0        0
fft      3    3      0        0
filter   3    3      0        0
tracker  13   12     1        0
adapt    4    4      0        0
regs     4    4      0        0
======== ==== ====== ======== ===========

The last column names the first failure in the row's log. A name starting with
``a_`` is an assertion of the unit's bound checker, and the others are
testbench checks, given with the test that ran at the time.

=== ======= =============================== ======== ====================================================== ================ ======= ==================================================
Row Unit    Line                            Class    Fault                                                  Result           Seconds First failure
=== ======= =============================== ======== ====================================================== ================ ======= ==================================================
m01 ingress ``lth_eq_ingress.sv:42``        control  reset value of ``valid_s1`` ``1'b0`` to ``1'b1``       killed           77      ``a_block_cycle``
m02 ingress ``lth_eq_ingress.sv:47``        datapath ``history_s1`` set to ``1'b0`` instead of ``1'b1``     killed           65      block compare, then ``a_block``
m03 ingress ``lth_eq_ingress.sv:73``        control  ``&`` to ``|`` in the mark                             killed           63      mark compare, then ``a_mark``
m04 fft     ``lth_eq_fft_butterfly.sv:138`` datapath ``width - 1`` to ``width + 1`` in the offset           killed           90      ``a_column_arithmetic``, column 2
m05 fft     ``lth_eq_fft_butterfly.sv:211`` datapath ``>>>`` to ``>>`` in the forward rounding              killed           102     ``a_column_arithmetic``, column 0
m06 fft     ``lth_eq_fft_column.sv:46``     control  ``&`` to ``|`` in the mark pipeline                    killed           110     ``a_mark_with_valid``
m07 filter  ``lth_eq_filter.sv:66``         datapath ``&`` to ``|`` in the swap arming                      killed           107     ``a_one_swap_armed``
m08 filter  ``lth_eq_filter.sv:84``         control  reset value of ``armed_q`` to ``1'b1``                 killed           97      ``a_exchange_for_armed_beat``
m09 filter  ``lth_eq_filter_bin.sv:39``     datapath ``&`` to ``|`` in the bit reversal                     killed           99      output compare of ``filter_L4``
m10 tracker ``lth_eq_monitor.sv:142``       datapath ``power_delay_sum[1]`` to ``[1+1]``                    killed           202     ``MON_POW_X`` in ``no_adapt``
m11 tracker ``lth_eq_monitor.sv:197``       datapath reset of ``acc_xcorr[0]`` to ``[0+1]``                 killed           190     ``MON_XCORR`` in ``no_adapt``
m12 tracker ``lth_eq_monitor.sv:218``       control  ``&`` to ``|`` in ``total_valid``                      killed           174     result without a block end in ``no_adapt``
m13 tracker ``lth_eq_monitor.sv:246``       datapath ``+`` to ``-`` in the error scaling                    killed           175     ``MON_ERR_X`` in ``no_adapt``
m14 tracker ``lth_eq_monitor.sv:303``       control  reset value of ``monitor_regs_xcorr_high`` to ``1'b1`` killed           166     ``xcorr_high`` in ``no_adapt``, ``a_high_with_block``
m15 tracker ``lth_eq_tracker_lane.sv:62``   datapath ``>>>`` to ``>>`` in the output rounding               survived, waived 140     none, equivalent (eqy proof passed in 113 s)
m16 tracker ``lth_eq_tracker_lane.sv:134``  datapath ``+`` to ``-`` in the rotation sum                     killed           141     ``out_sym`` in ``adapt_gaps``
m17 tracker ``lth_eq_tracker_lane.sv:163``  datapath ``sym_im[1]`` to ``[1+1]``                             killed           135     ``out_sym`` in ``no_adapt``
m18 tracker ``lth_eq_tracker_lane.sv:187``  datapath ``-`` to ``+`` in the cross term                       killed           166     ``MON_XCORR`` in ``no_adapt``
m19 tracker ``lth_eq_tracker_loop.sv:94``   datapath ``(J_W + 1)'`` to ``(J_W - 1)'``                       killed           166     ``a_j_takes_step``
m20 tracker ``lth_eq_tracker_loop.sv:172``  control  ``beat_valid[0]`` to ``[0+1]`` in the queue pop        killed           159     ``a_pop_per_beat``
m21 tracker ``lth_eq_tracker_loop.sv:193``  control  ``+`` to ``-`` in the queue write pointer              killed           133     ``a_step_reaches_beat``
m22 tracker ``lth_eq_tracker_loop.sv:400``  datapath unary ``-`` to ``+`` in the norm update                killed           135     ``J`` readback in ``adapt_gaps``
m23 adapt   ``lth_eq_adapt.sv:228``         control  reset value of ``valid_s1`` to ``1'b1``                killed           168     tap readback
m24 adapt   ``lth_eq_adapt_dft.sv:67``      control  ``clamped`` preset ``1'b1`` to ``1'b0``                killed           173     tap clamp pulse
m25 adapt   ``lth_eq_adapt_dft.sv:201``     control  reset value of ``run_d3`` to ``1'b1``                  killed           193     bank write after reset
m26 adapt   ``lth_eq_adapt_dft.sv:210``     control  ``&`` to ``|`` in ``out_sat``                          killed           254     tap clamp pulse
m27 regs    ``lth_eq_regs.sv:229``          control  ``==`` to ``!=`` in ``select_mon``                     killed           62      ``reset_values``
m28 regs    ``lth_eq_regs.sv:258``          control  ``&`` to ``|`` in ``write_irq_mask``                   killed           90      ``reset_values``
m29 regs    ``lth_eq_regs.sv:259``          control  ``&`` to ``|`` in ``write_adapt``                      killed           82      ``errors``
m30 regs    ``lth_eq_regs.sv:348``          datapath ``&`` to ``|`` in ``init_travelling``                  killed           47      ``commit_basic``
=== ======= =============================== ======== ====================================================== ================ ======= ==================================================

Every tracker row except m15 is killed by the regular tests, so the norm run
that the rows leave out would not have changed a verdict.

Most of a row's time is its build. The tracker testbench used to call its
timed test task from seven places, and each call was inlined with its own copy
of the output checks unrolled over the lanes. It now runs those tests from one
call, which cut the generated model from 11.4 MB to 3.9 MB without changing
the stimulus or a result. The build and run of a tracker row's test took 422 s
before and 80 s after. The accumulator clamp bench, which the tap engine rows
leave out, took 343 s to build and run, and the rest of a tap engine row 270 s.
Each pair ran side by side, one core each, on the same shared machine.

The share still took nearly 30 minutes there, so its budget of about 10
minutes in ``make ci`` was not met. It has not been timed on an idle machine.

Survivors
---------

Row m15 changes the arithmetic shift in the output rounding of the tracker
lane to a logical one. The shifted sum is cast to ``ROUND_W``, which is
``WIDE_W - ROTATE_SHIFT`` bits, so the cast drops exactly the bits that the
two shifts fill differently. The mutant is equivalent for every input, and it
is waived in ``dv/eq/mutants/waivers.txt``. ``dv/eq/mutants/proofs/m15.eqy``
proves it with eqy. ``scripts/mutants.sh`` copies the RTL twice, plants the
row's fault in the second copy and proves the lane module of the two copies
equivalent, which took 113 s in the run above. A proof that does not pass
fails the run. As a check of the proof itself, the same setup with the
rounding bias subtracted instead of added fails. m15 is the only waived row.

Row m23 makes the first valid of the tap engine's error pipeline reset high,
so one stale beat enters the correlation accumulators after every reset. The
testbench's single reset was followed by commits that left adaptation off or
initialized the taps, which discard the accumulators, so the beat never
reached a tap and the row survived its first run. Every commit before the
first period end after a reset now turns adaptation on with a step shift of 14
to 18, so that period end updates the taps from everything accumulated since
the reset, and the testbench's model shows the stale beat. The unmutated
testbench passes at all three widths and seeds, and the row is killed.
