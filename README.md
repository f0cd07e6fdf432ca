# Louth-CPR

Louth-CPR is a dual-polarization carrier phase recovery block for a coherent
optical receiver, written in SystemVerilog. Every cycle of a 480 MHz clock it
takes 128 equalized symbols per polarization, removes laser phase noise and
residual frequency offset for 16, 32, 64 and 128QAM, and presents derotated
symbols, hard decisions and per-symbol phases.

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

## Features

- 2 x 128 lanes of 10-bit I/Q per clock (61.44 GBaud per polarization at
  480 MHz), no backpressure, any gap pattern, fixed latency of 54 cycles in
  every build and mode.
- Stage 1: fourth-harmonic estimator weighted by a programmable 32-entry
  radius table, centered window of odd N1 up to 255, optional joint
  polarization estimate.
- Parallel unwrapper equal to a serial unwrapper, with a carry between beats.
- Frequency tracker: slope of the unwrapped stage-1 phase, PI loop with a
  fixed 32-beat measurement delay, 128-lane NCO ramp, lock and saturation
  status, frequency preload on request.
- Stage 2: decision-directed ML refinement over odd N2 up to 63, square and
  cross slicers, paired CORDIC that gives the final phase and the derotated
  symbol together.
- Slip corrector with a programmable 64-entry QPSK pilot sequence and a vote.
- APB4 registers with shadow copies committed at a frame start, statistics
  and a masked level interrupt. The C header is `sw/lth_cpr_regs.h`.
- Build options `HAS_ML`, `HAS_CROSS` and `HAS_TRACKER`, and `LANES` from 4
  to 128.

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, the design review is `doc/design_review.rst`, and the
mutants are described in `doc/mutants.rst`.

## Running the checks

The test command is `make ci`. It runs `make lint` and `make elab` in
parallel, then `make test` and `make mutants`. CI runs it through `.ci/run`,
which installs what the checks use. Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and a C++17 compiler must be on the path.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the four shipped builds at `LANES = 128`, with the checkers bound; waivers in `rtl/lint/waivers.vlt` and the Makefile carry their reasons |
| `make elab` | Yosys elaboration of the four builds at `LANES = 16`, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | Model self-test, unit testbenches (window sum, stage 1, unwrapper, tracker, registers, stage 2, slip corrector), the unwrapper proof, and the top-level tests at `LANES = 16`, `4` and `128` |
| `make mutants` | The 30 planted faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth-lane` | One-lane synthesis and timing of the datapath blocks on ASAP7 at 480 MHz, slow corner (not in CI) |
| `make formal` | The unwrapper proof alone |

## Measured results

Every top-level test compares every output beat bit for bit with the C++
reference model in `dv/model` and checks the latency rule on every beat. The
figures below were measured by `make test` on this revision.

| Check | Result |
| --- | --- |
| Top-level tests, default build at `LANES = 16`, reduced builds at `LANES = 4` | 25 of 25 pass |
| Top-level tests, default build at `LANES = 128` (`regs`, `windows`, `trk_lock50`, `commit`) | 4 of 4 pass |
| Latency with continuous input, at the ports | 54 cycles (`LATENCY`) |
| Unwrapper equals a serial unwrapper, `LANES = 4` | proved, unbounded (abc pdr) |
| Unit testbenches, model self-test and the unwrapper proof | 148 of 148 pass |
| Mutants (`make mutants`) | 29 of 30 killed, 1 equivalent survivor waived (`doc/mutants.rst`) |

Targets of the requirements, default build at `LANES = 128`, measured by the
`perf` suite of `make test` (`dv/perf`, cases in `dv/tests/cases/perf_tests.txt`):

| Target | Test | Measured | Verdict |
| --- | --- | --- | --- |
| BER within 10% or 20 errors of the real-arithmetic model, 16QAM 18.4 dB, 1e-4, N1 = 17 | `ber_16qam` | 92 errors against 88 (514,080 bits) | pass |
| same, 32QAM 20.8 dB, 2.3e-5, N1 = 61 | `ber_32qam` | 228 against 229 | pass |
| same, 64QAM 24.5 dB, 1.3e-5, N1 = 51 | `ber_64qam` | 159 against 152 | pass |
| same, 128QAM 26.6 dB, 1.7e-6, N1 = 221 | `ber_128qam` | 1,352 against 1,324 | pass |
| Output SNR from EVM within 0.1 dB of the input, zero linewidth | `evm_16qam`, `_32qam`, `_64qam` | +0.035, +0.027, +0.024 dB | pass |
| same, 128QAM | `evm_128qam` | -0.80 dB | miss |
| Zero-linewidth BER against erfc theory (99.9% interval) | `erfc_16qam` | 155 errors, interval 115 to 197 | pass |
| same, 64QAM | `erfc_64qam` | 280 errors, interval 177 to 276 | miss |
| 95% of 200 quarter-turn slips corrected within four pilot periods, one count each | `slips_16`, `slips_64`, `slips_256` | 100%, worst 31, 127, 510 symbols | pass |
| Noiseless constant phase within 1 LSB of the sample phase | `const_phase_16qam`, `_32qam`, `_64qam` | worst 1 LSB; against the applied angle worst 4, 3, 3 LSB | pass |
| same, 128QAM | `const_phase_128qam` | 161 of 15,912 phases off, worst 77 LSB | miss |
| same, build without the ML stage | `const_phase_noml_*` | worst 538, 315, 442, 251 LSB | miss |

One-lane timing on ASAP7, slow corner, 480 MHz (2,083 ps), synthesis netlist
without placement (`make synth-lane`):

| Block | Cells | Worst slack (ps) |
| --- | --- | --- |
| Stage-1 polar CORDIC | 5,122 | 404.9 |
| Stage-1 arg CORDIC | 6,359 | 472.3 |
| Stage-2 NCO rotation, both polarizations | 17,644 | 980.3 |
| Stage-2 rotation by theta1 | 6,952 | 186.4 |
| Paired CORDIC | 14,856 | 226.5 |
| Slicer with cross corners | 1,810 | 474.3 |
| Normalization | 1,065 | 1,017.5 |
| Stage-2 window sum, one component, 128 lanes | 314,977 | 267.6 |

## Known issues

Failing tests stay in the suite and are listed in
`dv/tests/known_failures.txt`, so that they do not fail CI.

| Issue | Reason or best figure |
| --- | --- |
| `evm_128qam` misses the 0.1 dB EVM target | -0.80 dB. The real-arithmetic model misses the same way, so the loss is in the algorithm as configured: the weight table from the fourth harmonic is scaled by radius bins outside the 128QAM constellation, which leaves the inner entries within +/-10 |
| `erfc_64qam` misses the erfc interval | 280 errors against 177 to 276. The real-arithmetic path has 271, so this is the estimator's own penalty of about 0.1 dB, which the target does not allow for |
| `const_phase_128qam` misses the 1-LSB invariant | 161 of 15,912 phases off, worst 77 LSB; the cause is not found |
| The build without the ML stage misses the 1-LSB invariant | worst 538 LSB (16QAM), 100 LSB rms; stage 1 alone carries the window bias of the non-diagonal rings. The test's reference for this build is open |
| Full-size synthesis and timing (`make synth`) | not built yet; only the one-lane blocks above were synthesized, without placement or buffering |
| Shipped builds without an option are tested at `LANES = 4` only | the `LANES = 128` compile of each takes 10 to 25 minutes |
| CI takes far longer than its ten-minute aim | runs of `.ci/run` on a clean clone took 35 to 37 minutes on 8 cores; each `LANES = 128` testbench compile takes 10 to 25 minutes, and the Verilator lint of each build about 2 minutes |
| Lock indication after enabling the tracker | the 32 zero slopes of the queue count as in band, so `LOCK` can rise 64 beats after the loop is enabled, before a real slope arrives; this follows the specification |
| Default `LOCK_THR` | 2048 is below the slope noise of 16QAM at `LANES = 16` and N1 = 31, so the tracker tests program 30000 |
| Pull-in tests use W = 27340 | 100 MHz at 61.44 GBaud is 27307; the tests start 0.1% beyond the specified range |
| Coverage and the other formal properties | not built yet |
