==============================
ib_fe: ADC front end
==============================

1 Design
========

``ib_fe`` takes one ADC word of P samples on each of the four lanes (XI, XQ,
YI, YQ) and delivers one word of P complex samples per polarization at WD bits
per real part. Every lane passes through the same steps in this order:

1. skew gearbox, a whole-sample delay of 0 to 15 samples
2. DC removal, subtracting a first-order IIR estimate of the lane mean
3. IQ orthogonalization, Q' = Q - rho I for each polarization
4. gain, a per-lane factor that brings the RMS to a programmed target
5. rounding and saturation to WD bits, counting the clipped components

DC, rho and gain are each held by an adaptive loop. A loop takes one estimate
from the block statistics of every valid word and smooths it into its state
with a step of 2^-mu. The first estimate after reset can replace the state
outright (preset from block statistics), the state can be loaded from a
register, and every loop can be frozen. After a preset from statistics the
step shifts gear from 1/2 down to 2^-mu, so the state is close to the mean of
all estimates so far until the step reaches 2^-mu.

The unit is a pipeline of fixed latency. A gap in the input travels through as
a bubble, and every register that holds data or statistics advances only on a
valid word. Everything in this document is defined per valid word, so the
output does not depend on the gap pattern. Valid words are numbered n = 0, 1,
2 and so on from the first valid word after the datapath reset is released.

1.1 Ports
---------

The ports are listed below. The types come from the build package and the
register package.

==========  ===  ====================================  ==================================================
Port        Dir  Type                                  Meaning
==========  ===  ====================================  ==================================================
i_clk       in   logic                                 clock
i_rst_n     in   logic                                 chip reset, synchronous, active low
i_dp_rst_n  in   logic                                 datapath reset from the register side, synchronous, active low
i_valid     in   logic                                 ADC word valid, any gap pattern
i_adc       in   logic [3:0][P-1:0][5:0]               lane l, sample k (0 earliest), two's complement
i_cfg       in   fe_cfg_t                              pending settings from the register side
i_epoch     in   logic                                 pending epoch bit
o_valid     out  logic                                 output word valid
o_data      out  cd_t [1:0][P-1:0]                     polarization p, sample k, {im, re}
o_sat       out  satword_t                             real components clipped in this word
o_sts       out  fe_sts_t                              loop states (section 2.2)
==========  ===  ====================================  ==================================================

The unit is in reset while ``i_rst_n`` or ``i_dp_rst_n`` is low.

Lane l = 0, 1, 2, 3 is XI, XQ, YI, YQ. Output polarization p takes its real
part from lane 2p and its imaginary part from lane 2p + 1. When o_valid is
low, o_sat is zero and o_data is undefined.

1.2 Notation
------------

All arithmetic is on unbounded integers. ``x >> k`` is the arithmetic shift
right, which is the floor of x / 2^k, and ``x << k`` is x 2^k. A shift by a
negative amount is the opposite shift, so ``x << m`` is the floor of x 2^m for
any integer m. ``rs(x, k)`` is (x + 2^(k-1)) >> k, the
round-half-up shift of the build package. ``clip(x, lo, hi)`` limits x to the
range [lo, hi]. ``lg(x)`` for x >= 1 is the position of the leading one, the
largest integer k with 2^k <= x.

2 Settings and status
=====================

2.1 Settings
------------

The fields of fe_cfg_t are listed below. In the format Qa.b, a is the number
of integer bits (the sign bit included for a signed field) and b the number of
fraction bits.

==============  ======  ================  ================================================================
Field           Bits    Format            Meaning
==============  ======  ================  ================================================================
skew[l]         4       unsigned          delay of lane l in samples, 0 to 15
dc_freeze       1                         1 holds the DC states
iq_freeze       1                         1 holds the rho states
agc_freeze      1                         1 holds the gain states
dc_preset       1                         1 loads the DC states from dc_init, 0 presets them from statistics
iq_preset       1                         likewise for rho and iq_init
agc_preset      1                         likewise for the gain and agc_init
dc_mu           4       unsigned          DC step 2^-dc_mu, 0 to 15
iq_mu           4       unsigned          rho step 2^-iq_mu, 0 to 15
agc_mu          4       unsigned          gain step 2^-agc_mu, 0 to 15
agc_target      16      unsigned Q0.16    output RMS as a fraction of full scale 2^(WD-1)
dc_init[l]      16      signed Q6.10      DC of lane l in ADC LSB
iq_init[p]      16      signed Q2.14      rho of polarization p
agc_init[l]     16      unsigned Q4.12    gain of lane l
==============  ======  ================  ================================================================

A gain of 1.0 maps the ADC full scale to the output full scale, that is, one
ADC LSB to 2^(WD-6) output LSB. The reset target 0x2400 puts the output RMS
at 9/64 of full scale. The reset gain preset 0x0900 (0.5625) gives the same
RMS when the ADC RMS is 12 dB below the ADC full scale, which is the gain the
loop settles at there. Section 8 gives the reasons for this level and the
headroom it leaves in the forward FFT. With dc_init and iq_init zero,
agc_init = 0x1000 and all three loops frozen, the output is exactly the
skewed input times 2^(WD-6).

2.2 Status
----------

The fields of fe_sts_t are listed below. They show the loop states
(section 4.1) with the low 16 bits dropped. A loop reads its state for word n
while the word is in the pipeline stage given in section 6 (0 for DC, 1 for
rho, 3 for the gain), and from the next clock on its field shows X[n + 1]. In
reset the fields show the register values of i_cfg, one clock late.

==============  ======  ================  ================================================================
Field           Bits    Format            Meaning
==============  ======  ================  ================================================================
dc[l]           16      signed Q6.10      D[l] >> 16
rho[p]          16      signed Q2.14      R[p] >> 16
gain[l]         16      unsigned Q4.12    G[l] >> 16
==============  ======  ================  ================================================================

2.3 Internal formats
--------------------

The values inside the unit are listed below. Each is an integer in the unit
or format given, and each range follows from the arithmetic of sections 3
and 4, so none of them is clipped.

============================  ======  ==========================  ==========================
Value                         Bits    Unit or format              Range
============================  ======  ==========================  ==========================
a, skewed sample              6       ADC LSB                     -32 to 31
u, DC subtracted              11      2^-4 ADC LSB                -512 to 512
y, after DC removal           11      2^-4 ADC LSB                -1024 to 1008
r, rho applied                16      signed Q2.14                -2 to 2 - 2^-14
v, after orthogonalization    13      2^-4 ADC LSB                -3072 to 3056
g, gain applied               16      unsigned Q4.12              0 to 16 - 2^-12
t, before saturation          WD+7    output LSB                  magnitude below 2^(WD+6)
z, output                     WD      output LSB                  -2^(WD-1) to 2^(WD-1) - 1
D, DC state                   32      signed Q6.26, ADC LSB       full range
R, rho state                  32      signed Q2.30                full range
G, gain state                 32      unsigned Q4.28              full range
A, smoothed power             32      unsigned, 2^-4 ADC LSB^2    below 2^28
============================  ======  ==========================  ==========================

3 Datapath
==========

3.1 Active settings
-------------------

The unit keeps an active copy of fe_cfg_t and an active epoch bit. While
in reset it copies i_cfg and i_epoch on every clock. Out of reset, a
valid word whose i_epoch differs from the active epoch loads i_cfg and
i_epoch into the active copy before the word is processed. That word is called
a reload word. Every step of word n, and every loop update applied at word n,
uses the settings active for word n, written cfg(n) below. The first valid
word after reset is a reload word only if i_epoch changed after the release.

3.2 Skew
--------

Let x_l(m) be the valid-sample stream of lane l, in which sample k of valid
word n has index m = nP + k, and x_l(m) = 0 for m < 0. With d = skew[l] of
cfg(n), the skewed sample is

   a_l[n][k] = x_l(nP + k - d),   k = 0 to P - 1.

Because d < P, only the previous valid word is needed. A change of skew takes
effect on the reload word, so samples can repeat or be skipped there.

3.3 DC removal
--------------

D_l is the DC state of lane l (section 4). Its value used for word n is
written D~_l[n] (section 4.1). The subtracted value and the result, in units
of 2^-4 ADC LSB, are

   u_l[n] = rs(D~_l[n], 22)

   y_l[n][k] = 16 a_l[n][k] - u_l[n].

3.4 IQ orthogonalization
------------------------

For polarization p, let I = y_2p and Q = y_2p+1 of word n. With R~_p[n] the
rho state used for word n,

   r_p[n] = R~_p[n] >> 16

   w[k] = rs(I[k] r_p[n], 14)

   v_2p[n][k] = I[k]

   v_2p+1[n][k] = Q[k] - w[k].

3.5 Gain, rounding and saturation
---------------------------------

With G~_l[n] the gain state used for word n,

   g_l[n] = G~_l[n] >> 16

   t_l[n][k] = rs(v_l[n][k] g_l[n], 22 - WD)

   z_l[n][k] = clip(t_l[n][k], -2^(WD-1), 2^(WD-1) - 1).

z is the output: polarization p carries re = z_2p and im = z_2p+1. A
component is counted as clipped when t differs from z. o_sat is the number of
clipped components of the word, at most 4P.

4 Loops
=======

4.1 Common update
-----------------

The loops are DC (state D, one per lane), rho (state R, one per polarization)
and gain (state G, one per lane), in the formats of section 2.3. All follow
the same rule, given here for a state X with settings init, freeze, preset and
mu from cfg(n), and the constants L and W of the table below.

The register value of X is X_init = init << 16, where init is read as a
signed number for DC and rho and as an unsigned number for the gain. In
reset, X = X_init of i_cfg, and the update count k of the loop is
zero.

The value used for word n is

   X~[n] = X_init of cfg(n)   if word n is a reload word and preset = 1,

   X~[n] = X[n]               otherwise.

Each word n then gives the state for word n + 1. An update is applied at word
n when n >= W + L - 1 and freeze = 0. It uses the estimate E[j] taken from the
statistics of word j = n - L + 1 (sections 4.2 to 4.4):

   X[n + 1] = X~[n] - (X~[n] >> s) + (E[j] >> s).

The shift s is

   s = mu                      if preset = 1,

   s = min(mu, lg(k + 1))      if preset = 0,

where k is the number of updates the loop has applied since reset, counted
before this one. Every applied update increments k, and k stops counting once
lg(k + 1) is 15. With preset = 0 the first update (k = 0) replaces the state
with the estimate (preset from block statistics), the next two average with
a step of 1/2, the next four with 1/4, and so on down to 2^-mu. With
preset = 1 the loop starts from the register value at the step 2^-mu. When no
update is applied, X[n + 1] = X~[n] and k holds. The state never leaves its
range, since the result is a weighted mean of two values inside it.

The gear shift is there because one word is a small sample. At P = 32 a word
carries about 28 symbols, so the estimates of a single word scatter by about
1.5 ADC LSB in DC, 0.2 in rho and 10 to 20 percent in gain at 12 dB
backoff, and the gain errors of the I and Q lanes are independent. Held as a
preset at a step of 2^-8 (DC, rho) or 2^-6 (gain), such errors last for
hundreds of words, which the equalizer sees as a changing IQ imbalance while
it acquires. With the gear shift the error falls with the square root of the
number of words averaged.

The loop constants are listed below. The update taken from word j first
affects word j + L. W is the first word whose statistics are used, chosen so
that every loop starts from a word that already has the earlier loops preset.

======  ==========  ===========  ===========================================
Loop    L (words)   W (word)     First word that sees the preset
======  ==========  ===========  ===========================================
DC      5           0            5
rho     9           5            14
gain    9           14           23
======  ==========  ===========  ===========================================

4.2 DC estimate
---------------

The statistic of word j for lane l is the sum of its skewed samples, and the
estimate is their mean in the state format:

   S_x = sum over k of a_l[j][k]

   E_D[j] = clip((S_x C_P) >> 4, -2^31, 2^31 - 1),

with C_P = floor((2^31 + P) / (2P)), that is, 2^30 / P rounded half up. The
clip is never active at the supported sizes. The values of C_P are listed
below.

=======  ===========
P        C_P
=======  ===========
32       33554432
128      8388608
224      4793490
=======  ===========

4.3 Rho estimate
----------------

For polarization p and word j, with I = y_2p[j], Q = y_2p+1[j] and
r = r_p[j] from section 3.4, the samples are first rounded to 2 fraction bits
and summed:

   i_s[k] = rs(I[k], 2),   q_s[k] = rs(Q[k], 2)

   S_IQ = sum over k of i_s[k] q_s[k]

   S_II = sum over k of i_s[k]^2.

The residual correlation c is the sum of I Q' at this precision, and the
estimate is one normalized step from the rho that word j used:

   c = S_IQ - rs(r S_II, 14)

   h = max(S_II, 1),   e = lg(h),   i = (h << (7 - e)) - 128

   b = c RC[i]

   E_R[j] = clip((r << 16) + (b << (17 - e)), -2^31, 2^31 - 1).

The index i (0 to 127) holds the 7 bits below the leading one of h, and
RC[i] 2^-13 approximates 2^7 / (128 + i + 0.5), so E_R is close to
r + c / S_II. The error of the table scales only the correction, so the loop
settles where the mean of c is zero.

4.4 Gain estimate
-----------------

For lane l and word j the orthogonalized samples are rounded to 2 fraction
bits and their squares summed:

   v_s[k] = rs(v_l[j][k], 2)

   S_vv = sum over k of v_s[k]^2.

The power is smoothed over about 8 words before its reciprocal square root is
taken, because an average of per-word roots is biased by about 3/(4P) (2.3
percent at P = 32). The smoothed power of lane l is

   A[j] = S_vv[j]                                     for j <= 14

   A[j] = A[j-1] - (A[j-1] >> a) + (S_vv[j] >> a)     for j > 14,

   a = min(3, lg(j - 13)),

where 14 is W of the gain loop, so A never holds statistics from before the
preset. The step a shifts gear like the loops do (1/2 for words 15 and 16,
1/4 for words 17 to 20 and 1/8 from word 21 on), so A is close to the mean
power of the words since word 14. With T = agc_target of cfg(j),

   h = max(A[j], 1),   f = lg(h) >> 1,   i = h << (6 - 2f)

   E_G[j] = min((T RQ[i]) << (7 - f), 2^32 - 1).

The index i (64 to 255) holds the leading 8 bits of h normalized by an even
power of two, and RQ[i] 2^-12 approximates sqrt(64 P / (i + 0.5)). E_G is the
gain that gives an output RMS of T 2^(WD-17) for the smoothed power, to within
the table error of 0.4 percent at most, so the output RMS settles at the
target to within that error.

4.5 Tables
----------

The two tables are constant logic computed at elaboration. Their entries are
exact integers:

   RC[i] = floor(2^21 / (2i + 257)),                 i = 0 to 127 (13 bits)

   RQ[i] = isqrt(floor(2^31 P / (2i + 1))),           i = 64 to 255 (16 bits)

where isqrt(x) is the largest integer whose square is at most x. RC[0] is
8160 and RC[127] is 4104. At P = 224, RQ[64] is 61065 and RQ[255] is 30681.
RQ depends on P and fits 16 bits for P up to 256, which the unit checks at
elaboration.

5 Reset
=======

While in reset the unit drops every input word and clears every valid
in the pipeline. The active settings follow i_cfg and i_epoch on every clock,
each loop state holds its register value X_init of i_cfg, the update count k
of each loop is zero, and the skew history is zero. Word counting restarts, so
the first valid word after the release is word 0 and sees zeros ahead of its
first sample. Statistics taken before the reset are never used.

6 Timing
========

The latency from a valid input word to its output word is 8 clocks, fixed,
and o_valid is i_valid delayed by 8 clocks while the unit stays out of reset. The
pipeline stages are listed below. Each holds at most one multiplier or about
three adder levels.

=======  ==================================================================
Stage    Content
=======  ==================================================================
0        input register, active settings and reload decision
1        skew selection, DC subtraction, first level of the DC sum
2        product I r rounded to w
3        subtraction Q - w
4        product v g rounded to t
5        saturation, clip flags, clip count over groups of 8 samples
6        clip count per lane
7        clip count per word, output register
=======  ==================================================================

The loop statistics run beside the datapath. A loop reads its state in the
stage listed below, and its statistics and update advance on the valid word
in that stage, which makes the loop delay L a number of words for every gap
pattern.

=======  ============  ==================================================
Loop     Stage         Statistics pipeline after the word's stage
=======  ============  ==================================================
DC       0             sum in 3 stages, mean, update
rho      1             products, sum in 3 stages, normalization and
                       product r S_II, residual c, product c RC, estimate,
                       update
gain     3             squares, sum in 3 stages, power smoothing,
                       normalization and table, product T RQ, estimate,
                       update
=======  ============  ==================================================

7 Accuracy
==========

DC removal works to 2^-4 ADC LSB and rho to 2^-14, both well below the ADC
quantization noise. The gain is applied at 2^-12. The statistics use the
samples rounded to 2^-2 ADC LSB, which adds no bias to rho or to the RMS that
matters at 6-bit input. The preset from block statistics is within the
table error of the block estimate, and the gear shift then averages the
estimates of the following words. The loops settle with no error from the
tables except the 0.4 percent of the gain target, and a gain bias below 0.2
percent from the smoothed power at P = 32.

8 Level and FFT headroom
========================

8.1 Output level
----------------

The output level is set for the forward FFT of the dispersion compensator,
whose stages keep WD bits and clip at full scale. After dispersion the
signal enters the FFT close to Gaussian, so a stage output with an RMS of
sigma per real part reaches full scale at a rate set by 2^(WD-1) / sigma
alone. At the reset level every stage of the forward FFT runs at 9/64 of full
scale or less (full scale at 7.1 sigma) at every build, because the 448-point
build drops two bits in its forward DFT-7 stage (ib_fft: fully parallel
prime-factor FFT, section 3.5). Its forward output RMS is then sqrt(7)/4 of
the input RMS.

A target of 0x3000 with a gain preset of 1.0 clips the forward FFT. With
the preset held at 12 dB ADC back-off the front-end output RMS is 1/4 of full
scale, and the forward FFT clips 0.035 components per block at N = 64 and
0.20 at N = 256, with the output peak 1.3 and 2.0 dB beyond full scale
(``make fe-level FE_LEVEL_ARGS="--gain 0x1000 --target 0x3000"``). With a
single bit dropped in the forward DFT-7 stage, the 448-point build raises that
RMS by sqrt(7)/2 and clips about 10 components per block (``make fe-level``
on that scaling). The target 0x3000 alone clips one component in 4,544 blocks at
N = 64.

8.2 Choice of the fix
---------------------

The level rests on two choices, and each covers what the other cannot:

1. The forward DFT-7 stage drops two bits and the inverse one. The round trip
   keeps its gain of 0.875, so the level at the compensator output follows
   the front-end level as it would with one bit forward and two inverse.
2. The reset target is 0x2400 at every build, 2.5 dB below 0x3000, and the
   reset gain preset is the gain that the loop settles at with 12 dB ADC
   back-off (0.5625, 5 dB below a gain of 1.0).

A lower front-end level alone would have to be about 2.4 dB lower again at
N = 448 than at the other builds. The equalizer input at that build would
then drop to about 1.0 squared level units, where even the highest step
gear leaves the LMS step at less than half of its value at the other builds. A
change of the FFT scaling alone cannot help at N = 64 and 256, where every
radix-4 stage already drops the single bit that its lane is built for.

The cost in accuracy is small. The forward unit at N = 448 loses about
5 dB of its own SNR and the inverse unit gains as much (ib_fft: fully
parallel prime-factor FFT, section 6.2). The penalty of the CDC output SNR
against double precision grows by about 0.01 dB at each build and stays
below 0.03 dB (Test plan, section 3).

8.3 Level at the equalizer
--------------------------

The equalizer measures its input power and raises its LMS step by the step
gear (ib_eq: 2x2 butterfly equalizer, section 5.11), so its settings need
not follow the front-end level. The input power at the reset target is listed
below, with the gear it takes and the product of the power and the gear
factor 2^GEAR, on which the LMS step depends. A target of 0x3000 takes gear 1
at every build, and at N = 448 it sits 7 percent above the border of gear 2.

=====  =====================  ====  ===============  ===============================
N      Input power (level     GEAR  Power x 2^GEAR   Target 0x3000: power, GEAR,
       units squared)                                power x 2^GEAR
=====  =====================  ====  ===============  ===============================
64     2.38                   2     9.5              4.23, 1, 8.5
256    2.37                   2     9.5              4.22, 1, 8.4
448    1.82                   2     7.3              3.24, 1, 6.5
=====  =====================  ====  ===============  ===============================

The step at the reset target is therefore about 12 percent larger than at
0x3000, at every build. The powers are those of ``make fe-level`` (gain loop
at its target, compensator with a pure-delay bank). The timing detector takes
the phase of the timing tone and does not depend on the level.

The lock times of the grids at the reset target are given in the following
table, with the largest distance of the SNR at the 2^17-symbol mark from its
final value. Every case of these grids locks inside its budget with the SNR
at the mark within 0.5 dB of its final value.

=====  =======================  =====  ======================  ============  ===============
N      Make target              Cases  Median / worst (words)  SNR at mark   Budget (words)
=====  =======================  =====  ======================  ============  ===============
64     test-top_lock_time       31     1,563 / 2,219           0.26 dB       4,681
256    test-top_lock_time_n256  8      689 / 769               0.31 dB       1,170
448    test-top_lock_time_n448  5      547 / 579               0.42 dB       669
=====  =======================  =====  ======================  ============  ===============

8.4 Headroom
------------

The headroom of the forward FFT at 12 dB ADC back-off is listed below. It was
measured by ``make fe-level`` on four records of 16-QAM at Es/N0 = 25 dB per
build, with the dispersion of the top-level chain tests (400, 2,000 and
3,500 ps/nm), once with the gain held at the reset preset and once with the
gain loop at the reset target. The margin is full scale over the largest
magnitude of any real part before saturation, and the stage margin is the
smallest over every stage, the DFT-7 stage included. The run fails if the
forward FFT clips at the reset level.

=====  ============  ======  ===================  ===================  ==========
N      Gain          Blocks  Output margin (dB)   Worst stage (dB)     Clipped
=====  ============  ======  ===================  ===================  ==========
64     preset        4,544   +3.67                +2.33                0
64     target        4,544   +3.68                +2.46                0
256    preset        1,344   +2.96                +2.96                0
256    target        1,344   +3.01                +3.01                0
448    preset        1,024   +6.09                +6.09                0
448    target        1,024   +6.12                +6.12                0
=====  ============  ======  ===================  ===================  ==========
