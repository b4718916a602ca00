==============================================
ib_cdc: overlap-save dispersion compensation
==============================================

1 Design
========

``ib_cdc`` is the chromatic dispersion compensator. It filters the front-end
stream of each polarization with the response held in the coefficient banks,
using overlap-save with blocks of N = 2P samples and P new samples per block.
The stages are listed below in order.

=============  ==========================  =======================================
Stage          Unit                        Specification
=============  ==========================  =======================================
Commutator     ``ib_osc``                  overlap-save commutator
Forward FFT    ``ib_fft``, INVERSE = 0     prime-factor FFT, one per polarization
Multiply       ``ib_cmul``                 coefficient multiply
Reorder        wiring                      section 2.2
Inverse FFT    ``ib_fft``, INVERSE = 1     prime-factor FFT, one per polarization
Discard        ``ib_ifo``                  overlap-save discard and output
=============  ==========================  =======================================

Each stage takes one block per clock and has a fixed latency, so the
subsystem has a fixed latency and its output valid pattern is its input valid
pattern delayed by that latency. The wrapper adds no logic apart
from the reorder wiring and the sums of the two polarizations' saturation
counts.

1.1 Ports
---------

The ports are listed below. Types come from the build and register packages.

==================  ===  ============================  ==============================================
Port                Dir  Type                          Meaning
==================  ===  ============================  ==============================================
i_clk               in   logic                         clock
i_rst_n             in   logic                         chip reset, synchronous, active low, clears the coefficient banks
i_dp_rst_n          in   logic                         datapath reset from the register side, synchronous, active low
i_valid             in   logic                         front-end word valid
i_data              in   cd_t [NPOL-1:0][P-1:0]        front-end word, sample 0 earliest
i_bank              in   logic                         bank tag for new blocks
i_epoch             in   logic                         epoch for new blocks
i_host_wr           in   coef_wr_t                     host coefficient write
i_gen_wr            in   coef_wr_t [G_COEF-1:0]        generator coefficient writes
i_src_gen           in   logic                         owner of the inactive bank, 1 generator
i_rd_pol            in   logic                         read-back polarization
i_rd_index          in   logic [LOG2N-1:0]             read-back bin
o_rd_data           out  logic [2WF-1:0]               read-back entry of the inactive bank
o_bank_seen         out  logic                         tag of the last block past the multiply
o_valid             out  logic                         output word valid
o_data              out  ce_t [NPOL-1:0][P-1:0]        output word, sample 0 earliest
o_side              out  side_t                        sideband of the output word
o_spec_valid        out  logic                         forward spectrum valid
o_spec              out  cd_t [NPOL-1:0][N-1:0]        forward spectrum, bin k at port k
o_spec_side         out  side_t                        sideband of the forward spectrum
o_wspec_valid       out  logic                         weighted spectrum valid
o_wspec             out  cd_t [NPOL-1:0][N-1:0]        weighted spectrum, bin k at port k
o_wspec_side        out  side_t                        sideband of the weighted spectrum
o_sat_fft_valid     out  logic                         forward FFT count valid
o_sat_fft           out  satword_t                     forward FFT clipped components, X plus Y
o_sat_cmul_valid    out  logic                         multiply count valid
o_sat_cmul          out  satword_t                     multiply clipped components
o_sat_ifft_valid    out  logic                         inverse FFT count valid
o_sat_ifft          out  satword_t                     inverse FFT clipped components, X plus Y
o_sat_ifo_valid     out  logic                         output count valid
o_sat_ifo           out  satword_t                     output rounding clipped components
==================  ===  ============================  ==============================================

The datapath of the unit is in reset while ``i_rst_n`` or ``i_dp_rst_n`` is
low, and the coefficient banks take ``i_rst_n`` alone.

The coefficient ports, their timing and their conditions are those of the
coefficient multiply specification. ``i_bank`` drives both the commutator and
the read-back of the multiply.

2 Data path
===========

2.1 Blocks and spectra
----------------------

Block m is made by the commutator from valid words m - 1 and m, with zeros for
word -1. The forward FFT of each polarization transforms it, and the forward
spectrum (``o_spec``) holds bin k at port k. The multiply weights each bin by
the coefficient of the block's bank, giving the weighted spectrum
(``o_wspec``). Both spectra are taps for other units and leave with their
valid and sideband.

2.2 Reorder
-----------

Port p of each inverse FFT input carries bin pfa_in_index(p, N, N7) of the
weighted spectrum, the input map of the inverse FFT. At N7 = 1 this is the
identity.

2.3 Output
----------

The inverse FFT gives time index k at port k. The discard keeps time indices
P to N - 1 and rounds them to WE bits. Output sample i of word m is made from
time index P + i of block m, which holds input sample i of word m.

2.4 Filtering
-------------

Without rounding and clipping the output is the linear convolution of the
input stream with the response of the banks. Let x(t) be the input stream of a
polarization, t = mP + i for sample i of valid word m after reset, with
x(t) = 0 for t < 0. Let the bank used by block m hold C(k) with the taps
h(n) = (1 / (N 2^(WF-1))) sum over k of C(k) exp(j 2 pi k n / N), which are
zero for n > N - P. Then output sample i of word m is

    y(mP + i) = G sum over n = 0 to N - P of h(n) x(mP + i - n)

with the gain G = N 2^(WE-WD) / 2^(2M + D0f + D0i). M and the DFT-7 drops
D0f and D0i are those of the FFT specification. The gain is listed below for
WD = 11 and WE = 10.

======  ==================  ===================
N       N / 2^(2M+D0f+D0i)  G
======  ==================  ===================
64      1                   1/2
256     1                   1/2
448     7/8                 7/16
======  ==================  ===================

The bit-exact result is the composition of the unit specifications, each
rounding and clip in its place. A filter longer than N - P + 1 taps wraps
circularly into the kept outputs, which is why the coefficient convention
requires a causal response of at most that length.

3 Bank swap
===========

A block is stamped with ``i_bank`` when its current word enters the
commutator and keeps that tag through the chain. The multiply uses the bank of
the tag, so every block uses one bank for all its bins, and blocks after a
toggle of ``i_bank`` use the new bank. ``o_bank_seen`` takes the tag of each
block as it leaves the multiply, so it reaches a new tag
1 + L_FFT + 3 clocks after the first word stamped with it, where L_FFT is the
FFT latency. While the datapath is in reset it follows ``i_bank`` with one
clock of delay. A swap requested on the last valid word before a gap waits
for the first word after the gap.

4 Saturation counts
===================

Each count is valid for one clock per block, with its own valid. The forward
and inverse FFT counts are the sums of the X and Y units' ``o_sat``. The
multiply and output counts come from those units. Per block a count is at
most 4N(M + 1) for each FFT sum, 4N in the multiply and 4P in the output
stage, so none can wrap. The register unit adds them
to its statistics counters in the order front end, FFT, multiply, inverse FFT,
output.

5 Timing
========

The latency from ``i_valid`` to ``o_valid`` is the sum of the stage latencies
below, in clocks. The FFT latencies are those of the FFT specification.

======  =====  ===========  ========  ===========  =======  =====  ==============
N       osc    forward FFT  multiply  inverse FFT  discard  Total  With front end
======  =====  ===========  ========  ===========  =======  =====  ==============
64      1      11           3         11           3        29     37
256     1      14           3         14           3        35     43
448     1      15           3         15           3        37     45
======  =====  ===========  ========  ===========  =======  =====  ==============

All are within the limit of 96 clocks from the ADC word to the CDC output.
``o_spec_valid`` follows ``i_valid`` by 1 + L_FFT clocks and
``o_wspec_valid`` by 4 + L_FFT. The datapath reset clears all valid
pipelines and the commutator history, so the first word after release is
word 0 and nothing from before the reset is output.

6 Checks
========

Besides the checks of each unit, the wrapper asserts that the X and Y
transforms run in lockstep with equal sidebands, and that output words leave
in input order, once each, with the sideband of their input word.
