=================================
Dispersion coefficient generator
=================================

1. Design
=========

``ib_cdest`` turns a programmed dispersion value into the N coefficients of
the inactive bank of ``ib_cmul`` and then asks for a bank swap. The
coefficients are the exact N-point DFT, rounded to WF bits, of a causal
filter of at most N/2 + 1 taps (N - P + 1). This is what overlap-save needs
for linear convolution. A unit-magnitude quadratic-phase response in every
bin is not such a filter, because its impulse response spreads over all N
taps, so the generator builds the filter in the time domain:

1. The quadratic-phase response of the compensating filter, delayed by N/4
   samples, is formed for every bin by a second-order phase accumulator and a
   quarter-wave cosine table.
2. An inverse transform of N points gives its circular impulse response.
3. The response is multiplied by a time window that is zero beyond tap N/2,
   optionally with raised-cosine edges.
4. A forward transform gives the bins, which are scaled and rounded to WF
   bits in the same step.

Both transforms run on one engine of four butterflies per clock working
between two shift-register stores, so no RAM is addressed and no divide is
used. The engine does radix-4 stages and, when N contains the factor 7, one
seven-point stage. Every value below is given for the default build as a
formula of N, N7, M and WF from the package.

2. Ports
========

The ports are listed in the following table.

=================  =====  ======================  ==============================================
Port               Dir    Type                    Meaning
=================  =====  ======================  ==============================================
``i_clk``          in     1                       clock
``i_rst_n``        in     1                       synchronous active-low reset, register side
``i_cfg``          in     ``cd_cfg_t``            ``src_gen``, ``window`` and ``disp`` are used
``i_start``        in     1                       start pulse (``CD_CTRL.GEN``)
``i_bank``         in     1                       bank tag of new blocks, ``o_bank`` of the registers
``o_wr``           out    ``coef_wr_t[G_COEF]``   bank writes, 16 per clock
``o_sts``          out    ``cd_sts_t``            busy, done, swap request, clamp, value in use
=================  =====  ======================  ==============================================

``i_rst_n`` is the chip reset (the reset of the coefficient banks), not the
datapath reset. The banks are register-side storage that the host may load
while the datapath is held in ``CTRL.DP_RESET``, and the generator is a bank
owner like the host, so it also works while the datapath is in reset. The
scan fields of ``i_cfg`` are not used by this unit, and ``scan_busy``,
``scan_done`` and ``tone`` of ``o_sts`` are driven to zero.

3. Operation
============

3.1 Start and clamp
-------------------

A start pulse is accepted when ``i_cfg.src_gen`` is 1 and the generator is
idle. A pulse while busy or with ``src_gen`` at 0 is ignored. On
acceptance the generator latches ``window``, the bank tag ``i_bank`` and the
dispersion value in use:

* D = ``disp`` when ``|disp|`` is at most ``CD_LIMIT_PSNM``,
* D = +``CD_LIMIT_PSNM`` or -``CD_LIMIT_PSNM`` otherwise, with the sign of
  ``disp``, and ``clamp`` is pulsed for one clock (the clock after the start).

``disp_used`` shows D from the clock after the start until the next accepted
start or reset. It is 0 after reset.

3.2 Sign convention
-------------------

A channel of dispersion D multiplies the field spectrum by
exp(-j pi D lambda^2 f^2 / c), with D in s/m (1 ps/nm = 1e-3 s/m),
lambda = 1550 nm, c = 299792458 m/s and the sample rate
fs = 60 GBd x 8/7. The generator writes the response exp(+j pi D lambda^2 f^2 / c)
times (-j)^k, so a positive ``disp`` compensates a channel of positive
dispersion, with a delay of N/4 samples. The DFT convention is
X[k] = sum x[n] exp(-j 2 pi n k / N).

3.3 Phase of each bin
---------------------

The centred bin index is k' = k for k < N/2 and k' = k - N above. The phase in
turns is kept in Q0.36 (``W_TURN`` = 36 bits, taken modulo 2^36):

  phi(k) = (S x D x k'^2 - (k mod 4) x 2^34) mod 2^36

where the integer step S is given in the following table. It is
S = round(B x 2^36 / (2 N^2)) with B = 1e-3 lambda^2 fs^2 / c =
0.0376839 samples per ps/nm, the group-delay spread across the band.

=====  ========
N      S
=====  ========
64     316096
256    19756
448    6451
=====  ========

The term -(k mod 4) x 2^34 is the factor (-j)^k. The hardware forms phi by
an exact integer recursion over 16 bins per clock (bins 16t to 16t+15 at
clock t, the upper half counted down from |k'| = N/2), so phi is exactly the
formula above.

The table index is idx = floor((phi + 2^24) / 2^25) mod 2048 (rounding to
2048 steps per turn). With quadrant qd = idx / 512, offset j = idx mod 512,
a = COS[j] and b = COS[512 - j], the phasor (re, im) is (a, b), (-b, a),
(-a, -b) and (b, -a) for qd = 0, 1, 2 and 3. The table holds
COS[j] = floor(2^14 cos(2 pi j / 2048) + 0.5) for j = 0 to 512.

3.4 Transform engine
--------------------

The transforms use the constant-geometry form. The inverse transform has the
stage radices r_1 .. r_S = 4 (M times), followed by 7 when N7 = 7. Stage s
has the span R_s = r_1 x .. x r_(s-1). Words have W_GEN = 18 bits per real
part. round_shift and saturation are those of the package (round half up,
then arithmetic shift, then clip to the two's complement range).

Every stage forms, for each butterfly c (0 <= c < N/r) and output p
(0 <= p < r), the sum

  v_p = sum over q of u_q x w_r^(q p)

with w_4 = +j (inverse) or -j (forward), exact in integers. For r = 7 the
constants are C[m] = floor(2^14 cos(2 pi m / 7) + 0.5) and
Sn[m] = floor(2^14 sin(2 pi m / 7) + 0.5) for m = 0 to 3. The factor for
e = (q p) mod 7 is C[min(e, 7-e)] + j s Sn[min(e, 7-e)], with s = +1 when
e <= 3 and -1 otherwise, and s negated in the forward transform. The
seven-point sum is rounded once, v_p = round_shift(sum, 14), per real part.

The stage then multiplies v_p by a Q1.14 factor F (table 3) and gives

  y = sat(round_shift(v_p x F, 14 + d), W_GEN)

per real part of the exact complex product, where d = 2 for a radix-4
inverse stage, 3 for the seven-point inverse stage and 0 for every forward
stage. The last forward stage instead gives
``sat(round_shift(v_p x OUT_GAIN, 28 - WF), WF)``, which is the coefficient.

Inverse stage s reads u_q = x[c + q N/r] and writes y at position r c + p.
Forward stages run in the reverse order s = S .. 1, read u_p = x[r c + p]
and write y at position c + q N/r (output index q). The input of the
inverse transform is the phasor of bin k at position k. After the inverse
transform, position pos holds time index n(pos), the mixed-radix digit
reversal of pos. The output of the forward transform is in natural bin
order.

The factors are listed in the following table. T(e) is the twiddle
cos(2 pi e / N) + j sin(2 pi e / N) for the inverse and its conjugate for the
forward transform, looked up in TW[j] = floor(2^14 cos(2 pi j / N) + 0.5),
j = 0 to N/4, with quadrant e / (N/4) as for the phasor.

=============================  =============================================================
Stage                          Factor F of output p of butterfly c
=============================  =============================================================
inverse s < S                  T(e), e = (c - c mod R_s) x p
inverse s = S                  window W(n), n = n(r c + p), real
forward s > 1                  T(e) of the next forward stage s-1 for the word it will read:
                               pos = c + p N/r, c2 = pos div 4, p2 = pos mod 4,
                               e = (c2 - c2 mod R_(s-1)) x p2
forward s = 1                  OUT_GAIN, real
=============================  =============================================================

The first forward stage needs no twiddle of its own (its span covers every
butterfly), and each later forward stage's twiddle is applied at the output
of the stage before it.

3.5 Window
----------

The window W(n) in Q1.14 is 0 for n > N/2 and 2^14 elsewhere when
``window`` is 0. With ``window`` at 1 its E = N/16 taps at each end follow
RAMP[i] = floor(2^14 (1/2 - cos(pi (i+1) / (E+1)) / 2) + 0.5): W(n) = RAMP[n]
for n < E and RAMP[N/2 - n] for N/2 - n < E.

3.6 Output scaling
------------------

With T_WF = 2^(WF-1) - 1 and g = 8/7 when N7 = 7 (else 1), the output gain is

  OUT_GAIN = floor((2 x T_WF x 2^(14-WF) x g_num + g_den) / (2 x g_den))

(9070 at N = 448 and WF = 6, 7936 at N = 64 and 256). Values that exceed the
WF range near the band edge are clipped to it.

3.7 Writes, swap request and status
-----------------------------------

After the forward transform the bank is written in two passes of N/16
clocks, first polarization X (``pol`` = 0), then Y, with lane i of clock t
writing bin 16t + i. Every write has ``bank`` = NOT of the latched tag. The
swap request and the done pulse come together on the clock after the last
write, and ``gen_busy`` is high from the clock after the start through the
swap-request clock. The host sees these signals in ``STATUS.GEN_BUSY``,
``IRQ_STATUS.GEN_DONE``, ``IRQ_STATUS.CD_CLAMP`` and ``CD_STATUS``.

The time from the start clock to the swap-request clock is

  T = 2 + (N/16 + 3) + 2 x sum over stages (N/(4 r_s) + 6) + N/8

which is given for each size in the following table.

=====  ============  =======
N      Stages        T
=====  ============  =======
64     4, 4, 4       77
256    4, 4, 4, 4    229
448    4, 4, 4, 7    337
=====  ============  =======

3.8 Reset
---------

A reset in the middle of a generation stops it at once. ``gen_busy`` falls,
no swap request or done pulse follows, and the inactive bank is left partly
written. It is not used by any block until a later swap, so the host must
start the generator again (or load the bank) before it asks for a swap.

4. Accuracy
===========

The generated bank is measured by ``make cd-accuracy`` on a 16-QAM signal with
root-raised-cosine roll-off 0.1, dispersed and then filtered by overlap-save of
N points in double precision with the bank at WF = 6, window off. The SNR is
measured against ideal inverse dispersion, and the penalty is that of this
error added to a 17 dB link. The wrap is the energy of the inverse DFT of the
rounded bank outside taps 0 to N/2, relative to the whole. Each build is
measured at 0.8, 1.0 and 1.25 times its limit, the last with the clamp lifted.
The results are listed in the following table.

=====  ======  ===========  ==========  =============
N      D       Wrap         SNR         Penalty
=====  ======  ===========  ==========  =============
64     480     -39.8 dB     31.1 dB     0.16 dB
64     600     -37.4 dB     29.1 dB     0.26 dB
64     750     -41.4 dB     23.8 dB     0.83 dB
256    2400    -39.6 dB     35.2 dB     0.06 dB
256    3000    -37.9 dB     31.2 dB     0.16 dB
256    3750    -34.3 dB     17.9 dB     2.58 dB
448    4240    -40.6 dB     36.8 dB     0.05 dB
448    5300    -39.6 dB     33.2 dB     0.10 dB
448    6625    -32.3 dB     17.7 dB     2.66 dB
=====  ======  ===========  ==========  =============

Before rounding the filter has no taps beyond N/2, so the wrap left is that of
WF rounding and of clipping at the band edge. It stays below -37 dB at WF = 6
up to each limit. Past the limit the wrap stays small but the response is cut
short, so the penalty rises fast, and at 750 ps/nm on the 64-point build it is
already 0.83 dB. The limit of that build is therefore 600 ps/nm.

A bank of unit phasors with quadratic phase in every bin, the simpler method,
leaves -21.9 dB (64), -22.4 dB (256) and -24.4 dB (448) of its energy outside
the allowed taps at the limits, measured by the same target, so the kept
outputs would hold circular wrap. It is not used.

5. Dispersion scan
==================

The dispersion scan is not part of this unit yet. It will take its products
from the forward FFT output ahead of ``ib_cmul``, so that it measures the
total dispersion of the link rather than the residual left by the active
bank, and it will load its winner through the same start path. It will need
the datapath reset in addition to ``i_rst_n``.

6. Implementation
=================

Each store holds N words in N/4 rows of four. A store shifts its rows in
chains (r rows per clock, read and written at the ends) or in r segments of
N/(4r) rows (one row per segment and clock), which gives the read and write
orders of both stage forms without addressing. The butterfly pipeline has six
clocks from store read to store write, with one multiplier or three adder
levels per clock. At N = 448 the two stores hold 32,256 flip-flops, and the
engine has 144 constant multipliers in the seven-point butterflies and 112
factor multipliers of 22 by 16 bits.
