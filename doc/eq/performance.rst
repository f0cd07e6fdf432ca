Louth-EQ performance
====================

The equalizer's targets are measured at the top level, in the testbench that
compares every output beat of the RTL with the model's bit-true path. A test
drives the plant's samples into the RTL, configures the block and reads its
monitors over APB as software would, and fits the RTL's output symbols to the
transmitted symbols. The model's real-arithmetic path runs on the same input
samples beside the bit-true path and is fitted in the same way. Every
measurement apart from polarization tracking uses the ``LANES = 16`` build,
which has ``TAPS_MAX = 33`` as at full size, so a beat carries 16 symbols per
polarization and ``U`` is 128 beats. The tracking tests run at
``LANES = 128``. The tests belong to the ``perf`` list of the equalizer's top-level tests
(``dv/eq/tests/cases/perf_tests.txt``).

Each test prints one line per figure, ``INFO perf <test> <quantity> <value>
target <target>``, and fails if any of its figures misses its target.

Plant
-----

=========================== ==========================================================
Setting                     Value
=========================== ==========================================================
Symbol rate                 61.44 GBaud, two samples a symbol
Transmitter                 Root-raised-cosine pulse, roll-off 0.2, one PRBS per
                            polarization
Channel                     A state of polarization drawn uniformly over SU(2),
                            followed by a differential group delay of 0.5 symbol on
                            principal axes at an angle drawn uniformly from 0 to pi.
                            Both are drawn from the test's seed and printed.
Noise                       White Gaussian over the whole sampled band. The input
                            SNR is Es/N0 per polarization as an ideal matched filter
                            would see it: 18.4 dB for 16QAM, 24.5 dB for 64QAM.
Quantizer                   10 bits, 180 LSB per unit symbol amplitude
=========================== ==========================================================

Output SNR
----------

The output symbols are cut into blocks of 1,024 symbols per polarization. For
each block, the fit tries every delay from 0 to 256 symbols and both
polarization mappings (straight and swapped), fits one complex gain per
polarization by least squares, and keeps the delay and mapping with the best
SNR. The block's SNR is the fitted signal power of both polarizations over
their residual power. The gain absorbs the phase that the blind errors leave.

A measured SNR is the mean, in dB, of the block SNRs over 128 blocks (65,536
symbols per polarization), all taken after convergence. The polarization
tracking tests average the other way, taking the mean of the blocks'
noise-to-signal ratios (see `Polarization tracking`_). The two forms differ
slightly, because a mean of dB values gives a poor block less weight. The
mean of noise ratios is lower by about 0.115 times the variance of the block
SNRs in dB squared. On white noise alone, fitted in the model on ten seeds of
16QAM at 18.4 dB, a block's SNR spreads by 0.11 dB rms, so the mean of 128
blocks carries a statistical error of 0.01 dB and the two forms differ by
0.0014 dB. The equalizer's own fluctuation from block to block widens both
figures, and it has not been measured in the RTL.

Convergence
-----------

We start the filter from the matched filter of the transmitter's pulse. The
load set gets the 33 centre taps of the root-raised-cosine pulse (roll-off
0.2, two samples a symbol, unit energy) scaled by 128/180, in ``h_xx`` and
``h_yy``, and zeros in ``h_xy`` and ``h_yx``, and the first commit carries
``INIT``. The identity filter would pass the noise outside the signal band
(above 0.6 times the symbol rate) at full gain. Taps learn to suppress it
only from that noise, at a rate proportional to the noise power, which takes
far longer than a simulation can run and costs up to 3 dB meanwhile.

Converged then means the four stages below, each a commit of these link
settings, and every measurement follows the last stage with its settings and
adaptation still on:

================= ======== ======= ================ ======== ======== ========
Stage             Beats    Periods Ring table       ``MU_H`` ``MU_J`` ``MU_P``
================= ======== ======= ================ ======== ======== ========
Constant modulus  16,384   128     constant modulus 9        18       10
Radius directed   8,192    64      radius directed  9        18       10
Fine steps        24,576   192     radius directed  11       20       13
Settling          32,768   256     radius directed  12       21       15
================= ======== ======= ================ ======== ======== ========

The first period end serves the initialization, so the stages give 127, 64,
192 and 256 tap updates. In every stage ``ADAPT = 7`` (``ADAPT_H``,
``ADAPT_J`` and ``PHASE_EN``), ``UPDATE_PERIOD = U`` and ``MON_BLOCK = 10``. The ring tables follow the link
settings of the Louth-EQ interface specification for 128 LSB per unit symbol
amplitude. ``RING_SHIFT`` is 9 for 16QAM and 10 for 64QAM. Note that 64QAM
needs the larger shift, because its corner points have a power of 38,229 in
the output scale. With a shift of 9 the last entry indexes every power above
32,256 and holds the ring nearest to that power, so the radius-directed error
would pull the corners inward.

The constant-modulus stage is long because a state of polarization close to
an equal mix of both inputs starts the filter near a saddle of the
constant-modulus cost. The equalizer escapes it only after several thousand
beats, and a switch to the radius-directed table before that can hold it
there. At the end of each stage the test reads ``MON_ERR_X``, ``MON_ERR_Y`` and
``CNT_UPDATES`` and prints them with the SNR of the last blocks.

The settling stage is there for the relative phase of the outputs. The
tracker turns the two outputs against each other by a fixed step every beat
and takes only the direction from its detector, so the relative phase jitters
by an amount that grows with the step. Settling takes a quarter of the fine
step (``MU_P`` 15 against 13) and half the tap and tracker steps, which feed
noise into the relative phase as well. The smaller step also pulls in four
times more slowly, and the stage is long to let the loop forget the jitter it
had at the end of the fine steps.

Arithmetic loss
---------------

The RTL's output SNR must be within 0.1 dB of the real path's output SNR on
the same input. The real path adapts on its own errors and is not steered by
the bit-true path. Both are measured over the same 128 blocks of a converged
static channel, 16QAM at 18.4 dB and 64QAM at 24.5 dB. The figure
``arith_loss_db`` is the real path's SNR less the RTL's, and the test passes
if its magnitude is at most 0.1 dB.

Static channel
--------------

On the static channel of the plant, converged, the RTL's output SNR must be
within 0.5 dB of the input SNR for 16QAM at 18.4 dB and within 1.0 dB for
64QAM at 24.5 dB. The figure ``snr_loss_db`` is the input SNR less the
output SNR, and the test passes if its magnitude is within the bound. Each
modulation is measured on two channels, drawn from seeds 1 and 2.

Relative phase
--------------

The phase recovery's joint-polarization mode needs both outputs to share one
carrier phase up to a quarter turn. For each block, the relative phase is the
phase of the x output's fitted gain less that of the y output's, reduced
modulo pi/2 into [-pi/4, pi/4). The figure ``phase_rms_rad`` is its rms over
the 128 blocks and must be at most 0.01 rad. It includes the fit's own
error, about 0.004 rad rms per block at 18.4 dB and 0.002 rad at 24.5 dB. The
figure is taken in every static channel test.

Only the tracker's phase step holds the relative phase, because the
radius-directed error does not change when the outputs turn against each
other. The detector sees the fourth powers of four lanes a beat, rounded to a
few LSB, and passes on only the sign of their cross product. At 64QAM the
fourth powers of most symbols say little about the phase, so the loop learns
slowly and the relative phase wanders about zero. The figure of one
128-block window therefore depends on where the window falls.

The test prints the real path's figure beside the RTL's (``INFO relative
phase``). The table gives both with the fine steps as the last stage and
with the settling stage of `Convergence`_, in rad rms:

================ ==== ================ ================ ================ ================
Test             Seed Fine steps, RTL  Fine steps, real Settling, RTL    Settling, real
================ ==== ================ ================ ================ ================
``static_16qam`` 1    0.0063           0.0078           0.0082           0.0054
``static_16qam`` 2    0.0052           0.0072           0.0051           0.0052
``static_64qam`` 1    0.0117           0.0076           0.0035           0.0066
``static_64qam`` 2    0.0080           0.0061           0.0050           0.0056
================ ==== ================ ================ ================ ================

The gap between the RTL and the real path in one window is of the size of the
wander and changes sign from case to case. We therefore read the miss of
``static_64qam`` seed 1 with the fine steps (0.0117 rad) as the loop's own
jitter and not as an effect of the rounding. With the settling stage no
figure of either path is above 0.0082 rad, and the 64QAM cases gain the most.
The RTL's figure for ``static_16qam`` seed 1 rose from 0.0063 to 0.0082 rad
while the real path's fell, so that case now has the least margin.

Frequency offset and phase noise
--------------------------------

A frequency offset of up to 100 MHz either way and the laser phase noise of
the phase recovery's 16QAM operating point must leave the adaptation
unaffected. The phase noise is a random walk with a step variance of
``2 * pi * dnu * T`` per symbol at ``dnu * T = 1e-4`` (``dnu`` = 6.144 MHz at
61.44 GBaud).

The offset and the phase noise turn the plant's samples after the noise is
added, with their own generator. A turned white Gaussian noise is white
Gaussian noise of the same power, so a run with them and a run without see
the same channel, data and noise. We compare what the two runs learn:

1. Reference run: 16QAM at 18.4 dB on the static channel of the seed, with
   neither offset nor phase noise. The filter converges, and a commit with
   ``ADAPT = 0`` then freezes the taps and ``J``.
2. The plant restarts on the same channel and seed, without offset or phase
   noise. After two blocks, the frozen filter's SNR is measured over 128
   blocks.
3. Reset, and the same run with the offset and the phase noise. The filter
   converges and is frozen, and step 2 is repeated.

The figure ``snr_change_db`` is the SNR of the filter learned with offset and
phase noise less that of the reference, and the test passes if its magnitude
is at most 0.1 dB. Because both filters are measured on the same symbols and
noise, the difference shows only what the offset and the phase noise did to
the adaptation. Note that the filter learned at 100 MHz is matched to a
spectrum shifted by 0.16% of the symbol rate, and the measurement without
offset counts that against it. The test ``offset_up`` runs at +100 MHz and
``offset_down`` at -100 MHz.

Narrowed filter
---------------

On a converged filter, ``NTAPS`` is narrowed from 33 to 17 by a commit of the
settling stage's settings, and the filter goes on adapting. From two update
periods after the commit, the SNR over 128 blocks must meet the static
channel's target. The figure is ``snr_loss_db`` as above. Before the commit
the test reads the working taps over APB and prints the share of each
filter's energy outside the 17 centre taps, and after the measurement it
prints the SNR of each quarter of the window for both paths.

``narrow_64qam`` misses the target, and the real path misses it by the same
amount, so the loss does not come from the arithmetic:

================ ============== ============== ================ =========================
Test             Cut in xx, yy  Cut in xy, yx  Loss, RTL (real) Loss by quarter, RTL
================ ============== ============== ================ =========================
``narrow_16qam`` 0.23%, 0.20%   0.42%, 0.39%   0.308 (0.305) dB 0.35, 0.29, 0.28, 0.31 dB
``narrow_64qam`` 0.31%, 0.31%   0.69%, 0.66%   1.435 (1.429) dB 1.54, 1.45, 1.38, 1.37 dB
================ ============== ============== ================ =========================

The second and third columns give the share of the energy of ``h_xx`` and
``h_yy``, and of ``h_xy`` and ``h_yx``, that the cut removes. These taps hold
the outer part of the response that the filter learned over 33 taps. Their
loss leaves an error that is small against the noise at 18.4 dB but not at
24.5 dB, so a cut of this size costs 0.31 dB on 16QAM and 1.43 dB on 64QAM
(the real path gives 23.071 dB against the 24.5 dB input). The adaptation
then reshapes the 17 remaining taps, but at the settling steps it wins back
less than 0.2 dB within the window, as the quarters show. Without the
settling stage, where the cut is made with the fine-step settings, the figure
was 1.38 dB (real path 1.37 dB). The 64QAM figure is therefore set by how far
the filter has recovered from the cut when the window starts, and not by the
arithmetic. We have not measured the loss of a 17-tap filter that has fully
adapted.

Acquisition
-----------

From reset, on a channel it has not seen, the equalizer must separate both
polarizations and come within 0.5 dB of its own converged SNR within 300 tap
updates, first on the constant-modulus error and then on the radius-directed
one. We measure this on 20 channels of the plant: 16QAM at 18.4 dB on seeds 1
to 10 and 64QAM at 24.5 dB on seeds 11 to 20. The acquisition test draws the
state of polarization and the principal axes from its own generator, so its
seed 1 is not the channel of ``static_16qam`` seed 1.

Every channel gets the same software schedule, which is the recommended
setting for acquisition. Before the first commit, software loads the matched
filter of `Convergence`_ into the load set and commits with ``INIT``. The
first period end loads it, and the first tap update follows at the second. The
start depends only on the transmit pulse, never on the channel.

================= ============================================= ================ ======== ========
Step              Committed                                     Ring table       ``MU_H`` ``MU_J``
================= ============================================= ================ ======== ========
Start             After reset, with ``INIT``                    constant modulus 8        18
Radius directed   Once ``MON_ERR`` has settled, or at update 96 radius directed  8        18
Finer steps       At update 120                                 radius directed  10       20
================= ============================================= ================ ======== ========

Every commit has ``ADAPT = 3`` (``ADAPT_H`` and ``ADAPT_J``), ``NTAPS = 33``,
``UPDATE_PERIOD = 192`` and ``MON_BLOCK = 7``, and ``RING_SHIFT`` as in
`Convergence`_. Software polls after every period. It reads ``CNT_UPDATES``
and, until the switch, the sum of ``MON_ERR_X`` and ``MON_ERR_Y``. The error
has settled once at least 16 updates have been made and the sum differs from
its value eight reads earlier by at most 1/32 of that value.

The run lasts 900 tap updates. Each block of 1,024 symbols is credited to the
update whose taps filtered all of its beats, and a block that spans a bank
swap is dropped. The SNR of an update is the mean of its blocks, and the
converged SNR is the mean over the blocks of updates 800 to 899. A channel
passes when all of the following hold:

* The acquired update is at most 300. It is the first update from which the
  SNR of every later update stays within 0.5 dB of the converged SNR.
* From update 300 on, every block has the delay and mapping of the last block,
  and each polarization's SNR is at least 10 dB.
* ``MON_XCORR`` over the mean of ``MON_POW_X`` and ``MON_POW_Y`` is at most
  0.125, both at the end of the first whole monitor block after update 300
  takes effect and at the end of the run.

=================== ===================================================================
Figure              Meaning
=================== ===================================================================
``switch_update``   ``CNT_UPDATES`` when software switched to radius directed
``fine_update``     ``CNT_UPDATES`` when software committed the finer steps
``converged_snr``   Converged SNR in dB
``snr_at_300``      SNR of update 300, against the converged SNR less 0.5 dB
``acquired_update`` Acquired update, against 300
``min_pol_snr``     Lowest SNR of either polarization from update 300 on
``mapping_changes`` Blocks from update 300 on whose delay or mapping differs from the last
``xcorr_ratio_300`` Cross-correlation ratio after update 300
``xcorr_ratio_end`` Cross-correlation ratio at the end
=================== ===================================================================

The matched filter and the 33 taps are what 64QAM needs. An earlier schedule
started from the identity filter and kept 17 taps and ``MU_H = 7`` for the
whole run. It acquired every 16QAM channel by update 193 but no 64QAM channel.
Those came within 0.5 dB only at 618 to 802 updates, of a converged SNR near
20 dB that was still rising at update 900. The identity filter passes the
out-of-band noise, which the taps remove only slowly at 24.5 dB, and 17 taps
cost about 1.4 dB on 64QAM on the static channel. ``MU_H = 7`` is also too
coarse for 64QAM. With the matched filter and 33 taps it settled at 21.9 dB on
seed 11 in the model's bit-true path, against 24.2 dB at ``MU_H = 8``. The
finer steps add about 0.1 dB to the converged SNR on seed 11.

All 20 channels were run on the RTL with the schedule above, with the
testbench's random gaps, and every one passes. Seeds 1 to 10 are 16QAM and
11 to 20 are 64QAM. No block changed its delay or mapping from update 300 on. The converged SNR is within 0.1 dB of the
input SNR for 16QAM and 0.2 dB to 0.23 dB below it for 64QAM. Every update from
update 77 on is within 0.5 dB of it, so the converged SNR is a settled figure
and not one that is still rising at the end of the run.

==== ====== ======== ============== =========== ======================== ============ ============
Seed Switch Acquired Converged (dB) At 300 (dB) Weaker polarization (dB) XCORR at 300 XCORR at end
==== ====== ======== ============== =========== ======================== ============ ============
1    18     22       18.34          18.34       17.73                    0.0081       0.0306
2    19     23       18.34          18.21       17.77                    0.0161       0.0180
3    17     36       18.35          18.35       17.83                    0.0283       0.0018
4    17     21       18.34          18.28       17.81                    0.0178       0.0174
5    17     22       18.34          18.17       17.86                    0.0312       0.0322
6    18     22       18.34          18.35       17.86                    0.0327       0.0221
7    19     24       18.35          18.39       17.84                    0.0173       0.0064
8    18     22       18.36          18.26       17.68                    0.0412       0.0116
9    17     21       18.34          18.33       17.77                    0.0359       0.0565
10   20     25       18.36          18.24       17.79                    0.0465       0.0473
11   19     44       24.30          24.23       23.76                    0.0323       0.0228
12   20     44       24.29          24.21       23.76                    0.0275       0.0281
13   17     37       24.29          24.33       23.78                    0.0055       0.0270
14   19     35       24.29          24.16       23.79                    0.0089       0.0262
15   17     35       24.29          24.31       23.80                    0.0120       0.0120
16   17     37       24.28          24.21       23.75                    0.0198       0.0172
17   18     41       24.30          24.26       23.78                    0.0194       0.0215
18   21     77       24.27          24.23       23.69                    0.0121       0.0130
19   19     65       24.29          24.20       23.80                    0.0320       0.0115
20   16     37       24.29          24.28       23.66                    0.0163       0.0260
==== ====== ======== ============== =========== ======================== ============ ============

Polarization tracking
---------------------

The tracking tests run at ``LANES = 128``, the full-size build, because the
tracker's step and the update period both scale with the lanes. At that size
``U`` is 576 beats, so the taps change once every 73,728 symbols (1.2 us)
while ``J`` takes a step on every beat. The tests are the three
``LANES = 128`` rows of the ``perf`` list and share the binary of the
full-width top-level test.

The plant is the one above with these changes:

=========================== ==========================================================
Setting                     Value
=========================== ==========================================================
Signal                      16QAM at an Es/N0 of 18.4 dB
Delay                       Differential group delay of 0.1 symbol, principal axes at
                            0.5 rad
Rotation                    The state of polarization turns at a constant rate, in
                            radians per second on the Poincare sphere, about a
                            Stokes axis drawn uniformly on the sphere from the
                            test's seed. Its angle at the commit of the link setting
                            is drawn from the seed as well.
Side                        Ahead of the delay (transmitter side) or behind it
                            (receiver side)
=========================== ==========================================================

Starting taps
~~~~~~~~~~~~~

The run starts from taps loaded by software, not from a blind acquisition.
We train them on the static channel, with the rotation stopped at the state
that the rotating run will have when the link setting is committed. The
training runs the model's real path at ``LANES = 16``, which has the same
33 taps, on its own plant (the test's seed plus 1000), starting from the matched
filter as the static runs do: 6,000 beats with the constant-modulus table,
then 50,000 beats radius directed, both with an update period of 128 beats.
Training from the identity filter instead left about a quarter of the output
noise coming from outside the signal band, and every static reference then
sat 1.1 dB below the input SNR. Its taps, with its ``J`` folded into them, go to
the load set, and a commit with ``INIT`` and ``ADAPT = 0`` takes them. The
loops stay stopped for ``2 U`` beats.

Then the link setting is committed and stays on for the rest of the run:

================= ==============================
Field             Value
================= ==============================
``ADAPT``         7
``MU_H``          9
``MU_J``          19 (12 + log2 ``LANES``)
``MU_P``          12
``RING_SHIFT``    9, radius-directed table
``UPDATE_PERIOD`` ``U``
================= ==============================

Measurement
~~~~~~~~~~~

The plant starts early enough that its state reaches the drawn angle at the
commit of the link setting. The loops get 256,000 symbols (2,000 beats,
4.2 us) to settle after that commit, and the next 5,120,000 symbols (40,000
beats, 83 us, 5,000 blocks) are measured. Over that window the state turns by
4.2 rad at 50 krad/s and by 42 rad at 500 krad/s. The window is long on
purpose. A receiver-side rotation that the taps do not follow loses little in
the first microseconds and shows only as the angle grows.

Every test makes two runs from reset with the same loaded taps, channel, data
and noise. The static reference has the rate set to 0, and the second run
rotates. Each run feeds 43,152 beats through the RTL and the model in
lockstep, which are the ``2 U`` = 1,152 beats with the loops stopped, the
2,000 beats of settling and the 40,000 measured beats. A test of two runs
thus takes 86,304 beats. The training runs in the model alone and is not
part of this count. The blocks are fitted as in `Output SNR`_. The SNR of a
run comes from the mean of its measured blocks' noise-to-signal ratios, that
is ``-10 log10`` of the mean of ``10**(-SNR/10)``, so one bad block weighs
more than in a mean of dB values. A mapping change is a block, from the
first one after the commit of the link setting, whose fitted mapping or
delay differs from that of the first.

A test passes if all of these hold:

* ``snr_loss_db``, the static run's SNR less the rotating run's, is at most
  the target of its row.
* ``mapping_changes`` of the rotating run is 0, so no polarization swap and
  no slip of the delay happen over the run.
* The static reference has no mapping change either. Otherwise the reference
  itself is broken and the test fails.
* ``static_loss_db``, the input SNR less the static reference's SNR, is at
  most 0.5 dB, the static-channel target for 16QAM. Without this bound a
  link setting that degrades the static channel could pass every row.

========================= ====== ========== ========== =================
Test                      Seed   Side       Rate       ``snr_loss_db``
========================= ====== ========== ========== =================
``track_ahead_50k``       1      ahead      50 krad/s  at most 0.1 dB
``track_ahead_500k``      2      ahead      500 krad/s at most 0.5 dB
``track_behind_50k``      3      behind     50 krad/s  at most 0.3 dB
========================= ====== ========== ========== =================

Results
~~~~~~~

The figures below come from ``make -C dv/eq/tb test-perf VARIANTS=l128`` on
the binary of ``make -C dv/eq/tb build VARIANT=l128``.

========================= ============ ============== ================= ================== =================== ======
Test                      Static (dB)  Rotating (dB)  ``snr_loss_db``   ``static_loss_db`` ``mapping_changes`` Result
========================= ============ ============== ================= ================== =================== ======
``track_ahead_50k`` 1     18.266       18.257         0.009             0.134              0                   pass
``track_ahead_500k`` 2    18.260       5.498          12.762            0.140              2,281               fail
``track_behind_50k`` 3    18.274       18.222         0.052             0.126              0                   pass
========================= ============ ============== ================= ================== =================== ======

Each row took about 4 minutes in the test pool of ``make test``. The 500 krad/s row
misses both criteria and is a known failure. Its static reference reached
the same SNR as the others, so the loss comes from the rotation. The block
trace below and the probe of the next section were taken before training
started from the matched filter, when that row measured 17.289 dB static,
5.098 dB rotating and 2,499 mapping changes. The block trace of the rotating run (``make -C dv/eq/tb run
VARIANT=l128 TEST=track_ahead_500k SEED=2 PLUSARGS=+VERBOSE``) shows the SNR
falling from 17.0 dB at the commit of the link setting to 0 dB over about
460 blocks. The fitted mapping then swaps and the SNR climbs back to 16 dB,
and the pattern repeats about every 380 blocks. Half a turn of the rotation
takes 377 blocks, so the output hardly follows the rotation at that rate.
Every static reference is within 0.14 dB of the input SNR.

Cause of the 500 krad/s failure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We looked for the cause with a probe program that drives the model's
bit-true path at ``LANES = 128`` through the same steps as the test. It uses
the same seed, plant, trained taps and load commit, keeps the loops stopped
for ``2 U`` beats and then commits the link setting under study. The probe
calls the model's DPI functions directly and is not kept in the repository.
The bit-true
path equals the RTL on every beat, and at the test's own link setting the
probe reproduced the RTL row exactly (17.289 dB static, 5.098 dB rotating,
2,499 mapping changes). Every figure in the table below comes from the
probe, not from the RTL, for seed 2 at 500 krad/s ahead of the delay with
``MU_J = 19``. RD stands for the radius-directed table and CMA for the
constant-modulus one. A static reference that was not run is left blank.

========= ======== ======== ========== =========== ============= =============== ===================
``ADAPT`` ``MU_H`` ``MU_P`` Ring table Static (dB) Rotating (dB) ``snr_loss_db`` ``mapping_changes``
========= ======== ======== ========== =========== ============= =============== ===================
7         9        12       RD         17.289      5.098         12.191          2,499
7         9        10       RD         17.289      5.096         12.194          2,501
7         9        9        RD         17.288      5.094         12.194          2,502
3         9        12       RD         17.289      5.095         12.194          2,502
6         9        10       RD         16.952      5.978         10.974          2,517
7         11       10       RD                     5.151                         2,476
7         7        12       RD                     -4.167                        2,368
7         9        12       CMA        12.522      14.717        -2.195          0
7         12       12       CMA        17.038      14.932        2.106           0
7         15       12       CMA        16.983      14.844        2.140           0
6         9        12       CMA        16.951      14.810        2.141           0
========= ======== ======== ========== =========== ============= =============== ===================

The relative phase loop is not the limit. Turning it off (``ADAPT = 3``) or
making its step four or eight times larger (``MU_P`` of 10 and 9) moves the
rotating SNR by less than 0.01 dB. This is expected, because the phase step
turns the two outputs against each other and so changes neither output's
modulus, which is all that the gradient sees, nor the meter's fit of a block.
The taps are not the limit either. Stopping them (``ADAPT = 6``) or slowing
them (``MU_H = 11``) leaves thousands of mapping changes, and faster taps
(``MU_H = 7``) make it worse. Ahead of the delay the rotation is flat over
frequency and ``J`` alone can undo it, so the gradient step of ``J`` has to
follow it.

With the radius-directed table it cannot keep up. We read ``J`` every 64
beats of the rotating run and measured its turn on the Poincare sphere. After
the commit it turns at 0.8e-3 rad a beat at most, while the channel turns at
1.04e-3 rad a beat (500 krad/s times 128 symbols at 61.44 GBaud). The lag
grows until, about 2.1 rad from its start and roughly 3,600 beats after the
commit, ``J`` stops turning and the output slides into the swapped mapping.
We think the cause is that the radius-directed error takes its ring from the
received power, so once the lag mixes the outputs many symbols get the wrong
ring and the restoring push falls off. The largest rate of turn scales with
``2**-MU_J``, and ``MU_J = 19`` is already the largest step of the operating
range at ``LANES = 128`` (Louth-EQ interface specification, Tracker loop). We
did not probe below that range. Note also that ``MU_P = 9`` lies outside the
``MU_P >= 10`` for which the same section bounds the norm of ``J``, and we ran
it only to rule the phase loop out.

The CMA table behaves differently. Its push does not depend on a ring
decision, and ``J`` follows the rotation at 0.9e-3 to 1.0e-3 rad a beat
through full turns, with no mapping change. At ``MU_H = 9``, however, the
same setting reaches only 12.5 dB on the static channel, because the
constant-modulus error of 16QAM never goes to zero and keeps the taps moving.
Slower taps (``MU_H = 12``) bring the static reference back to 17.038 dB
while the rotating run keeps 14.932 dB without a mapping change. That 2.1 dB
loss is the best figure we found, and it is still four times the target.
At 50 krad/s the same setting loses 0.011 dB ahead of the delay (seed 1) but
0.310 dB behind it (seed 3), above that row's 0.3 dB, so it would also fail a
row that passes now.
Stopping the taps (``ADAPT = 6``) or slowing them further (``MU_H = 15``)
gives 2.14 dB, so what remains is the lag of ``J``, whose largest legal step
only just keeps up with the channel. No legal setting we tried meets the
target, so the test keeps its link setting and the row stays a known failure.
The RTL was not rerun, because the setting did not change.

The CMA table at ``MU_H = 9`` also shows why the static reference must be
looked at. On the probe it gives 13.643 dB static and 13.909 dB rotating at
50 krad/s ahead of the delay (seed 1), and 13.854 dB and 13.825 dB behind it
(seed 3), both without a mapping change, on top of the negative loss at
500 krad/s. All three rows would pass the test's checks with every output
3.4 dB to 4.8 dB worse than with the radius-directed table.

That was a weakness of the check itself, because the loss is taken against a
static run with the same link setting. The static reference is now held to
the static-channel target, so such a setting fails.

Every figure of this section's probe table was measured with taps trained
from the identity filter, before training started from the matched filter.

Tests
-----

===================== ======= =========================================================
Test                  Seeds   Figures
===================== ======= =========================================================
``static_16qam``      1, 2    ``snr_loss_db``, ``arith_loss_db``, ``phase_rms_rad``
``static_64qam``      1, 2    ``snr_loss_db``, ``arith_loss_db``, ``phase_rms_rad``
``narrow_16qam``      1       ``snr_loss_db`` at ``NTAPS = 17``
``narrow_64qam``      1       ``snr_loss_db`` at ``NTAPS = 17``
``offset_up``         1       ``snr_change_db`` at +100 MHz with phase noise
``offset_down``       2       ``snr_change_db`` at -100 MHz with phase noise
``acquisition_16qam`` 1-10    ``acquired_update``, ``converged_snr``, ``snr_at_300``,
                              ``min_pol_snr``, ``mapping_changes``, ``xcorr_ratio_300``,
                              ``xcorr_ratio_end``
``acquisition_64qam`` 11-20   As ``acquisition_16qam``
``track_ahead_50k``   1       ``snr_loss_db``, ``mapping_changes`` at ``LANES = 128``
``track_ahead_500k``  2       As ``track_ahead_50k``
``track_behind_50k``  3       As ``track_ahead_50k``
===================== ======= =========================================================

The figures below were measured with the schedule of `Convergence`_ on the
build at ``OPT=-O2``, one run per case (``make -C dv/eq/tb build-perf``, then
``make -C dv/eq/tb test-perf VARIANTS=l16 TESTS=<test> SEEDS=<seed>``). Every static channel and offset case passes, and
``narrow_64qam`` misses its target for the reason given under `Narrowed
filter`_.

================ ==== =============== ================= ================= ================= ======
Test             Seed ``snr_loss_db`` ``arith_loss_db`` ``phase_rms_rad`` ``snr_change_db`` Result
================ ==== =============== ================= ================= ================= ======
``static_16qam`` 1    0.13            0.003             0.0082                              Pass
``static_16qam`` 2    0.12            0.004             0.0051                              Pass
``static_64qam`` 1    0.23            0.014             0.0035                              Pass
``static_64qam`` 2    0.21            0.012             0.0050                              Pass
``narrow_16qam`` 1    0.31                                                                  Pass
``narrow_64qam`` 1    1.43                                                                  Fail
``offset_up``    1                                                        -0.002            Pass
``offset_down``  2                                                        -0.001            Pass
================ ==== =============== ================= ================= ================= ======
