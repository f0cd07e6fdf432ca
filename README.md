# Louth-CPR

Louth-CPR is an IP repository in SystemVerilog for the DSP of a coherent
optical receiver, on ASAP7 at 480 MHz. It holds two blocks, each usable
alone: a dual-polarization carrier phase recovery (`rtl/cpr`, released as
1.0) and a 2x2 frequency-domain MIMO equalizer with a polarization tracker
(`rtl/eq`), whose output format is the phase recovery's input format. What
both use sits in `rtl/common`, and each block has its own folders under
`dv/` and `doc/`.

## Phase recovery

Every cycle the phase recovery takes 128 equalized symbols per polarization,
removes laser phase noise and residual frequency offset for 16, 32, 64 and
128QAM, and presents derotated symbols, hard decisions and per-symbol phases.

```
 in_sym, in_pilot, in_frame_start, in_valid                       APB4
      |                                                             |
 lth_ingress -- history: delay lines and beat holds --------+   lth_regs
      |                                                      |   config, commit,
 lth_stage1: polar CORDIC, radius weight, 4th harmonic,      |   counters, irq
      |      N1 window, joint sum, arg/4 = theta1            |
      +--> lth_unwrap --> m --+                              |
      |        |              |                              |
      |   lth_freq_tracker: slope, PI, NCO (base, W) --------+
      |                       |                              |
 lth_stage2: y = x turned by -NCO, slice against theta1, conj(d)*y*j^m,
      |      N2 window, joint sum, paired CORDIC -> x2, phase
      |
 lth_slip: gain, quadrant m, pilot vote s, final slicer, phase
      |
 out_sym, out_dec, out_phase, out_pilot, out_frame_start, out_valid
```


- 2 x 128 lanes of 10-bit I/Q per clock (61.44 GBaud per polarization at
  480 MHz), no backpressure, any gap pattern. With continuous input every
  beat leaves 54 cycles after it entered, in every build and mode; the last
  two beats before a gap wait for the gap to end, because both windows are
  centered.
- Stage 1: fourth-harmonic estimator weighted by a programmable 32-entry
  radius table, centered window of odd N1 up to 255, optional joint
  polarization estimate.
- Parallel unwrapper equal to a serial unwrapper, with a carry between beats.
- Frequency tracker: slope of the unwrapped stage-1 phase, PI loop with a
  fixed 32-beat measurement delay, 128-lane NCO ramp, frequency preload on
  request, saturation status, and a lock indication from 256-beat averages of
  measured slopes.
- Stage 2: decision-directed ML refinement over odd N2 up to 63, square and
  cross slicers, paired CORDIC that gives the final phase and the derotated
  symbol together.
- Slip corrector with a programmable 64-entry QPSK pilot sequence and a vote.
- APB4 registers with shadow copies committed at a frame start, statistics
  and a masked level interrupt. The C header is `sw/lth_cpr_regs.h`.
- Build options `HAS_ML`, `HAS_CROSS` and `HAS_TRACKER`, and `LANES` as a
  power of two from 4 to 128, which the top checks at elaboration.

The specification is `doc/cpr/interface.rst`. Its section Link settings gives the
weight table, `RSHIFT` and windows that software loads for each format: the
fourth-harmonic amplitude table for 16QAM and the mean-to-variance table for
32, 64 and 128QAM. The design is described in `doc/cpr/architecture.rst`, the
design review is `doc/cpr/design_review.rst`, the proofs are in `doc/cpr/formal.rst`
and the mutants in `doc/cpr/mutants.rst`.

## Equalizer

Every cycle the equalizer takes 2 x 256 samples (two a symbol) and gives
2 x 128 symbols. Each beat forms an overlap-save block of the previous and
the current beat, which goes through a forward FFT, a per-bin 2x2 filter and
fold, and an inverse FFT. A unitary 2x2 rotation follows, adapted on every
beat, and a tap engine adapts the time-domain taps slowly from the same blind
error and writes their transform into the idle bank.

```
 in_smp (2 pol x 2*LANES samples, T/2), in_valid                         APB4
      |                                                                    |
 lth_eq_ingress: block = previous beat | current beat (N = 4*LANES)   lth_eq_regs
      |                 \-- gradient samples, delayed ----------+      config, commit,
 lth_eq_fft, forward, N points, per polarization                 |      monitors, irq
      |                                                          |
 lth_eq_filter: Y_p[k] = H_px X_x + H_py X_y, fold k, k + N/2 <--+-- bank swap at k + U
      |                                                          |
 lth_eq_fft, inverse, N/2 points, last LANES points              |
      |                                                          |
 lth_eq_pol_tracker: y = J z, error, J += queued step  --errors-> lth_eq_adapt: taps,
      |                                                             correlation, DFT
 out_sym (2 pol x LANES symbols, 10 bit), out_valid
```

- `LANES` output symbols per polarization per beat, a power of two from 4 to
  128 checked at elaboration. No backpressure, any gap pattern, and every
  beat leaves a fixed `LATENCY` cycles after it entered (37 at 128 lanes).
- Fully parallel radix-2 FFTs of `N = 4 * LANES` points forward and `N/2`
  inverse, with constant twiddles from a generated table
  (`scripts/gen_eq_twiddle.py`).
- Four frequency-domain tap sets in two banks, 33 time-domain taps around a
  fixed centre, a programmable odd window `NTAPS`, and a bank swap counted in
  beats.
- Polarization tracker `J = [a b; -b* a*]` with one add a beat on its
  register, a loop delay of 16 beats through a queue, a norm correction and a
  sign loop on the relative phase of the two outputs.
- One datapath for the constant-modulus and the radius-directed error, from a
  64-entry ring table.
- Tap engine with per-beat gradient accumulation over four lanes, periodic
  updates, software-loaded taps and initialization, and tap readback.
- APB4 registers with shadow copies committed at a beat, monitors of power,
  error and cross-correlation, counters and a masked level interrupt. The C
  header is `sw/lth_eq_regs.h`.

The specification is `doc/eq/interface.rst`, bit for bit. The design is
described in `doc/eq/architecture.rst`, and the design review is
`doc/eq/design_review.rst`.

## Status

The phase recovery is release 1.0 with every feature of the requirements in
its four shipped builds. The flat `LANES = 4` synthesis figures below are of
the RTL before the present stage-1 term (a finer polar CORDIC and a
first-order corrected table) and the present 16QAM weight table of the build
without the ML stage on links without phase noise, and the default build's
job also predates three later changes (see the flat table). The phase
recovery's main misses are the 1-LSB constant-phase invariant and the
zero-linewidth EVM target for 32 and 128QAM in the build without the
ML stage, the same EVM target for 128QAM in some runs with a pilot every 256
symbols, and timing of the whole block at full size, which `make synth` now
maps module by module but cannot close because module netlists are not
buffered across module boundaries.

Every unit of the equalizer is in RTL and wired into its top. Its top-level
tests are bit-true against the C++ model at `LANES = 8` and 16 and in one
short test at 128, its proofs, coverage and mutants run in `make ci`, and
`make test` measures its targets. It meets them all but two, polarization
tracking at 500 krad/s and a filter narrowed to 17 taps on 64QAM, both after
two attempts. Its synthesis at 480 MHz meets timing in the transform, filter
and tracker jobs, but the tap engine's correlation stage misses by 441 ps at
`LANES = 8`, the top at `LANES = 8` has not finished its timing, and the
layout of one filter bin pair has not finished (see the known issues).

## Running the checks

The test command is `make ci`. It runs `make lint` and `make elab` in
parallel (the equalizer's elaboration at `LANES = 128` alone, because it
peaks at about 14 GB in Yosys), then `make test` and `make mutants` side by side, then
`make coverage` and `make formal` side by side. Every part runs even when an earlier one
fails, and the command fails if any part did. CI runs it through `.ci/run`,
which installs what the checks use. Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys with abc and an SMT solver, and a C++17 compiler must
be on the path.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the phase recovery's four shipped builds at `LANES = 128` and on the equalizer at `LANES = 8`, 16 and 128, with the checkers bound; waivers in `rtl/cpr/lint/waivers.vlt`, `rtl/eq/lint/waivers.vlt` and the Makefile carry their reasons |
| `make elab` | Yosys elaboration of the phase recovery's four builds at `LANES = 16` and of the equalizer at `LANES = 8`, 16 and 128, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | For the phase recovery, the model self-test, unit testbenches, and the top-level and performance tests at `LANES = 16`, `4` and `128` in all four builds; the top-level and performance tests of a build share one binary, and the `LANES = 128` builds verilate each per-lane block once (`dv/cpr/tb/hier.vlt`). For the equalizer, the model self-test, the unit testbenches of its six units, the top-level tests at `LANES = 8` and 16 and `short` at 128, and the target measurements (`eq_perf`) on an optimized `LANES = 16` binary and on the `LANES = 128` binary (`scripts/run_tests.sh` runs them all on one pool of cores) |
| `make coverage` | Line and branch coverage of each block's RTL and its test plan's cover groups (`scripts/coverage.py`). The phase recovery's (`rtl/cpr` and `rtl/common`) is merged over its unit tests and the top-level tests at `LANES = 16` and `4` in all four builds, the equalizer's (`rtl/eq`) over its unit tests without their `LANES = 128` sets and its top-level tests at `LANES = 8` and 16. Suites and exclusions with their reasons are in `dv/cpr/coverage` and `dv/eq/coverage` |
| `make formal` | The SymbiYosys proofs of both blocks (`doc/cpr/formal.rst`, `doc/eq/formal.rst`), every proof and task side by side; an undecided or timed-out task fails |
| `make mutants` | The 30 planted faults of `dv/cpr/mutants/mutants.tsv` and then the 30 of `dv/eq/mutants/mutants.tsv` against their tests, and the proofs behind the waived rows. Each block closes with its own line counting killed, survived and waived rows, the equalizer's beginning `mutants eq:`, and the target fails if either block has an unwaived row |
| `make synth` | `make synth-cpr` and then `make synth-eq` (not in CI). `make synth-cpr` synthesizes `lth_cpr` at `LANES = 128` on ASAP7, one run for each distinct module, and times it at the slow corner, 480 MHz, from the leaves up to the top with each module's children replaced by their extracted timing models (`SYNTH_PARAMS=HAS_ML=0` and so on select a reduced build). `make synth-eq` does the same for the equalizer's jobs in `syn/synth_eq_jobs.txt` (a filter bin pair at 128 lanes, full-size transform columns, the transforms, tracker and tap engine at `LANES = 8`, and the top at `LANES = 8`), and `SYNTH_EQ_JOBS` picks some of them |
| `make synth-flat` | Flat synthesis and timing of `lth_cpr` at `LANES = 4` in the four builds, jobs in `syn/synth_jobs.txt` (not in CI) |
| `make synth-lane` | One-lane synthesis and timing of the datapath blocks (not in CI) |
| `make pnr` | Layout of the units with the OpenROAD flow from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`, checked by `scripts/pnr_check.py` (not in CI; see the layout table and the known issues) |
| `make sweep-noml` | The constant-phase and EVM tests of the build without the ML stage over 16 seeds (`SWEEP_RUNS`) for each width in `SWEEP_VARIANTS`, window and pilot spacing, with the EVM tests, the constant-phase runs with a pilot every 256 symbols, the long holds of 128QAM at one angle and the runs with pilots at level (1, 1) at `LANES = 128` only (`scripts/noml_sweep.sh`, not in CI). `SWEEP_SELECT`, an extended regular expression on the plan lines, picks some runs. A run counts only with its one figure line at the planned settings and no failure but the target miss, and any other run fails the sweep |
| `make step-rate-cpr` | Spurious quarter-turn steps of stage 1 in the reference model, for 16QAM at 18.4 dB and zero linewidth, with the A4 and ratio tables at several windows and widths (`dv/cpr/model/step_rate.cpp`, not in CI, about 30 minutes on four cores) |
| `make gate` | Flattened ASAP7 netlist of the default build at `LANES = 4`, a check of each flop type's liberty function against the platform's model, the top-level test `mods` on the netlist in Verilator, and a reset check from X in Icarus with the platform's cell models (not in CI; about an hour, most of it synthesis) |

## Measured results

Every top-level test of either block compares every output beat bit for bit
with the block's C++ reference model and checks the latency on every beat.
Unless a row says otherwise, the figures of both blocks below were measured
by the target named in the row in one `.ci/run` pre-check of commit 7657fad
on a clean clone with an empty HOME (3,314 s on 8 cores). This revision has
the same design RTL, and its later commits change checkers, testbenches,
scripts and documents. The `const_phase_zero_lw_*` figures of 32, 64 and
128QAM and the cover-bin counts are of the pre-check of commit 1583f11, whose
other figures read match those of 7657fad (for example `ber_16qam`,
`evm_128qam`, `slips_256` and every `const_phase_*` row). The 16QAM rows of
the default, no-cross and no-tracker builds at the windows of a link without
phase noise (`evm_16qam`, `erfc_16qam`, `const_phase_zero_lw_16qam`,
`zero_lw_ber_16qam` and `erfc_zero_lw_ber_16qam`, and the same tests of the
two reduced builds) and the test and known-failure counts are of the
pre-check of commit 4029db2, whose figures of the other tests read match
those above.

### Phase recovery

| Check | Result |
| --- | --- |
| Top-level tests, default build at `LANES = 16` (`make test`) | 26 of 26 pass, among them two seeds of the random `soak` test and `reset_apb`, which makes APB transfers while reset is held in mid-traffic |
| Top-level tests of the three reduced builds at `LANES = 4` (`make test`) | 40 of 40 pass (`regs`, `mods`, `commit`, `reset`, `gaps`, `windows`, `extremes`, `wrap`, `stats` and two `soak` seeds in each, `trk_scaled_pos`, `trk_scaled_neg` and `trk_lock_thr` in the two builds with the tracker, and `reset_apb` in the build without the ML stage) |
| Top-level tests at `LANES = 128`, default build (`regs`, `windows`, `trk_lock50`, `commit`, `wrap`) and `regs`, `mods` on each reduced build (`make test`) | 11 of 11 pass |
| Unit testbenches and model self-test (`make test`) | 159 of 159 pass (model 23, registers 75, tracker 30, unwrapper 9, slip 8, stage 2 6, window sum 6, stage 1 2) |
| Performance tests (`make test`, tables below) | 23 of 23 pass in the default build, 15 of 15 in the build without cross slicing and 23 of 23 in the build without the tracker; the build without the ML stage passes 11 of 21, and its 10 misses are known failures |
| Latency, checked on every beat of every top-level test (`make test`) | 54 cycles (`LATENCY`) with continuous input |
| Proofs (`make formal`) | 14 of 14 tasks pass, all unbounded; methods in `doc/cpr/formal.rst`. The longest, `copies_stage1`, took 126 s |
| Line coverage of `rtl/cpr` and `rtl/common` (`make coverage`) | 554 of 554 (100%) |
| Branch coverage of `rtl/cpr` and `rtl/common` (`make coverage`) | 424 of 428 (99.1%) |
| Test plan cover bins (`make coverage`) | 62 of 63; `CNT_SAT` is a known miss |
| Mutants (`make mutants`) | 29 of 30 killed, in 595 s on 2 jobs; m22 survives and is waived as equivalent, backed by an unbounded SymbiYosys proof that the two valid copies it swaps are equal in every reachable state (`doc/cpr/mutants.rst`) |
| `.ci/run` on a clean clone with an empty HOME, 8 cores | the pre-check of commit 7657fad passed in 55 minutes (3,314 s) beside one layout: the test pool passed 471 tests with the 8 listed failures, every lint and elaboration run was clean, and both blocks' coverage, mutants and every proof passed. A later pre-check, of commit 2fd04b5 with the register checker, testbench, sweep and document changes, passed in 48 minutes (2,898 s) beside other simulations, with the same test, coverage and mutant counts. The pre-check of commit 1583f11, with the new constant-phase tests, cover bins and checker change, passed in 64 minutes (3,849 s) while sweeps ran beside it at first: the test pool passed 481 tests with the 12 listed failures, and both blocks' coverage, mutants and proofs passed. The pre-check of commit 4029db2, with the windows of a link without phase noise and the six `zero_lw_ber` cases, passed in 69 minutes (4,114 s) while two testbench builds ran beside its start: 487 tests passed with the same 12 listed failures, and the coverage, mutant and proof counts were unchanged. The last landing's CI took 67 minutes (4,021 s) |
| Gate-level checks (`make gate`) on the 464,247-cell netlist of the default build at `LANES = 4` | both flop types used match the platform's models, `mods` seed 2 passes with 382 beats compared against the model, and `out_valid`, `out_frame_start`, `irq`, `pready` and `pslverr` carry no X or Z in the 745 cycles after reset from X. The netlist was synthesized from this revision's RTL (23 minutes), and the checks were run on it with this revision's testbench (`GATE_PREBUILT`). The gate flow maps each module on its own without the flow's adder map and flattens the result, so it has fewer cells than job `cpr_default_4` |

Verilator instruments blocks of statements and the arms of `if` and `?:`, but
not continuous assignments, so the coverage counts only the lines inside
procedural blocks and functions.

The lock detector's block average was measured by the model self-test (`make test`) at
`LANES = 128` with the loop closed at zero offset, 32 blocks per operating
point. Its standard deviation is 5,250, 1,916, 1,319 and 384 for 16, 32, 64 and
128QAM at their operating points, and the largest block average is 12,914,
against the reset `LOCK_THR` of 30,000.

Targets of the requirements, default build at `LANES = 128`, measured by the
`perf` suite of `make test` (`dv/cpr/perf`, cases in `dv/cpr/tests/cases/perf_tests.txt`):

| Target | Test | Measured | Verdict |
| --- | --- | --- | --- |
| BER within 10% or 20 errors of the real-arithmetic model, 16QAM 18.4 dB, 1e-4, N1 = 17 | `ber_16qam` | 91 errors against 88 (514,080 bits) | pass |
| same, 32QAM 20.8 dB, 2.3e-5, N1 = 61 | `ber_32qam` | 211 against 217 | pass |
| same, 64QAM 24.5 dB, 1.3e-5, N1 = 51 | `ber_64qam` | 152 against 140 | pass |
| same, 128QAM 26.6 dB, 1.7e-6, N1 = 221 | `ber_128qam` | 431 against 420 | pass |
| Output SNR from EVM within 0.1 dB of the input, zero linewidth | `evm_16qam`, `_32qam`, `_64qam`, `_128qam` | +0.037, +0.040, +0.037, -0.033 dB | pass |
| Zero-linewidth BER against erfc theory (99.9% interval) | `erfc_16qam`, `erfc_64qam` | 151 errors (115 to 197) in 2,062,368 bits, 262 errors (177 to 276) in 3,093,552 bits | pass |
| same, 16QAM over 520 beats at a random phase, pilots at level (1, 1) | `zero_lw_ber_16qam`, `erfc_zero_lw_ber_16qam` | 44 errors (20 to 61) in 518,112 bits, EVM +0.035 dB | pass |
| 95% of 200 quarter-turn slips corrected within four pilot periods, one count each | `slips_16`, `slips_64`, `slips_256` | 100%, worst 31, 127, 510 symbols | pass |
| Noiseless constant phase within 1 LSB of the sample phase | `const_phase_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 1 LSB; against the applied angle worst 4, 3, 3, 1 LSB | pass |
| same, windows of a link without phase noise | `const_phase_zero_lw_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 1 LSB; against the applied angle worst 3.0, 3.0, 2.9, 1.0 LSB | pass |
| same, build without the ML stage | `const_phase_noml_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 7, 6, 9, 11 LSB | miss |
| same, build without the ML stage, windows of a link without phase noise | `const_phase_zero_lw_noml_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 3, 5, 4, 11 LSB | miss |

The requirements ask for 128 lanes, and the targets hold and are measured at
that width only. A narrower build has windows of at most `2 * LANES - 1`
symbols and is not held to them. At 16 lanes or fewer it misses the
constant-phase target by 100 LSB or more in some formats, in short runs of the
reference model outside `make test` (the specification's section
Constant-phase accuracy). SNR from EVM is the mean energy of the transmitted data points over
the mean squared distance of `out_sym` from them, pilots left out.

The same targets in the three reduced builds at `LANES = 128` (same suite).
Their erfc rows count the same bits as the default build's, with the same intervals.
The build without cross slicing cannot be set to 32 or 128QAM, so only its
square formats are measured:

| Target | Build | Tests | Measured | Verdict |
| --- | --- | --- | --- | --- |
| BER within 10% or 20 errors of the real-arithmetic model | no cross | `ber_nocross_16qam`, `_64qam` | 110 against 110, 144 against 145 | pass |
| same | no tracker | `ber_notrk_16qam`, `_32qam`, `_64qam`, `_128qam` | 101/100, 249/240, 142/137, 383/385 | pass |
| same, against the real-arithmetic receiver without stage 2 | no ML | `ber_noml_16qam`, `_32qam`, `_64qam`, `_128qam` | 268/269, 536/532, 339/326, 1,763/1,768 | pass |
| Output SNR from EVM within 0.1 dB, zero linewidth | no cross | `evm_nocross_16qam`, `_64qam` | +0.038, +0.021 dB | pass |
| same | no tracker | `evm_notrk_16qam`, `_32qam`, `_64qam`, `_128qam` | +0.029, +0.029, +0.026, -0.016 dB | pass |
| same | no ML | `evm_noml_16qam`, `_32qam`, `_64qam`, `_128qam` | +0.008, -0.101, -0.045, -1.202 dB | miss for 32 and 128QAM |
| Zero-linewidth BER against erfc theory (99.9% interval) | no cross | `erfc_nocross_16qam`, `_64qam` | 163 (115 to 197), 252 (177 to 276) | pass |
| same | no tracker | `erfc_notrk_16qam`, `_64qam` | 141, 254 | pass |
| same, 16QAM over 520 beats at a random phase | no cross, no tracker | `zero_lw_ber_nocross_16qam`, `zero_lw_ber_notrk_16qam` with their erfc checks | 44 and 44 (20 to 61) | pass |
| same | no ML | `erfc_noml_16qam`, `_64qam` | 141 (115 to 197), 226 | pass |
| 95% of 200 slips corrected within four pilot periods | no cross, no tracker, no ML | `slips_nocross_*`, `slips_notrk_*`, `slips_noml_*` | 100% in each, worst 31, 127 and 510 or 511 symbols | pass |
| Noiseless constant phase within 1 LSB of the sample phase | no cross | `const_phase_nocross_16qam`, `_64qam` | worst 1 LSB | pass |
| same | no tracker | `const_phase_notrk_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 1 LSB | pass |
| same, windows of a link without phase noise | no cross | `const_phase_zero_lw_nocross_16qam`, `_64qam` | worst 1 LSB | pass |
| same, windows of a link without phase noise | no tracker | `const_phase_zero_lw_notrk_16qam`, `_32qam`, `_64qam`, `_128qam` | worst 1 LSB | pass |

A campaign of the `soak` test outside CI ran seeds 1 to 150 on each of the
four `l16` and `l4` builds (600 runs, 6.36 million beats, 33,493 commits, 632
resets in mid-traffic, 21,163 slips and 98,622 counter reads,
`scripts/soak_campaign.sh`) on this revision's RTL apart from two later
changes, the elaboration check of `LANES` and the error response of the
register unit to accesses in reset. Every run passed with no assertion failure, and every beat
and register read matched the model. An earlier campaign on seeds 1 to 75
failed every run of the two `LANES = 4` builds with the ML stage on the window
sum's range assertion, because the stage-2 banks reset to an N2 above the
limit of 4 lanes. The banks now reset to the clamped N2, and the same seeds
drive the same traffic through the changed RTL without a failure.

The EVM, erfc and `zero_lw_ber_*` tests use N1 = 255 and N2 = 63 for every
format, the longest windows, as the Link settings of the specification give
them for a link without phase noise. `zero_lw_ber_16qam` sends 520 beats at a
carrier phase drawn from its seed, with pilots at level (1, 1), and counts
bits from beat 4, once the first pilots have undone any quarter turn of the
start. At its seed, a window of N1 = 17 makes stage 1 step a quarter turn:
`make -C dv/cpr/tb run VARIANT=l128 TEST=zero_lw_ber_16qam SEED=822
PLUSARGS=+N1=17` counts 208 bit errors, where the erfc interval is 20 to 61,
and fails on an EVM loss of 0.273 dB. The builds without cross slicing and
without the tracker give the same figures at that seed. With N1 = 255 the
default build passed the test and its erfc check at seeds 1 to 412, each run
with `make -C dv/cpr/tb run VARIANT=l128 TEST=zero_lw_ber_16qam SEED=<n>` and
`scripts/erfc_theory.py` on its figure file. The constant-phase
tests use the operating point's N1 (17, 61, 51 and 221) with N2 = min(N1, 63),
and the
`const_phase_zero_lw_*` tests the windows of a link without phase noise
(N1 = 255 and N2 = 63).

One-lane timing on ASAP7, slow corner, 480 MHz (2,083 ps), synthesis netlist
without placement (`make synth-lane`, run on this revision's RTL except the
polar CORDIC row, which is of the RTL before the present stage-1 term):

| Block | Cells | Worst slack (ps) |
| --- | --- | --- |
| Stage-1 polar CORDIC | 4,948 | 404.3 |
| Stage-1 arg CORDIC | 6,225 | 444.7 |
| Stage-2 NCO rotation, both polarizations | 17,597 | 1,004.8 |
| Stage-2 rotation by theta1 | 7,125 | 178.2 |
| Paired CORDIC | 14,947 | 351.4 |
| Slicer with cross corners | 1,810 | 474.3 |
| Normalization | 1,065 | 1,017.5 |
| Stage-2 window sum, one component, 128 lanes | 314,977 | 267.6 |

Full-size synthesis of the default build, `lth_cpr` at `LANES = 128`, same
corner and clock, without placement (`make synth`, on this revision's RTL with
the new stage-1 term). The elaborated design holds 40 distinct modules. Each
is mapped once with its children as black boxes, and timed with every child
replaced by the model extracted from the child's own run, so a parent's slack
covers the paths through its children. A module that misses timing with abc's
default script is mapped again with the flow's speed script. The largest own
logic is that of stage 2, which took 5.1 GB in Yosys.

Every leaf module meets timing, the slip scan only with the speed script, and
so do the ingress, the unwrapper and the registers. Stage 1 misses by 4,939.9 ps even after the speed script, and the cause is
fan-out rather than logic depth. Bit 4143 of its configuration register
`weight_cfg_q` feeds `in_rshift[2]` of all 256 lane-term models through one
INVx1, which takes 5,718.8 ps, and the other shared configuration bits do the
same. abc buffers only the nets it maps, and the input
pins of a black box lie outside them. A layout would buffer such a net in a
few hundred picoseconds, and the flat runs at `LANES = 4` below meet timing,
but this run does not show the full-size block at 480 MHz.

Stage 2 and the slip corrector fail the same way, through `norm_valid_s37`
into `in_valid` of the 256 paired-CORDIC models (-3,281.5 ps) and through
`threshold_s50` into the 264 slicer models (-6,215.8 ps). The top inherits it
in the stage-1 model's arc to `stage1_unwrap_valid_s23`, and its worst slack is
-2,604.6 ps (`u_stage1` to `u_unwrap`). The slip scan missed by 52.5 ps with
the default script and meets timing with the speed script. The whole design
comes to 15,846,447 cells, the sum over the modules below of their own cells
times their instance count. The make target ran the elaboration, all 40
mappings and the timing up to the paired CORDIC. Stage 2, the slip scan's
second mapping, the slip corrector and the top were timed with the same
scripts by hand, because stage 2's second mapping would not have finished in
time, so stage 2 is shown with the default script.

The table was made with the mapping script of its revision, which left carry
chains to the default map. The script now maps them with the flow's
Kogge-Stone adders, so a new `make synth` gives other figures for modules with
adders. The `lth_regs` row is of this revision's RTL, mapped and timed by
hand as `lth_regs` alone at `LANES = 128` with the scripts that made the table
(commit fc05855), and gave the same figures as before the RTL change. The same
RTL with the current script (`SYNTH_TOP=lth_regs scripts/synth.sh`) gave 4,729
cells and 630.1 ps for `lth_regs` and 1,102 cells and 282.8 ps for
`lth_regs_stats`.

| Module | Instances | Cells each | Cells in all | Worst slack (ps) | First instance |
| --- | --- | --- | --- | --- | --- |
| `lth_regs_stats` | 2 | 1,020 | 2,040 | 290.4 | `lth_cpr.u_regs.g_pol[0].u_stats` |
| `lth_regs` | 1 | 4,729 | 4,729 | 549.1 | `lth_cpr.u_regs` |
| `lth_beat_hold_1` | 1 | 17,463 | 17,463 | 1,029.0 | `lth_cpr.u_ingress.u_stage2_hold` |
| `lth_beat_hold_2` | 1 | 965 | 965 | 1,072.7 | `lth_cpr.u_ingress.u_slip_hold` |
| `lth_delay_mem_1` | 1 | 50,972 | 50,972 | 1,498.7 | `lth_cpr.u_ingress.u_slip_line` |
| `lth_ingress` | 1 | 75,539 | 75,539 | 1,303.2 | `lth_cpr.u_ingress` |
| `lth_freq_tracker` | 1 | 6,859 | 6,859 | 431.8 | `lth_cpr.u_freq_tracker` |
| `lth_cordic_stages_5` | 256 | 1,485 | 380,160 | 1,415.8 | `lth_cpr.u_stage1.g_pol[0].g_lane[0].u_term.u_polar.u_stages` |
| `lth_cordic_vector_2` | 256 | 4,235 | 1,084,160 | 179.0 | `lth_cpr.u_stage1.g_pol[0].g_lane[0].u_term.u_polar` |
| `lth_trig_rom` | 256 | 414 | 105,984 | 711.2 | `lth_cpr.u_stage1.g_pol[0].g_lane[0].u_term.u_trig` |
| `lth_stage1_term` | 256 | 3,686 | 943,616 | 243.7 | `lth_cpr.u_stage1.g_pol[0].g_lane[0].u_term` |
| `lth_window_sum_1` | 4 | 339,165 | 1,356,660 | 242.7 | `lth_cpr.u_stage1.g_pol[0].u_window_re` |
| `lth_beat_hold_3` | 1 | 8 | 8 | 1,215.9 | `lth_cpr.u_stage1.u_joint_hold` |
| `lth_norm_1` | 256 | 728 | 186,368 | 430.4 | `lth_cpr.u_stage1.g_arg_pol[0].g_arg_lane[0].u_norm` |
| `lth_cordic_stages_1` | 256 | 1,231 | 315,136 | 1,400.9 | `lth_cpr.u_stage1.g_arg_pol[0].g_arg_lane[0].u_arg.u_stages` |
| `lth_cordic_vector_1` | 256 | 3,730 | 954,880 | 75.4 | `lth_cpr.u_stage1.g_arg_pol[0].g_arg_lane[0].u_arg` |
| `lth_stage1` (speed script) | 1 | 173,539 | 173,539 | -4,939.9 | `lth_cpr.u_stage1` |
| `lth_unwrap_prefix` | 2 | 2,942 | 5,884 | 441.8 | `lth_cpr.u_unwrap.g_prefix_pol[0].u_prefix` |
| `lth_unwrap` | 1 | 15,468 | 15,468 | 1,005.5 | `lth_cpr.u_unwrap` |
| `lth_cordic_stages_2` | 128 | 6,019 | 770,432 | 1,357.6 | `lth_cpr.u_stage2.g_nco_lane[0].u_nco_rotate.u_stages` |
| `lth_cordic_rotate_1` | 128 | 10,114 | 1,294,592 | 910.0 | `lth_cpr.u_stage2.g_nco_lane[0].u_nco_rotate` |
| `lth_cordic_stages_3` | 256 | 1,078 | 275,968 | 1,403.0 | `lth_cpr.u_stage2.g_x1_pol[0].g_lane[0].u_x1_rotate.u_stages` |
| `lth_cordic_rotate_2` | 256 | 4,092 | 1,047,552 | 106.9 | `lth_cpr.u_stage2.g_x1_pol[0].g_lane[0].u_x1_rotate` |
| `lth_slicer_thresholds` | 2 | 213 | 426 | 667.0 | `lth_cpr.u_slip.u_thresholds` |
| `lth_stage2_cfg` | 1 | 2,234 | 2,234 | 911.5 | `lth_cpr.u_stage2.g_ml.u_cfg` |
| `lth_delay_mem_2` | 1 | 207 | 207 | 1,545.7 | `lth_cpr.u_stage2.g_ml.u_epoch_delay` |
| `lth_delay_mem_3` | 2 | 208,477 | 416,954 | 1,568.4 | `lth_cpr.u_stage2.g_ml.u_y_delay` |
| `lth_delay_mem_4` | 1 | 10,117 | 10,117 | 1,568.4 | `lth_cpr.u_stage2.g_ml.u_quad_delay` |
| `lth_slicer` | 520 | 988 | 513,760 | 281.9 | `lth_cpr.u_stage2.g_ml.g_slice_pol[0].g_lane[0].u_slicer` |
| `lth_beat_hold_4` | 1 | 28,054 | 28,054 | 1,117.1 | `lth_cpr.u_stage2.g_ml.u_centre_hold` |
| `lth_delay_mem_5` | 1 | 10,278 | 10,278 | 1,568.4 | `lth_cpr.u_stage2.g_ml.u_centre_quad_delay` |
| `lth_delay_mem_6` | 1 | 21,345 | 21,345 | 1,568.4 | `lth_cpr.u_stage2.g_ml.u_out_quad_delay` |
| `lth_window_sum_2` | 4 | 313,240 | 1,252,960 | 236.2 | `lth_cpr.u_stage2.g_ml.g_window_pol[0].u_window_re` |
| `lth_norm_2` | 256 | 813 | 208,128 | 352.1 | `lth_cpr.u_stage2.g_ml.g_norm_pol[0].g_lane[0].u_norm` |
| `lth_cordic_stages_4` | 256 | 2,544 | 651,264 | 1,390.6 | `lth_cpr.u_stage2.g_ml.g_paired_pol[0].g_lane[0].u_paired.u_stages` |
| `lth_cordic_paired` | 256 | 8,806 | 2,254,336 | 19.2 | `lth_cpr.u_stage2.g_ml.g_paired_pol[0].g_lane[0].u_paired` |
| `lth_stage2` | 1 | 825,560 | 825,560 | -3,281.5 | `lth_cpr.u_stage2` |
| `lth_slip_scan` (speed script) | 2 | 33,420 | 66,840 | 169.2 | `lth_cpr.u_slip.g_scan[0].u_scan` |
| `lth_slip` | 1 | 515,010 | 515,010 | -6,215.8 | `lth_cpr.u_slip` |
| `lth_cpr` | 1 | 0 | 0 | -2,604.6 | `lth_cpr` |

Flat synthesis and timing of the top at reduced `LANES` with its seven units
kept as modules, same corner and clock, without placement (`make synth-flat`).
Job `cpr_default_4` ran on the RTL before the slip corrector's early NCO ramp,
the tracker's shared lock sum and the stage-2 bank reset. The other three ran
on the RTL before this revision's stage-1 term change, which touches stage 1
only. Total negative slack is 0 in all four. The worst path of the default
build is inside a paired-CORDIC stage of stage 2. Those of the three reduced
builds are in the slip corrector, and in the builds without cross slicing and
without the tracker they run through the pilot vote of `lth_slip_scan`. The
jobs without cross slicing and without the tracker took 45 and 54 minutes,
each with 3.5 GB in Yosys, one at a time beside the full-size run:

| Unit in `lth_cpr` at `LANES = 4` | Default: cells | Slack (ps) | Without ML: cells | Slack (ps) | Without cross: cells | Slack (ps) | Without tracker: cells | Slack (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| whole design | 524,500 | 303.3 | 388,178 | 356.9 | 534,532 | 270.3 | 522,426 | 345.9 |
| `u_regs` | 7,717 | 934.4 | 7,547 | 979.6 | 7,709 | 982.7 | 7,345 | 963.3 |
| `u_ingress` | 14,456 | 1,382.0 | 14,061 | 1,332.5 | 14,061 | 1,381.9 | 14,061 | 1,318.0 |
| `u_freq_tracker` | 7,859 | 926.2 | 7,691 | 758.6 | 7,999 | 938.7 | 103 | 1,725.3 |
| `u_stage1` | 135,841 | 539.7 | 137,299 | 570.7 | 134,693 | 493.4 | 136,304 | 494.2 |
| `u_unwrap` | 1,578 | 1,517.3 | 1,578 | 1,521.1 | 1,578 | 1,519.4 | 1,578 | 1,519.2 |
| `u_stage2` | 306,772 | 303.3 | 169,242 | 518.0 | 321,904 | 339.7 | 312,541 | 380.7 |
| `u_slip` | 50,277 | 370.0 | 50,760 | 356.9 | 46,588 | 270.3 | 50,494 | 345.9 |

The stage-1 term and its polar CORDIC changed after the runs above.
Jobs `lane_stage1_term` and `lane_polar` of `make synth`, run on the old and
then on the new RTL on the same loaded machine, gave 8,158 and 12,722 cells
(worst slack 594.9 and 465.2 ps) for one `lth_stage1_term`, and 5,923 and
8,091 cells (882.5 and 827.2 ps) for `lth_lane_polar`. The new term's worst
path runs from the input into the first CORDIC stage. With two
polarizations of 128 lanes this adds about 1.2 million cells, while the
window sums keep their widths. The polar CORDIC row of the one-lane table
and the `u_stage1` figures of the flat jobs are of the old RTL, while the
full-size table above was mapped with the new term.

Every unit is laid out alone, so its ports carry the budget that its
neighbours are laid out against (`syn/pnr/constraint.sdc`, the same in both
blocks). An input may change from 0.05 T (104 ps) after the clock edge and is
valid from 0.2 T (417 ps) after it. An output is held to change no earlier
than 0.05 T after the edge and to be valid 0.2 T before the next one, at both
corners. So the hold checks of two neighbouring layouts meet at their
boundary, and an integrator can count on every output of a laid-out unit
keeping its old value for 104 ps after the edge at the clock port. The maximum
delays do not meet in the same way (see the known issues).

Layouts on ASAP7 at 480 MHz (2,083 ps), corners WC and BC, every net routed
and no router DRC violation, as read by `scripts/pnr_check.py` from the flow's
reports (`make pnr`). A per-lane chain is laid out as one lane between
registers, the window sum at 8 lanes (at 16 it already takes 35,000 cells) and
the shared units at `LANES = 4`, to keep each layout within the machine. The
minutes are wall times of the whole flow on a machine shared with CI and other
runs. All thirteen were laid out from this revision's RTL with the
constraints above, and all pass:

| Layout | Top and configuration | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `paired` | `lth_lane_paired`, one lane, paired CORDIC of stage 2 | 17,984 | 2,127.8 | 265.1 | 51.6 | 1,239.0 | 36.4 | 24.9 |
| `window_sum` | `lth_lane_window_sum`, window sum, 8 lanes | 16,828 | 2,143.9 | 682.9 | 51.1 | 1,409.0 | 36.3 | 23.5 |
| `nco_rotate` | `lth_lane_nco_rotate`, one lane, NCO rotation of both polarizations | 21,115 | 2,696.3 | 990.3 | 51.0 | 1,497.8 | 42.6 | 50.0 |
| `x1_rotate` | `lth_lane_x1_rotate`, one lane, rotation by theta1 | 10,560 | 1,204.5 | 295.7 | 46.8 | 1,256.6 | 16.8 | 20.1 |
| `arg` | `lth_lane_arg`, one lane, stage-1 arg CORDIC | 6,892 | 806.4 | 340.4 | 44.2 | 1,276.6 | 25.5 | 16.3 |
| `polar` | `lth_lane_polar`, one lane, stage-1 polar CORDIC | 8,203 | 976.6 | 514.2 | 52.1 | 1,382.9 | 15.5 | 16.7 |
| `norm` | `lth_lane_norm`, one lane, normalization | 1,289 | 146.8 | 916.0 | 29.6 | 1,531.4 | 14.4 | 7.5 |
| `slicer` | `lth_lane_slicer`, one lane, slicer with cross corners | 2,141 | 251.4 | 1,037.4 | 33.8 | 1,536.5 | 16.3 | 14.1 |
| `unwrap` | `lth_unwrap`, `LANES = 4` | 2,035 | 272.2 | 1,216.4 | 30.7 | 1,449.0 | 13.8 | 10.4 |
| `freq_tracker` | `lth_freq_tracker`, `LANES = 4` | 8,455 | 1,106.3 | 376.3 | 39.8 | 1,074.9 | 18.7 | 36.9 |
| `regs` | `lth_regs`, `LANES = 4` | 9,755 | 1,193.2 | 364.0 | 39.8 | 833.6 | 18.9 | 26.5 |
| `ingress` | `lth_ingress`, `LANES = 4` | 14,961 | 2,190.9 | 1,035.1 | 53.9 | 1,365.2 | 23.3 | 59.3 |
| `slip` | `lth_slip`, `LANES = 4` | 53,076 | 6,224.2 | 37.9 | 61.8 | 999.9 | 24.8 | 105.6 |

The slip corrector is the one shared unit above 40,000 cells at `LANES = 4`,
and was laid out whole at that size because its pilot vote and statistics
span every lane. Its worst WC setup path runs through the pilot vote of one
polarization in `lth_slip_scan` (vote to slip count, cycle 49 to 50). Its
worst BC hold path is internal (`mark[46]` to `mark[47]`). Timed by hand in
OpenSTA on the final layout of `make pnr`, its outputs meet the 104 ps hold
requirement at BC with at least 79.8 ps to spare (`out_sym[151]`).

### Equalizer

The target measurements are the `eq_perf` suites of
`make test` (`dv/eq/tests/cases/perf_tests.txt`, specification in
`doc/eq/performance.rst`).

| Check | Result |
| --- | --- |
| Top-level tests at `LANES = 8` and 16 (`make test`) | 34 of 34 pass bit-true with random gaps: `regs`, `identity`, `static_cma`, `static_rd`, `sw_taps`, `sop_fast`, `gaps`, `reset`, `reset_apb`, `ntaps_narrow`, `commits`, `ring_ntaps`, `extremes`, `init_status` and the coverage closure tests `cover_saturation`, `cover_tap_change` and `cover_reset_pending` at each size |
| Top-level test at `LANES = 128` (`make test`) | `short` passes bit-true, 628 output beats compared |
| Latency, checked on every beat of every top-level and target test (`make test`) | 21 cycles at `LANES = 8`, 25 at 16 and 37 at 128, as the latency table of the equalizer architecture document gives them |
| Identity filter (`make test`) | every output symbol of `identity` equals the even input sample it passes, checked against the driven input beside the model; the model self-test checks the same at every `LANES` from 4 to 128 |
| Unit testbenches and model self-test (`make test`) | 115 of 115 pass (transforms 12, filter and fold 2, tracker 27 with `norm_long_run` and `monitor_saturation` at three sizes, tap engine 10, ingress 9, registers 45, model 10), each against its own reference of the specification |
| Lint (`make lint`) | clean at `LANES = 8`, 16 and 128 in Verilator and slang |
| Elaboration (`make elab`) | clean at `LANES = 8`, 16 and 128 |
| Proofs (`make formal`) | 8 of 8 tasks pass: `loop_queue`, `commit` and `bank_swap` unbounded by k-induction at `LANES = 4`, and the 8-point inverse transform in five tasks, its last column split at its twiddle products (`doc/eq/formal.rst`); the longest, `bank_swap`, took 41 s |
| Line coverage of `rtl/eq` (`make coverage`) | 671 of 671 (100%), measured by `scripts/coverage.py --block eq` |
| Branch coverage of `rtl/eq` (`make coverage`) | 306 of 306 (100%) |
| Test plan cover bins (`make coverage`) | 83 of 83 in 11 cover groups |
| Mutants (`make mutants`) | 29 of 30 killed; m15 survives and is waived as equivalent, proved by `eqy` (`doc/eq/mutants.rst`). The equalizer's share took 1,389 s on 2 jobs beside the test suites |
| Norm of `J` (`make test`, tracker unit test `norm_long_run`) | 200,000 beats of 64QAM at the largest step of the operating range (`MU_J = 12 + log2(LANES)`): the squared norm of `(a, b)` stayed within 0.235, 0.182 and 0.119 of 1 at `LANES = 4`, 8 and 16 against the specification's bounds of 0.60, 0.45 and 0.35. Run by hand at 32, 64 and 128 lanes: 0.113, 0.090 and 0.094 against 0.30, 0.25 and 0.25 |

Targets of the specification, one run per case:

| Target | Test (seeds) | Figure | Result |
| --- | --- | --- | --- |
| Arithmetic loss within 0.1 dB, converged static channel, 16QAM at 18.4 dB and 64QAM at 24.5 dB, `LANES = 16` | `static_16qam` (1, 2), `static_64qam` (1, 2) | 0.003 and 0.004 dB for 16QAM, 0.014 and 0.012 dB for 64QAM | met |
| Static channel, 0.5 symbol of differential group delay, output SNR within 0.5 dB (16QAM) and 1.0 dB (64QAM) of the input SNR | the same four runs | 0.13 and 0.12 dB for 16QAM, 0.23 and 0.21 dB for 64QAM | met |
| Relative phase of the outputs within 0.01 rad rms | the same four runs | 0.0082, 0.0051, 0.0035 and 0.0050 rad | met |
| Frequency offset of +/-100 MHz with the phase recovery's 16QAM phase noise leaves the adaptation unaffected (SNR of the learned filter within 0.1 dB) | `offset_up` (1), `offset_down` (2) | -0.002 and -0.001 dB | met |
| Narrowed filter (`NTAPS` 33 to 17 on a converged filter) within the static target | `narrow_16qam` (1), `narrow_64qam` (1) | 0.31 dB for 16QAM, 1.43 dB for 64QAM | 16QAM met, 64QAM missed (known issue) |
| Acquisition from reset at `LANES = 16`, 20 channels, each separating both polarizations and within 0.5 dB of its converged SNR within 300 updates | `acquisition_16qam` (1 to 10), `acquisition_64qam` (11 to 20) | 20 of 20: within 0.5 dB from update 21 to 36 for 16QAM and 35 to 77 for 64QAM, no mapping change, converged 0.04 to 0.06 dB (16QAM) and 0.20 to 0.23 dB (64QAM) below the input SNR. The run starts from the transmit pulse's matched filter loaded by software, which does not depend on the channel | met |
| Polarization tracking at `LANES = 128`, rotation ahead of a 0.1-symbol delay, within 0.1 dB (50 krad/s) and 0.5 dB (500 krad/s) of the static channel, no swap | `track_ahead_50k` (1), `track_ahead_500k` (2) | 0.009 dB and no mapping change at 50 krad/s. At 500 krad/s the output did not follow the rotation: 12.76 dB lost and 2,281 blocks with a changed mapping | 50 krad/s met, 500 krad/s missed (known issue) |
| Rotation behind the delay at 50 krad/s within 0.3 dB | `track_behind_50k` (3) | 0.052 dB, no mapping change | met |
| Static reference of the tracking rows within the 16QAM static target of 0.5 dB | the same three runs | 0.134, 0.140 and 0.126 dB below the input SNR | met |

The tracking runs start from taps that software loads for the channel, trained
from the matched filter on the static channel by the model's real path, and measure 5,120,000 symbols
after 256,000 symbols of settling. The figures of each case, the schedules and
the pass rules are in `doc/eq/performance.rst`.

Synthesis on ASAP7 at the slow corner, 480 MHz (2,083 ps), without placement
(`make synth-eq`, job by job on this revision's RTL). Each job keeps its
hierarchy and times every module with its children's extracted models. Cells
include fan-out buffers, and the slack is the worst of any module in the job.

| Job | Unit and size | Cells | Worst slack |
| --- | --- | --- | --- |
| `filter_bin_128` | one bin pair of the filter at `LANES = 128` | 58,457 | +169.5 ps |
| `fft_column_fwd_512` | forward transform column with eight twiddles, 512 points | 763,696 | +399.2 ps |
| `fft_column_inv_256` | inverse transform column with eight twiddles, 256 points | 426,972 | +203.6 ps |
| `fft_fwd_8` | forward transform at `LANES = 8` (32 points) | 159,895 | +299.6 ps |
| `fft_inv_8` | inverse transform at `LANES = 8` (16 points) | 60,508 | +203.6 ps |
| `tracker_8` | polarization tracker at `LANES = 8` | 681,637 | +144.5 ps (`J` register +655.8 ps) |
| `adapt_8` | tap engine at `LANES = 8` | 1,235,270 in `lth_eq_adapt_acc` alone | -441.1 ps in `lth_eq_adapt_acc`; the rest of the job not timed (known issue) |
| `eq_8` | whole equalizer at `LANES = 8` | not finished | not finished (known issue) |

## Known issues

Failing tests stay in the suite and are listed in
`dv/cpr/tests/known_failures.txt` or `dv/eq/tests/known_failures.txt`, so
that they do not fail CI. A listed test that
passes, or a listed bin that is hit, fails the run until its line is removed.

| Issue | Reason or best figure |
| --- | --- |
| 128QAM misses the zero-linewidth EVM target in some runs with a pilot every 256 symbols | `evm_128qam` in `make test` has a pilot every 64 symbols and passes at -0.033 dB. The same test at `LANES = 128` with `+PILOT_SPACING=256`, 60 seeds and the carrier within 0.7 rad of zero lost 0.001 to 0.133 dB (0.046 dB on average), and 3 of the 60 runs missed the 0.1 dB target. For example `make -C dv/cpr/tb run VARIANT=l128 TEST=evm_128qam SEED=22 PLUSARGS="+PILOT_SPACING=256 +PHASE=-0.2240"` measured -0.133 dB, and the build without the tracker gives the same figures. Six seeds each with pilots every 16 and 64 symbols stayed within 0.039 dB, and 16, 32 and 64QAM passed at every spacing tried. The 16QAM test was run again at its present windows with seeds 1 to 6 at each spacing of 16, 64 and 256 symbols (the carrier again within 0.7 rad of zero) and measured +0.025 to +0.040 dB. The real-arithmetic receiver's BER follows the RTL's in these runs, so the loss is the algorithm's. The phase estimate wanders in bursts of several degrees when few pilots, which the tests place on a ring that the 128QAM table weights heavily, fall in its windows. The requirements allow pilots up to 256 symbols apart, and no test in `make test` runs that spacing for EVM |
| The constant-phase test at an operating point's window misses once with a pilot every 256 symbols | `const_phase_*` in `make test` has a pilot every 16 symbols. Run with `+PILOT_SPACING=256` outside the case list, the default build's four tests passed at their case seeds and `const_phase_zero_lw_*` passed 32 of 32 runs (8 seeds each, the 16QAM test run again at its present windows with seeds 1 to 8), but `const_phase_*` passed 15 of 16 (4 seeds each). `make -C dv/cpr/tb run VARIANT=l128 TEST=const_phase_64qam SEED=8104 PLUSARGS='+PILOT_SPACING=256 +PHASE_OFFSET=0.2981'` misses by 83 LSB in 55 symbols at 0.2490 rad, with the window of 51 symbols, and the same seed and offset pass with pilots every 16 and 64. The specification holds a link without phase noise to its longest windows, at which no run missed, so this is a case outside the specified settings, and its cause has not been traced |
| A build at `LANES = 4` makes stage 1 step a quarter turn often at zero linewidth | the longest stage-1 window at 4 lanes is 7 symbols. `make step-rate-cpr` counted 5,868 steps of stage 1 in 100 million symbols of 16QAM at 18.4 dB and zero linewidth with the A4 table, and none at the longest windows of 16, 64 and 128 lanes (300 million symbols each). Each step turns the decisions of its polarization until `VOTE` pilots have outvoted it, so we expect the zero-linewidth BER of that build to stay well above erfc theory. No test measures the BER of a narrow build, and the requirements ask for 128 lanes |
| The build without the ML stage misses the 1-LSB invariant and the EVM target for 32 and 128QAM | `const_phase_zero_lw_noml_*`, at the specification's windows for a link without phase noise (`N1 = 255`), and `const_phase_noml_*`, at the operating points' windows (17, 61, 51 and 221), miss in `make test` and are listed in `dv/cpr/tests/known_failures.txt`. `make sweep-noml SWEEP_RUNS=48 SWEEP_VARIANTS=l128_noml` ran `const_phase_noml_*` at `LANES = 128` with 48 seeds for each window and pilot spacing, each run over the test's 78 angles turned by a further fraction of its step, and every output matched the model. Its runs with a pilot every 256 symbols, its long holds and its runs with pilots at level (1, 1) were run on their own, with the same variables and `SWEEP_SELECT='^([^ ]+ ){6}1 [0-9]'` for level (1, 1) and `SWEEP_SELECT='^l128_noml const_phase_noml_[^ ]+ [0-9]+ (256 2 0|64 1 22) 3 [0-9]'` for level (3, 3). With `N1 = 255` the worst error against the sample phase was 4, 6, 5 and 15 LSB for 16, 32, 64 and 128QAM with a pilot every 16 symbols, and 4, 7, 5 and 24 LSB with one every 64. With the operating points' windows it was 7, 7, 11 and 17 LSB with pilots every 16, and 1,697, 15, 1,968 and 26 LSB with pilots every 64, where the figures of 16 and 64QAM come from single runs and the median run gave 10 and 15 LSB. The schedule checks 130 symbols at each angle. With a pilot every 256 symbols and `N1 = 255` the schedule gave 4, 6, 5 and 39 LSB. Runs that hold 128QAM at one angle, anywhere on the circle, for 22 beats after it settles (`VOTE = 1`, pilots every 64, 2,562 symbols of each polarization checked with `N1 = 255` and 2,596 with `N1 = 221`) reached 18 LSB with `N1 = 255` and 20 LSB with `N1 = 221`. Those figures are for pilots at level (3, 3), as in every test except `zero_lw_ber_*`. With pilots at level (1, 1) the 128QAM figures grow to 56 LSB with a pilot every 256 symbols, and in the long holds to 31 LSB with `N1 = 255` and 43 LSB with `N1 = 221`, while those of 16, 32 and 64QAM stay the same. The table of the cap gives almost all its weight to the rings whose points all lie on the diagonals, and the pilots lie on one of them, so stage 1 follows the rounding of those few points rather than that of the whole window. A window of 17 or 51 symbols with pilots 64 apart can hold no pilot and no point of a weighted ring, and its weighted sum is then zero. The arithmetic of stage 1 is not the limit. A bit-true Python model of stage 1 alone on the same kind of input stayed within 1.2 LSB (0.4 LSB rms) of the same estimator in real arithmetic, and missed the reference as often. With the same schedule and pilot spacings, the shorter longest windows of narrower builds raise their 64 and 128QAM errors. `make sweep-noml` with its default 16 seeds gave 6 and 7, 8 and 7, and 17 and 42 LSB for 32, 64 and 128QAM at `LANES = 64` (`N1 = 127`) with pilots every 16 and 64 symbols, and 8, 11 and 45 LSB at `LANES = 16` (`N1 = 31`, pilots every 16), while 16QAM stayed at 4 LSB at both widths. The operating points' windows of 16 and 64QAM are the same at 64 lanes, and there with pilots every 64 the same sweep gave 1,240 and 1,676 LSB. The schedule of the test cannot measure `LANES = 4`, where short runs of the reference model put every format hundreds to thousands of LSB off. In the 48-seed sweep `evm_noml_*` ran at each pilot spacing of 16, 64 and 256 symbols, with the carrier within 0.7 rad of zero. 32QAM lost 0.041 to 0.150 dB against the 0.1 dB target, missing it in 5, 22 and 32 of the 48 runs with pilots every 16, 64 and 256 symbols. 128QAM lost 0.587 to 1.485 dB and missed in every run, and 16 and 64QAM stayed within 0.024 and 0.078 dB. The BER of that build at the operating points matches the real-arithmetic receiver without stage 2 (`ber_noml_*`), so the loss is that of the estimator without stage 2 |
| Cover bin for `CNT_SAT` | never hit: a counter reaches saturation only after about 2**32 compared pilots, far beyond any simulation here; listed in `dv/cpr/tests/known_failures.txt` |
| Four branches count as uncovered | two `if` arms of `lth_cordic_rotate.sv` that end in `return` run millions of times, but Verilator 5.052 does not count an arm that ends in `return`. The saturating arm of the statistics counters in `lth_regs_stats.sv` needs a counter at 2**32 - 1, as `CNT_SAT` does. The clamp in `select_copies` of `lth_window_sum.sv` is not taken at any size that the coverage run simulates |
| Full-size timing is spoiled by unbuffered fan-out (`make synth`) | no tool run holds the block at 128 lanes flat. Each distinct module is mapped with its children as black boxes and timed with their extracted models, so a register that feeds the same input of 256 child models is driven by one small cell. Stage 1, stage 2, the slip corrector and the top miss timing this way (-4,939.9, -3,281.5, -6,215.8 and -2,604.6 ps), for example `weight_cfg_q[4143]` of stage 1 into `in_rshift[2]` of every lane term through one INVx1. A buffering step on each module netlist before timing, such as the flow's `repair_design`, is still missing, so the full-size slack of the units above the leaves is not a timing result yet. Constants and unused outputs are also not optimized across module boundaries, and a model keeps the slews and loads of its own run. The four flat runs at `LANES = 4` (`make synth-flat`) have finished and meet timing |
| Synthesis is timed for setup only (`make synth`, `make synth-flat`, `make synth-lane`, `make synth-eq`) | the synthesis netlists have no clock tree and no hold buffers, so their timing runs report the slow corner's setup paths only. Hold at both corners is known only from the layouts of `make pnr`, where the flow repairs hold after clock tree synthesis. No equalizer layout has finished, so the equalizer has no hold figure |
| Synthesis slack varies between runs of the same RTL (`make synth-flat`) | the slip corrector's stage-46 phase sum measured -209.1 ps and +186.3 ps in two runs of the old RTL. With `base + lane * W` registered from the cycle-44 NCO words it measured +390.1 ps in one run of the slip corrector alone at `LANES = 4` (a job no longer in `syn/synth_jobs.txt`), and +448.7 ps inside `cpr_default_4` on the old RTL, so one run per change is thin evidence |
| Layouts need the machine nearly to themselves (`make pnr`) | every unit is laid out at reduced size or as one lane, not whole at `LANES = 128`. The slip corrector's detailed route peaked at 13.7 GB, so it was held for five minutes while the CI run beside it elaborated the equalizer at `LANES = 128` (14 GB), and its whole flow took 105.6 minutes with that pause. An earlier detailed route of `nco_rotate` was killed by the kernel for memory (5.4 GB) while CI, the gate run and two other routes were running, and passed when run again. The slip corrector's WC setup margin is 37.9 ps, the smallest of the 13 |
| Unit boundaries are not closed for setup (`make pnr`) | a unit's inputs are assumed valid 0.2 T after the edge, but a neighbour's outputs are held only to be valid 0.2 T before the next edge, that is 0.8 T after it. The two maximum delays add up to 0.4 T rather than T, so the layouts show setup across a boundary only where one side's path is short, as at an output taken straight from a flop. The flat synthesis runs at `LANES = 4` (`make synth-flat`) time the boundary paths of the phase recovery before placement and meet timing, but no layout does |
| BC timing of XOR2, XNOR2 and half-adder cells | the fast-corner library has arcs for these cells that the slow library lacks (`STA-1111` warnings), so hold at BC through them may be optimistic |
| Gate-level test on liberty functions | Verilator 5.052 lets a flop built from the platform's UDP models take the new value of the flop before it at the same clock edge, which Icarus does not, and it needs about 35 kB per cell instance of those models. The test therefore runs on a flat copy of the netlist in which every cell is an assignment or a flop written from its liberty function (`scripts/gate_sim_netlist.py`). Yosys proves each of the 40 gate functions used equal to the platform's Verilog model first. Each flop type used is simulated beside the platform's model in Icarus through every change of one input from every state the model reaches, and then replayed in Verilator against the model's trace (`scripts/gate_flop_check.sh`). That check uses 0 and 1 only, with no X or Z input, no simultaneous input changes, no timing checks and no start from X. The reset check in Icarus uses the unmodified models |
| Lock indication at narrow `LANES` | the reset `LOCK_THR` fits `LANES = 128` only. The specification's section Link settings has software set `1875 * LANES / 8` (937 at 4 lanes, 3,750 at 16), which `trk_lock_thr` checks at 16 and 4 lanes against held offsets. Lock under phase noise at narrow `LANES` is not tested; scaled from the 128-lane figures (not measured), the 16QAM block average at `LANES = 4` has a standard deviation about as large as the scaled threshold, so `LOCK` will drop in many blocks there. `trk_lock80` still uses the reset value at `LANES = 16` |
| CI takes longer than its half-hour aim | the last landing's CI took 67 minutes, the pre-check of commit 2fd04b5 took 48 minutes beside other simulations, that of commit 1583f11, with 14 more performance tests, 64 minutes while sweeps ran beside its first half, and that of commit 4029db2 69 minutes (see the results). Lint and elaboration now run inside the test pool, the transform unit test builds its twelve sets two at a time at `-O0`, and the pool keeps other lint and elaboration runs off the equalizer's 14 GB elaboration. The five `LANES = 128` Verilator builds and the equalizer's target runs take most of the CPU time. The pool runs four full-width builds at a time, not five, because the memory of five compiling at once was not measured |
| Pull-in tests use W = 27340 | 100 MHz at 61.44 GBaud is 27307; the `LANES = 16` tests start 0.1% beyond the specified range, and the `LANES = 4` tests at 27,307 |
| Windows one symbol longer than the operating points | the reference documents give N1 = 16, 60, 50 and 220, and a centered window must be odd, so the specification's Link settings and the tests use 17, 61, 51 and 221 |
| Latency across gaps | with continuous input every beat leaves 54 cycles after it entered, but the last two beats before a gap in `in_valid` wait for the gap to end, because both windows are centered and need the symbols after them |
| The m22 waiver is proved by SymbiYosys, not eqy | eqy did not finish within five minutes, and matches state by name, so the equality of the two valid copies that makes m22 equivalent cannot be seen by its partitions |
| Tracker pull-in tests at `LANES = 4` need the scaled gains | pull-in at four lanes runs as `trk_scaled_pos` and `trk_scaled_neg` with the specification's rule (`KI = 8`, `KP = 0`, 6,400 beats, from +/-27,307). `trk_pullin_pos` and `_neg` run at `LANES = 16` only, because their gains become `KI = 6`, `KP = 3` at four lanes, where the proportional path passes the noisy slope of 4 symbols into W (W at 28,704, 24,678 and -25,565 after 1,600 beats for seeds 61, 12 and 13, `make -C dv/cpr/tb run VARIANT=l4_noml`) |
| One serial slip vote for the proof and the checker | `slip_vote_formal.sv` and `lth_slip_scan_checker.sv` now share `lth_slip_vote_serial.sv`, so a fault in that reference would no longer show as a disagreement between two copies |
| Known-failure list | only the top-level, full-width and performance suites and the cover bins can be listed, because a line must name a case in `dv/cpr/tests/cases` or `dv/eq/tests/cases`; a failing unit or model test cannot be listed and fails CI |
| The tracker copy proof has no simulation form | `copies_tracker` compares two trackers side by side; in simulation only the marked preload is asserted |
| Equalizer tracking at 500 krad/s | `track_ahead_500k` seed 2 at `LANES = 128` measured 18.260 dB on the static reference and 5.498 dB rotating (12.76 dB lost against 0.5 dB allowed), with 2,281 blocks whose fitted mapping changed. With the earlier taps trained from the identity filter it measured 17.289 and 5.098 dB with 2,499 changes, and the analysis below was made then. The SNR falls to 0 dB over about 460 blocks, the mapping swaps and the pattern repeats about every 380 blocks, half a turn of the rotation, so the output does not follow the rotation at that rate. A second attempt ran the test's plant and loaded taps on the model's bit-true path, which equals the RTL on every beat, with other link settings: the phase loop's step (`MU_P` 9 to 12) or stopping the taps changed nothing, and probes of `J` showed it turning at most 0.8e-3 rad a beat against the channel's 1.04e-3 at `MU_J = 19`, the largest step of the operating range, until it stalls and the radius-directed decisions slide into the swapped mapping. With the constant-modulus table and `MU_H = 12` the output followed with no swap but lost 2.1 dB (the best figure), and that setting lost 0.31 dB on `track_behind_50k`, over its 0.3 dB. Listed in `dv/eq/tests/known_failures.txt` |
| Equalizer narrowed filter on 64QAM | `narrow_64qam` loses 1.43 dB against the static target of 1.0 dB after `NTAPS` goes from 33 to 17 on a converged filter, and the real-arithmetic path loses the same (1.429 dB). Before the cut 0.3% of the energy of `h_xx` and `h_yy` and 0.7% of `h_xy` and `h_yx` lies outside the 17 centre taps, which costs 1.54 dB at once, and the taps recover only slowly (1.54, 1.45, 1.38 and 1.37 dB by quarter of the 128-block window). The loss of a fully adapted 17-tap filter has not been measured, so whether the tap count alone would meet the target is open. The first attempt measured 1.38 dB with a shorter schedule. Listed in `dv/eq/tests/known_failures.txt` |
| The equalizer runs one bit-true top-level test at `LANES = 128` | Verilator turns the fully parallel 512-point transforms into about 410 MB of C++, and the build compiles each generated file on its own (`--output-groups 0`): 1,315 CPU seconds and 2.2 GB at peak, about 20 minutes of wall time on a loaded machine. The binary runs about 140 beats a CPU second with the model in lockstep, so `make test` runs `short` (628 beats) and the three tracking rows at that size. Only those runs simulate a size at which the gradient samples start inside the previous beat's half of the block (`LANES = 32` on) |
| Equalizer synthesis: tap engine and top (`make synth-eq`) | the tap engine's correlation accumulators (`lth_eq_adapt_acc`, job `adapt_8`, 1,235,270 cells at `LANES = 8`) miss 480 MHz by 441.1 ps with the default mapping (total negative slack 3.9 us). The worst path starts at the `in_smp_s2` port with its 20% input budget, passes nine buffers that abc put on the samples' fan-out to the products, and ends in `corr_s3`. No RTL fix has been tried yet; registering the samples in the engine with duplicated flops is the first candidate. The speed remap and the timing of the rest of the job did not finish at this stop: the module's timing run alone took over 45 CPU minutes and 6.3 GB, most of it in the fan-out buffering loop and the timing model. The top at `LANES = 8` (`eq_8`) mapped all 73 distinct modules but had not finished its module-by-module timing, for the same reason. Its first run, in an earlier revision, was stopped in abc |
| Equalizer proofs by argument | the commit proof follows one polarization's copy and covers the other by the argument that both copies are the same code fed the same commit (`doc/eq/formal.rst`), not by asserts on each. The transform proof is of the 8-point inverse at `LANES = 4`; the forward transform is never 8 points (it has `4 * LANES` points, at least 16) and has no proof of its own |
| Equalizer filter fan-out at 128 lanes is not timed | the job `filter_bin_128` times one bin pair. At 128 lanes the filter's registered tap writes drive all 256 bin pairs, and no job times `lth_eq_filter` at that size |
| Equalizer layout of one filter bin pair (`make pnr-eq_filter_bin`) | not finished after three attempts. The third, on this revision's RTL with 4 cores, gave 86,576 cells (10,400 um2), a WC setup slack of +4.55 ps after clock tree synthesis and -8.93 ps after global routing (from `bins_q[23]` to `product_re_q[155]`), and its detailed route had reached 17.4 GB at 50% of the first iteration, growing by about 1.8 GB every 10%, when it was stopped 78 minutes into the flow, because the machine has 23 GB. The second attempt, on the bin pair with registered bins that this revision has again, gave 87,950 cells (10,562 um2), a WC setup slack of +24.5 ps after clock tree synthesis and -1.41 ps after global routing (from `bins_q[22]` to `product_re_q[308]`). Its detailed route reached 15.2 GB at 30% of the first iteration and was stopped to leave memory for CI. The first attempt, on the earlier RTL, measured -2.95 ps after global routing and was stopped in detailed routing when the machine ran out of memory |
| Equalizer relative phase is a noisy figure | the 128-block rms wanders with the window: blocks are correlated (about 0.7 at 16 blocks apart), and a model probe over 512 blocks gave 0.0122 rad for the first attempt's schedule where the test's window gave 0.0117. The settling stage of the static schedule brought every case under 0.01 rad, with the least margin on `static_16qam` seed 1 (0.0082 rad). Two channels per modulation is a thin sample |
| Equalizer default gaps are short | every top-level test runs with gaps after 3% of its beats, 1 to 3 cycles each, unless it sets its own; long gaps come only from `gaps`, `identity`, `commits` and `short`. The acquisition tests commit while beats flow, so the beat that takes a commit, and with it the last digit of some figures, depends on the gap pattern |
| One function arm of the equalizer that ends in `return` | the error clamp of `lth_eq_tracker_lane.sv` still returns early, and Verilator does not count such arms. It cannot act (see `dv/eq/coverage/exclusions.txt`) and is excluded with that reason |
| Equalizer elaboration at `LANES = 128` needs 14 GB | `make elab-eq-128` took 354 s and peaked at 14.2 GB in Yosys, so the test pool of `make ci` starts it only beside one full-width build at most and keeps other lint and elaboration runs off it |
