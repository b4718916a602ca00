===========================================
ib_cfo: carrier frequency offset removal
===========================================

1 Design
========

``ib_cfo`` removes the carrier frequency offset from both polarizations with
one phase NCO. The NCO gives every symbol position of a word its own phase,
a quarter-wave sine table turns the phase into a phasor, and each symbol is
multiplied by the conjugate phasor and requantized.

The frequency of the NCO is set by a feed-forward estimator. For each
polarization the estimator sums the fourth power of the differential product
y(k) y*(k-1) over pairs of adjacent lanes and over an interval of words, and
a CORDIC takes the angle of the sum. The angle of the sum over both
polarizations, divided by four, is the frequency estimate. The first estimate
after a restart is loaded into the NCO at gain 1, and a first-order loop
tracks after that.

The derotation is an array of S identical lanes, one per symbol position,
each derotating both polarizations of its symbol. The estimator is an array of
S/2 lanes, one per pair of symbols, whose word sums feed a shared part that
holds the accumulators, three CORDICs, the loop and the NCO. The estimator
works on the input of the unit, before the derotation, so it measures the
whole offset whatever the NCO holds.

1.1 Ports
---------

The ports are listed below. ``cfo_cfg_t``, ``acq_ctl_t`` and ``cfo_sts_t``
are defined in the register package.

===========  ===  ============================  ================================================
Port         Dir  Type                          Meaning
===========  ===  ============================  ================================================
i_clk        in   logic                         clock
i_rst_n      in   logic                         datapath reset, synchronous, active low
i_valid      in   logic                         input word valid
i_data       in   csym_t [NPOL-1:0][S-1:0]      symbols, index 0 earliest
i_side       in   side_t                        sideband of the word
i_cfg        in   cfo_cfg_t                     pending settings
i_epoch      in   logic                         pending epoch, taken while in reset
i_cma_met    in   logic                         pulse, equalizer first met its CMA threshold
i_singular   in   logic                         pulse, singularity reinitialization
i_acq        in   acq_ctl_t                     acquisition control (restart pulse, run)
o_valid      out  logic                         output word valid
o_data       out  csym_t [NPOL-1:0][S-1:0]      derotated symbols
o_side       out  side_t                        sideband of the word
o_sat        out  satword_t                     real components clipped in this word
o_sts        out  cfo_sts_t                     NCO frequency and estimates
===========  ===  ============================  ================================================

The status fields are listed below.

==============  ======  ==========================================================
Field           Width   Meaning
==============  ======  ==========================================================
freq            32      NCO frequency, turns per symbol, signed Q0.32
est_valid       1       pulse, est was written in this clock
est[p]          32      estimate of polarization p, turns per symbol, signed Q0.32
==============  ======  ==========================================================

2 NCO
=====

2.1 Formats
-----------

Phase and frequency are W_PHASE-bit (32-bit) words in turns. The phase is
unsigned Q0.32 and wraps modulo one turn. The frequency is signed Q0.32 in
turns per symbol, so the offset range of +/-2 GHz at 60 GBd (0.0333 turns
per symbol) is well inside it. All NCO arithmetic is modulo 2^32.

2.2 Phase of each symbol
------------------------

The NCO keeps a phase theta and a frequency w. For a valid word with
frequency w and start phase theta, the phase of symbol k (k = 0 to S - 1) is

.. code-block:: text

   phi(k) = (theta + k w) mod 2^32

and after the word the start phase becomes (theta + S w) mod 2^32. Words
that are not valid leave theta unchanged, so the phase runs on across gaps
exactly as across adjacent words. After reset theta is zero.

2.3 Frequency
-------------

The frequency changes only with a valid word, and the frequency of a word
applies to that word, both to its symbol phases and to the advance of theta
after it. The sources of a new frequency are given in the following table,
highest priority first. ``i_cfg`` is the pending copy, and the settings of a
word are those of the active copy after the word has loaded it (section 6).

==================================================  ==========================================
Event                                               Frequency
==================================================  ==========================================
Every clock while ``i_rst_n`` is low                ``i_cfg.freq`` if ``i_cfg.preset`` is 1,
                                                    else zero
First valid word after an ``i_acq.restart`` pulse   CFO_FREQ if PRESET is 1, else zero
Valid word whose epoch differs from the active      CFO_FREQ if PRESET is 1, else kept
epoch
Application word of the loop (section 4.2)          the loop target
Any other clock                                     kept
==================================================  ==========================================

``o_sts.freq`` is the current frequency.

3 Estimator
===========

3.1 Pairs and fourth power
--------------------------

The estimator works on the input words of the unit, polarization by
polarization. Pair j (j = 0 to S/2 - 1) of a word takes u = y(2j + 1) and
v = y(2j), the two symbols of lanes 2j + 1 and 2j, so every symbol is used
once. There are 14, 56 and 98 pairs at N = 64, 256 and 448. With round_shift
and saturate as in section 5.3 and exact integer products, each pair gives

.. code-block:: text

   zr = saturate(round_shift(ur vr + ui vi, 10), 14)
   zi = saturate(round_shift(ui vr - ur vi, 10), 14)
   wr = saturate(round_shift(zr zr - zi zi, 10), 16)
   wi = saturate(round_shift(2 zr zi, 10), 16)
   qr = saturate(round_shift(wr wr - wi wi, 10), 20)
   qi = saturate(round_shift(2 wr wi, 10), 20)

so z is the differential product, w its square and q its fourth power. The
word sum of a polarization is the exact sum of q over its pairs.

3.2 Intervals
-------------

The word sums are accumulated over intervals of L words, where L is 2^AVG
and AVG is taken as 5 when CFO_CTRL.AVG is below 5. The minimum of 32 words
gives the CORDIC time to finish before the result is needed (section 4.2).
The AVG of the first word of an interval sets its length.

After reset the first valid word starts interval 0. A restart (section 4.1)
makes the first valid word after the clock of the restart pulse start a new
interval 0, drops the partial sum, and numbers the following intervals 1, 2
and so on. A word presented in the clock of the pulse still belongs to the
old interval. A word that loads CFO_FREQ (section 2.3) starts a new
interval 0 itself.

The accumulator of each polarization holds the real and imaginary sums
Ar(p) and Ai(p) in 42-bit two's complement and saturates at the ends of that
range (it cannot reach them at N = 448 with AVG = 15). The combined sum is
A = A(0) + A(1) in 43 bits.

3.3 Angle
---------

At the end of every interval the angle of each of the three vectors A(0),
A(1) and A is taken by its own CORDIC, as follows.

1. Normalization. With m = max(\|Ar\|, \|Ai\|), a zero vector gives the
   angle 0. Otherwise let b be the bit length of m (2^(b-1) <= m < 2^b) and
   s = b - 16. For s > 0 both parts are shifted right arithmetically by s
   bits (floor), and for s < 0 they are shifted left by -s bits. The larger
   part then has a magnitude from 2^15 to 2^16.
2. Fold. If the real part x is negative, x and y are negated and the angle
   theta starts at -2^23 (half a turn), else at 0. Both parts are then shifted
   left by 3 guard bits.
3. Iterations i = 0 to 14. If y >= 0 then x, y and theta become
   x + (y >> i), y - (x >> i) and theta + T(i), else x - (y >> i),
   y + (x >> i) and theta - T(i). The shifts are arithmetic (floor), x and y
   are 22-bit signed, and theta is a 24-bit angle in turns that wraps modulo
   one turn.

The angle table is

.. code-block:: text

   T(i) = floor(2^24 atan(2^-i) / (2 pi) + 0.5),   i = 0 .. 14

and theta, read as a signed 24-bit value, is the angle of the vector in
turns from -1/2 to 1/2. The estimate is a quarter of it in turns per symbol,
signed Q0.32:

.. code-block:: text

   est = theta * 2^6        (from -1/8 to 1/8 turns per symbol)

The per-polarization estimates est(0) and est(1) come from A(0) and A(1) and
are reported in ``o_sts.est``, and ``o_sts.est_valid`` pulses when they are
written. The estimator runs and reports in every mode of the loop, hold
included, from the first interval after reset. The combined estimate E from
A is used by the loop. An interval cut short by a restart gives no estimate.

3.4 Accuracy
------------

The fourth-power sum of 16-QAM carries strong self-noise, so the accuracy is
set by the number of pairs averaged. For M pairs over both polarizations the
standard deviation of E is given in the following table. At N = 448 an
interval of 32 words holds M = 6272, which gives 155 MHz at 16 dB. The
figures come from the integer model of this section over 1000 intervals
(``dv/tests/cfo_common/cfo_accuracy.py``). The tests take four standard
deviations as their tolerance.

=========  =====================================
SNR        Standard deviation of E
=========  =====================================
12 dB      19 / sqrt(M) GHz
16 dB      12.5 / sqrt(M) GHz
20 dB      10 / sqrt(M) GHz
25 dB      8.5 / sqrt(M) GHz
=========  =====================================

4 Loop
======

4.1 Restart and modes
---------------------

The loop is in one of three modes: hold, load and track. The events that
change the mode are given in the following table.

=================================================  =========  ==========================================
Event                                              New mode   Also
=================================================  =========  ==========================================
Datapath reset                                     hold       NCO as in section 2.3
``i_cma_met`` pulse                                load       estimator restart
``i_singular`` pulse                               load       estimator restart
``i_acq.restart`` pulse                            hold       estimator restart, NCO back to its preset
Gain-1 load made (section 4.2)                     track
=================================================  =========  ==========================================

Until the first load the NCO therefore holds CFO_FREQ if CFO_CTRL.PRESET is
set, else zero. The sequencer restart does not load, because the equalizer
restarts with it and the polarizations are mixed until its next ``i_cma_met``
or ``i_singular`` pulse, which arms the load.

A restart pulse takes effect with the first valid word after the clock in
which it is asserted. That word starts interval 0 (section 3.2), sets the
mode and discards any target that waits for its application word. When both
kinds of pulse come between two valid words, the later one sets the mode,
and a sequencer restart in the same clock as an equalizer pulse gives hold.

4.2 Update
----------

The estimate E(k) of interval k is used at the last word of interval k + 1,
which is its update word, and the target it gives is applied from the first
word of interval k + 2, which is its application word. The update word takes
the following action, with the settings of that word and the frequency F of
the NCO.

===================================================  ================================================
Condition at the update word                         Target
===================================================  ================================================
CFO_CTRL.FREEZE set, or ``i_acq.run`` low            none, the mode is kept
mode load                                            E(k), and the mode becomes track
mode track                                           F + ((E(k) - F) >>> GAIN)
mode hold                                            none
===================================================  ================================================

The difference is formed in 33 bits and shifted arithmetically (floor), and
the target lies between F and E(k), so nothing wraps. GAIN is CFO_CTRL.GAIN
(0 to 15), and GAIN = 0 makes the tracking step a load. A frequency held by
FREEZE or by ``i_acq.run`` keeps the pending load for the next update word.
A valid word that loads CFO_FREQ (section 2.3) also restarts the estimator
and discards a waiting target, so no target formed from the old frequency
reaches the NCO. The mode is kept.

4.3 Pull-in and tracking
------------------------

A restart at the start of interval 0 puts the first estimate into the NCO at
the first word of interval 2, 2L words after the restart. At N = 448 with
AVG of 5 or less this is 64 words (12544 symbols per polarization).

The tracking loop is a first-order low-pass of the estimates with a time
constant of about 2^GAIN intervals, and has no steady-state error for a
constant offset. With mu = 2^-GAIN and sigma the standard deviation of one
estimate, the frequency error k intervals after the load has a standard
deviation of

.. code-block:: text

   sigma sqrt(mu / (2 - mu) + (1 - mu)^(2k))

Note that the first load alone does not bring the offset inside the range
that the phase search tracks without slips (Carrier phase recovery,
section 7, about 83 MHz). At N = 448, AVG = 5 and 16 dB the load misses it
in about 60 % of acquisitions. With GAIN = 2 the error falls to about
0.5 sigma (76 MHz) 4 intervals after the load, 192 words after the restart
in all, and to 0.38 sigma (59 MHz) in steady state. A 4-sigma margin in every
acquisition needs sigma below 21 MHz, which the fourth-power estimator cannot
reach inside the lock-time target, so a slip-free acquisition in every case
needs a second, finer frequency source.

5 Derotation
============

5.1 Sine table
--------------

The table has 2^8 + 1 = 257 entries of 12 bits:

.. code-block:: text

   T(i) = floor(2^11 sin(pi i / 512) + 0.5),   i = 0 .. 256

so T(0) = 0 and T(256) = 2048, which is 1.0. The table is a constant package
written by its generator script, which is kept beside the RTL.

5.2 Phasor
----------

The phase of a symbol is rounded to 10 bits,

.. code-block:: text

   m = floor((phi + 2^21) / 2^22) mod 1024

and split into the quadrant q = floor(m / 256) and the address a = m mod 256.
The phasor C + jS, an approximation of 2048 exp(j 2 pi m / 1024), is given
in the following table.

========  ============  ============
q         C             S
========  ============  ============
0         T(256 - a)    T(a)
1         -T(a)         T(256 - a)
2         -T(256 - a)   -T(a)
3         T(a)          -T(256 - a)
========  ============  ============

5.3 Product and requantization
------------------------------

For an input symbol x = xr + j xi of either polarization the output is
x exp(-j 2 pi phi), computed as

.. code-block:: text

   yr = saturate(round_shift(xr C + xi S, 11), 12)
   yi = saturate(round_shift(xi C - xr S, 11), 12)

with exact integer products and sums. round_shift(x, n) adds 2^(n-1) and
shifts right arithmetically by n bits, and saturate(x, n) clips to the range
of n-bit two's complement. Each clipped real part of the output counts once
in ``o_sat`` (0 to 4S per word). Because \|C + jS\| can exceed 2048 slightly
and a full-scale corner grows by up to sqrt(2) when it is rotated, saturation
is possible only near full scale. The estimator's saturations are not
counted in ``o_sat``.

6 Settings
==========

The unit keeps an active copy of its settings and an active epoch. While
``i_rst_n`` is low it copies the pending settings and takes ``i_epoch`` on
every clock. A valid word whose epoch differs from the active epoch loads the
pending settings and takes its epoch.

7 Timing
========

The latency of the derotation is 7 clocks at every N, within the budget
LAT_CFO of 10. ``o_valid`` is ``i_valid`` delayed by 7 clocks, and ``o_side``
is the sideband of the same word. The pipeline stages are listed below.

=====  ==================================================================
Clock  Stage
=====  ==================================================================
1      input register, start phase and frequency of the word
2      symbol phase theta + k w, rounded to the table index
3      table lookup and quadrant signs
4      real products, 12-bit by 13-bit
5      sums, shift, saturation
6      result hold
7      clip count and output register
=====  ==================================================================

The estimator runs beside the derotation from the input register. A word
reaches the accumulator 11 clocks after it enters the unit, and the estimates
are written 30 clocks after the last word of the interval entered. The
stages are listed below.

=========  ==================================================================
Clock      Stage
=========  ==================================================================
2          differential product z with its rounding offset
3          saturation of z
4          square w with its rounding offset
5          saturation of w
6          fourth power q with its rounding offset
7          saturation of q
8 to 10    adder tree over the pairs, three levels per stage
11         accumulation with saturation
12         combined sum of both polarizations
13         magnitudes and bit length
14         shift and fold
15 to 29   CORDIC iterations, one per clock
30         estimate register, ``o_sts.est_valid``
=========  ==================================================================

The loop is closed through registers. The difference E - F is registered on
every clock, the target is registered at the update word, and the NCO loads
it at the application word. An interval is at least 32 words and a word
takes at least one clock, so E(k) is written at least 2 clocks before its
update word, in time for the difference register.

8 Verification
==============

The unit tests are listed in the following table. Each compares the NCO
frequency of every word and every estimate with the integer model of
sections 3 and 4, and checks the frequency against the offset of the channel
(16-QAM at 16 dB SNR) with the tolerance of section 3.4.

=============================  ======  ===================================================
Make target                    N       Cases
=============================  ======  ===================================================
``make test-cfo_unit``         64      derotation, NCO continuity across gaps, presets
``make test-cfo_pullin``       64      0, +/-1 and +/-2 GHz, AVG 9, GAIN 3, gaps
``make test-cfo_pullin_n448``  448     0, +/-1 and +/-2 GHz, AVG 5, GAIN 4
``make test-cfo_loop``         64      FREEZE, run low, singularity and sequencer
                                       restarts, PRESET by commit and by reset,
                                       resets in mid-traffic, AVG below 5
``make test-cfo_launch45``     64      +/-2 GHz with a 45-degree launch until the
                                       CMA threshold (DR-16)
=============================  ======  ===================================================

The measured frequency errors at N = 448 are given below. The load is the
first word of interval 2 after the restart, 64 words after it, and the
tracked value is taken 24 intervals later (``make test-cfo_pullin_n448``).

==========  ================  ================  ===========================
Offset      Error at load     Error tracked     Tolerance (load, tracked)
==========  ================  ================  ===========================
0 GHz       -73 MHz           -21 MHz           631 MHz, 176 MHz
+1 GHz      41 MHz            42 MHz            631 MHz, 176 MHz
-1 GHz      -144 MHz          7 MHz             631 MHz, 176 MHz
+2 GHz      77 MHz            23 MHz            631 MHz, 176 MHz
-2 GHz      132 MHz           58 MHz            631 MHz, 176 MHz
==========  ================  ================  ===========================

9 Assertions
============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the NCO phase and frequency change only with a valid word, the phase
advances by S times the frequency of the word, the phase is zero after
reset, and no unknown value leaves with a valid word. The estimator checks
that its accumulators change only with a valid word and never wrap, that an
estimate is ready at every update word, and that the target lies between the
frequency and the estimate. Each lane checks that its phasor stays within 1.0
in magnitude per component.
