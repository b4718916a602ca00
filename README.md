# ib_rxeq_top

Receive equalization subsystem of a 400G coherent DSP: dual-polarization
16-QAM at 60 GBd, sampled at 8/7 samples per symbol by four 6-bit ADC lanes,
equalized and demapped to 6-bit LLRs. It is written in SystemVerilog for
ASAP7 with one clock of 320 MHz, APB4 control and an AXI4-Stream LLR output
with tvalid only. The specification is in `doc/` (start at
`doc/interface.rst`), the register header for software in `sw/`.

## Block diagram

```
             +-------+   +-----+   +-----+   +------+   +------+   +-----+
 ADC lanes ->| ib_fe |-->| osc |-->| FFT |-->| cmul |-->| IFFT |-->| ifo |--+
 XI XQ YI YQ +-------+   +-----+   +-----+   +------+   +------+   +-----+  |
                                                ^                           |
                                            +-------+                       |
                                            | cdest |                       |
                                            +-------+                       |
   +------------------------------------------------------------------------+
   |   +-------+   +-------+   +--------+   +--------+   +----------+
   +-->| ib_tr |-->| ib_eq |-->| ib_cfo |-->| ib_cpr |-->| ib_demap |--> LLRs
       +-------+   +-------+   +--------+   +--------+   +----------+

   APB4 <--> ib_regs: configuration, commit, coefficient banks, statistics
```

## Features

Every unit is present at the top level, and the chain runs end to end from
the ADC pins to the LLR port at N = 64, 256 and 448. What works today:

- APB4 register file with staging, commit and epoch, sticky status and
  interrupt, coefficient and tap windows, the reset rules of the interface
  specification, and statistics (SNR, SNR estimate, CFO per polarization,
  lock, slips, singularities, drops, losses and saturation per stage) that
  one snapshot takes at one instant.
- Acquisition sequencer with lock and loss of lock per polarization,
  LOSS_COUNT, automatic reacquisition and a restart by register.
- Front end: per-lane skew of 0 to 15 samples, DC removal, IQ
  orthogonalization and AGC, preset from block statistics with gear
  shifting.
- Overlap-save CDC on a prime-factor FFT (N = 64, 256 and 448, DFT-7 and
  radix-4 stages), two coefficient banks per polarization with a hitless
  swap, and a coefficient generator (optionally windowed) that builds a
  causal filter of at most N/2 + 1 taps from a programmed or scanned
  dispersion, clamped to the build's limit.
- Dispersion scan: 16 candidates per group scored from the forward spectrum
  ahead of the coefficient multiply, the winner loaded into the generator
  (or only reported while the host owns the banks).
- Timing recovery: Godard detector with a PI loop on the timing NCO, Farrow
  interpolator (16 taps, cubic) and symbol gearbox with counted overflow.
- 2x2 butterfly equalizer (7 to 21 taps): CMA, then radius-directed LMS,
  delayed and decimated with a rotating gradient lane, with leakage,
  singularity detection and recovery, and an atomic tap snapshot.
- Fourth-power CFO estimator per polarization with a feed-forward load at
  gain 1 and first-order tracking of one shared NCO.
- Two-stage blind phase search with an unwrap that runs across word seams,
  SNR estimate per polarization, and a max-log demapper with SNR-scaled
  LLRs, quadrant-differential decoding and a polarization swap.

## Results

The measured results are given in the following table. Every figure names
the make target that measured it. The top-level tests run at N = 64 unless
the target says otherwise.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| CDC output SNR against double precision | within 0.3 dB | 0.018 / 0.010 dB (N = 64), 0.013 / 0.010 dB (256), 0.017 / 0.017 dB (448) | `make test-cdc_snr_n64`, `-n256`, `-n448` |
| Latency, ADC word to CDC output | 96 clocks | 36 (N = 64), 42 (256), 44 (448), fixed | `make test-top_chain`, `make test-top_chain_n256`, `make test-top_chain_n448` |
| Latency, ADC word to LLR output | 320 clocks | 94 (N = 64), 100 (256), 102 (448), fixed | same |
| Chain SNR after convergence, timing and equalizer loops adapting | within 0.6 dB of the float chain | 0.08 to 0.2 dB below (18.5 to 18.9 dB against 18.7 to 19.0 dB), converged in 768 to 928 words against 768 to 928 for the float chain, front-end gain and CFO loops held | `make test-top_adapt_sco`, `-snapshot`, `-reset` |
| Chain SNR after convergence, every loop at its reset settings | within 0.6 dB of the float chain | 14.9 dB against 18.7 dB: not met | `make test-top_adapt_converge` |
| Equalizer convergence, rotation grid with the 45-degree launch | float model less 0.6 dB | 18.0 to 19.0 dB against bounds of 16.5 to 18.3 dB | `make test-eq_adapt_rotation` |
| Timing loop at +/-100 ppm with jitter | no gearbox drop | settled in 128 and 512 words, mean period within 1 ppm, no drop | `make test-tr_loop` |
| Lock time from reset | 2^17 symbols per polarization | 233 words with the equalizer taps preset (N = 64); not met from reset at 45 degrees at N = 64 and 256; N = 448 not measured | `make test-top_lock_ctrl`, `make test-top_lock_time`, `-n256` |
| Cycle slips at the SNR of BER 1e-3 (16.88 dB) | 1 in 2^20 symbols | 0 in 1.05 million symbols per polarization (N = 64, taps preset) | `make slips` |
| CFO pull-in at 0, +/-1 and +/-2 GHz | not a target | gain-1 load within 87 MHz (N = 64) and 144 MHz (448), tracked within 31 and 58 MHz | `make test-cfo_pullin`, `-n448` |
| SNR estimate against the demapper-input SNR | within 0.5 dB | +0.27 dB at 14 dB, within 0.06 dB from 17 to 23 dB | `make test-demap_snr`, `-n448` |
| Dispersion scan | within one step | every link within one step at N = 64, 256 and 448 | `make test-cdc_scan_n64`, `-n256`, `-n448` |
| Bank generation | lock budget | 63 / 157 / 223 clocks at N = 64 / 256 / 448 | `make test-cdest_n64`, `-n256`, `-n448` |
| Interpolation error at every mu | 30 dB below signal | 32.3 dB below, worst at mu = 1/2 | `make test-tr_unit` |
| Generated bank wrap outside N/2 + 1 taps | not a target | below -37 dB at WF = 6 up to each limit | `make cd-accuracy` |
| Symbol-path word length | penalty per width | table in the architecture, section 11 | `make sym-study` |

Synthesis at the slow corner and 320 MHz was run unit by unit at N = 448,
with the lane modules built once (`make synth`). Its figures are given in
the following table. The estimate includes the sizing and buffering that
synthesis expects of the layout. The netlist timing is before sizing, with
high-fanout nets unbuffered. ib_tr and ib_eq were synthesized before their
loops were added, because the runs of the present ib_eq needed more memory
than the machine had free, and their rows are that earlier design.

| Unit | Cells | Area (um2) | Slack, estimate | Worst slack, netlist |
|---|---|---|---|---|
| ib_regs | 25,790 | 3,324 | +33 ps | -118 ps |
| ib_fe | 1,022,705 | 133,657 | +40 ps | -582 ps |
| ib_cdest | 774,005 | 100,511 | +1 ps | -655 ps |
| ib_cdc (commutator, four FFTs, multiply, output) | 6,631,444 | 895,276 | -48 ps | not timed across kept modules |
| ib_tr, before its loop | 8,820,029 | 1,198,177 | -22 ps | -889 ps |
| ib_eq, before its adaptation | 17,518,087 | 2,280,369 | -14 ps | -3,328 ps |
| ib_cfo | 1,544,723 | 191,916 | -81 ps | -801 ps |
| ib_cpr | 19,762,740 | 2,543,222 | -67 ps | -3,148 ps |
| ib_demap | 1,339,861 | 153,741 | +399 ps | -370 ps |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped builds |
| `make lint-full` | `make lint` and Verilator `-Wall` on every build |
| `make test` | every test under `dv/tests/` but the long ones; `make test-NAME` runs one |
| `make long` | the tests too long for continuous integration |
| `make slips` | cycle slips over 2^20 symbols per polarization |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | one-line RTL faults of every unit against their tests |
| `make ci` | lint, test, elab and mutants, as continuous integration runs |
| `make synth` | synthesis and timing at the slow corner, unit by unit at N = 448 |
| `make cd-accuracy` | wrap and penalty of the generated coefficient banks |
| `make we-study` | CDC output penalty against the output width WE |
| `make sym-study` | symbol path penalty against each width behind the CDC output |
| `make loop-study` | float chain convergence over rotations, DGD and clock offset |

Tests are registered as described in `dv/tests/README.rst`. The tools, the
step each one runs and their versions are listed in `tools/README.rst`.
Python 3 with NumPy and SciPy is needed for the models and the stimulus.

## Known issues

Targets not met or not measured:

- The chain with every loop at its reset settings stays 3.8 dB short of the
  float chain (`top_adapt_converge`). At the reset gain target of 3/16 of
  full scale the equalizer converges more slowly than the float chain does
  at gain 1.0. A target of 1/4 passes that test but puts the CDC penalty at
  N = 448 at 0.38 dB, over its 0.3 dB limit.
- Lock inside 2^17 symbols is not met at N = 64 and 256 for the 45-degree
  and 30/60-degree launches (`top_lock_time`, `top_lock_time_n256`), and
  not measured at N = 448. The fourth-power CFO load leaves about 155 MHz
  rms of error at N = 448 against about 83 MHz that the phase search
  follows, and a 45-degree launch at N = 448 does not separate inside 669
  words (6.7 and 2.2 dB at word 500). A fine frequency term from the phase
  search is the planned fix. The lock-time budget fits 669 words only with
  the bank generated before release (interface specification, lock-time
  budget).
- In the chain the CFO estimate reads about 290 MHz low at +1.98 GHz.
- The slip count ran with the equalizer taps preset, at N = 64 only.
- Timing at the slow corner: the synthesis estimate misses 3.125 ns by 14 to
  81 ps on ib_eq, ib_tr, ib_cdc, ib_cfo and ib_cpr at N = 448, and the
  netlists show negative slack before sizing on every multiplier stage. The
  adaptive ib_eq and ib_tr have not been synthesized at N = 448, and the
  whole top has not been synthesized at N = 448 in one run (it needs more
  than 23 GB).
- W_TAP (filter operand), W_SYM, the phase search phasors and distance and
  the LLR scale fraction are built wider than the word-length study chose
  (architecture, section 11).

Features not built yet:

- A fine frequency term from the phase search in the CFO loop.
- Coverage, formal proofs, `make pnr`, equivalence of routed netlists and
  the gate-level test are not run.

Verification gaps:

- The Verilator lint of the 448-point build takes about 13 minutes and 7 GB,
  so it runs in `make lint-full` and not in continuous integration, which
  lints that build with slang. Continuous integration took 22 minutes on
  eight cores against the ten minutes it aims at, mostly in the separate
  Verilator builds of the unit tests.

- The timing loop has no test at N = 256 or 448, and the adaptive chain runs
  at the top level at N = 64 only. The 448-point and 256-point chains run
  with the loops preset.
- The scan runs in acquisition with a fixed bin window; at N = 64 a winner
  can be the second-nearest grid point, and the reset CD_SCAN_CFG covers
  1,600 ps/nm only.
- The SNR estimate reads high at low SNR (+0.8 dB at the 12 dB lock
  threshold).
- Mutants M004 and M030 survive, listed with their reasons in
  `dv/mutants/known_survivors.txt`. M005 and M010 are waived in
  `dv/mutants/waivers.tsv`. M003, M007, M013 and M019 are proved equal by
  EQY.
