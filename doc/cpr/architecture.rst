Louth-CPR architecture
======================

Louth-CPR estimates the carrier phase of every symbol with two centered
windows. Stage 1 weights the fourth harmonic of each symbol by a radius table
and sums it over ``N1`` symbols, which gives a phase modulo a quarter turn. A
parallel unwrapper makes that phase continuous, and a frequency tracker uses
its slope to drive an NCO that removes the residual frequency offset ahead of
both stages. Stage 2 slices each symbol against the stage-1 phase and sums
``conj(d) * y`` over ``N2`` symbols, where ``y`` is the symbol with only the NCO
removed. The argument of that sum is the final phase, and the same CORDIC
direction bits turn the centre symbol by it. The slip corrector then applies
the unwrap quadrant and a pilot-driven quarter-turn correction. The exact
arithmetic is in the interface specification.

Block diagram
-------------

::

   in_sym, in_pilot, in_frame_start, in_valid
        |
   lth_ingress --- delay lines and beat holds: symbols, flags, NCO words -----+
        |                                                                     |
   lth_stage1: polar CORDIC - NCO angle, x4, weight, w*exp(j4a)               |
        |      window sum N1 [beat hold], joint sum, normalize, arg / 4       |
        | theta1                                                              |
        +------> lth_unwrap: quadrant prefix with carry ---> m                |
        |             |                                     |                 |
        |        lth_freq_tracker: slope, queue D, PI, NCO  |                 |
        |             | base, W (to stage 1 and history)    |                 |
   lth_stage2: y = x turned by -NCO <-------------------------|---------------+
        |      x1 = y turned by -theta1, slice, conj(d) * y * j^m
        |      window sum N2 [beat hold], turn back by j^-m, joint sum
        |      normalize, paired vectoring and rotation of y -> x2, P
        |
   lth_slip: gain, quadrant m, pilot vote s, final slicer, phase, out
                                                lth_regs: APB4, config, stats, irq

Units
-----

============================ ========================= =========================================
Unit                         Module                    Contents
============================ ========================= =========================================
Ingress and history          ``lth_ingress``           Input register, mark, delay lines
                                                       (``lth_delay_mem``), beat holds
                                                       (``lth_beat_hold``)
Frequency tracker            ``lth_freq_tracker``      Slope, measurement queue, PI loop, NCO
Stage-1 estimator            ``lth_stage1``            Polar CORDIC, weight, term table, window
                                                       sum, joint sum, arg / 4
Parallel unwrapper           ``lth_unwrap``            Quadrant steps, prefix, carry
Stage-2 ML refinement        ``lth_stage2``            NCO rotation, stage-1 rotation, slicer,
                                                       conjugate product, window sum, paired
                                                       CORDIC
Slip corrector               ``lth_slip``              Gain, quadrant, pilot vote, final
                                                       slicer, phase, output register
Registers and statistics     ``lth_regs``              APB4, shadow and active copies, commit,
                                                       counters, status, interrupt
============================ ========================= =========================================

Shared blocks are ``lth_cordic_vector``, ``lth_cordic_rotate``,
``lth_cordic_paired``, ``lth_window_sum``, ``lth_norm``, ``lth_slicer``,
``lth_trig_rom``, ``lth_beat_hold`` and ``lth_delay_mem``. The package
``lth_pkg`` holds the widths, the structures and the pipeline schedule.

Flow control
------------

The datapath is a free-running pipeline. Every stage carries a valid bit with
its data, and only state is qualified by valid: window bases and look-behind
registers, unwrapper carries, the tracker, the slip corrector and the
counters. A bubble passes through and changes nothing.

A centered window for beat ``n`` needs beat ``n+1``. At each window point a
``lth_beat_hold`` keeps the last valid beat and releases it, with the new
beat's valid, when the next beat arrives. A hold therefore costs no cycle with
continuous input. Beyond stage 1's window every signal is counted from beat
``n+1``, and beyond stage 2's from beat ``n+2``. Signals that travel beside the
datapath cross the same points through their own holds, so they stay aligned
for any gap pattern.

Schedule
--------

Cycle numbers count from the acceptance of a beat at the ports (cycle 0),
for the beat named in the last column. The constants are in ``lth_pkg``.

===================================== ======= ================ ===============
Point                                 Cycle   Constant         Counted from
===================================== ======= ================ ===============
Input register, mark                  1       ``T_IN``         ``n``
NCO words ``base``, ``W``             2       ``T_NCO``        ``n``
Stage-1 cumulative sums               14      (internal)       ``n``
Stage-2 input (symbols, NCO words)    4       ``T_S2_IN``      ``n+1``
``theta1``                            23      ``T_S1_OUT``     ``n+1``
Unwrap quadrant ``m``                 25      ``T_UNWRAP_OUT`` ``n+1``
Slope into the queue                  26      ``T_SLOPE``      ``n+1``
NCO words to the corrector            44      ``T_SLIP_NCO``   ``n+2``
``x2``, ``P``, ``m`` to the corrector 45      ``T_S2_OUT``     ``n+2``
Output register                       52      ``T_OUT``        ``n+2``
===================================== ======= ================ ===============

With continuous input the output register is 54 cycles after acceptance, so
``LATENCY = 54``.

Latency budget
--------------

====================================================== ====== =====
Step                                                   Cycles Total
====================================================== ====== =====
Input register                                         1      1
NCO ramp ``base + i*W`` (beside the CORDIC)            (1)
Polar CORDIC, fold and 14 iterations                   7      8
NCO subtraction, table, radius index, weight select    1      9
First-order table correction                           1      10
Weight products                                        1      11
Carry-save prefix, resolving add with running base     3      14
Beat hold, window select and subtract                  1      15
Joint sum and normalization                            2      17
Arg CORDIC, 12 iterations, /4                          6      23
(Stage-2 NCO rotation, 16 iterations, from cycle 4)    (19)
Stage-1 rotation, 12 iterations                        6      29
Slicer                                                 1      30
Conjugate product, quarter turn by ``m``               1      31
Carry-save prefix, resolving add with running base     3      34
Beat hold, window select and subtract                  1      35
Turn back by ``m``, joint sum                          1      36
Normalization                                          1      37
Paired vectoring and rotation, fold and 15 iterations  8      45
(Corrector NCO ramp ``base + i*W``, from cycle 44)     (1)
Gain multiply, NCO plus ``P`` phase sum beside it      2      47
Quadrant turn, pilot quadrant                          1      48
Serial pilot scan                                      2      50
Slip turn, final slicer, quarter-turn bits of phase    1      51
Output register                                        1      52
====================================================== ====== =====

Totals from cycle 15 on are counted from beat ``n+1``, and from 35 on from beat
``n+2``.

Stage-1 term
------------

The term angle has to resolve a fraction of an output LSB, because a
build without the ML stage takes its phase from stage 1 alone. The top 8
bits of the fourth-harmonic angle pick a point of a 256-point table of
amplitude 4095, and the remaining 14 bits, scaled to radians, turn that point
to first order. The turn costs two 13 x 12-bit products in a cycle that used to
hold only a register, and it leaves at most 0.19 output LSB of angle error,
so the table is a quarter the length of the old 1,024-point one. The polar
CORDIC runs 14 iterations with 8 guard bits, which takes one more stage, and
we moved the NCO subtraction into the table cycle to keep the term at
cycle 11. The weight product is rounded by two bits, so the term stays at 18
bits and the window sums keep their widths.

Unit interfaces
---------------

Signals are named ``source_destination_meaning_sN``, where ``N`` is the
schedule point. ``regs_all_cfg`` is the active configuration (``lth_cfg_t``).
It only changes in the cycle after a marked beat is accepted, and stays stable
until that beat has left the block. Each unit copies the fields it needs when
a valid beat with its mark bit set passes the point where the unit uses them.
The tracker reads its fields straight from ``regs_all_cfg`` at cycle 1, which
gives the same result because the active copy changes only at the end of the
commit cycle, just before the marked beat reaches cycle 1.

====================================== ========================= ======== ==================
Signal                                 Type                      Point    From, to
====================================== ========================= ======== ==================
``regs_ingress_mark_s0``               bit                       0        regs, ingress
``ingress_stage1_valid_s1``            bit                       1        ingress, stage 1
``ingress_stage1_sym_s1``              ``lth_sym_t [2][LANES]``  1        ingress, stage 1
``ingress_stage1_mark_s1``             bit                       1        ingress, stage 1
``ingress_tracker_valid_s1``           bit                       1        ingress, tracker
``ingress_tracker_mark_s1``            bit                       1        ingress, tracker
``tracker_stage1_valid_s2``            bit                       2        tracker, stage 1
``tracker_stage1_nco_s2``              ``lth_nco_t``             2        tracker, stage 1
``tracker_ingress_nco_s2``             ``lth_nco_t``             2        tracker, ingress
``ingress_stage2_valid_s4``            bit                       4 (n+1)  ingress, stage 2
``ingress_stage2_sym_s4``              ``lth_sym_t [2][LANES]``  4 (n+1)  ingress, stage 2
``ingress_stage2_nco_s4``              ``lth_nco_t``             4 (n+1)  ingress, stage 2
``ingress_stage2_mark_s4``             bit                       4 (n+1)  ingress, stage 2
``stage1_unwrap_valid_s23``            bit                       23 (n+1) stage 1, unwrap
``stage1_unwrap_theta1_s23``           ``[2][LANES]`` x 16       23 (n+1) stage 1, unwrap
``stage1_stage2_theta1_s23``           ``[2][LANES]`` x 16       23 (n+1) stage 1, stage 2
``unwrap_stage2_valid_s25``            bit                       25 (n+1) unwrap, stage 2
``unwrap_stage2_quad_s25``             ``[2][LANES]`` x 2        25 (n+1) unwrap, stage 2
``unwrap_tracker_valid_s25``           bit                       25 (n+1) unwrap, tracker
``unwrap_tracker_phase_s25``           ``[2][4]`` x 18           25 (n+1) unwrap, tracker
``ingress_slip_valid_s44``             bit                       44 (n+2) ingress, slip
``ingress_slip_nco_s44``               ``lth_nco_t``             44 (n+2) ingress, slip
``stage2_slip_valid_s45``              bit                       45 (n+2) stage 2, slip
``stage2_slip_x2_s45``                 ``lth_fix_t [2][LANES]``  45 (n+2) stage 2, slip
``stage2_slip_phase_s45``              ``[2][LANES]`` x 24       45 (n+2) stage 2, slip
``stage2_slip_quad_s45``               ``[2][LANES]`` x 2        45 (n+2) stage 2, slip
``ingress_slip_valid_s45``             bit                       45 (n+2) ingress, slip
``ingress_slip_pilot_s45``             ``[2][LANES]``            45 (n+2) ingress, slip
``ingress_slip_frame_start_s45``       bit                       45 (n+2) ingress, slip
``ingress_slip_mark_s45``              bit                       45 (n+2) ingress, slip
``slip_regs_valid_s52``                bit                       52 (n+2) slip, regs
``slip_regs_mark_s52``                 bit                       52 (n+2) slip, regs
``slip_regs_stats_s52``                ``lth_pol_stats_t [2]``   52 (n+2) slip, regs
``tracker_regs_freq_s2``               16 bits                   2        tracker, regs
``tracker_regs_lock_s2``               bit                       2        tracker, regs
``tracker_regs_sat_s2``                bit, one cycle            2        tracker, regs
``tracker_regs_unlock_s2``             bit, one cycle            2        tracker, regs
====================================== ========================= ======== ==================

``unwrap_tracker_phase_s25`` carries ``U`` (A18) of lanes 0, ``LANES/4``,
``LANES/2`` and ``3*LANES/4``. The stage-2 phase ``P`` is the A24 angle of the
paired CORDIC. ``slip_regs_stats_s52`` is valid with ``slip_regs_valid_s52``,
which equals ``out_valid``.

The NCO words reach the slip corrector a cycle ahead of the rest of the beat.
We register ``base + i*W`` for each lane on ``ingress_slip_valid_s44``, shared
by both polarizations, so the phase sum at cycle 46 only adds that register,
``P`` and the rounding constant. The ingress keeps the pilots, frame start and
mark one register longer than the NCO words, and the slip checker asserts that
``stage2_slip_valid_s45`` follows ``ingress_slip_valid_s44`` by one cycle.

Frequency tracker loop
----------------------

The slope of beat ``n`` is ready at cycle 26 counted from beat ``n+1``. The NCO
of beat ``n + D`` is formed at cycle 1 of that beat, which comes at the
earliest ``D - 1`` cycles after beat ``n+1``. With ``D = 32`` the queue holds
at least four spare cycles, so it never runs empty, and an assertion checks
this. The queue is preloaded with ``D`` zero entries after reset.

For a residual frequency ``f`` (A24 per symbol) the slope is
``Delta = LANES * f / 8`` per beat, so the integral path changes ``W`` by
``LANES / 8 * 2**-KI`` of the error per beat. With the delay of ``D`` beats a
pure integrator is stable below a gain of ``2 * sin(pi / (2 * (2D + 1)))``,
which is 0.048 at ``D = 32``. The smallest legal ``KI`` gives 1/64 and the
smallest legal ``KP`` gives a proportional gain of 1/2. The tracker unit tests
``pull_in_pos_ki_kp`` and ``pull_in_neg_ki_kp`` (``make test``, ``LANES = 8``
and ``128``) run the two together from ``W = 0`` against an offset of
``W = 27340``, just beyond 100 MHz, and fail on an overshoot above 3% of it.

Synthesis and timing
--------------------

``make synth`` maps the RTL onto ASAP7 cells with Yosys (slang front end, and
the libraries and excluded cells that the OpenROAD flow lists for the
platform) and times every netlist in OpenSTA with the slow-corner NLDM
libraries at 2,083 ps. The constraint file
``syn/constraint.sdc`` gives the ports the same minimum and maximum delays as
the layouts, and the README explains them in the Phase recovery part of
Measured results. The reset is not timed in synthesis, because it reaches the
flops as one unbuffered net until the reset tree is built in layout.

The whole block at 128 lanes is several million cells, more than one Yosys
run can hold in this machine's memory, so no run ever holds it flat. Yosys
first elaborates ``lth_cpr`` with every instance kept as a module, and
``scripts/synth_modules.py`` merges the instances whose bodies are equal.
That leaves 40 distinct modules. For example, one polar CORDIC serves all 256
stage-1 lanes, and one window sum serves the four sums of each stage. Each
distinct module is mapped on its own with the gate flow's steps
(``scripts/synth_module.tcl``), and its children stay black boxes.

OpenSTA then times the modules from the leaves up. A leaf is timed alone with
``syn/constraint.sdc``. A parent is timed with each child replaced by the
model that ``write_timing_model`` extracted from the child's own run, and it
writes its own model in turn. The last run times ``lth_cpr`` with its seven
unit models, so the paths between units are timed at full width. The cell
count of the whole design is the sum over the distinct modules of their own
cells times their instance count.

A module is mapped with abc's default delay script, given the flow's driving
cell and load so that it buffers and sizes. A module that misses timing is
mapped again with the flow's slower speed script.

The split has a price. Yosys cannot push constants or unused outputs across
a module boundary, so the count can come out above a flat run's. abc buffers
only the nets it maps, and the input pins of a black box lie outside them, so
a register that feeds the same input of every lane's child is left with one
small driver. Stage 1, stage 2 and the slip corrector fail on such nets
until a buffering step is added before timing. A
model holds the child's arcs for the slews and loads of its own run. A module
timed alone also gets the port budgets of the constraint file, which its
parent's run replaces with the real paths. Delay lines are mapped to flops,
and the netlists are neither buffered nor placed, which is left to layout.

``make synth-flat`` keeps the older flat runs of ``lth_cpr`` at
``LANES = 4`` in each of the four shipped builds (``syn/synth_jobs.txt``),
with the units kept as modules and everything below them flattened. The delay
lines stay flops there too, so the flow's memory limit is raised to 16,384
bits.
