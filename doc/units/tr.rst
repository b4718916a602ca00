=====================================
ib_tr: timing recovery and resampling
=====================================

1 Design
========

``ib_tr`` resamples the dispersion-compensated stream of both polarizations
from the sample clock to the symbol clock. A timing NCO places every symbol
on the valid-sample stream, a Farrow interpolator forms two interpolants per
symbol (on time and half a symbol later) for the fractionally spaced
equalizer, and a symbol gearbox repacks the variable number of symbols that
a word yields into output words of exactly S symbols. A Godard timing
detector measures the clock tone of the weighted spectrum once per block.

The detector closes a proportional-integral loop onto the NCO period. The
loop can be frozen, the NCO can be preset by register, and the acquisition
sequencer can hold the loop or restart it from the preset.

The unit is an array of LANES identical interpolator lanes, one per symbol
position of an input word, with shared logic for the NCO, the sample history,
the gearbox and the detector. The modules are listed in the following table.

==================  ==============================================  ==========
Module              Content                                         Instances
==================  ==============================================  ==========
``ib_tr``           history, valid pipeline, settings, output       1
``ib_tr_nco``       period and phase, lane positions                1
``ib_tr_lane``      tap selection, Farrow channels of one symbol    LANES
``ib_tr_farrow``    arithmetic of one real interpolant              8 per lane
``ib_tr_gearbox``   backlog, emission, overflow                     1
``ib_tr_ted``       timing detector                                 1
``ib_tr_angle``     tone angle                                      1
``ib_tr_loop``      tone queue, phase error, loop filter            1
``ib_tr_sum``       pipelined adder tree (detector, clip count)     3
==================  ==============================================  ==========

1.1 Ports
---------

The ports are listed below. ``tr_cfg_t`` and ``tr_sts_t`` are defined in the
register package.

==============  ===  ================================  ================================================
Port            Dir  Type                              Meaning
==============  ===  ================================  ================================================
i_clk           in   logic                             clock
i_rst_n         in   logic                             chip reset, synchronous, active low
i_dp_rst_n      in   logic                             datapath reset from the register side, synchronous, active low
i_valid         in   logic                             input word valid
i_data          in   ce_t [NPOL-1:0][P-1:0]            CDC output word, sample 0 earliest
i_side          in   side_t                            sideband of the word
i_spec_valid    in   logic                             weighted spectrum valid
i_spec          in   cd_t [NPOL-1:0][N-1:0]            weighted spectrum, bin k at port k
i_cfg           in   tr_cfg_t                          pending settings
i_epoch         in   logic                             pending epoch, taken while in reset
i_acq           in   acq_ctl_t                         acquisition control (restart, run)
o_valid         out  logic                             output word valid
o_data          out  cinterp_t [NPOL-1:0][S-1:0][1:0]  symbols, [p][s][0] on time, [p][s][1] T/2 later
o_side          out  side_t                            sideband of the word
o_sat           out  satword_t                         real components clipped in this word
o_sts           out  tr_sts_t                          drop pulse and count, NCO period, tone and its valid
==============  ===  ================================  ================================================

The unit is in reset while ``i_rst_n`` or ``i_dp_rst_n`` is low.

1.2 Constants
-------------

The constants of the unit are given in the following table. Positions and
periods are in samples of one polarization.

================  ======================  ===============================================
Constant          Value                   Meaning
================  ======================  ===============================================
TAPS              16                      interpolator taps
ORDER             3                       polynomial order in mu
MU_BITS           8                       fractional delay code
COEF_FRAC         8                       fractional bits of a coefficient (10-bit signed)
DELAY             9                       window offset in samples (TAPS/2 + 1)
LANES             S + 2                   symbols an input word can yield
BACKLOG           S + 3                   symbols the gearbox holds between words
QUEUE             2S + 3                  BACKLOG + S
PERIOD_MIN        ceil(P 2^28 / LANES)    smallest NCO period, Q4.28
PERIOD_MAX        floor(P 2^28 / (S-2))   largest NCO period, Q4.28
LOOP_DELAY        9                       words from a measured error to its period
L_ANGLE           5                       clocks from the tone to its angle
TONE_DEPTH        16                      angles the tone queue holds
INTEG_MAX         2^28                    integrator bound, units of 2^-36 sample
GAIN              round(2^23 / (7 S))     error scale, see section 6.3
================  ======================  ===============================================

The values that depend on the build are given in the following table.

=====  ===  =====  =======  ============  ============  =======  =======
N      S    LANES  BACKLOG  PERIOD_MIN    PERIOD_MAX    GAIN     Latency
=====  ===  =====  =======  ============  ============  =======  =======
64     28   30     31       0x11111112    0x13B13B13    42799    11
256    112  114    115      0x11F7047E    0x129E4129    10700    11
448    196  198    199      0x1219DBCD    0x127966ED    6114     11
=====  ===  =====  =======  ============  ============  =======  =======

2 Timing NCO
============

2.1 Settings
------------

The unit keeps an active copy of its settings and an NCO period T (Q4.28) and
position u (units of 2^-32 sample). While the datapath is in reset the active
copy and the epoch are taken from ``i_cfg`` and ``i_epoch`` on every clock,
and the NCO is loaded. The NCO load goes on for 3 clocks after the release,
so T and u hold the settings of the last clock in reset, the same settings
as the active copy. Out of reset the active copy is taken from ``i_cfg``
when a valid word arrives whose ``i_side.epoch`` differs from the active
epoch, and that word is processed with it. If its PRESET bit is set the NCO
is loaded as well. Otherwise T and u are kept. A load sets

.. code-block:: text

   T = min(max(period, PERIOD_MIN), PERIOD_MAX)
   u = phase + 2^(31 - MU_BITS)

The added half step of the fractional delay code makes the truncations of
section 2.2 round to the nearest code. ``o_sts.period`` shows T. In reset T
follows a change of ``i_cfg.period`` after 4 clocks, so a period committed
while the datapath is in reset can be read back 5 clocks after the commit.

The per-lane multiples of the period are formed from ``i_cfg`` in a 3-stage
pipeline. ``i_cfg`` must therefore be stable for the 3 clocks before a word of
a new epoch arrives, and no word may arrive in the 3 clocks after the release.
The register side meets both, since a commit and the first word after a
release reach the unit through the whole dispersion compensator.

2.2 Symbol positions
--------------------

The samples of a polarization are numbered in the order of the valid words
since the datapath left reset, sample i of word m being sample mP + i.
Samples before word 0 are zero. Word m offers the window of positions
mP - DELAY to mP + P - DELAY, and the NCO position u is the position of the
next symbol relative to the start of that window.

For every lane i = 0 to LANES the NCO forms

.. code-block:: text

   r(i) = u + 16 i T - P 2^32

in units of 2^-32 sample. Lane i holds a symbol of the word if r(i) < 0. The
lanes that hold a symbol are a prefix, lanes 0 to c - 1, and c is the number
of symbols of the word. After the word the position becomes u = r(c), which
lies in [0, 16 T). The clamp of T to PERIOD_MIN ensures r(LANES) >= 0, so c
is at most LANES.

Symbol i of the word has two sampling instants, r(i) for the on-time
interpolant and r2(i) = r(i) + 8 T for the one half a symbol later. For an
instant r, the basepoint is the window index

.. code-block:: text

   n  = floor(r / 2^32) + P           (0 to P - 1 on time, 0 to P half a symbol later)
   mu = floor(r / 2^(32 - MU_BITS)) mod 2^MU_BITS

and the interpolant is taken at window index n + mu / 2^MU_BITS, that is at
sample mP - DELAY + n of the stream plus the fraction. At 8/7 samples per
symbol a word yields S - 1, S or S + 1 symbols, and exactly S on the long run.
After a load at word m0 with phase f, symbol j of the stream lies at sample
m0 P - DELAY + (f + 2^(31 - MU_BITS)) 2^-32 + j T 2^-28, within the
resolution of the code.

The default period 0x12492492 is 8/7 in Q4.28 rounded to nearest
(8/7 x 2^28 = 306783378.29), which is 1.1e-9 of a sample short. With the
loop frozen at that period and full duty, the symbol rate is 9.3e-10 above
the limit, and the gearbox gains one symbol about every 1/(9.3e-10 S) words
(5.5 million at N = 448). A frozen run at full duty that long needs a period
one LSB above the default. The running loop removes the difference.

With the loop running, T is replaced for each word by the loop period of
section 6.4, and the rules above hold with that period.

3 Interpolator
==============

3.1 Coefficients
----------------

The interpolant at basepoint n and fractional delay mu uses the 16 samples
x(j) = h(n + P - DELAY - 7 + j), j = 0 to 15, where h is the history of the
previous and the current word of the polarization (2P samples, index 0 the
earliest sample of the previous word). Tap 7 is the basepoint. With
m = mu - 1/2 the interpolator is a cubic in m with symmetric coefficients:

.. code-block:: text

   y = sum over p = 0..3 of m^p sum over j = 0..7 of c(p, j) (x(j) + (-1)^p x(15 - j))

The coefficients c(p, j) are fitted by least squares to the ideal delay
exp(j 2 pi f mu) over 1000 frequencies f = (i + 0.5) / 2000 and 128 values
m = (r + 0.5) / 128 - 1/2, weighted by the raised-cosine power spectrum of
the signal (roll-off 0.1, 8/7 samples per symbol, zero above 0.48125 of the
sample rate). They are quantized in two steps, first as
F(p, j) = floor(c(p, j) 2^12 + 0.5) and then as A(p, j) = rs(F(p, j), 4),
which is how the word-length study (architecture, section 11) narrows them.
The 10-bit integer coefficients are given in the following table. They are
generated into a constant package, whose generator refuses any value near a
rounding tie of the first step. Note that A(3, 0) is -1, where a single
rounding of c(3, 0) 2^8 = -1.53 would give -2.

=====  ======  ======  ======  ======  ======  ======  ======  ======
p      j = 0   1       2       3       4       5       6       7
=====  ======  ======  ======  ======  ======  ======  ======  ======
0      -4      6       -9      13      -19     29      -52     162
1      0       -1      1       -3      5       -11     34      -323
2      15      -24     36      -53     78      -121    213     -139
3      -1      3       -6      11      -21     46      -137    272
=====  ======  ======  ======  ======  ======  ======  ======  ======

3.2 Arithmetic
--------------

Each real part of each polarization and each interpolant is computed on its
own, in exact integers. With rs(x, k) = floor((x + 2^(k-1)) / 2^k), the
package function ``round_shift``:

.. code-block:: text

   e(j) = x(j) + x(15 - j),   o(j) = x(j) - x(15 - j)              j = 0..7
   v(p) = rs(sum over j of A(p, j) e(j), 5)                         p = 0, 2
   v(p) = rs(sum over j of A(p, j) o(j), 5)                         p = 1, 3
   M    = mu - 128                                                  -128 to 127
   a3   = v(3)
   a(p) = rs(a(p+1) M, 8) + v(p)                                    p = 2, 1, 0
   y    = saturate(rs(a0, 5), 8)

So v(p) carries 3 fractional bits, and M / 256 is m. The largest magnitude
of any v(p) or a(p) is below 2^15, so no value wraps. The result y is a
W_INTERP-bit sample (``cinterp_t``, W_INTERP = 8). It keeps the range of the
WE-bit input and drops its two low bits, so one LSB of y is four LSBs of the
input. Every real part that the saturation changes counts once in
``o_sat``.

3.3 Measured error
------------------

The error is measured on a periodic band-limited test signal of 8192 samples
with the raised-cosine power spectrum of section 3.1 and an RMS of 110 per
real part, rounded to integers as the input. For each mu code the
interpolants of the specified arithmetic at every basepoint are compared with
the ideal band-limited value of the unrounded signal at n + mu / 256. The
ratio of the error power to the signal power is given in the following table
for every 16th code, with y taken back to the input scale. It includes the
rounding of the coefficients and of the 8-bit output. The worst is -31.44 dB
(code 132), so the margin to the required -30 dB is at least 1.4 dB at every
code. ``make test-tr_unit`` measures all 256 codes and fails if any ratio is
above -30 dB.

======  ======  ==========  ======  ======  ==========
Code    mu      Error (dB)  Code    mu      Error (dB)
======  ======  ==========  ======  ======  ==========
0       0.0000  -36.12      128     0.5000  -31.45
16      0.0625  -37.98      144     0.5625  -31.62
32      0.1250  -36.38      160     0.6250  -32.08
48      0.1875  -34.86      176     0.6875  -32.93
64      0.2500  -33.81      192     0.7500  -33.82
80      0.3125  -32.81      208     0.8125  -35.03
96      0.3750  -32.21      224     0.8750  -36.37
112     0.4375  -31.72      240     0.9375  -38.30
======  ======  ==========  ======  ======  ==========

The rounding of the sampling instant to the code adds a timing error of at
most 2^-9 sample, which is not part of the table. At the RMS frequency of the
signal (0.253 of the sample rate) it gives -50 dB for the largest rounding and
-55 dB averaged over a uniform rounding error.

4 Symbol gearbox
================

4.1 Emission
------------

The symbols of the lanes reach the gearbox together, lane 0 first. The
gearbox holds b symbols (0 to BACKLOG) of both polarizations in order. On
every clock, with c the symbols arriving (0 without an arriving word):

.. code-block:: text

   a     = min(c, QUEUE - b)          symbols taken, in lane order
   total = b + a
   if total >= S:  emit the S oldest symbols,  b = total - S
   else:           b = total

The gearbox emits whenever it holds S symbols, whether or not a word
arrives, so after a clock with b >= S it emits again from the backlog alone.
Output symbol s of a word is the s-th oldest symbol, and its two interpolants
of polarization p are ``o_data[p][s][0]`` (on time) and ``o_data[p][s][1]``.

4.2 Overflow
------------

If a is less than c, the last c - a symbols of the arriving word are
dropped. ``o_sts.drop`` is then set for one clock, the clock after the word
reaches the gearbox, with ``o_sts.drop_count`` = c - a, and both are zero on
every other clock. The symbols held are kept, and the output stays in order.
Within the symbol rate limit b stays below S after each emission, and BACKLOG
leaves room for 4 symbols of loop wander beyond it.

4.3 Sideband and saturation count
---------------------------------

Every symbol carries the sideband of its input word. ``o_side`` is the
sideband of symbol S - 1 of the output word, the newest symbol in it.
``o_sat`` is the number of real components clipped in the interpolants of
the S symbols of the output word, over both polarizations (0 to 8S). Clipped
components of dropped symbols are not counted.

5 Timing detector
=================

Once per valid spectrum the detector forms

.. code-block:: text

   Z = sum over pol, sum over k = bin_lo..bin_hi of X(k) conj(X((k + N/8) mod N))

in exact integers, with X(k) = re + j im of ``i_spec[pol][k]`` and bin_lo and
bin_hi of the active settings. Bins above N - 1 and an empty window
(bin_lo > bin_hi) give no term. The window is the one active in the clock in
which the spectrum arrives, so a change reaches the detector with the first
data word of its epoch. ``o_sts.tone`` is Z in a block-floating format:

.. code-block:: text

   e     = smallest e >= 0 with both floor(Re Z / 2^e) and floor(Im Z / 2^e) in -4096 .. 4095
   tone  = {e[5:0], Im[12:0], Re[12:0]}       Re = floor(Re Z / 2^e), Im likewise

Bits 31:26 hold e, bits 25:13 the imaginary part and bits 12:0 the real
part, both in two's complement. The angle of the tone is the clock phase, and
Z = (Re + j Im) 2^e within the truncation. The tone of a spectrum that
arrives in clock t is shown from clock t + L_TED on and held until the next,
with L_TED = 4 + ceil(ceil(log2(2N)) / 3), which is 7 at N = 64 and 256 and 8
at N = 448. It is zero after reset.
``o_sts.tone_valid`` is set in clock t + L_TED for one clock.

6 Timing loop
=============

6.1 Operation
-------------

The loop compares the symbol phase that the tone measures in every block with
the phase at which the NCO places the symbols of the matching word, and
steers the NCO period with a proportional-integral filter. Phase is never
set directly, so the NCO position stays inside one period and the lane
ranges of section 2.2 hold. A constant sampling-clock offset is removed by
the integrator with no standing phase error.

Block m of the weighted spectrum covers the CDC output samples
(m - 1)P to mP + P - 1, and its tone is paired with word m, which holds
samples mP to mP + P - 1. The processing of one word is shown in the
following table, with every step taken once per input word.

======  ===============================================================
Word    Step
======  ===============================================================
m       the word pops the oldest angle of the queue, the NCO position
        u(m) of the word is taken
m + 1   phase error e(m)
m + 2   scaled error g(m) = e(m) GAIN
m + 3   proportional and integral terms, shifted by KP and KI
m + 4   integrator update
m + 5   filter sum
m + 6   clamp to the period range, loop offset d
m + 7   lane multiples of d, first stage
m + 8   lane multiples of d, second stage
m + 9   the NCO uses T = T_base + d for this word and every later one
        until the next update
======  ===============================================================

The loop stages move only with valid words, so the loop delay is exactly
LOOP_DELAY = 9 words at every gap pattern. An error measured at word m
first changes the period of word m + 9, and so the position u(m + 10).

6.2 Tone angle and queue
------------------------

``o_sts.tone_valid`` is set for one clock, in the clock in which a new tone is
first shown (clock t + L_TED of section 5). L_ANGLE clocks later the angle
of the tone is placed in the tone queue. The angle is

.. code-block:: text

   theta = atan2(Im, Re) / (2 pi)      turns, in [-1/2, 1/2)

computed from the 13-bit fields of the tone (the exponent does not change
it) as a signed Q0.16 value. Its error is at most 4 LSB (6e-5 turn) when the
exponent field is not zero, which puts one of the fields at 2048 or more in
magnitude, and at most 64 LSB for smaller tones. A tone with Re = Im = 0 has
no angle and is queued as empty.

A valid input word pops the oldest entry of the queue in its own clock. An
angle queued in clock c can be popped by a word in clock c or later. A word
that finds the queue empty, or pops an empty entry, makes no update. When
the queue holds TONE_DEPTH entries a new angle is discarded. In the
subsystem the spectrum of block m reaches the unit L_IFFT + 2 clocks before
word m (14, 17 and 18 clocks at N = 64, 256 and 448), which is at least the
L_TED + L_ANGLE (12, 12 and 13) that the pairing needs. The queue then holds
at most 6 angles. A testbench that drives the unit alone must keep the same
order, with the spectrum of a block at least L_TED + L_ANGLE clocks ahead of
its word.

6.3 Phase error
---------------

With t0 the time of a transmitted symbol in samples from the first sample of
the block, the tone angle is theta = -t0 / T0 modulo 1, where T0 = 8/7 is the
nominal period, for a real symmetric pulse such as the raised cosine. The
NCO places the on-time instant of a symbol of word m at P - DELAY +
u(m) 2^-32 - 2^-9 samples from the first sample of block m, where the last
term is the half code added by a load (section 2.1). Because P is a whole
number of nominal periods, the error in turns of a nominal symbol is

.. code-block:: text

   e(m) = wrap(-theta + 7 DELAY / 8 + 7 2^-9 / 8 - 7 u(m) 2^-32 / 8)

where wrap(x) = x - round(x) lies in [-1/2, 1/2). A positive error means
that the transmitted symbols lie later than the NCO instants. The hardware
forms it in Q0.16, which is exact up to the truncation of u to 2^-16
sample:

.. code-block:: text

   U    = floor(u(m) / 2^16)
   e    = (-8080 - theta16 - U + floor(U / 8)) mod 2^16, as signed

where theta16 is the Q0.16 angle and -8080 = (7/8 - 1) 2^16 + 112 is the sum
of the two constant terms modulo one turn. The use of the nominal period
instead of T for the conversion to turns gives a gain error equal to the
relative period offset (1e-4 at 100 ppm) and a step of the same size at the
wrap, both without effect on the loop.

The scaled error is g = e GAIN, a signed value in units of 2^-36 sample per
symbol, with GAIN = round(2^23 / (7 S)). A period change of g 2^-36 over the
S symbols of a word moves the NCO by e turns of a nominal symbol, so the
gains below are per word and the same at every N.

6.4 Loop filter
---------------

With KP and KI the shifts of the active TR_CTRL, the filter forms, once per
word that carries an update,

.. code-block:: text

   p = floor(g / 2^KP)
   I = min(max(I + floor(g / 2^KI), -INTEG_MAX), INTEG_MAX)
   s = I + p
   d = min(max(s, LO), HI)
   T = T_base + floor(d / 2^8)

with LO = (PERIOD_MIN - T_base) 2^8 and HI = (PERIOD_MAX - T_base) 2^8. A
word without an update gives p = 0 and keeps I, so s = I. The integrator I
is a signed 30-bit value in units of 2^-36 sample per symbol (Q4.36). It
saturates at +-2^28 (+-2^-8 sample per symbol, +-3400 ppm of the nominal
period) and never wraps. T_base is the period of the last load (section
2.1). ``o_sts.period`` shows T_base + d of the last word stage, from the
clock after it changes, so it is the period of the next word. KP and KI are
those of the settings active when the update reaches the gain stage (word
m + 3).

While both polarizations are locked (both bits of ``i_acq.lock`` set), the
filter uses the tracking shifts KP + 1 and KI + 1 in place of KP and KI. The
lock level of the clock in which the update reaches the gain stage decides,
as for the settings. The tracking shifts are 5-bit values, so they never
saturate. I is kept across the change, which therefore moves the period
only by the change of p. A loss of lock or a restart returns the filter to
the register shifts.

6.5 Loop response
-----------------

With the error in turns, the filter adds 2^-KP e to the NCO phase through
the period of one word and 2^-KI e to its phase step per word, both
LOOP_DELAY words later. The open-loop response from error to NCO phase is

.. code-block:: text

   L(z) = z^-9 (kp + ki z / (z - 1)) / (z - 1),     kp = 2^-KP,  ki = 2^-KI

and the closed-loop poles are the roots of z^9 (z - 1)^2 + kp (z - 1) +
ki z. At the defaults (KP = 4, KI = 10) the largest pole radius is 0.979, so
the slowest mode decays by 1/e in 46 words. The gain crossover is at
0.065 rad per word, the phase margin is 41 degrees and the gain margin
7.8 dB. The largest pole radius, phase margin and gain margin for the range
of shifts are given in the following table. A dash marks an unstable loop.
KP below 3 is unstable for every KI.

====  =================  =================  =================  =================
KI    KP = 3             KP = 4             KP = 5             KP = 6
====  =================  =================  =================  =================
8     0.994, 6, 0.8      0.990, 9, 3.9      -                  -
9     0.986, 14, 1.7     0.961, 28, 6.9     0.993, 12, 9.9     -
10    0.992, 18, 2.1     0.979, 41, 7.8     0.986, 31, 12.9    0.997, 11, 15.9
11    0.996, 20, 2.3     0.991, 49, 8.1     0.981, 47, 13.8    0.994, 26, 18.9
12    0.998, 21, 2.3     0.996, 52, 8.3     0.988, 59, 14.1    0.992, 41, 19.8
13    0.999, 21, 2.4     0.998, 54, 8.4     0.995, 66, 14.3    0.991, 56, 20.2
14    1.000, 22, 2.4     0.999, 55, 8.4     0.998, 69, 14.4    0.994, 68, 20.3
====  =================  =================  =================  =================

Each cell gives the pole radius, the phase margin in degrees and the gain
margin in dB. KI below 8 is unstable for every KP. The recommended range is
KP = 4 to 6 with KI = 2 KP + 2 to 2 KP + 4.

The tracking shifts halve kp and ki. From the defaults they give KP = 5
and KI = 11, with a pole radius of 0.981 (1/e in 52 words), a phase margin
of 47 degrees and a gain margin of 13.8 dB. Shifts of KP + 1 and KI + 2
would keep ki / kp^2 and lower the timing noise further, but they leave
0.13 of a sinusoidal jitter at 1/1024 of the word rate, and the locked run
of ``tr_loop`` with jitter then falls to 19.0 dB against its floor of
20 dB.

6.6 Tracking
------------

The loop is of type 2, so a constant sampling-clock offset leaves no mean
phase error. The integrator covers +-3400 ppm, and the period clamp allows
the range of section 1.2, so a sampling-clock offset of +-100 ppm is within
range at every N. An offset for which the sampling clock is slow raises the
symbol rate per word, and the input duty must then keep the mean symbol rate
within S per clock (section 4.2).

At the default gains the loop tracks sinusoidal timing jitter of 0.25 symbol
peak at a frequency of 1/1024 of the word rate (about 300 kHz at N = 448 and
95.7 % duty) with a residual of \|1 / (1 + L)\| = 0.037 of the amplitude, that
is 0.0093 symbol peak. The residual is 0.13 of the amplitude at 1/512 and
0.41 at 1/256 of the word rate. With the tracking shifts of a locked
receiver the residual is 0.077 of the amplitude at 1/1024, 0.30 at 1/512
and 0.94 at 1/256 of the word rate. The detector noise adds to these figures.

The clock tone is carried only by the bins k whose pair k + N/8 also lies in
the occupied band, so TR_BINS should select k from ceil(0.39375 N) to
floor(0.48125 N), that is 26 to 30 at N = 64, 101 to 123 at N = 256 and 177
to 215 at N = 448. The other bins add noise only. With the whole window at
N = 64 the angle of a single block is close to uniform and the loop does
not lock. Note also that a block of N samples has a bias that depends on the
position of the symbols within the block. At N = 64 it reaches 0.04 turn
with the window above, and it sweeps at the rate of the clock offset, so the
loop follows it as a timing error of that size.

6.7 Freeze, preset and acquisition control
------------------------------------------

A word carries an update when all of the following hold: it popped a
non-empty angle, FREEZE is clear in its active settings and ``i_acq.run`` is
set in its clock. Otherwise the loop is held: the
word makes no update, p is zero and I keeps its value. When a hold begins
the updates already in the pipeline still complete, and LOOP_DELAY words
later T = T_base + floor(min(max(I, LO), HI) / 2^8) and stays there.

A load empties the loop pipeline and zeroes I and d, so the word that loads
and the words after it use T_base, and the first update is the one measured
at that word. A load is one of the following:

* the datapath reset, which loads from ``i_cfg`` on every clock;
* the first word of an epoch with PRESET set, which loads T_base and u from
  the pending settings as in section 2.1;
* the first word after a clock with ``i_acq.restart`` set, which keeps
  T_base and loads u from the PHASE of the active settings.

A restart therefore returns the NCO to the period of the last load and the
programmed phase and zeroes the integrator. FREEZE together with PRESET
gives a fixed period and phase, as in the register description of TR_CTRL.
``i_acq.lock`` and ``i_acq.lock_loss`` are not used by the unit.

7 Timing
========

7.1 Latency
-----------

The latency is 11 clocks at every size. It is counted from the clock in
which an input word is valid to the clock in which the output word whose
newest symbol came from that word is valid, whenever the gearbox held fewer
than S symbols before the word arrived. That holds at full duty within the
symbol rate limit. When the gearbox held S or more, it emits from its backlog
first, and the word's symbols leave one or more clocks later.

7.2 Pipeline
------------

The register stages are listed in the following table.

=======  ===================================================================
Stage    Content
=======  ===================================================================
1        history, settings load, NCO lane positions and count
2        tap selection and pre-add e(j), o(j)
3        half sums of the coefficient products, rounding constant
4        v(p)
5-7      Horner steps, one multiply-add each
8        rounding, saturation, clip count of the symbol
9        gearbox
10-11    output, saturation count in two adder-tree stages
=======  ===================================================================

The NCO closes its loop (u to r(i) to the count and r(c)) through one
register in stage 1. The per-lane multiples 16 i T and 16 i T + 8 T are
formed from the pending period in three stages outside the data path. The
multiples 16 i d and 16 i d + 8 d of the loop offset are formed in the last
two loop stages and added in stage 1, so the instants are the sum of three
terms. The basepoints leave stage 1 decoded, one line per window slice,
because each line drives the tap multiplexers of all four channels of a
lane. Stages 1 to 8 and the loop stages move only with a valid word. The
tone angle, the gearbox and the output stages run on every clock.

8 Reset
=======

The datapath reset zeroes the history, empties the gearbox and the
pipelines, clears the tone, empties the tone queue and the loop pipeline,
zeroes the integrator and loads the settings and the NCO as in section 2.1. Nothing that entered before or during reset leaves the unit. Data
registers of the lanes are loaded only with valid words and are not reset.

9 Checks
========

The unit carries the following assertions.

* The gearbox holds at most BACKLOG symbols, and the symbols emitted plus
  those dropped plus those held equal the symbols arrived.
* Symbols leave in order, none lost or repeated except counted drops
  (checked with a sequence number carried in simulation).
* ``o_valid`` is set only when the gearbox held at least S symbols.
* The lane count of a word is at most LANES and the lanes with a symbol are a
  prefix.
* No unknown value leaves with a valid word, a drop pulse or a tone.
* The integrator stays within +-INTEG_MAX and changes only at a word that
  carries an update, and the loop offset keeps T within PERIOD_MIN to
  PERIOD_MAX.
* The tone queue neither overflows in the subsystem nor pops when empty.

10 Verification
===============

The unit test ``tr_unit`` runs at N = 64 in both simulators from a random
initial state, with ``i_acq.run`` low so that the loop is held. Its generator
writes the stimulus, runs a model written from this specification and
measures the interpolation error of section 3.3. The testbench compares every
output word (data, sideband, clip count and clock), every drop pulse and
count, the tone and its valid flag for every spectrum and the NCO period
after every word with the model. The four runs are listed in the following
table.

=====  ===========  ==========================================================
Seed   Scenario     Content
=====  ===========  ==========================================================
1      interp       period 1 + 37/256 at full duty, so every mu code occurs,
                    band-limited data, then a commit with a new bin window
2      rate         exactly 8/7 at full duty with full-scale data, slightly
                    slow at full duty, slightly fast with 22 of 23 clocks
                    valid, a commit without preset, a reset in mid-traffic
3      overflow     period below the limit at full duty, then 8/7 with gaps,
                    then a period below PERIOD_MIN (clamped)
4      gaps         one block of data replayed with seven gap patterns (none,
                    22 of 23, alternate, random at 95.7 % and 30 %, 5 of 12,
                    a list), each after a reset, with the same output words
=====  ===========  ==========================================================

Runs 1, 2 and 4 expect no drop, and run 3 expects the drops of the model.

The loop test ``tr_loop`` runs at N = 64 in both simulators. Its generator
builds a dual-polarization 16-QAM channel with the raised-cosine pulse of
section 3.1, sampled with a known clock offset and the jitter of section
6.6, and feeds each spectrum SPEC_LEAD = 13 clocks ahead of its word, as in
the subsystem. The bin window is that of section 6.6 and the gains are the
defaults. The expected figures come from the channel only, except the bound
on the period spread of run 4, which comes from a linear model of the loop
with white detector noise (a ratio of 0.49 for the tracking shifts). The
symbol SNR is that of the on-time interpolants against the transmitted symbols, at the
alignment and complex scale that fit best, in windows of 128 output words.
A timing error of t symbols costs (2 pi 0.289 t)^2 of the signal with this
pulse, so the floor of 20 dB allows an RMS timing error of 0.055 symbol with
every other impairment counted against it. The five runs are listed in the
following table.

=====  ===========  ==========================================================
Seed   Scenario     Checks
=====  ===========  ==========================================================
1      +100 ppm     full duty, 3072 words from reset with the loop running.
                    No drop, every window from word 1024 on at 20 dB or more
                    with one alignment, mean period over words 1024 to 3071
                    within 10 ppm of the channel
2      -100 ppm     as run 1, with one gap every 256 words, which keeps the
                    mean symbol rate within S per clock
3      control      +100 ppm. Frozen with a preset (period equal to the
                    preset), released by a commit (lock, SNR and mean period),
                    held by ``i_acq.run`` for 256 words (period constant),
                    restarted (base period for LOOP_DELAY words), and preset
                    while running (new period for LOOP_DELAY words, then
                    lock again)
4      locked       +100 ppm without jitter, 3072 words, both polarizations
                    locked from word 1536. No drop, every window from word
                    1792 on at 20 dB or more, mean period within 10 ppm, and
                    the RMS spread of the period over words 1792 to 3071 at
                    most 0.75 of that over words 768 to 1535
5      locked       -100 ppm with the jitter of section 6.6 and the gaps of
                    run 2, locked from clock 1536 of the run. No drop,
                    every window from word 1792 on at 20 dB or more, mean
                    period within 10 ppm
=====  ===========  ==========================================================

The results of ``make test-tr_loop`` are given in the following table. Both
simulators give the same figures.

=====  ===============  ==============  ============  =========================
Seed   Settled by word  Worst window    Mean period   Dropped symbols
=====  ===============  ==============  ============  =========================
1      128              21.6 dB         +0.5 ppm      0
2      512              21.4 dB         -1.0 ppm      0
3      not measured     21.9 dB         -4.0 ppm      0
4      not measured     21.6 dB         +2.8 ppm      0
5      not measured     20.2 dB         -8.5 ppm      0
=====  ===============  ==============  ============  =========================

In run 4 the period spread falls from 40,974 to 23,386 (in units of 2^-28
sample) when the lock rises, a ratio of 0.57 against the bound of 0.75.
