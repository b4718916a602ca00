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

Both transforms run on one engine of eight butterflies per clock working
between two shift-register stores, so no RAM is addressed and no divide is
used. The engine does radix-4 stages and, when N contains the factor 7, one
seven-point stage. Every value below is given for the default build as a
formula of N, N7, M and WF from the package.

The same unit holds the dispersion scan of section 5, which scores candidate
dispersions on the forward spectrum and loads the strongest into the
generator.

2. Ports
========

The ports are listed in the following table.

===================  =====  =========================  ==================================================
Port                 Dir    Type                       Meaning
===================  =====  =========================  ==================================================
``i_clk``            in     1                          clock
``i_rst_n``          in     1                          synchronous active-low reset, register side
``i_dp_rst_n``       in     1                          datapath reset, stops a running scan
``i_cfg``            in     ``cd_cfg_t``               every field but ``scan``
``i_start``          in     1                          generator start pulse (``CD_CTRL.GEN``)
``i_scan_start``     in     1                          scan start pulse (``CD_CTRL.SCAN_GO``, sequencer)
``i_bank``           in     1                          bank tag of new blocks, ``o_bank`` of the registers
``i_swap_pending``   in     1                          ``STATUS.SWAP_PENDING``
``i_spec_valid``     in     1                          forward spectrum valid, one block per clock
``i_spec``           in     ``cd_t [NPOL][N]``         forward spectrum ahead of the multiply, natural bins
``o_wr``             out    ``coef_wr_t [G_COEF]``     bank writes, 16 per clock
``o_sts``            out    ``cd_sts_t``               busy, done, swap request, clamp, value in use, tone
``o_scan_disp``      out    signed 16                  winning candidate of the last scan, after the clamp
===================  =====  =========================  ==================================================

``i_rst_n`` is the chip reset (the reset of the coefficient banks), not the
datapath reset. The banks are register-side storage that the host may load
while the datapath is held in ``CTRL.DP_RESET``, and the generator is a bank
owner like the host, so it also works while the datapath is in reset. The
scan needs blocks, so it runs only while ``i_dp_rst_n`` is high.

3. Operation
============

3.1 Start and clamp
-------------------

A start pulse is accepted when ``i_cfg.src_gen`` is 1 and the generator is
idle. A pulse while busy or with ``src_gen`` at 0 is ignored. The scan starts
the generator in the same way with its winner in place of ``disp``
(section 5.6). On acceptance the generator latches ``window``, the bank tag
``i_bank`` and the dispersion value in use:

* D = ``disp`` when ``|disp|`` is at most ``CD_LIMIT_PSNM``,
* D = +``CD_LIMIT_PSNM`` or -``CD_LIMIT_PSNM`` otherwise, with the sign of
  ``disp``, and ``clamp`` is pulsed for one clock (the second clock after the
  start, because the generator's and the scan's clamps are merged in a
  flip-flop).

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
an exact integer recursion over 32 bins per clock (bins 32t to 32t+31 at
clock t, the upper half with k' counted up from -N/2), so phi is exactly the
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

  T = 2 + (N/32 + 3) + 2 x sum over stages (N/(8 r_s) + 6) + 2N/G_COEF

which is given for each size in the following table. The fill writes 32
phasors per clock, each stage reads eight butterflies per clock and has six
clocks of pipeline, and the bank writes take 2N/G_COEF clocks.

=====  ============  =======
N      Stages        T
=====  ============  =======
64     4, 4, 4       63
256    4, 4, 4, 4    157
448    4, 4, 4, 7    223
=====  ============  =======

At N = 448 a generation takes 213 words at 95.7 % duty, and about 231 with
the travel of the first block with the new tag to the multiply, counted as in
the acquisition allocation of Architecture, section 5. The allocation gives
it 340 words. ``make test-cdest_n64``,
``make test-cdest_n256`` and ``make test-cdest_n448`` check T and every
coefficient of both polarizations against the model, with the window on and
off.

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

The accuracy of the dispersion scan (section 5) is measured by
``make test-cdc_scan_n64``, ``make test-cdc_scan_n256`` and
``make test-cdc_scan_n448`` on the five links of section 5.8, whose pulse is
root-raised-cosine with roll-off 0.1. On those links every winner lies
within one step, as listed in the following table.

=====  ======  ======  ======================  =====================
N      Step    Blocks  Nearest grid point      Largest error
=====  ======  ======  ======================  =====================
64     100     32      4 of 5 links            100 ps/nm
256    500     16      5 of 5 links            150 ps/nm
448    883     8       5 of 5 links            264 ps/nm
=====  ======  ======  ======================  =====================

At N = 64 one step is not met on every link, because the window holds only
eight products per block and the scores of neighbouring candidates are
close. With the same pulse a link of 407 ps/nm gave the winner 200 ps/nm, the
third-nearest point, and with a raised-cosine pulse of roll-off 0.1 the
winner lay up to four steps from the link. These runs are not a make target.

5. Dispersion scan
==================

5.1 Principle
-------------

The scan measures the total dispersion of the link from the clock tone of the
forward spectrum, ahead of the coefficient multiply, so the bank in use has no
effect on it. At 8/7 samples per symbol the tone pairs bin k with bin
k + N/8, which is bin k - 7N/8 seen from the negative side of the band. For k
from 3N/8 to N/2 - 1 the centred index of the partner is k - 7N/8, so a link
of dispersion D puts on the product X(k) X*(k + N/8) a phase that is linear in
k with a slope proportional to D. Each candidate dispersion is scored by
correlating the products with its own linear phase ramp and taking the
squared magnitude. The ramp of a candidate is the phase difference that its
generated bank would put between the two bins of a product, so the best
candidate is the value that the generator should load. Timing offset and the
sampling phase only add a constant phase to the products and do not move the
peak.

5.2 Window and products
-----------------------

The window holds the L = N/8 bins k = 3N/8 + j, j = 0 to L - 1. The
excess band of a roll-off up to 1/7 lies inside it. The product of bin j sums
both polarizations exactly and is then rounded to 16 bits per real part:

  p(j) = round_shift(X_x(k) X_x*(k + N/8) + X_y(k) X_y*(k + N/8), 2 WD - 14)

X_x and X_y are the words of ``i_spec``. The sum is at most 2^(2 WD) in each
part, so p(j) lies within +/-2^14 and needs no saturation. Summing the
polarizations keeps the score independent of a polarization rotation.

5.3 Candidates and ramps
------------------------

The scan latches ``scan_base``, ``scan_step``, ``scan_count`` and
``scan_blocks`` at its start. A count or a block number of zero acts as one.
Candidate i, for i = 0 to COUNT - 1, has the raw value R_i = BASE + i x STEP
(STEP unsigned) and is scored at D_i, which is R_i clamped to the limit of the
build in either sign (section 3.1). Its ramp step in turns per bin, Q0.24, is

  sigma_i = floor(SLOPE x D_i / 2^12) mod 2^24,   SLOPE = S x 7N/4

with the step S of section 3.3, and the ramp phase of bin j is
theta_i(j) = sigma_i x j mod 2^24. The values of SLOPE are given in the
following table.

=====  ==========
N      SLOPE
=====  ==========
64     35402752
256    8850688
448    5057584
=====  ==========

The phasor r_i(j) is looked up with the index
m = floor((theta + 2^15) / 2^16) mod 256 in a quarter-wave table
SCOS[j] = floor(2^8 cos(2 pi j / 256) + 0.5), j = 0 to 64. With qd = m / 64,
j = m mod 64, a = SCOS[j] and b = SCOS[64 - j], the phasor (re, im) is
(a, b), (-b, a), (-a, -b) and (b, -a) for qd = 0, 1, 2 and 3.

5.4 Score
---------

Every block that candidate i uses adds to its score

  c = sum over j of p(j) x r_i(j)          (exact complex sum)
  e = round_shift(re c, 10)^2 + round_shift(im c, 10)^2
  score_i = min(score_i + e, 2^40 - 1)

where the score starts at zero. The sum c is below 2^29 in each part, so the
rounded parts fit 20 bits and e fits 40 bits unsigned. Only the score
saturates. The winner is the candidate with the largest score, and of equal
scores the one with the lowest i. It is compared on the squared magnitude, so
no root or divide is needed.

5.5 Groups and blocks
---------------------

Sixteen candidates (``SCAN_LANES``) are scored from the same blocks. They form
a group, and candidates 16g to 16g + 15 of group g are scored together over
BLOCKS blocks. Lanes of the last group beyond COUNT - 1 take no part in the
compare. Each block is read in CH = N/64 chunks of eight bins, one chunk per
clock.

The blocks used are fixed by the clocks as follows. The start is accepted in
clock t0 when ``i_scan_start`` is high, the scan is idle and ``i_dp_rst_n`` is
high. The first block of group 0 can be taken from clock t0 + 6. A block is
taken in the first clock at or after that in which ``i_spec_valid`` is high,
and its chunks are read in the CH clocks after it. The next block of the same
group can be taken from the clock in which the last chunk of the previous one
is read. When the group has its BLOCKS blocks and the last chunk is read in
clock u, the next group can take blocks from clock u + 22, and after the last
group the result is final in clock u + 17. Blocks that pass outside these
times are not used.

With every clock valid and the reset values of ``CD_SCAN_CFG`` (16
candidates, 4 blocks) a scan takes 51 clocks from the start to the result at
N = 448, 39 at N = 256 and 27 at N = 64. Each further group adds
BLOCKS x CH + 22 clocks. At N = 448 the default scan therefore fits the 64
words that the acquisition allocation of Architecture, section 5 gives it.

5.6 Result and load
-------------------

When the result is final the winner's D_i goes to ``o_scan_disp`` and
floor(score / 2^8) to ``o_sts.tone`` (``CD_TONE``), and ``clamp`` is pulsed
in the next clock if the winner's R_i was beyond the limit. Both outputs hold
until the next result or ``i_rst_n``.

With ``src_gen`` at 0 the scan ends there, and ``scan_done`` is pulsed in the
next clock. With ``src_gen`` at 1 the scan loads the winner into the generator in
the first clock from then on in which the generator is idle, ``i_swap_pending``
is low and ``i_start`` is low, so a host start in the same clock goes first.
This is the clock of the load. ``scan_done`` is pulsed in the clock after the
load, and the generator then builds the bank and requests its swap as in
section 3. ``scan_busy`` is high from the clock after the start through the
clock of the load. Both leave flip-flops, so ``scan_done`` comes one clock
after the decision that it reports. The register side refuses
host swaps and generator starts while ``scan_busy`` is high, so neither can
meet the load.

A start pulse while the scan is busy is ignored. The host value ``disp`` and
the window are not changed by the scan, and the window of the loaded bank is
``window`` at the load.

5.7 Reset
---------

``i_rst_n`` clears the scan, its scores, ``o_scan_disp`` and the tone. A low
``i_dp_rst_n`` ends a running scan at once without a result or a
``scan_done``, and the last result is kept. A scan started before any bank has
been generated scores the spectrum in the same way, because it does not use
the bank.

5.8 Verification
----------------

``make test-cdest_scan_n64``, ``make test-cdest_scan_n256`` and
``make test-cdest_scan_n448`` check the winner, the tone, the clamp, the
busy time and the clock of ``scan_done`` of the unit against a model written
from this section, with gaps, several groups, ties, a count and block number
of zero, a datapath reset in mid-scan, a second start while busy, and a load
that waits for a pending swap.

``make test-cdc_scan_n64``, ``make test-cdc_scan_n256`` and
``make test-cdc_scan_n448`` run the scan on the forward spectrum of the
overlap-save path. The channel is 16-QAM at 20 dB SNR with a polarization
rotation, the grid is 13 candidates from minus the limit to the limit, and the
link dispersion is zero, at either limit or between grid points. Each link is
scanned straight after the chip reset with no bank generated, again with
another dispersion generated into the active bank, and a third time with the
generator taking the winner. The winner must be within one step of the link
and the same in all three scans, with an identical tone. The results are
given in section 4.

The ramp turns by 7B/64 = 0.0041 turns per ps/nm across the window
at every N, so the correlation of a uniform window has its first null at
243 ps/nm of error. A step near that can miss a link that lies half way
between two candidates, and 100 to 150 ps/nm is advised.

6. Implementation
=================

Each store holds N words in N/8 rows of eight. A store shifts its rows in
chains (r rows per clock, read and written at the ends) or in r segments of
N/(8r) rows (one row per segment and clock), which gives the read and write
orders of both stage forms without addressing. The bank writes shift two rows
per clock around the store, so it holds the bank again for the second
polarization. The butterfly pipeline has six
clocks from store read to store write, with one multiplier or three adder
levels per clock. At N = 448 the two stores hold 32,256 flip-flops, and the
engine has 288 constant multipliers in the seven-point butterflies and 224
factor multipliers of 22 by 16 bits.

The scan captures the 2 x N/4 bins of its window from one block into a
shift register of N/64 rows (4,928 flip-flops at N = 448) and reads one row
per clock. The tone products of a row take 64 multipliers of WD by WD bits,
and each of the sixteen candidate lanes has 32 multipliers of 16 by 10 bits,
two squarers of 20 bits and a two-part constant multiplier for its ramp
step. From the read of a chunk the products take three clocks, a lane eight
more to its score, and the four-level winner tree and the running best five
more, which the 16 clocks of the drain cover.
