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

Every unit is present at the top level and the chain runs end to end from
the ADC pins to the LLR port at N = 64. What works today:

- APB4 register file with staging, commit and epoch, sticky status and
  interrupt, saturating statistics with snapshot, coefficient and tap
  windows, and the reset rules of the interface specification.
- Front end: per-lane skew of 0 to 15 samples, DC removal, IQ
  orthogonalization and AGC, preset from the first word's statistics.
- Overlap-save CDC on a prime-factor FFT (N = 64, 256 and 448, DFT-7 and
  radix-4 stages), two coefficient banks per polarization with a hitless
  swap, and a coefficient generator that builds a windowed causal filter of
  at most N/2 + 1 taps from a programmed dispersion, clamped to the build's
  limit.
- Timing: Farrow interpolator (16 taps, cubic), preset NCO, symbol gearbox
  with counted overflow, and the Godard timing tone.
- 2x2 butterfly equalizer with loaded taps (7 to 21), CFO derotation from a
  preset frequency, two-stage blind phase search with an unwrap that runs
  across word seams, and a max-log demapper with quadrant-differential
  decoding and a polarization swap.

## Results

The measured results are given in the following table. Every figure names
the make target that measured it.

| Target                                      | Limit                | Measured                                   | Make target                        |
|---------------------------------------------|----------------------|--------------------------------------------|------------------------------------|
| CDC output SNR against double precision, N = 64 | within 0.3 dB    | 0.018 dB (X), 0.010 dB (Y)                 | `make test-cdc_snr_n64`            |
| CDC output SNR against double precision, N = 256 | within 0.3 dB   | 0.013 dB (X), 0.010 dB (Y)                 | `make test-cdc_snr_n256`           |
| CDC output SNR against double precision, N = 448 | within 0.3 dB   | 0.017 dB (X), 0.017 dB (Y)                 | `make test-cdc_snr_n448`           |
| Latency, ADC word to CDC output             | 96 clocks            | 36 (N = 64), 42 (N = 256), fixed           | `make test-cdc_latency_n64`, `make test-cdc_latency_n256` |
| Latency, ADC word to LLR output, N = 64     | 320 clocks           | 94, fixed                                  | `make test-top_chain`              |
| Chain sign-bit LLR SNR, loops preset, N = 64 | not a target        | 21.16 dB against 21.52 dB for the float chain | `make test-top_chain`           |
| Full-chain SNR after convergence            | within 0.6 dB        | not measured (adaptive loops not built)    |                                    |
| Lock time from reset                        | 2^17 symbols per pol. | not measured                              |                                    |
| Cycle slips at BER 1e-3                     | 1 in 2^20 symbols    | not measured                               |                                    |
| Interpolation error at every mu             | 30 dB below signal   | 32.3 dB below, worst at mu = 1/2           | `make test-tr_unit`                |
| Generated bank wrap outside N/2 + 1 taps    | not a target         | below -37 dB at WF = 6 up to each limit    | `make cd-accuracy`                 |
| Clock at the slow corner                    | 320 MHz              | not measured on the whole design           |                                    |

## Use

| Command            | What it does                                                    |
|--------------------|-----------------------------------------------------------------|
| `make lint`        | Verilator `-Wall` on N = 64 and 256, slang on 64, 256 and 448   |
| `make lint-full`   | `make lint` and Verilator `-Wall` on N = 448 (over an hour)     |
| `make test`        | every test under `dv/tests/`; `make test-NAME` runs one         |
| `make elab`        | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants`     | one-line RTL faults of every unit against their tests           |
| `make ci`          | lint, test, elab and mutants, as continuous integration runs    |
| `make synth`       | full-size synthesis and timing at the slow corner               |
| `make cd-accuracy` | wrap and penalty of the generated coefficient banks             |
| `make we-study`    | CDC output penalty against the output width WE                  |

Tests are registered as described in `dv/tests/README.rst`. The tools, the
step each one runs and their versions are listed in `tools/README.rst`.
Python 3 with NumPy and SciPy is needed for the models and the stimulus.

## Known issues

Features not built yet:

- The adaptive loops: timing PI loop, CMA and radius-directed LMS with
  leakage, singularity detection, CFO estimator and its loop with the load
  rule of the design review (DR-16), the SNR estimate and the SNR-driven LLR
  scale, the acquisition sequencer, lock detection and automatic
  reacquisition. Their registers exist and the loop state is preset and
  frozen by register.
- The dispersion scan (DR-08, DR-14). Its rule is in the interface
  specification.
- Coverage, formal proofs, `make pnr`, equivalence of routed netlists and
  the gate-level test are not run. `make synth` has not been run on the
  full design.

- A CFO statistic per polarization. The register map has one shared
  CFO_EST, while the requirements ask for CFO statistics per polarization.

Targets not met or not measured:

- Lock time, cycle slips and the full-chain SNR target wait for the adaptive
  loops. The generator takes 337 clocks per bank at N = 448, which puts the
  acquisition word budget of the architecture (section 5) over the
  2^17-symbol target unless the bank is generated while the datapath is
  held in reset.
- At N = 448 only the FFT and the CDC SNR test run. The 448-point chain,
  the latency at N = 448 and the other CDC cases run at N = 64 and 256 only.
- The widths behind the CDC output (equalizer taps and output, phase search,
  LLR path) are set but not yet chosen by a measured penalty against the
  float chain. The CDC output width is (`make we-study`).
- Timing at the slow corner is estimated by synthesis of single units only.
  Multiplier stages show negative slack in the netlist timing report before
  sizing (front-end gain product, equalizer lane, demapper scale).

Verification gaps:

- The top-level tests, the 256-point and 448-point CDC tests and several
  64-point CDC tests run in the simulator only, because their Verilator
  builds take from 8 to 25 minutes. Coverage, which needs Verilator, will
  need those builds.
- Mutants M004 (an extra read cycle per generator stage) and M030 (a
  saturation count tree that also computes unused nodes) survive, and
  neither a test nor a proof decides them yet. They are listed with their
  reasons in `dv/mutants/known_survivors.txt`. Mutants M005 and M010 are
  waived as equal to the design, with their reasons in
  `dv/mutants/waivers.tsv`. M003, M007, M013 and M019 are proved equal by
  EQY.
- Verilator lint takes about 30 minutes on the 256-point build and over an
  hour and 7 GB on the 448-point build, because the timing recovery's
  per-lane sample selection unrolls into a large crossbar. Continuous
  integration therefore lints the 448-point build with slang only, and the
  Verilator lint of that build runs in `make lint-full`, which has not
  finished yet on this design.
