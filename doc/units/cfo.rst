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
polarizations, divided by four, is the frequency estimate. The averaging
starts when the sequencer reports the equalizer outputs separated
(``i_acq.cfo_run``). The first estimate after that start is loaded into the
NCO at gain 1, unless the phase search already shows the NCO to be right,
and a first-order loop tracks after that. Its gain starts at 1/2 after the
load and falls towards the tracking gain, a gear that stops as soon as the
phase search reports the residual inside its range. Once the loop tracks,
the phase search reports the unwrapped phase at the end of each of its
segments, and the phase advance over each word adds a fine step to the
frequency.

The same reports decide whether the NCO is right. Over blocks of words the
unit measures how far the reported phase departs from a straight line and
how fast it advances. A block with a small departure and a small advance
sets the keep level (``o_sts.keep``). At a start the load is skipped while
the keep level is set, so a loss of lock or a singularity reinitialization
does not throw away a right frequency.

The derotation is an array of S identical lanes, one per symbol position,
each derotating both polarizations of its symbol. The estimator is an array of
S/2 lanes, one per pair of symbols, whose word sums feed a shared part that
holds the accumulators, three CORDICs, the loop, the phase-search term and
the NCO. The estimator works on the input of the unit, before the
derotation, so it measures the whole offset whatever the NCO holds.

1.1 Ports
---------

The ports are listed below. ``cfo_cfg_t``, ``acq_ctl_t`` and ``cfo_sts_t``
are defined in the register package, ``cpr_phase_t`` in the phase-search
package.

===========  ===  ============================  ================================================
Port         Dir  Type                          Meaning
===========  ===  ============================  ================================================
i_clk        in   logic                         clock
i_rst_n      in   logic                         chip reset, synchronous, active low
i_dp_rst_n   in   logic                         datapath reset from the register side, synchronous, active low
i_valid      in   logic                         input word valid
i_data       in   csym_t [NPOL-1:0][S-1:0]      symbols, index 0 earliest
i_side       in   side_t                        sideband of the word
i_cfg        in   cfo_cfg_t                     pending settings
i_epoch      in   logic                         pending epoch, taken while in reset
i_cma_met    in   logic                         not used (section 4.1)
i_singular   in   logic                         pulse, singularity reinitialization
i_acq        in   acq_ctl_t                     acquisition control (restart, cfo_run, lock_loss)
i_phase      in   cpr_phase_t                   segment-end phases of the phase search (4.4)
o_valid      out  logic                         output word valid
o_data       out  csym_t [NPOL-1:0][S-1:0]      derotated symbols
o_side       out  side_t                        sideband of the word
o_sat        out  satword_t                     real components clipped in this word
o_sts        out  cfo_sts_t                     NCO frequency and estimates
===========  ===  ============================  ================================================

The unit is in reset while ``i_rst_n`` or ``i_dp_rst_n`` is low.

The status fields are listed below.

==============  ======  ==========================================================
Field           Width   Meaning
==============  ======  ==========================================================
freq            32      NCO frequency, turns per symbol, signed Q0.32
keep            1       level, the last block of phase-search reports was in range
                        (section 4.6)
load_due        1       level, a gain-1 load is still to come (section 4.5)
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
per symbol) is well inside it. The phase is modulo 2^32. The frequency sums
of the tracking step and the phase-search step saturate at +/-2^29 (1/8 turn
per symbol, the range of the estimator), and loads are taken as they are.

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
Every clock in reset                                ``i_cfg.freq`` if ``i_cfg.preset`` is 1,
                                                    else zero
First valid word after an ``i_acq.restart`` pulse   kept after a loss of lock (section 4.1),
                                                    else CFO_FREQ if PRESET is 1, else zero
Application word of the loop (section 4.2)          E(k) at a load, F plus the step in track
Other valid word with a phase-search step waiting   F plus the step (section 4.4)
Any other clock                                     kept
==================================================  ==========================================

``o_sts.freq`` is the current frequency.

The preset is taken only while the datapath is in reset and at the first
valid word after an ``i_acq.restart`` pulse, which the sequencer sends at
the release and at every start of an acquisition. A word of a new epoch
loads the active copy of the settings, which that word and the following
words use, and does nothing else. A commit therefore never loads the NCO,
restarts the intervals or clears the target, the pending phase-search step
or the keep level. A commit that changes CFO_FREQ or PRESET while the
datapath runs takes effect at the first word after the next
``i_acq.restart`` pulse, and a commit of another unit's settings leaves a
tracking loop as it is. To apply a new preset at once the host commits it
and then restarts the acquisition (CTRL.ACQ_RESTART).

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

   zr = saturate(round_shift(ur vr + ui vi, 6), 14)
   zi = saturate(round_shift(ui vr - ur vi, 6), 14)
   wr = saturate(round_shift(zr zr - zi zi, 10), 16)
   wi = saturate(round_shift(2 zr zi, 10), 16)
   qr = saturate(round_shift(wr wr - wi wi, 10), 20)
   qi = saturate(round_shift(2 wr wi, 10), 20)

so z is the differential product, w its square and q its fourth power. The
first shift is 2 log2(SYM_UNIT) - 6, which puts z at 64 per squared grid unit
for any symbol width, so w, q and everything after them keep their scale.
The word sum of a polarization is the exact sum of q over its pairs.

3.2 Intervals
-------------

The word sums are accumulated over intervals of L words, where L is 2^AVG
and AVG is taken as AVG_MIN when CFO_CTRL.AVG is below AVG_MIN. AVG_MIN is
the smallest value of 5 or more for which an interval holds at least 6144
pairs over both polarizations (S 2^AVG_MIN >= 6144), as listed below. The
floor of 5 gives the CORDIC time to finish before the result is needed
(section 4.2). The pair floor keeps the error of the gain-1 load near
150 MHz at every build (section 3.4). The AVG of the first word of an
interval sets its length.

The minimum interval of each build is given in the following table.

=====  =====  ========  ============  =====================================
N      S      AVG_MIN   L (words)     Pairs M per interval, both polarizations
=====  =====  ========  ============  =====================================
64     28     8         256           7168
256    112    6         64            7168
448    196    5         32            6272
=====  =====  ========  ============  =====================================

After reset the first valid word starts interval 0. A restart or a start
(section 4.1) makes its word start a new interval 0, drops the partial sum,
and numbers the following intervals 1, 2 and so on. A word presented in the
clock of a restart or singularity pulse still belongs to the old interval. A
word of a new epoch continues the running interval.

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

At the reset AVG and 16 dB the interval of AVG_MIN gives a load error with a
standard deviation of 148 MHz at N = 64 and 256 and 158 MHz at N = 448 by
the table above, where intervals of 32 words gave 418 MHz at N = 64 and
209 MHz at N = 256. The spread and the tail of the load error at N = 448
are given in the following table (``dv/tests/cfo_common/cfo_load_study.py``,
1000 intervals of 32 words at a 1 GHz offset). The tail follows 2Q(x / sigma)
of a Gaussian error to within the count of the study. The loads beyond the
300 MHz that the phase search measures with the right sign are taken in by
the gear of section 4.2.

======  ======  ==============  ==============  ==============
SNR     Sigma   Beyond 160 MHz  Beyond 300 MHz  Largest
======  ======  ==============  ==============  ==============
13 dB   200     0.422           0.119           868 MHz
16 dB   153     0.284           0.055           479 MHz
======  ======  ==============  ==============  ==============

4 Loop
======

4.1 Restart, start and modes
----------------------------

The loop is in one of three modes: hold, load and track. A restart returns
it to hold. A start begins the averaging for a gain-1 load and sets mode
load. The events are given in the following table.

========================================================  =========  ==========================================
Event                                                     New mode   Also
========================================================  =========  ==========================================
Datapath reset                                            hold       NCO as in section 2.3, start armed
``i_acq.restart`` pulse                                   hold       estimator restart, NCO kept after a
                                                                     loss of lock, else back to its preset,
                                                                     start armed
``i_singular`` pulse                                      kept       start armed
``i_acq.cfo_run`` low                                     kept       start armed
Start: valid word with ``i_acq.cfo_run`` high while       load       estimator restart, keep decision
armed                                                                restart (section 4.6), gear cleared
Update word in mode load (section 4.2)                    track      gain-1 load, or none when kept
========================================================  =========  ==========================================

A pulse or a low ``i_acq.cfo_run`` arms the start in the clock after it, so
a word presented in the clock of a pulse still belongs to the old interval.
The start is taken by the first valid word with ``i_acq.cfo_run`` high, and
the arming is cleared by it. The sequencer raises ``i_acq.cfo_run`` once the
equalizer reports its outputs separated, so the averaging begins on
separated polarizations. A singularity reinitialization and a sequencer
restart therefore wait for ``i_acq.cfo_run``, which the sequencer holds low
until the outputs are separated again, or start on the next word if it
stays high. ``i_cma_met`` is not used, and frozen equalizer taps do not hold
the load back, because the start depends only on ``i_acq.cfo_run``.

A loss of lock (an ``i_acq.lock_loss`` pulse) is remembered until the first
valid word after the next ``i_acq.restart`` pulse. That word keeps the NCO
frequency instead of loading the preset, because the carrier has not
changed with the loss. This holds for a start from CTRL.AUTO_REACQ and for
the first CTRL.ACQ_RESTART after a loss alike. Every other restart loads
CFO_FREQ if CFO_CTRL.PRESET is set and zero otherwise, from the settings of
its word. Until the first load the NCO therefore holds that frequency. A
commit does not load the NCO (section 2.3).

The word of a restart starts interval 0 (section 3.2) and discards any
target that waits for its application word. When both a restart and a
start fall on one word the restart acts first, so the word loads or keeps
the NCO as above and then sets mode load.

4.2 Update
----------

The estimate E(k) of interval k is used at the last word of interval k + 1,
which is its update word, and the target it gives is applied from the first
word of interval k + 2, which is its application word. The update word takes
the first action of the following table whose condition holds, with the
settings of that word and the frequency F of the NCO.

===================================================  ================================================
Condition at the update word                         Target
===================================================  ================================================
CFO_CTRL.FREEZE set, or ``i_acq.cfo_run`` low        none, the mode is kept
mode load, keep level set and FINE not 0             none, the mode becomes track (kept)
mode load, guard passed (section 4.5)                E(k), the mode becomes track, the gear starts
mode load, guard refused                             none, the mode is kept
mode track                                           the step (E(k) - F) >>> G
mode hold                                            none
===================================================  ================================================

The difference is formed in 33 bits, shifted arithmetically (floor) and
saturated to 32 bits. The application word adds the step to the frequency
that the NCO holds then, so phase-search steps taken in between are kept.
F is the frequency of the clock before the update word, which misses a
phase-search step taken by the word just before it. A frequency held by
FREEZE or by ``i_acq.cfo_run`` keeps the pending load for the next update
word.

The shift G is GAIN (CFO_CTRL.GAIN, 0 to 15) except during the gear. With
CFO_CTRL.GEAR set and GAIN of 2 or more, a gain-1 load starts the gear with
a count n of 0. Each tracking update word in the gear counts n up by one
and uses the shift

.. code-block:: text

   G = bit length of n      (1 for n = 1, 2 for n = 2 and 3, 3 for n = 4 to 7)

so the steps are 1/2 once, 1/4 twice, 1/8 four times and so on, which
follows the running mean of the estimates since the load (a step of 1/n)
to within 9 % of its variance up to n = 15 and within 22 % beyond. The gear ends, and G is GAIN from
then on, at the first tracking update word at which the bit length of n
reaches GAIN or the keep level is set with FINE not 0. The update word at
which it ends already uses GAIN. Every start clears the gear, and a kept
NCO (the second row of the table) tracks at GAIN without a gear. GAIN = 0
makes every tracking step a load, and GAIN of 0 or 1 runs no gear.

4.3 Pull-in and tracking
------------------------

A start at the start of interval 0 puts the first estimate into the NCO at
the first word of interval 2, 2L words after the start, when the guard of
section 4.5 passes it and the NCO is not kept. At the reset AVG this is 512
words at N = 64, 128 at N = 256 and 64 at N = 448. Each refusal of the
guard delays the load by L words.

After the load the gear averages the following estimates into the
frequency. With sigma the standard deviation of one estimate, the error
after n gear updates has a standard deviation of about sigma / sqrt(n + 1),
so at N = 448 the 158 MHz of the load falls to 112 MHz one interval later
and to 79 MHz after three more, 192 words after the start, where the
phase-search term has not already taken it in. The gear stops
as soon as a block of the phase search is in range (section 4.6), so a
converged NCO takes at most the steps that fall before the first block
after the load. At N = 448 that is one step of 1/2, 32 words after the
load, with a standard deviation of sigma / 2 (79 MHz) and the right mean.
After the gear the tracking loop is a first-order low-pass of the
estimates with a time constant of about 2^GAIN intervals and no
steady-state error for a constant offset. With mu = 2^-GAIN, the frequency
error k intervals after the end of the gear has a standard deviation of

.. code-block:: text

   sigma sqrt(mu / (2 - mu) + (1 - mu)^(2k) e0)

where e0 is the error variance at the end of the gear in units of sigma^2.
The estimator alone does not bring the offset inside the range that the
phase search tracks without slips (Carrier phase recovery, section 7,
about 83 MHz), because a 4-sigma margin in every acquisition needs sigma
below 21 MHz. The phase-search term of section 4.4 takes the error from
the load and the gear down to the noise of the phase search.

The fraction of acquisitions whose error is still beyond 83 MHz at a given
word after the start is given in the following table, with and without the
gear, at full duty from a launch at 1.98 GHz. At 13 dB the load has a
standard deviation of 200 MHz (table of section 3.4). The figures come
from a float sketch of this section and of sections 4.4 and 4.6 over 2000
runs at N = 448 and 1000 runs at N = 64
(``dv/tests/cfo_common/cfo_gear_study.py``), which takes the gain of the
phase-search model against the residual at 16 dB for every SNR and a keep
level set by a block mean below 100 MHz. At N = 448 the gear shortens the tail by about one
interval. At N = 64 an interval of 256 words gives the phase-search term
time to take in most loads alone, and the gear changes little.

=====  ======  ========  ============  ==========
N      SNR     Word      Without gear  With gear
=====  ======  ========  ============  ==========
448    16 dB   138       0.547         0.364
448    16 dB   192       0.185         0.052
448    16 dB   256       0.049         0.001
448    13 dB   138       0.644         0.482
448    13 dB   192       0.290         0.144
448    13 dB   256       0.123         0.011
64     16 dB   768       0.045         0.070
64     16 dB   1024      0.005         0.001
=====  ======  ========  ============  ==========

4.4 Phase-search term
---------------------

The phase search reports, for every word and polarization, the unwrapped
phase of the last centre of each of its NSEG segments (Carrier phase
recovery, section 3.4), in units of 1/2048 turn. The unit keeps the last
phase of the previous report and forms, for each segment, the difference to
the phase before it, wrapped to -1024 to 1023. The sum of the NSEG
differences is the phase advance of the word, over exactly S symbols. With
the advances aX and aY of both polarizations the step is

.. code-block:: text

   step = ((aX + aY) * round(2^21 / S)) >>> (FINE + 1)

in Q0.32 turns per symbol, so that FINE = 0 would remove the whole measured
error at once. The shift by one more bit averages the two polarizations.
Steps are summed, with saturation at +/-2^29, into a pending step, which the
next valid word adds to the frequency unless that word loads the NCO
otherwise or applies a tracking step, in which case the pending step waits
for the following word.

The segment differences are taken, not the word difference, because a word
at N = 448 spans 392 symbols and a residual of 76 MHz already turns it by
half a turn. A segment of 28 symbols turns by half a turn at 1.07 GHz, far
beyond the range of the phase search. A cycle slip of the phase search is a
quarter-turn step of its unwrapped phase and adds 512 units to one
difference. At FINE = 6 this moves the frequency by 4.2 MHz at N = 64 and by
0.6 MHz at N = 448, which decays with the loop and stays well inside the range
that the phase search tracks.

The term runs only while the loop is in track, CFO_CTRL.FREEZE is clear,
``i_acq.cfo_run`` is high and FINE is not 0. Otherwise the reports are dropped and
the pending step is cleared. A valid word that loads the NCO (the first word
after a sequencer restart and the application word of a gain-1 load) clears the pending step. The reports of every word
derotated before it, of the word itself and of the next word are then
dropped, because their phases or their windows span the old frequency. The
unit counts the words between its input and the report to know how many
these are.

The step of word w first reaches the NCO D words later. At full duty D is 37
(7 clocks of derotation, 26 clocks to the report in the phase search and 4
clocks here), and gaps in the input only shorten it. With g = 2^-FINE the
frequency error e follows e(w + 1) = e(w) - g e(w - D), and the loop is stable
for FINE of 5 and above. The largest pole radius, the phase margin and the
gain margin are given in the following table for D = 38, which includes the
centring delay of the phase search at N = 64 (``fine_loop`` of the carrier
model).

======  ===========  ==============  ============  ==========================
FINE    Pole radius  Phase margin    Gain margin   1/e time
======  ===========  ==============  ============  ==========================
4       1.008        unstable        -3.7 dB       none
5       0.995        21 degrees      2.3 dB        204 words
6       0.983        56 degrees      8.3 dB        58 words
7       0.987        73 degrees      14.4 dB       78 words
8       0.995        81 degrees      20.4 dB       214 words
======  ===========  ==============  ============  ==========================

The reset value FINE = 6 gives the fastest settling, with a phase margin of
56 degrees and a gain margin of 8.3 dB. At D = 8, the delay at about a
quarter of full duty, the same setting has 82 degrees and 21.4 dB. A
frequency ramp of r per word leaves a lag of r 2^FINE, and a constant offset
leaves none.

The phase search measures the residual with a gain close to one up to about
160 MHz at 15 to 20 dB, and with a falling gain but the right sign up to
about 300 MHz (phase-search model on 16-QAM with AWGN, N = 64 and 448). A
residual beyond that gives reports of little or no mean, and only the
tracking of the estimator brings it back into range.

The tracking steps of the estimator disturb this term. Each moves the
frequency by about sigma 2^-GAIN, with sigma the standard deviation of one
estimate (section 3.4), and the term removes it with the time constant of
the table above. With intervals of L words the residual they leave is about

.. code-block:: text

   sigma 2^-GAIN / sqrt(1 - r^(2L))

with r the pole radius, which is 1.22 sigma 2^-GAIN at FINE = 6 and L = 32.
At GAIN = 4 and AVG = 5 this is 12 MHz at N = 448 and 16 dB, and 26 MHz at
N = 64 and 20 dB with intervals of 32 words. A larger GAIN lowers it in
proportion but slows the recovery of a load that falls outside the range of
the phase search. The interval of AVG_MIN (section 3.2) and the gear of
section 4.2 bound the load error, and the gear is stopped by the keep level
before its larger steps can disturb a converged term.

4.5 Load guard
--------------

With a 45-degree launch the equalizer can report its outputs separated
while one output is still partly mixed. The estimate of that output is then
wrong and pulls the combined estimate E with it. The gain-1 load is
therefore taken only when the estimates of the two polarizations agree.

The guard acts only when the NCO is not kept (section 4.2). At an update
word in mode load the gap g between est(0) and est(1) is taken
modulo 1/4 turn per symbol, the ambiguity of a fourth-power estimate, so g
is the 30-bit two's complement of est(0) - est(1). With A the AVG of the
interval that ends at the update word (AVG_MIN at least) and P = S/2 pairs per
word, the limit in Q0.32 turns per symbol is

.. code-block:: text

   G(A) = floor(K / isqrt(P 2^(A + 20))),   K = floor(2^42 * 53 / 60)

where isqrt is the integer square root (floor). G is 53 GHz / sqrt(P 2^A),
three standard deviations of est(0) - est(1) at 16 dB (section 3.4 with the
pairs of one polarization). The limits of each build are given in the
following table, where an AVG below AVG_MIN acts as AVG_MIN.

=====  ==========  ==========  ==========  ==========
N      AVG 5       AVG 6       AVG 8       AVG 9
=====  ==========  ==========  ==========  ==========
64     885 MHz     885 MHz     885 MHz     626 MHz
256    885 MHz     885 MHz     443 MHz     313 MHz
448    946 MHz     669 MHz     335 MHz     237 MHz
=====  ==========  ==========  ==========  ==========

The load is taken when \|g\| <= G(A). Otherwise the update word sets no
target, the mode stays load, the NCO keeps its frequency and the refusal is
counted. The next update word tries again with the next estimate. After
GUARD_WAIT = 8 refusals the next update word loads E(k) whatever the gap, so
the guard bounds the wait for a load at 8L words. A signal on one
polarization only is not acquired, because E then also sums the fourth powers
of the noise that the gain loop brings to signal level on the empty
polarization. Every restart and every start of section 4.1 clears the count. An update word held by FREEZE or by
``i_acq.cfo_run`` neither loads nor counts.

Estimates of separated polarizations fall outside the limit with a
probability of 4.8 % at 12 dB, 0.27 % at 16 dB and 0.02 % at 20 dB, each
such refusal costing L words. At N = 448 and AVG 5 a refusal costs 32
words of the lock-time budget and the full wait 256 words. A gap that stays inside the limit
by chance while an output is mixed still loads, and the singularity
reinitialization that follows loads again. Through the chain at N = 64 with
a 45-degree launch, 45 degrees between the polarizations and AVG 8, the
first loads were 2.25 GHz at +1.98 GHz and -1.86 GHz at -1.98 GHz, within
4 standard deviations of E (``make test-top_lock_launch45``).

The gap and its comparison with G are registered in the two clocks after
the estimates are written, beside the difference E - F, so they are ready
at the update word. G is a constant table of 16 entries, indexed by the AVG
of the running interval.

``o_sts.load_due`` tells the lock detector that the NCO may still step by a
gain-1 load. It is 1 while the start is armed or the mode is hold or load
(section 4.1), and 0 while FREEZE is set in the settings of the word or the
keep level is set with FINE not 0, because no load is then taken. It is
registered one clock after the state that it follows, so it falls in the
second clock after the update word that takes or skips the load.

4.6 Keep decision
-----------------

The keep decision tells whether the phase search tracks the residual of the
NCO, from its reports alone. It runs in every mode of the loop and with any
FINE. For a report with the segment differences d(p, i) of section 4.4
(i = 0 to NSEG - 1, wrapped to -1024 to 1023), the departure of each
segment from a straight line is

.. code-block:: text

   c(p, i) = min(|wrap(d(p, i) - d(p, i - 1))|, 511)

where d(p, -1) is the last difference of polarization p in the previous
report, blanked or not, and wrap takes the difference modulo 2048 to -1024 to 1023.
The reports are taken in blocks of B words, B being the smallest power of
two with NSEG B >= 64, so that every block holds NT = 2 NSEG B differences.
Over a block the unit sums C, the sum of every c(p, i), and A, the sum of
every d(p, i). At the end of the block the keep level is set when

.. code-block:: text

   C <= 96 NT   and   |A| <= 96 NT

and cleared otherwise, and it holds until the end of the next block. A
mean advance of 96 per segment of 28 symbols is a residual of 100 MHz. The
constants of each build are given in the following table.

=====  ====  ===  ====  ============
N      NSEG  B    NT    Limit 96 NT
=====  ====  ===  ====  ============
64     1     64   128   12288
256    4     16   128   12288
448    7     16   224   21504
=====  ====  ===  ====  ============

A phase search that follows the residual gives small, steady segment
differences, and its departure is the noise of its phase estimates. Beyond
its range the reported phase jumps by a random amount in every segment, and
the mean advance is close to zero, so the departure and not the advance
tells the two apart. The fraction of blocks that set the keep level,
through the bit-exact phase-search model on 16-QAM with AWGN, is given in
the following table (``dv/tests/cfo_common/cfo_keep_study.py``, 29 to 55
blocks per entry).

=====  ================  ==============  =========  ===================
N      SNR               0 to 83 MHz     120 MHz    160 MHz to 2 GHz
=====  ================  ==============  =========  ===================
64     12 dB             1.00            0.23       0.00
256    12 dB             1.00            0.13       0.00
448    12 dB             1.00            0.31       0.00
all    14, 16, 20 dB     1.00            0.00       0.00
=====  ================  ==============  =========  ===================

A restart, a start and every NCO load of section 4.4 clear the keep level,
drop the partial block, and drop the reports of
the words in flight with the blanking of section 4.4, so the first block
after them is formed from words derotated after them. A tracking step or a
phase-search step does not clear the level. Note that a start that is not
an NCO load also drops the reports in flight, because those words were
equalized before the outputs were reported separated.

With FINE not 0 the keep level skips the gain-1 load at an update word in
mode load and ends the gear (section 4.2). With FINE at 0 it is only
reported, because without the phase-search term a kept residual of up to
100 MHz would be left to the slow tracking. ``o_sts.keep`` is the level.

5 Derotation
============

5.1 Sine table
--------------

The table has 2^8 + 1 = 257 entries of 7 bits. Each is the 12-bit sine
rounded half up to the unit 64:

.. code-block:: text

   U(i) = floor(2^11 sin(pi i / 512) + 0.5)
   T(i) = floor((U(i) + 16) / 32),             i = 0 .. 256

so T(0) = 0 and T(256) = 64, which is 1.0. The 8-bit phasor was chosen with
this double rounding (Architecture, section 11). It differs from a single
rounding of 64 sin(pi i / 512) in six entries (i = 14, 32, 64, 102, 166 and
171), each one step higher. The table is a constant package written by its
generator script, which is kept beside the RTL.

5.2 Phasor
----------

The phase of a symbol is rounded to 10 bits,

.. code-block:: text

   m = floor((phi + 2^21) / 2^22) mod 1024

and split into the quadrant q = floor(m / 256) and the address a = m mod 256.
The phasor C + jS, an approximation of 64 exp(j 2 pi m / 1024), is given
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

   yr = saturate(round_shift(xr C + xi S, 6), 10)
   yi = saturate(round_shift(xi C - xr S, 6), 10)

with exact integer products and sums. round_shift(x, n) adds 2^(n-1) and
shifts right arithmetically by n bits, and saturate(x, n) clips to the range
of n-bit two's complement. Each clipped real part of the output counts once
in ``o_sat`` (0 to 4S per word). The magnitude \|C + jS\| lies between 63.41
and 64.66, so the rotation can scale a symbol by up to 1.03 %, and a part of
a full-scale corner grows by up to sqrt(2) when it is rotated. Saturation is
therefore possible only near full scale. No part of the phasor exceeds 64,
so each product fits in 17 bits. The estimator's saturations are not counted
in ``o_sat``.

6 Settings
==========

The settings are the fields of ``cfo_cfg_t`` listed below.

=========  =====  ==============================================================
Field      Bits   Meaning
=========  =====  ==============================================================
freeze     1      hold the loop and the phase-search term
preset     1      load ``freq`` into the NCO at a restart (section 2.3)
gear       1      gear the tracking step after a gain-1 load (section 4.2)
gain       4      tracking step shift GAIN (section 4.2)
avg        4      interval length 2^AVG words, AVG_MIN at least (section 3.2)
fine       4      phase-search term shift FINE (section 4.4), 0 turns it off
freq       32     preset frequency, turns per symbol, signed Q0.32
=========  =====  ==============================================================

The unit keeps an active copy of its settings and an active epoch. While
in reset it copies the pending settings and takes ``i_epoch`` on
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
2      symbol phase theta + k w
3      rounding to the table index, table lookup and quadrant signs
4      real products, 10-bit by 8-bit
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

The phase-search term takes the report in its input register, forms the
segment differences in the next clock, their sum in the one after, the
product with round(2^21 / S) in the fourth and the shifted sum into the
pending step in the fifth. The fifth stage forms the shifted sum and its
saturation for each of the 16 values of FINE from registers alone, because a
word with a new epoch takes FINE from the pending settings late in the clock.
FINE and the taken flag then only select one of these sums. The keep decision forms the departures c from
the registered differences in the third clock, their sum over the report in
the fourth, adds the report's sums into the block sums in the fifth and
compares the block sums with the limit into the keep level in the sixth.
The gear count and its shift are registered at the update word, and the
shift of the next update word is selected from the registered shift, so
the step path keeps its two stages. The NCO phase advances one clock after its word
from the registered frequency, which keeps the frequency adder apart from
the product S w.

The loop is closed through registers. The difference E - F is registered on
every clock, the target is registered at the update word, and the NCO loads
it at the application word. An interval is at least 32 words and a word
takes at least one clock, so E(k) is written at least 2 clocks before its
update word, in time for the difference register.

8 Verification
==============

The start on ``i_acq.cfo_run``, the interval of AVG_MIN, the gear and the
keep decision change the frequency of every word against the model of the
earlier design, so the expected values of these tests follow sections 3.2,
4.1, 4.2 and 4.6. The guard test keeps its cases, started by
``i_acq.cfo_run`` in place of the CMA threshold.

The unit tests are listed in the following table. Each compares the NCO
frequency of every word and every estimate with the integer model of
sections 3 and 4, and checks the frequency against the offset of the channel
(16-QAM at 16 dB SNR) with the tolerance of section 3.4.

=============================  ======  ===================================================
Make target                    N       Cases
=============================  ======  ===================================================
``make test-cfo_unit``         64      derotation, NCO continuity across gaps, presets
                                       at reset and at sequencer restarts, commits
                                       of PRESET and CFO_FREQ that leave the NCO
``make test-cfo_pullin``       64      0, +/-1 and +/-2 GHz, AVG 9, GAIN 3, gaps
``make test-cfo_pullin_n448``  448     0, +/-1 and +/-2 GHz, AVG 5, GAIN 4
``make test-cfo_loop``         64      FREEZE, run low, singularity and sequencer
                                       restarts, PRESET by reset and by a sequencer
                                       restart, a commit of PRESET and CFO_FREQ
                                       while tracking, resets in mid-traffic, AVG
                                       below AVG_MIN
``make test-cfo_launch45``     64      +/-2 GHz with a 45-degree launch until the
                                       CMA threshold (DR-16)
``make test-cfo_guard``        64      load guard: 4 GHz between the polarizations
                                       for four intervals, then agreement; one
                                       polarization silent, fallback after 8
                                       refusals; a sequencer restart while the
                                       load waits, 20 dB
``make test-cfo_fine``         64      loop closed through the phase search: pull-in
                                       from the gain-1 load, a step of 60 MHz, a ramp
                                       of 60 MHz over 1200 words, and a commit of
                                       CFO_FREQ 200 MHz off the tracked offset with
                                       PRESET set, 20 dB
``make test-cfo_fine_n256``    256     the same at N = 256 with AVG 5
``make test-cfo_fine_n448``    448     the same at N = 448 with AVG 5
=============================  ======  ===================================================

The first six tests tie ``i_phase`` to zero and leave FINE at 0. The
phase-search tests run the unit with the phase search behind it, whose
reports close the loop, at full duty. The frequency of every checked word is
compared with the carrier model, which closes the same loop with an ideal
phase measurement, the delay D = 37 and the estimator on the channel words.
The tolerance is 4 standard deviations of the tracked error that the noise of
the phase search leaves (6 MHz per word at 20 dB), with a floor of 3 MHz.
The settings are GAIN 8 and FINE 6, from 1 GHz, with AVG 9 at N = 64. The
check 60 words after the commit shows that the commit leaves the tracking
loop and the pending phase-search step as they are. The measured errors at N = 64 are given below
(``make test-cfo_fine``).

=============================================  ============  ============
Word                                           Channel       Model
=============================================  ============  ============
400 after the gain-1 load                      +0.09 MHz     +0.17 MHz
Before the step                                +0.25 MHz     +0.25 MHz
150 after the step                             +6.87 MHz     +1.35 MHz
400 after the step                             -0.26 MHz     -0.34 MHz
600 into the ramp                              -4.94 MHz     -1.34 MHz
End of the ramp                                -2.59 MHz     +0.61 MHz
400 after the ramp                             +0.92 MHz     +0.92 MHz
60 after the commit                            -0.36 MHz     -0.40 MHz
=============================================  ============  ============

The Channel column is the NCO frequency less the offset of the channel, and
the Model column the NCO frequency less that of the model. The tolerance is
3 MHz against the model at every row. The gain-1 load was 108 MHz off the
channel in the model. At N = 256 the load was 157 MHz off, and every checked
word was within 1.1 MHz of the model (``make test-cfo_fine_n256``).

9 Assertions
============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the NCO frequency changes only with a valid word and, apart from
reset, only at a restart word, an application word or a word that takes a
phase-search step, so a commit never loads it, the phase advances by S
times the frequency of the word one clock after it, the phase is zero after
reset, and no unknown value leaves with a valid word. The estimator checks
that its accumulators change only with a valid word and never wrap, that an
estimate is ready at every update word, and that a tracking step moves the
frequency toward the estimate and never past it. The load guard checks that a
refused update keeps mode load and sets no target, that the refusal count
never passes GUARD_WAIT, and that every gain-1 load follows an agreement or
the full wait. The loop checks that no gain-1 load is taken while the keep
level is set with FINE not 0, that the gear shift stays below GAIN while
the gear runs, and that the gear ends at the update word after a
keep level. The keep decision checks that a block ends only with its B-th
report, that the departure sum stays within its range, and that the level
and the block are clear in the clock after a restart, a start or an NCO
load. The phase-search term
checks that no step waits while it is off or right after a load, that the
pending step stays within the limit, that the NCO takes only a waiting step
and that the count of words in flight stays within the loop latency. The
NCO checks that a sum of its adder stays within the limit. Each lane checks that its phasor stays within 1.0
in magnitude per component.
