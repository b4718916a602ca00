=======================================
ib_fft: fully parallel prime-factor FFT
=======================================

1 Design
========

``ib_fft`` transforms one block of N complex samples every clock. It is a
Good-Thomas prime-factor FFT for N = N7 x N2 with N7 in {1, 7} and N2 = 4^M.
The first stage holds N2 parallel 7-point DFTs and is absent when N7 = 1. The
second part holds N7 parallel N2-point radix-4 decimation-in-frequency FFTs of
M stages with constant twiddles. No twiddle factors are needed between the two
factors because the input index map is the Ruritanian map and the output map
is the Chinese remainder map. The same module with INVERSE = 1 computes the
inverse transform by conjugating every twiddle and DFT-7 constant. There is no
1/N scaling other than the bits dropped after each stage (section 3.5).

Every stage rounds its result back to WD bits per real component, so the word
width is the same at the input, between stages and at the output. A result
outside the WD-bit range is clipped to the nearest end of the range and
counted. Nothing wraps.

The unit is one pipeline without feedback. Its state advances only on valid
words, and a gap in the input travels through the pipeline as a bubble.

The split of the word length into a data width WD and a twiddle width WT, and
the single bit dropped after each radix-4 butterfly, follow "Finite Word
Length Analysis for FFT-Based Chromatic Dispersion Compensation Filters",
section 2. The prime-factor length follows "Benefit of Prime Factor FFTs in
Fully Parallel 60 GBaud CDC Filters".

1.1 Parameters
--------------

The parameters are listed below. The defaults come from the build package.

=========  ==========  ===========================  ==========================
Parameter  Default     Range                        Meaning
=========  ==========  ===========================  ==========================
N          ib_pkg::N   N7 x 4^M, M >= 2, N2 <= 256  block length
N7         ib_pkg::N7  1, or 7 if 7 divides N       prime factor
WD         ib_pkg::WD  9 to 14                      data width per real part
WT         ib_pkg::WT  6 to 12                      twiddle and constant width
INVERSE    0           0, 1                         0 forward, 1 inverse
=========  ==========  ===========================  ==========================

1.2 Ports
---------

The ports are listed below. Complex words hold the real part in the low WD bits
and the imaginary part in the high WD bits, both in two's complement.

=======  ===  =======================  ===========================================
Port     Dir  Type                     Meaning
=======  ===  =======================  ===========================================
i_clk    in   logic                    clock
i_rst_n  in   logic                    synchronous active-low reset
i_valid  in   logic                    input block valid
i_data   in   logic [N-1:0][2*WD-1:0]  input block in input order (section 2.1)
i_side   in   side_t                   block sideband
o_valid  out  logic                    output block valid
o_data   out  logic [N-1:0][2*WD-1:0]  output block in natural order (section 2.2)
o_side   out  side_t                   sideband of the output block
o_sat    out  satword_t                real components clipped in this block
=======  ===  =======================  ===========================================

2 Index maps
============

2.1 Input order
---------------

Input port p = n2 N7 + n1 (n1 < N7, n2 < N2) carries time index
(N2 n1 + N7 n2) mod N for the forward transform, and bin index
(N2 n1 + N7 n2) mod N for the inverse transform. This is the package function
``pfa_in_index(p, N, N7)``. At N7 = 1 the map is the identity.

2.2 Output order
----------------

Output port k carries bin k for the forward transform and time index k for the
inverse transform, for k = 0 to N - 1. Internally, bin k is produced by the
radix-4 sub-FFT k1 = k mod N7 as its bin k2 = k mod N2. The sub-FFT leaves its
bins in base-4 digit-reversed order, so bin k2 sits at its internal position
``digit_rev4(k2, M)``. The unit undoes both maps by wiring.

3 Arithmetic
============

3.1 Notation
------------

All values are integers. For a real integer x and a shift s >= 1, the rounding
is rs(x, s) = floor((x + 2^(s-1)) / 2^s), which is round half up, the package
function ``round_shift``. The saturation sat(x) clips x to
[-2^(WD-1), 2^(WD-1) - 1], the package function ``saturate``. Rounding and
saturation act on the real and imaginary parts separately, and every part that
sat changes counts as one clipped component. Additions and products before the
rounding are exact. The scale of every constant is U = 2^(WT-1).

3.2 Constants
-------------

Every constant is the real value times U, rounded half up and clipped to WT
bits: q(v) = min(max(floor(v U + 0.5), -U), U - 1). No constant used by the
datapath is an exact tie or is clipped.

The twiddle tables are defined on a grid of G = 256 points per turn, for
e = 0 to 255:

* TC(e) = q(cos(2 pi e / 256))
* TS(e) = q(sin(2 pi e / 256))

The DFT-7 constants are, for m = 1, 2, 3:

* C7(m) = q(cos(2 pi m / 7))
* S7(m) = q(sin(2 pi m / 7))

The tables are generated into the constant package for every WT from 6 to 12.
As an example, at WT = 9 the DFT-7 constants are C7 = (160, -57, -231) and
S7 = (200, 250, 111).

3.3 DFT-7 stage
---------------

The stage exists only at N7 = 7 and drops D0 = ``fft_drop(7, INVERSE, 0)``
bits (2 forward, 1 inverse). Group g (g = 0 to N2 - 1) takes input ports
7g + n as x(n), n = 0 to 6, and writes its result X(k) to port 7g + k of the
stage output.

For m = 1, 2, 3 the pairs are s(m) = x(m) + x(7 - m) and
d(m) = x(m) - x(7 - m). For an integer r, let c(r) = min(r mod 7, 7 - r mod 7)
and sigma(r) = +1 if r mod 7 <= 3, else -1. For k = 1, 2, 3:

* A(k) = sum over m of s(m) C7(c(mk))
* B(k) = sum over m of d(m) sigma(mk) S7(c(mk))

Both A(k) and B(k) are complex, each part formed separately. With
Y = x(0) U the forward results before rounding are

* Z(0) = (x(0) + s(1) + s(2) + s(3)) U
* Z(k) = Y + A(k) - jB(k) = (Y.re + A.re + B.im) + j(Y.im + A.im - B.re)
* Z(7 - k) = Y + A(k) + jB(k) = (Y.re + A.re - B.im) + j(Y.im + A.im + B.re)

The inverse transform exchanges the signs of jB(k) in the last two lines. Every
output is X(k) = sat(rs(Z(k), WT - 1 + D0)). X(0) multiplies by U only to
share the rounding, so it uses no constant.

3.4 Radix-4 stages
------------------

Stages i = 1 to M each drop ``fft_drop(N7, INVERSE, i)`` = 1 bit. Each sub-FFT
k1 (k1 = 0 to N7 - 1) starts from the vector a(n2) = port n2 N7 + k1 of the
DFT-7 output, or of the unit input at N7 = 1, for n2 = 0 to N2 - 1.

Stage i works on blocks of L = 4^(M - i + 1) points with quarter length
Q = L / 4. For block b (0 to N2 / L - 1) and j = 0 to Q - 1 its butterfly reads
u(q) = a(bL + j + qQ) for q = 0 to 3 and forms

* t0 = u(0) + u(2), t1 = u(0) - u(2), t2 = u(1) + u(3), t3 = u(1) - u(3)
* y(0) = t0 + t2, y(2) = t0 - t2
* y(1) = t1 - j t3, y(3) = t1 + j t3 (forward)
* y(1) = t1 + j t3, y(3) = t1 - j t3 (inverse)

Output y(r) is then rotated by the twiddle of exponent e = r j on the L-point
grid, which is index E = e (256 / L) of the tables. The twiddle is
w = TC(E) - j TS(E) forward and w = TC(E) + j TS(E) inverse. The product before
rounding is

* P.re = y.re w.re - y.im w.im
* P.im = y.re w.im + y.im w.re

and the stage output is a(bL + j + rQ) = sat(rs(P, WT)). The shift WT holds
the constant scale WT - 1 and the dropped bit.

Two twiddles are exact and use no table entry. For E = 0 (r = 0, or j = 0) the
product is P = y U. For E = 64 (r = 2 and j = L / 8) it is P = -j y U forward
and P = +j y U inverse. In both cases the stage output is therefore
sat(rs(y, 1)). No other exponent reaches E = 0, 64, 128 or 192, and the table
entries at E = 0 and 64 are never used.

After stage M, position p of sub-FFT k1 holds its bin digit_rev4(p, M), which
section 2.2 maps to the output port.

3.5 Scaling
-----------

The bits dropped per stage and the resulting gains are listed below. The gain
is the factor between the exact DFT of the input and the output, so the forward
output equals DFT(x) / 2^M at N7 = 1 and DFT(x) / 2^(M+D0) at N7 = 7, apart
from rounding and clipping. The round trip through a forward and an inverse
unit scales a block by N / 2^(2M + D0f + D0i).

======  ==  =================  =================  =============  =============
N       M   Drops forward      Drops inverse      Forward gain   Round trip
======  ==  =================  =================  =============  =============
64      3   0, 1, 1, 1         0, 1, 1, 1         1/8            1
256     4   0, 1, 1, 1, 1      0, 1, 1, 1, 1      1/16           1
448     3   2, 1, 1, 1         1, 1, 1, 1         1/32           0.875
======  ==  =================  =================  =============  =============

The first entry of each list is the DFT-7 stage, zero where it is absent. At
N = 64 and 256 the output RMS equals the input RMS for a white input. At
N = 448 the forward output RMS is sqrt(7)/4 of the input RMS and the inverse
output RMS is sqrt(7)/2 of its input RMS. The forward DFT-7 stage drops the
extra bit because its input comes straight from the front end, whose level
is set for the forward transform, so every forward stage stays at or below
the input RMS at every N. The headroom this leaves at the front-end reset
level is given in ib_fe: ADC front end, section 8.4.

4 Saturation count
==================

``o_sat`` is the number of real components that sat changed in the block at
every stage, the DFT-7 stage included, summed over all stages. It is valid with
``o_valid`` and is at most 2N(M + 1), which fits the 16-bit field.

5 Timing
========

5.1 Latency
-----------

The latency from ``i_valid`` to ``o_valid`` is fixed and does not depend on
gaps. It is 4 clocks for the DFT-7 stage when present, 3 clocks per radix-4
stage, and 2 clocks for the last sum of the saturation count.

===  ================
N    Latency (clocks)
===  ================
64   11
256  14
448  15
===  ================

``o_valid`` is ``i_valid`` delayed by the latency, and ``o_side`` is ``i_side``
of the same block. Reset clears the valid pipeline, so a block that is still
inside the unit at a clock edge with ``i_rst_n`` low never leaves it.

5.2 Pipeline
------------

Each radix-4 stage registers the butterfly sums, then the twiddle products,
then the rounded and clipped result. The DFT-7 stage registers the pairs, then
the constant products, then the partial sums, then the rounded and clipped
result. So every clock holds at most one multiplier or about three adder levels
of data width. Every data register loads only when the word at its input is
valid. The clipped-component count of each stage is summed by a two-clock
adder tree beside the following stage, and the count of the last stage sets
the two extra clocks of latency.

5.3 Structure
-------------

Each radix-4 butterfly with its four rotations is one lane module, and there
are three variants: every twiddle 1 (j = 0), output 2 turned by a quarter
(E = 64), and outputs 1 to 3 from the table. Twiddles reach the lane through ports tied to constants, so a
hierarchical synthesis sees one multiplier design per variant and a flat
synthesis folds the constants into the multipliers. The DFT-7 is one module
repeated N2 times.

6 Accuracy
==========

6.1 Error model
---------------

The output differs from the exact DFT times the gain of section 3.5 by the
rounding errors of every stage and by the quantization of the constants.
A radix-4 stage divided by 2 is a unitary transform up to its twiddles, so an
error injected at any stage reaches the output with its energy unchanged. The
output error energy of a block is therefore predicted as the sum of the terms
below, in output LSB squared.

==============================================  =================================
Source                                          Energy per real component
==============================================  =================================
rounding with shift 1 (exact twiddles)          variance 1/16, mean +1/4
rounding after a table twiddle or DFT-7 sum     variance 1/12, mean 0
DFT-7 zero output, inverse (D0 = 1)             variance 1/16, mean +1/4
DFT-7 zero output, forward (D0 = 2)             variance 5/64, mean +1/8
constant quantization                           y (w_q - w) for the block itself
==============================================  =================================

The variances add over every rounded component. The means do not, because a
constant error in one stage lands in the same bins as the constant error of the
following stages, so they are propagated through the exact stages together
with the constant-quantization error of the block, and the energy of that sum
is added. The predicted SNR is the energy of the exact scaled result over the
predicted error energy.

6.2 Measured SNR
----------------

The SNR of the unit output against numpy.fft of the same integer input is
listed below for eight blocks of complex Gaussian samples at 1/8 of full scale
RMS per real part, which never clip. The unit tests require every block to
stay within 3 dB of its prediction, and the round trip compares the inverse
output with the forward input times the round-trip gain.

===  ==  ==  ==========  =============  ==============
N    WD  WT  Direction   Measured (dB)  Predicted (dB)
===  ==  ==  ==========  =============  ==============
64   9   6   forward     31.37          31.42
64   9   12  inverse     33.54          33.59
64   14  6   inverse     35.75          35.76
64   14  12  forward     63.36          63.30
64   11  9   forward     45.37          45.39
64   11  9   inverse     45.73          45.44
256  14  12  forward     62.12          61.93
256  9   6   inverse     30.12          30.05
256  11  9   forward     43.71          43.71
256  11  9   inverse     43.93          43.94
448  11  9   forward     41.09          41.09
448  11  9   inverse     46.21          46.21
448  9   6   forward     28.08          28.09
448  14  12  inverse     64.36          64.42
64   9   6   round trip  27.53          28.28
64   14  12  round trip  59.17          60.00
256  11  9   round trip  39.55          40.53
===  ==  ==  ==========  =============  ==============

The forward unit at N = 448 is about 5 dB below the inverse one because it
drops one more bit in the DFT-7 stage (section 3.5).

6.3 Overload
------------

Saturation keeps the sign of every result, so a coherent overload (a constant,
a full-scale tone, or a tone that reaches 1.5 times full scale only at the
output) leaves every output with the sign of the exact result. A constant
input clips only on the zero-frequency path. Every DFT-7 zero output clips and
then every zero output of each radix-4 stage of sub-FFT 0, so a full-scale real
constant gives a count of (N2 - 1) / 3 at N7 = 1 and N2 + (N2 - 1) / 3 at
N7 = 7 (21, 85 and 85 at N = 64, 256 and 448). A tone that first exceeds the
range at the output gives a count of 1 per clipped part. Random full-scale
input clips inside the stages, where the count and the range are checked but
the output can no longer follow the exact result.

7 Verification
==============

The unit tests drive the unit with gaps and random sideband values, and
compare every block with numpy.fft of the same input scaled by the gain of
section 3.5. They are listed below. Every test also checks the latency of
every block, the sideband, and a clip count of zero on blocks that must not
clip, and the assertions of the unit check the valid and sideband pipeline and
the absence of unknown values on valid outputs.

=============  =======================================================================
Test           Configurations and checks
=============  =======================================================================
fft_n64        N = 64, WD 9, 11, 14 and WT 6, 9, 12, forward and inverse
fft_n256       N = 256, WD 9, 11, 14 and WT 6, 9, 12, forward and inverse
fft_n448       N = 448, WD 9, 11, 14 and WT 6, 9, 12, forward and inverse
fft_roundtrip  forward and inverse unit in series at N = 64 and 256, against the input
fft_reset      N = 64, the unit reset alone in mid-traffic from a random start state
=============  =======================================================================

Each configuration runs eight random blocks (section 6.2), impulses on the
first and last sample, a tone, and the overload blocks of section 6.3. A
block passes when its SNR is at most 3 dB below the prediction of section 6.1,
and a coherent overload block passes when no output has the opposite sign of a
large exact result and the clip count is the expected one. A random overload
block passes when its clip count is not zero.
