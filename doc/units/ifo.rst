=======================================
ib_ifo: overlap-save discard and output
=======================================

1 Design
========

``ib_ifo`` takes the inverse FFT output of both polarizations, keeps the last
P of its N time samples, and rounds them to the output width WE with
saturation. The first N - P samples hold the circular wrap of the filter
response and are discarded. The kept samples leave in time order, sample 0
earliest, as one word of P samples per polarization. This word is the output
of the dispersion compensator.

The output width WE is a package constant (10 in the default build), set by
the measured CDC output SNR penalty. The unit is built for any WE and WD.

1.1 Ports
---------

The ports are listed below. ``cd_t`` words are WD bits per real part and
``ce_t`` words WE bits, real part in the low half, both in two's complement.

=========  ===  ===========================  ==============================================
Port       Dir  Type                         Meaning
=========  ===  ===========================  ==============================================
i_clk      in   logic                        clock
i_rst_n    in   logic                        datapath reset, synchronous, active low
i_valid    in   logic                        inverse FFT block valid
i_data     in   cd_t [NPOL-1:0][N-1:0]       inverse FFT output, time index k at port k
i_side     in   side_t                       sideband of the block
o_valid    out  logic                        output word valid
o_data     out  ce_t [NPOL-1:0][P-1:0]       output word, sample 0 earliest
o_side     out  side_t                       sideband of the word
o_sat      out  satword_t                    real components clipped in this word
=========  ===  ===========================  ==============================================

2 Arithmetic
============

2.1 Discard
-----------

Output sample i (i = 0 to P - 1) of a polarization is made from input time
index N - P + i = P + i. Inputs 0 to P - 1 are not used.

2.2 Rounding
------------

Each real part x of a kept sample is requantized on its own. With
rs(x, s) = floor((x + 2^(s-1)) / 2^s), the package function ``round_shift``,
and sat clipping to [-2^(WE-1), 2^(WE-1) - 1], the result is given below for
the three cases of WD against WE.

=========  ========================  ===========================================
Case       Result                    Clipping
=========  ========================  ===========================================
WD > WE    sat(rs(x, WD - WE))       possible at the top of the range only
WD = WE    x                         never
WD < WE    x 2^(WE - WD)             never
=========  ========================  ===========================================

In the default build (WD = 11, WE = 10) the shift is one bit, so for example
x = 1023 gives 512, which clips to 511, and x = -1024 gives -512. Rounding is
half up, so x = 5 gives 3 and x = -5 gives -2.

2.3 Saturation count
--------------------

``o_sat`` is the number of real parts of the output word that sat changed,
over both polarizations, from 0 to 4P. It is valid with ``o_valid`` and
always 0 when WD <= WE.

3 Timing
========

The latency is 3 clocks: one that registers each kept sample as it arrives,
one for the rounding and the clip flags, and one for the clip count, which the
data waits for. ``o_valid`` is ``i_valid`` delayed by 3 clocks whatever the
gaps, and ``o_side`` is ``i_side`` of the same block. The datapath reset
clears the valid pipeline, so nothing that entered before or during reset
leaves the unit. The data registers are loaded only with valid words and are
not reset.

The first register sits inside the rounding lane, so the path from the
inverse FFT output into a lane carries no logic and synthesis leaves the
whole period to the rounding behind it.

4 Checks
========

The unit carries the following assertions.

* ``o_valid`` and ``o_side`` follow ``i_valid`` and ``i_side`` with the
  latency of section 3.
* An unclipped output sample i is within half an output step of input time
  index P + i of the same block, which checks the discard and the order.
* ``o_sat`` is at most 4P, and zero when WD <= WE.

5 Output width
==============

The output width is set by the SNR penalty of the CDC output against the
double-precision filter with the same bank, on the channel of the CDC SNR
test (0.9 of the build's dispersion limit, Es/N0 17 dB, front end at its
reset gain target). ``make we-study`` measures it on the model at every size,
with the worse polarization given in the following table.

=====  ==========  ==========  ==========  ==========  ==========
N      WE = 8      WE = 9      WE = 10     WE = 11     WE = 12
=====  ==========  ==========  ==========  ==========  ==========
64     0.076 dB    0.030 dB    0.020 dB    0.011 dB    0.011 dB
256    0.060 dB    0.033 dB    0.023 dB    0.013 dB    0.013 dB
448    0.089 dB    0.049 dB    0.033 dB    0.022 dB    0.022 dB
=====  ==========  ==========  ==========  ==========  ==========

WE = 10 keeps the penalty within 0.011 dB of WE = 12 at every size, and
below 0.04 dB. A width of 9 would save a bit in every equalizer multiplier,
but it adds 0.027 dB at N = 448 over WE = 12, more than the 0.02 dB that one
width may cost (Architecture, section 11.3), so the bit is kept.
