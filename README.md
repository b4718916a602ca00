# ib_rxeq_top

Receive equalization subsystem of a 400G coherent DSP: dual-polarization
16-QAM at 60 GBd, sampled at 8/7 samples per symbol by four 6-bit ADC lanes,
equalized and demapped to 6-bit LLRs. It is written in SystemVerilog for
ASAP7 with one clock of 320 MHz, APB4 control and an AXI4-Stream LLR output
with tvalid only.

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

Working today:

- Build package with the index maps, rounding and saturation helpers, checked
  against exact Python values.
- Test flow on Verilator and the simulator from a random initial state, with
  an ADC source, an LLR monitor, a cycle watchdog and a NumPy channel model.
- Lint, synthesis lint and mutation flows.

## Results

Measured results are given in the following table.

| Target                                   | Limit                     | Measured            |
|------------------------------------------|---------------------------|---------------------|
| CDC output SNR against double precision  | within 0.3 dB             | not measured yet    |
| Full-chain SNR against floating point    | within 0.6 dB             | not measured yet    |
| Latency, ADC word to CDC output          | 96 clocks                 | not measured yet    |
| Latency, ADC word to LLR output          | 320 clocks                | not measured yet    |
| Lock time from reset                     | 2^17 symbols per pol.     | not measured yet    |
| Cycle slips at BER 1e-3                  | 1 in 2^20 symbols         | not measured yet    |
| Clock at the slow corner                 | 320 MHz                   | not measured yet    |
| Area                                     |                           | not measured yet    |

## Use

| Command         | What it does                                                    |
|-----------------|-----------------------------------------------------------------|
| `make lint`     | Verilator `-Wall` and slang on every shipped build              |
| `make test`     | every test under `dv/tests/`; `make test-NAME` runs one         |
| `make elab`     | synthesis lint: no latch, loop, undriven or multiply driven net |
| `make mutants`  | one-line RTL faults of the enabled units against their tests    |
| `make ci`       | lint, test, elab and mutants, as continuous integration runs    |
| `make synth`    | full-size synthesis and timing at the slow corner               |

Tests are registered as described in `dv/tests/README.rst`. The tools and
their versions are listed in `tools/README.rst`.

## Known issues

- The RTL units (front end, commutator, FFT, coefficient multiply, IFFT
  output, dispersion estimator, timing recovery, equalizer, CFO, carrier
  phase, demapper, registers) and the top level are not yet in the design
  file list.
- `make elab` fails until the top level `ib_rxeq_top` is in the design.
- No mutant unit is enabled, because no unit has passing tests yet.
- Coverage, formal proofs, layout and equivalence checking are not run yet.
- The 448-point build is not linted yet; it joins with the DFT-7 stage.
