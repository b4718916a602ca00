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
  LOSS_COUNT, automatic reacquisition and a restart by register. Lock needs
  the SNR estimate above its threshold and no longer rising.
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
  singularity detection and recovery, and an atomic tap snapshot. The
  switch to RDE needs both outputs near full power, and the step follows
  the measured input power and the build.
- Fourth-power CFO estimator per polarization with a feed-forward load at
  gain 1, taken when both polarizations agree, first-order tracking of one
  shared NCO, and a fine frequency term from the phase advance that the
  phase search reports.
- Two-stage blind phase search with an unwrap that runs across word seams,
  SNR estimate per polarization with a bias correction, and a max-log
  demapper with SNR-scaled LLRs, quadrant-differential decoding and a
  polarization swap.

## Results

The measured results are given in the following table. Every figure names
the make target that measured it. The top-level tests run at N = 64 unless
the target says otherwise.

| Target | Limit | Measured | Make target |
|---|---|---|---|
| CDC output SNR against double precision | within 0.3 dB | 0.018 / 0.010 dB (N = 64), 0.013 / 0.010 dB (256), 0.017 / 0.017 dB (448) | `make test-cdc_snr_n64`, `-n256`, `-n448` |
| Latency, ADC word to CDC output | 96 clocks | 36 (N = 64), 42 (256), 44 (448), fixed | `make test-top_chain`, `make test-top_chain_n256`, `make test-top_chain_n448` |
| Latency, ADC word to LLR output | 320 clocks | 94 (N = 64), 100 (256), 102 (448), fixed | same |
| Chain SNR after convergence, timing and equalizer loops adapting | within 0.6 dB of the float chain | 0.08 to 0.2 dB below at N = 64 (18.5 to 18.9 dB against 18.7 to 19.0 dB), converged in 768 to 928 words against 768 to 928 for the float chain, front-end gain and CFO loops held | `make test-top_adapt_sco`, `-snapshot`, `-reset` |
| The same over a rotation grid with the 45-degree launch | within 0.6 dB of the float chain | 18.75 to 18.93 dB against bounds of 18.16 to 18.31 dB, converged in 864 to 1,248 words against bounds of 1,024 to 1,704 | `make test-top_adapt_rotation` |
| The same at N = 256 and 448, +/-100 ppm with jitter | within 0.6 dB of the float chain | 18.93 to 18.97 dB against 18.44 dB (256), 18.80 to 18.86 dB against 18.30 dB (448), converged in 608 and 480 to 576 words, no drop | `make test-top_adapt_sco_n256`, `-n448` (long) |
| Chain SNR after convergence, every loop at its reset settings | within 0.6 dB of the float chain | 18.83 / 18.96 dB against a bound of 18.25 dB (float chain 18.85 dB), converged in 1,184 words against a bound of 1,624 | `make test-top_adapt_converge` |
| Equalizer convergence, rotation grid with the 45-degree launch | float model less 0.6 dB | 18.0 to 19.0 dB against bounds of 16.5 to 18.3 dB | `make test-eq_adapt_rotation` |
| Timing loop at +/-100 ppm with jitter | no gearbox drop | settled in 128 and 512 words, mean period within 1 ppm, no drop; within 1.3 ppm at N = 448 | `make test-tr_loop`, `make test-top_adapt_sco_n448` |
| Lock time from reset, N = 64 | 4,681 words (2^17 symbols), within 0.5 dB of final SNR | every launch of 0, 45/45 and 30/60 degrees at 0 and +/-1.98 GHz locks in 1,721 to 3,801 words; at -1.98 GHz the SNR at word 4,681 is 0.53 dB below final: not met | `make test-top_lock_time` |
| Lock time from reset, N = 256 | 1,170 words | launches of 0 and 30/60 degrees lock in 543 to 1,087 words; 45/45 launches separate but have not locked by word 1,171: not met | `make test-top_lock_time_n256` |
| Lock time from reset, N = 448 | 669 words | launches on the axes lock in 369 to 481 words within 0.15 dB of final; one 30/60 launch at 609 words, two after 669, and 45/45 launches after 669: not met | `make test-top_lock_time_n448` (long) |
| Cycle slips at the SNR of BER 1e-3 (16.94 dB, `make ber-point`) | 1 in 2^20 symbols | 0 in 2^20 symbols per polarization with every loop acquiring from reset at 1 GHz (lock in 2,601 words); 0 in 1.05 million with the taps preset (N = 64) | `make slips` |
| CFO pull-in at 0, +/-1 and +/-2 GHz | not a target | gain-1 load within 87 MHz (N = 64) and 144 MHz (448), tracked within 31 and 58 MHz | `make test-cfo_pullin`, `-n448` |
| CFO tracking with the phase-search term | not a target | within 0.2 MHz static, -0.25 MHz 400 words after a 60 MHz step, 5 MHz lag on a ramp of 60 MHz in 1,200 words; within 1.0 MHz of the loop model at N = 256 and 448 | `make test-cfo_fine`, `-n256`, `-n448` |
| First CFO load with a 45-degree launch and 45 degrees between polarizations | no wrong load | +1.79 and -2.20 GHz loaded at +1.98 and -1.98 GHz, lock in 3,017 and 3,481 words | `make test-top_lock_launch45` |
| SNR estimate against the demapper-input SNR | within 0.5 dB | unit: 10.13, 11.88, 13.95, 16.94, 20.03 and 22.99 dB at 10 to 23 dB (N = 64), within 0.06 dB at N = 448; chain: within 0.5 dB from 12.8 to 23.8 dB, 0.6 to 1.3 dB high from 10.4 to 11.8 dB: not met below 12 dB | `make test-demap_snr`, `-n448`, `make test-top_lock_snr`, `make test-top_lock_snr_low` |
| Dispersion scan | within one step | every link within one step at N = 64, 256 and 448 | `make test-cdc_scan_n64`, `-n256`, `-n448` |
| Bank generation | lock budget | 63 / 157 / 223 clocks at N = 64 / 256 / 448 | `make test-cdest_n64`, `-n256`, `-n448` |
| Interpolation error at every mu | 30 dB below signal | 32.3 dB below, worst at mu = 1/2 | `make test-tr_unit` |
| Generated bank wrap outside N/2 + 1 taps | not a target | below -37 dB at WF = 6 up to each limit | `make cd-accuracy` |
| Symbol-path word length | penalty per width | table in the architecture, section 11 | `make sym-study` |

Synthesis at the slow corner and 320 MHz was run unit by unit at N = 448,
with the lane modules built once (`make synth`). Its figures are given in
the following table. The estimate includes the sizing and buffering that
synthesis expects of the layout. The netlist timing is before sizing, with
high-fanout nets unbuffered. The rows of ib_regs, ib_fe, ib_cdest and
ib_demap are from runs before the last changes of the loops, which do not
touch those units except ib_demap's SNR table.

| Unit | Cells | Area (um2) | Slack, estimate | Worst slack, netlist |
|---|---|---|---|---|
| ib_regs | 25,790 | 3,324 | +33 ps | -118 ps |
| ib_fe | 1,022,705 | 133,657 | +40 ps | -582 ps |
| ib_cdest | 774,005 | 100,511 | +1 ps | -655 ps |
| ib_cdc (commutator, four FFTs, multiply, output) | 6,612,887 | 894,053 | -18 ps | not timed across kept modules |
| ib_tr | 9,100,104 | 1,229,435 | +15 ps | -997 ps |
| ib_eq | 22,203,882 | 2,923,131 | -59 ps | -3,005 ps |
| ib_cfo | 1,520,260 | 189,994 | +57 ps | -744 ps |
| ib_cpr | 19,776,632 | 2,544,043 | -41 ps | -966 ps |
| ib_demap | 1,339,861 | 153,741 | +399 ps | -370 ps |

The loop modules were also synthesized alone at N = 448, as given in the
following table (`make synth-MODULE SYNTH_N=448`; ib_eq_adapt was built with
its 28 gradient lanes by a parameter that make synth does not pass). They
were built before the last changes to the equalizer's step gear.

| Module | Cells | Area (um2) | Slack, estimate | Worst slack, netlist |
|---|---|---|---|---|
| ib_tr_angle | 2,515 | 295 | +16 ps | -120 ps |
| ib_tr_loop | 2,224 | 318 | +93 ps | -145 ps |
| ib_eq_lane | 85,828 | 11,468 | +7 ps | -329 ps |
| ib_eq_grad_lane | 156,762 | 20,948 | +2 ps | -314 ps |
| ib_eq_sing | 111,745 | 14,672 | 0 ps | -385 ps |
| ib_eq_adapt, 28 gradient lanes | 464,215 | 61,908 | +61 ps | -432 ps |
| ib_cfo_lane | 4,032 | 487 | +32 ps | -48 ps |

## Use

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` (the 256 and 448-point builds module by module) and slang on the shipped builds |
| `make lint-full` | `make lint` and Verilator `-Wall` on every build |
| `make test` | every test under `dv/tests/` but the long ones; `make test-NAME` runs one |
| `make long` | the tests too long for continuous integration: `top_lock_slips`, `top_lock_slips_acq`, `top_lock_time_n448`, `top_adapt_sco_n256`, `top_adapt_sco_n448` |
| `make slips` | cycle slips over 2^20 symbols per polarization |
| `make elab` | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants` | one-line RTL faults of every unit against their tests |
| `make ci` | lint, test, elab and mutants, as continuous integration runs |
| `make synth` | synthesis and timing at the slow corner, unit by unit at N = 448 |
| `make cd-accuracy` | wrap and penalty of the generated coefficient banks |
| `make we-study` | CDC output penalty against the output width WE |
| `make sym-study` | symbol path penalty against each width behind the CDC output |
| `make loop-study` | float chain convergence over rotations, DGD and clock offset |
| `make ber-point` | channel SNR of BER 1e-3 in the float chain |

Tests are registered as described in `dv/tests/README.rst`. The tools, the
step each one runs and their versions are listed in `tools/README.rst`.
Python 3 with NumPy and SciPy is needed for the models and the stimulus.

## Known issues

Targets not met or not measured:

- Lock inside 2^17 symbols is missed at every build (`top_lock_time`,
  `-n256`, `-n448`). At N = 64 every launch locks in time, but at
  -1.98 GHz the SNR at the target is 0.53 dB below its final value. At
  N = 256 the 45/45 launches have not locked by the target. At N = 448 the
  launches on the axes lock in 369 to 481 words, while the 30/60 and 45/45
  launches take longer than 669 words, and the budget of the interface
  specification (section 3.5) adds up to 711 words.
- The error of the gain-1 CFO load (sigma 158 MHz at N = 448, 418 MHz at
  N = 64 at reset AVG) often exceeds the 160 MHz that the phase-search term
  follows, and beyond about 300 MHz only the slow tracking step pulls in.
  A gear shift of the tracking step after the load is not built.
- A loss of lock or a singularity reinitialization reloads the CFO at
  gain 1 from a fresh estimate even when the tracked frequency is right.
- With CFO_CTRL.PRESET set every commit reloads CFO_FREQ, also while the
  loop tracks, so the host must clear PRESET once the loop has locked.
- With EQ_SWITCH.ERR at its reset value the equalizer's error condition
  holds only above about 15.5 dB, so at lower SNR the CFO load waits for
  EQ_SWITCH.WORDS (2048 words). With frozen taps the CFO load never comes
  unless CFO_FREQ is preset or WORDS lowered.
- ACQ_CTRL.SETTLE resets to 16 words, before the front-end gain preset
  reaches the equalizer at word 23.
- A start does not discard SNR windows of words equalized before it, so
  with LOCK_CFG.WINDOWS at 1 or 2 a restart can lock again on old data.
- The SNR estimate reads 0.6 to 1.3 dB high from 10.4 to 11.8 dB through
  the chain (`top_lock_snr_low`). Its bias table assumes Gaussian noise at
  the demapper, but the phase search removes part of the noise from the
  decided error. The LLR scale has no bias correction.
- Timing at the slow corner: by the synthesis estimate at N = 448 ib_eq
  misses 3.125 ns by 59 ps (from the history register to the inputs of
  the kept lane modules), ib_cpr by 41 ps (from the symbol pipeline of a
  polarization to the metric lanes) and ib_cdc by 18 ps (the
  wire from the FFT output to the multiply lane), and the netlists show
  negative slack before sizing on every multiplier stage. The whole top has not been synthesized at N = 448 in
  one run (it needs more than 23 GB).
- W_TAP (filter operand), W_SYM, the phase search phasors and distance and
  the LLR scale fraction are built wider than the word-length study chose
  (architecture, section 11).
- Continuous integration aims at ten minutes and took 15.4 minutes on a
  clean clone on eight cores (`make ci`, 257 checks passed, six known
  failures).

Features not built yet:

- Coverage, formal proofs, `make pnr`, equivalence of routed netlists and
  the gate-level test are not run.

Verification gaps:

- The split Verilator lint of the 256 and 448-point builds does not see a
  combinational loop that crosses two linted modules. The single lint at
  N = 64 and `make elab` cover such loops.
- The lock-time runs have no dispersion scan in acquisition, and no slip
  count exists at N = 448.
- At N = 448 the top tests use 14 dB ADC back-off, because the frozen
  front-end gain clips the forward FFT at 12 dB.
- The scan runs in acquisition with a fixed bin window. At N = 64 a winner
  can be the second-nearest grid point, and the reset CD_SCAN_CFG covers
  1,600 ps/nm only.
- The float chain that bounds the adaptive tests has no frequency loop.
- Mutants M004, M030 and M049 survive, listed with their reasons in
  `dv/mutants/known_survivors.txt`. M005 and M010 are waived in
  `dv/mutants/waivers.tsv`. M003, M007, M013 and M019 are proved equal by
  EQY.
