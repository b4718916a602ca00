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

In this revision the NCO period and phase are preset by register and then
held. The detector is measured and reported but does not steer the NCO, and
the loop filter gains (KP, KI) and FREEZE have no effect.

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
i_rst_n         in   logic                             datapath reset, synchronous, active low
i_valid         in   logic                             input word valid
i_data          in   ce_t [NPOL-1:0][P-1:0]            CDC output word, sample 0 earliest
i_side          in   side_t                            sideband of the word
i_spec_valid    in   logic                             weighted spectrum valid
i_spec          in   cd_t [NPOL-1:0][N-1:0]            weighted spectrum, bin k at port k
i_cfg           in   tr_cfg_t                          pending settings
i_epoch         in   logic                             pending epoch, taken while in reset
o_valid         out  logic                             output word valid
o_data          out  ce_t [NPOL-1:0][S-1:0][1:0]       symbols, [p][s][0] on time, [p][s][1] T/2 later
o_side          out  side_t                            sideband of the word
o_sat           out  satword_t                         real components clipped in this word
o_sts           out  tr_sts_t                          drop pulse and count, NCO period, tone
==============  ===  ================================  ================================================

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
COEF_FRAC         12                      fractional bits of a coefficient
DELAY             9                       window offset in samples (TAPS/2 + 1)
LANES             S + 2                   symbols an input word can yield
BACKLOG           S + 3                   symbols the gearbox holds between words
QUEUE             2S + 3                  BACKLOG + S
PERIOD_MIN        ceil(P 2^28 / LANES)    smallest NCO period, Q4.28
PERIOD_MAX        floor(P 2^28 / (S-2))   largest NCO period, Q4.28
================  ======================  ===============================================

The values that depend on the build are given in the following table.

=====  ===  =====  =======  ============  ============  ============
N      S    LANES  BACKLOG  PERIOD_MIN    PERIOD_MAX    Latency
=====  ===  =====  =======  ============  ============  ============
64     28   30     31       0x11111112    0x13B13B13    11
256    112  114    115      0x11F7047E    0x129E4129    11
448    196  198    199      0x1219DBCD    0x127966ED    11
=====  ===  =====  =======  ============  ============  ============

2 Timing NCO
============

2.1 Settings
------------

The unit keeps an active copy of its settings and an NCO period T (Q4.28) and
position u (units of 2^-32 sample). While the datapath is in reset the active
copy and the epoch are taken from ``i_cfg`` and ``i_epoch`` on every clock,
and the NCO is loaded. Out of reset the active copy is taken from ``i_cfg``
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

``i_cfg`` must be stable for the 3 clocks before a word of a new epoch
arrives and before the reset is released, because the per-lane multiples of
the period are formed from it in a 3-stage pipeline. The register side meets
this, since a commit reaches the unit through the whole dispersion
compensator.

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

The default period 0x12492492 is 8/7 rounded down, 1.1e-9 of a sample short.
At full duty with that period the symbol rate is 9.3e-10 above the limit, and
the gearbox gains one symbol about every 1/(9.3e-10 S) words (5.5 million at
N = 448). The loop filter will remove this. With the period frozen, a run at
full duty that long needs a period one LSB above the default.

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
sample rate). They are quantized as A(p, j) = floor(c(p, j) 2^12 + 0.5). The
integer coefficients are given in the following table. They are generated
into a constant package, whose generator refuses any value near a rounding
tie.

=====  ======  ======  ======  ======  ======  ======  ======  ======
p      j = 0   1       2       3       4       5       6       7
=====  ======  ======  ======  ======  ======  ======  ======  ======
0      -57     91      -137    202     -300    464     -830    2593
1      6       -12     23      -42     81      -179    542     -5171
2      238     -381    576     -849    1254    -1936   3410    -2224
3      -24     49      -93     172     -333    732     -2200   4345
=====  ======  ======  ======  ======  ======  ======  ======  ======

3.2 Arithmetic
--------------

Each real part of each polarization and each interpolant is computed on its
own, in exact integers. With rs(x, k) = floor((x + 2^(k-1)) / 2^k), the
package function ``round_shift``:

.. code-block:: text

   e(j) = x(j) + x(15 - j),   o(j) = x(j) - x(15 - j)              j = 0..7
   v(p) = rs(sum over j of A(p, j) e(j), 9)                         p = 0, 2
   v(p) = rs(sum over j of A(p, j) o(j), 9)                         p = 1, 3
   M    = mu - 128                                                  -128 to 127
   a3   = v(3)
   a(p) = rs(a(p+1) M, 8) + v(p)                                    p = 2, 1, 0
   y    = saturate(rs(a0, 3), 10)

So v(p) carries 3 fractional bits, and M / 256 is m. The largest magnitude
of any v(p) or a(p) is below 2^15, so no value wraps. The result y is a WE-bit
sample, and every real part that the saturation changes counts once in
``o_sat``.

3.3 Measured error
------------------

The error is measured on a periodic band-limited test signal of 8192 samples
with the raised-cosine power spectrum of section 3.1 and an RMS of 110 per
real part, rounded to integers as the input. For each mu code the
interpolants of the specified arithmetic at every basepoint are compared with
the ideal band-limited value of the unrounded signal at n + mu / 256. The
ratio of the error power to the signal power is given in the following table
for every 16th code. The worst is -32.30 dB (codes 129 and 132), so the
margin to the required -30 dB is at least 2.3 dB at every code.
``make test-tr_unit`` measures all 256 codes and fails if any ratio is above
-30 dB.

======  ======  ==========  ======  ======  ==========
Code    mu      Error (dB)  Code    mu      Error (dB)
======  ======  ==========  ======  ======  ==========
0       0.0000  -38.72      128     0.5000  -32.32
16      0.0625  -44.36      144     0.5625  -32.52
32      0.1250  -39.73      160     0.6250  -33.10
48      0.1875  -36.97      176     0.6875  -34.04
64      0.2500  -35.26      192     0.7500  -35.32
80      0.3125  -34.04      208     0.8125  -36.95
96      0.3750  -33.12      224     0.8750  -39.72
112     0.4375  -32.51      240     0.9375  -44.31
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

6 Timing
========

6.1 Latency
-----------

The latency is 11 clocks at every size. It is counted from the clock in
which an input word is valid to the clock in which the output word whose
newest symbol came from that word is valid, whenever the gearbox held fewer
than S symbols before the word arrived. That holds at full duty within the
symbol rate limit. When the gearbox held S or more, it emits from its backlog
first, and the word's symbols leave one or more clocks later.

6.2 Pipeline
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
formed from the pending period in three stages outside the data path. Stages
1 to 8 move only with a valid word. The gearbox and the output stages run on
every clock.

7 Reset
=======

The datapath reset zeroes the history, empties the gearbox and the
pipelines, clears the tone and loads the settings and the NCO as in section
2.1. Nothing that entered before or during reset leaves the unit. Data
registers of the lanes are loaded only with valid words and are not reset.

8 Checks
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

9 Verification
==============

The unit test ``tr_unit`` runs at N = 64 in both simulators from a random
initial state. Its generator writes the stimulus, runs a model written from
this specification and measures the interpolation error of section 3.3.
The testbench compares every output word (data, sideband, clip count and
clock), every drop pulse and count, the tone of every spectrum and the NCO
period after every word with the model. The four runs are listed in the
following table.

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
