Louth-EQ performance
====================

The equalizer's targets are measured at the top level, in the testbench that
compares every output beat of the RTL with the model's bit-true path. A test
drives the plant's samples into the RTL, configures the block and reads its
monitors over APB as software would, and fits the RTL's output symbols to the
transmitted symbols. The model's real-arithmetic path runs on the same input
samples beside the bit-true path and is fitted in the same way. Every
measurement uses the ``LANES = 16`` build, which has ``TAPS_MAX = 33`` as at
full size, so a beat carries 16 symbols per polarization and ``U`` is 128
beats. The tests belong to the ``perf`` list of the equalizer's top-level tests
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
symbols per polarization), all taken after convergence.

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

Converged then means the three stages below, each a commit of these link
settings, and every measurement follows the last stage with its settings and
adaptation still on:

================= ======== ======= ================ ======== ======== ========
Stage             Beats    Periods Ring table       ``MU_H`` ``MU_J`` ``MU_P``
================= ======== ======= ================ ======== ======== ========
Constant modulus  16,384   128     constant modulus 9        18       10
Radius directed   8,192    64      radius directed  9        18       10
Fine steps        24,576   192     radius directed  11       20       13
================= ======== ======= ================ ======== ======== ========

The first period end serves the initialization, so the stages give 127, 64
and 192 tap updates. In every stage ``ADAPT = 7`` (``ADAPT_H``, ``ADAPT_J`` and ``PHASE_EN``),
``UPDATE_PERIOD = U`` and ``MON_BLOCK = 10``. The ring tables follow the link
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
fine-step settings, and the filter goes on adapting. From two update periods
after the commit, the SNR over 128 blocks must meet the static channel's
target. The figure is ``snr_loss_db`` as above.

Tests
-----

================ ======= =========================================================
Test             Seeds   Figures
================ ======= =========================================================
``static_16qam`` 1, 2    ``snr_loss_db``, ``arith_loss_db``, ``phase_rms_rad``
``static_64qam`` 1, 2    ``snr_loss_db``, ``arith_loss_db``, ``phase_rms_rad``
``narrow_16qam`` 1       ``snr_loss_db`` at ``NTAPS = 17``
``narrow_64qam`` 1       ``snr_loss_db`` at ``NTAPS = 17``
``offset_up``    1       ``snr_change_db`` at +100 MHz with phase noise
``offset_down``  2       ``snr_change_db`` at -100 MHz with phase noise
================ ======= =========================================================
