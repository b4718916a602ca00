=============================================
ib_demap: 16-QAM decisions and soft bits
=============================================

1 Design
========

``ib_demap`` turns every symbol of both polarizations into four max-log LLRs
of Gray-mapped 16-QAM. The LLRs are computed per dimension from the symbol
component, multiplied by the LLR scale rounded to three fraction bits, and
saturated to W_LLR (6) bits. With DM_CTRL.DIFF set the quadrant bits are
decoded differentially across consecutive symbols, and with DM_CTRL.POL_SWAP
set the two polarizations change places at the output.

The LLR scale of each polarization comes from its own SNR estimate unless
DM_CTRL.SCALE_OVR selects the register scale. The estimate is formed at the
input of the unit from the power of the decision error and the power of the
decisions. Both are summed over windows of 16 words, which give one estimate
per window for the lock detector, and over the last windows that hold 12,544
symbols per polarization at every build, which give SNR_EST and the LLR
scale. The reciprocal of the error sum sets the scale, and the logarithm of
the power ratio is reported in dB after a correction of the bias that wrong
decisions and the phase search ahead of the unit cause at low SNR. The scale
follows the corrected estimate. None of these needs a divider, because all
are read from tables indexed by the normalized sums or by the logarithm.

The unit is an array of 2S identical lanes, one per polarization and symbol
position. Lane s takes the sums l0 + l2 and l0 - l2 of the plain sign-bit
LLRs of lane s - 1 for the differential decoding, and lane 0 takes those of
the last symbol of the previous word from a small history. A shared part holds the active settings,
swaps the polarizations and counts the clipped LLRs. The SNR estimator is a
module of its own beside the lanes, with one decision and power lane per
polarization and symbol position.

1.1 Ports
---------

The ports are listed below. ``dm_cfg_t`` and ``snr_ctl_t`` are defined in
the register package.

=========  ===  =================================  ================================================
Port       Dir  Type                               Meaning
=========  ===  =================================  ================================================
i_clk      in   logic                              clock
i_rst_n    in   logic                              datapath reset, synchronous, active low
i_valid    in   logic                              input word valid
i_data     in   csym_t [NPOL-1:0][S-1:0]           symbols, index 0 earliest
i_side     in   side_t                             sideband of the word
i_cfg      in   dm_cfg_t                           pending settings
i_epoch    in   logic                              pending epoch, taken while in reset
i_snr_ctl  in   snr_ctl_t                          restarts of the sliding sums (section 4.2)
o_valid    out  logic                              output word valid
o_data     out  llr_t [NPOL-1:0][S-1:0][3:0]       LLR b of symbol s of polarization p
o_side     out  side_t                             sideband of the word
o_sat      out  satword_t                          LLRs clipped in this word
o_snr      out  snr_sts_t                          SNR estimate and LLR scale
=========  ===  =================================  ================================================

The fields of ``o_snr`` are listed below. They are zero after reset, apart
from the scale.

============  ======  ==============================================================
Field         Width   Meaning
============  ======  ==============================================================
valid         1       pulse, snr_db was written in this clock (one per window)
snr_db[p]     16      window estimate of polarization p, dB, signed Q8.8
avg_valid     1       pulse, avg_db was written in this clock (one per window)
avg_db[p]     16      estimate of polarization p over the sliding sums, dB, signed Q8.8
scale[p]      16      LLR scale selected for polarization p in the latest valid word, Q4.12
============  ======  ==============================================================

The lock detector takes ``valid`` and ``snr_db``, and SNR_EST takes
``avg_valid`` and ``avg_db``.

2 Formats
=========

An input symbol is a complex pair of W_SYM-bit (10-bit) integers on the
symbol scale of the equalizer, with the 16-QAM levels at -192, -64, 64 and
192 (SYM_UNIT = 64). An LLR is a 6-bit two's complement integer from -32 to 31.

The LLR scale G is an unsigned 16-bit value in Q4.12, so 4096 is 1.0. Each
polarization has its own scale. With DM_CTRL.SCALE_OVR set both use
DM_SCALE, and with it clear each uses its SNR scale (section 5). The selected
scale keeps all 16 bits in the registers and in ``o_snr.scale``, and the LLR
multiply takes it rounded to LLR_OP_FRAC = 3 fraction bits (section 3.2).

The widths of the scale are listed in the following table. They are defined
in the common package.

==============  =====  =======  =====================================================
Constant        Value  Format   Use
==============  =====  =======  =====================================================
W_LLR_SCALE     16     Q4.12    DM_SCALE, the SNR scale, ``o_snr.scale``
LLR_SCALE_FRAC  12              fraction bits of W_LLR_SCALE
LLR_OP_FRAC     3               fraction bits of the multiplier operand
W_LLR_OP        7      Q4.3     multiplier operand gq, unsigned
==============  =====  =======  =====================================================

3 Plain LLRs
============

3.1 Metrics
-----------

For a component v (the real part for bits b0 and b1, the imaginary part for
b2 and b3) the max-log values in units of 1/64 of the grid are given in the
following table. They are the interface values (-4x for a sign bit inside
the outer levels, and so on) multiplied by SYM_UNIT (64).

============================  ============================
Bit and region                Metric m (integer)
============================  ============================
sign bit, v > 128             -8 (v - 64)
sign bit, -128 <= v <= 128    -4 v
sign bit, v < -128            -8 (v + 64)
inner bit, any v              4 (abs(v) - 128)
============================  ============================

3.2 Scale and saturation
------------------------

The selected scale G is first rounded half up to the operand gq in Q4.3,
saturated to the 7-bit unsigned range. Each LLR is then

.. code-block:: text

   gq = min(floor((G + 256) / 512), 127)
   l  = saturate(round_shift(m gq, 9), 6)

where m gq is an exact integer product, round_shift adds 2^8 and shifts right
arithmetically by 9 bits (3 fraction bits of the operand and log2(SYM_UNIT) =
6 of the grid unit), and saturate clips to -32 .. 31. At G = 4096 (gq = 8, 1.0) a point on
the grid therefore gets LLRs of magnitude 4 to 16. Every clipped plain LLR
counts once in ``o_sat``.

A scale of 65280 (0xFF00) or more gives gq = 127 (15.875) instead of 16.0.
This changes no LLR of a grid point, because all of them are clipped at
either value. A scale below 256 gives gq = 0 and LLRs of zero.

Every symbol of a word uses the scale of its polarization for that word, so
the scale changes only between words. Each source of the scale (DM_SCALE
pending and active, and the SNR scale of each polarization) is rounded ahead
of the selection, so the selection alone lies between the input word and the
lanes. Each lane forms the product v gq per component as one product of the
symbol component and the 7-bit operand, and assembles m gq from it and gq by
shifts and adds. The result is the exact product m gq of the formula above.

4 SNR estimate
==============

4.1 Decisions and powers
------------------------

For every input symbol of polarization p the decision d of each component v
is the nearest 16-QAM level, as given in the following table.

=======================  ==========
Component                Decision
=======================  ==========
v >= 128                 192
0 <= v < 128             64
-128 <= v < 0            -64
v < -128                 -192
=======================  ==========

The error power of the symbol is er^2 + ei^2 with e = v - d per component,
and its signal power is dr^2 + di^2, both in units of 1/4096 (1/SYM_UNIT^2)
of a squared grid unit. The error power of one symbol is at most
2 (2^(W_SYM-1) - 3 SYM_UNIT)^2 = 204800 (18 bits) and the signal power at
most 18 SYM_UNIT^2 = 73728 (17 bits).

4.2 Windows and sliding sums
----------------------------

A window is 16 valid words, K = 16 S symbols per polarization (448, 1792 and
3136 at N = 64, 256 and 448). The first valid word after reset starts window
0, and the windows follow each other without a gap. For each window and
polarization the sums Esum of the error power and Psum of the signal power
are exact, held in 30-bit unsigned accumulators that saturate at 2^30 - 1
(they cannot reach it). The accumulator has 12 bits above the error power of
one symbol, enough for K up to 4095.

The sliding sums add the window sums of the last A windows, with

.. code-block:: text

   A = ceil(12544 / K)

which is 28, 7 and 4 windows (448, 112 and 64 words) at N = 64, 256 and 448,
so that every build averages exactly 12,544 symbols per polarization. Each
sum is kept as a running total in a 32-bit register, to which every window
adds its own sum. The window sums of the last A windows are kept in a shift
register, and the one that leaves with the next window is subtracted from a
copy of the total two clocks after each window end. The sums are exact and
never wrap.

A window enters the sliding sums 6 clocks after its last word entered the
unit. The sums of each polarization restart empty at a datapath reset and in
every clock in which ``i_snr_ctl.restart[p]`` is set. A restart in the clock
of an entry wins, and that window is dropped. A window that meets
``i_snr_ctl.stale`` at its entry is left out of the sliding sums, although
it still gives its window estimate. The sliding sums of polarization p
therefore hold the last A windows that entered since its last restart, or
all of them while there are fewer, and their symbol count C is K times the
number of those windows. Sums that hold no window give ``o_snr.avg_db`` = 0
and the scale 4096 (1.0), the values after reset.

The fields of ``i_snr_ctl`` are listed below. Both leave flip-flops on the
register side.

=============  ==============================================================
Field          Set by the register side
=============  ==============================================================
restart[p]     for one clock, in the clock after a start of the acquisition
               sequencer (both polarizations) and in the clock after a loss of
               lock of p
stale          from the clock after a start until the clock after the last
               word of the first window that holds no word from before the
               start
=============  ==============================================================

A start is the release of the datapath, a write of 1 to CTRL.ACQ_RESTART, or
a loss with CTRL.AUTO_REACQ set. The stale windows are exactly those that
the lock detector discards after a start (interface specification, section
3.4). A window is stale when it holds a word that entered the equalizer in
or before the clock of the start or as one of the two words after it. The
first window after a release is therefore left out as well.

The window sums give the window estimate (``o_snr.snr_db``), and the sliding
sums give the averaged estimate (``o_snr.avg_db``, read as SNR_EST) and the
LLR scale of section 5. Both are converted by the formulas of section 4.3.
The window sums enter the conversion in the clock after the last word of the
window is added, and the sliding sums in the clock after that, so one
conversion pipeline serves both.

4.3 Conversion
--------------

Both sums are converted through a normalization. For an integer x >= 1 let
b be its bit length (2^(b-1) <= x < 2^b) and i the eight bits that follow
the leading one:

.. code-block:: text

   i = (x >> (b - 9)) mod 256    for b >= 9
   i = (x << (9 - b)) mod 256    for b < 9

Two tables of 256 entries are indexed by i:

.. code-block:: text

   LG(i) = floor(4096 log2(1 + (i + 0.5) / 256) + 0.5)
   RC(i) = floor(2^24 / (256 + i + 0.5) + 0.5)

The logarithm of x in Q.12 is lg(x) = 4096 (b - 1) + LG(i). The estimate in
dB, signed Q8.8, is

.. code-block:: text

   D      = lg(Psum) - lg(Esum)
   j      = min(max(floor((D - 10880) / 64), 0), 255)
   snr_db = saturate(round_shift(12330 D, 16) - CR(j), 16)

where 12330 is 10 log10(2) in Q.12 and CR is the bias table of section 4.4.
Psum and Esum are the window sums for ``o_snr.snr_db`` and the sliding sums
for ``o_snr.avg_db``. Sums with Esum = 0 give 32767. Both polarizations are
written together. ``o_snr.valid`` pulses for one clock 13 clocks after the
last word of the window entered (clock 1 being the clock in which it
entered), and ``o_snr.avg_valid`` pulses in the clock after, 14 clocks after
that word. The symbol count C is taken with the sliding sums, so a restart
while they are converted does not reach their scale.

4.4 Bias correction and accuracy
--------------------------------

The reference is the SNR of the symbols at the input of the unit, the power
of the transmitted points over the power of the difference from them (the
best of the four quadrant rotations per block of 64 symbols), and not the
SNR of the optical channel, which the chain lowers further. The uncorrected
decision-directed value 10 log10(Psum / Esum) reads high at low SNR for two
reasons. A wrong decision shortens the error and moves the decided power,
which Gaussian noise alone would cause. In addition, the phase search ahead
of the unit is itself decision-directed and rotates each window of symbols
towards the decision points, so part of the noise never reaches the decided
error, and a cycle slip inside a block adds error that the decisions cannot
see. The second effect is the larger below 13 dB, and it does not follow
from the Gaussian model, so the correction is calibrated on the chain.

The calibration points are given in the following table. For each channel
SNR the chain model (front end to demapper, taps trained, 100 kHz
linewidth, N = 64 with three records of 700 words, N = 256 with two of 400
and N = 448 with two of 300) gives the uncorrected value over the record
(Estimate) and the reference (Input SNR), each the mean over the records
and both polarizations. They were measured by ``make snr-calibration``.

=======  =================  =================  =================
Channel  N = 64             N = 256            N = 448
         Estimate / Input   Estimate / Input   Estimate / Input
=======  =================  =================  =================
10.9     12.309 / 9.423     12.303 / 9.406     12.275 / 9.386
11.2     12.485 / 10.188    12.472 / 10.041    12.440 / 9.907
11.5     12.633 / 10.565    12.652 / 10.613    12.617 / 10.382
11.8     12.820 / 11.234    12.834 / 11.076    12.782 / 10.898
12.1     13.010 / 11.675    13.010 / 11.635    12.942 / 11.350
12.4     13.187 / 11.994    13.199 / 12.009    13.144 / 11.858
12.8     13.464 / 12.587    13.474 / 12.613    13.387 / 12.466
13.5     13.931 / 13.400    13.944 / 13.376    13.833 / 13.227
14.5     14.692 / 14.423    14.721 / 14.455    14.565 / 14.266
16.0     15.862 / 15.773    15.942 / 15.855    15.702 / 15.597
18.0     17.605 / 17.593    17.707 / 17.698    17.287 / 17.268
20.0     19.278 / 19.278    19.437 / 19.437    18.789 / 18.786
22.0     20.850 / 20.850    21.068 / 21.068    20.175 / 20.175
24.0     22.297 / 22.296    22.542 / 22.542    21.348 / 21.348
=======  =================  =================  =================

The three builds are averaged per row, which gives one estimate x and one
correction c = x less the input SNR per row. The correction between the
rows is linear in x, and it is held at the value of the first row below it
and at that of the last row above it (zero). The bias table holds the
correction at the middle of each step of D:

.. code-block:: text

   m(j)  = 10 log10(2) (10880 + 64 j + 32) / 4096      dB
   CR(j) = floor(256 max(c(m(j)), 0) + 0.5)            Q8.8 dB, j = 0 .. 255

The table spans uncorrected values from 8.0 to 20.0 dB in steps of 0.047 dB.
CR(0) is 740 (2.89 dB) and holds up to an uncorrected 12.3 dB, and the
entries reach 0 at 19.1 dB. A value below 8.0 dB takes CR(0) and a value
above the table takes CR(255) = 0. The table and the scale table of section
5.1 are written by ``ib_demap_table_gen.py``, which holds the calibration
points.

The three builds differ by up to 0.3 dB at one estimate below 12 dB and by
0.1 dB above, which is the systematic error of one shared table. The random
part has a standard deviation of about 4.3 / sqrt(C) dB before the
correction, for C symbols, and the correction multiplies it by its slope,
1 + dc/dx in magnitude, about 3.7 at an input SNR of 10 dB, 1.8 at 13 dB and
1.0 above 17 dB. One window of 448 symbols at N = 64 therefore spreads by
about 0.6 dB at 10 dB, and SNR_EST is taken from the sliding sums of 12,544
symbols, which every build shares. The noise of the window estimates after
the correction, which the lock detector sees, is listed in the interface
specification, section 3.4.

Every single read of SNR_EST must lie within 0.5 dB of the demapper-input SNR
from 10 to 24 dB through the chain in at least 95 % of reads, once the
sliding sums cover A windows of words at that SNR. The bias left after the
correction counts against the same 0.5 dB.

The single reads through the chain model are given in the following table.
For each demapper-input SNR, eight records (2,400 words at N = 64, 560 at
N = 448) run from the ADC codes to the demapper input through the bit-exact
chain with trained taps and 100 kHz linewidth. Every window end at which the
sliding sums hold A windows, none of them among the first four of the
record, gives one read of the integer estimate, which is set against the
demapper-input SNR of its record. The table lists the share of reads within
0.5 dB, their mean error and their standard deviation in dB, and for
comparison the share of single windows within 0.5 dB. Reads at consecutive
window ends share words, so the 1,904 reads of a row at N = 64 hold 80
independent ones, and the 448 reads at N = 448 hold 112. The figures were
measured by ``make snr-spread``.

======  ==============================  ==============================  ============
Target  N = 64                          N = 448                         One window
(dB)    Input / within / mean / SD      Input / within / mean / SD      N = 64 / 448
======  ==============================  ==============================  ============
10      9.93 / 100.0 % / -0.03 / 0.17   9.94 / 99.8 % / +0.11 / 0.15    50 / 88 %
11      10.86 / 100.0 % / +0.00 / 0.13  11.00 / 100.0 % / +0.08 / 0.13  56 / 95 %
12      12.02 / 100.0 % / -0.03 / 0.10  12.01 / 100.0 % / -0.01 / 0.09  72 / 99 %
14      13.99 / 100.0 % / -0.04 / 0.06  14.00 / 100.0 % / -0.03 / 0.05  91 / 100 %
17      17.00 / 100.0 % / -0.02 / 0.04  17.00 / 100.0 % / -0.01 / 0.05  96 / 100 %
20      20.01 / 100.0 % / +0.00 / 0.04  20.01 / 100.0 % / +0.00 / 0.06  96 / 100 %
24      23.86 / 100.0 % / +0.00 / 0.04  23.85 / 100.0 % / +0.00 / 0.13  96 / 92 %
======  ==============================  ==============================  ============

One read of the 448 at N = 448 and 10 dB lay just outside 0.5 dB, and every
read at N = 64 lay within 0.48 dB. At N = 448 an input SNR of 24 dB needs a
channel SNR of 32 dB, because the chain adds noise of its own, and the
estimate wanders slowly over a record there, which widens both spreads.
N = 256 was not run.

With Gaussian noise at the input of the unit the corrected estimate reads
low below 14 dB (about 1.3 dB at 10 dB), because the table corrects the
chain's bias and not the Gaussian one. The unit test therefore holds the
estimate to the channel SNR from 14 dB up and compares every estimate with
the model at every step.

4.5 Reads after a start and after a loss
----------------------------------------

After a start, ``o_snr.avg_db`` keeps its value from before the start until
the first window that reaches the sliding sums after the restart, which is
the next window end. From then on it reads 0 at every window end while the
stale windows pass, and after that the estimate over the windows since the
start. The first kept window is the first one that holds only later words,
which is the second or a later window after the start, depending on the
words in flight between the equalizer input and the unit and on the position
of the start in its window. The sums hold A windows once A - 1 more have
followed the first kept one. Until then an estimate holds fewer symbols, and
its spread grows as 1 / sqrt(C) (section 4.4).

After a loss of lock of p, without CTRL.AUTO_REACQ, the next window end
gives the estimate of p over that one window, and later ones the estimate
over the windows since the loss. The other polarization keeps its sums. A
loss that comes from a gearbox overflow can meet the entry of a window,
which is then dropped, and the next window end reads 0 for p. Every window
after the loss is summed, including windows that still hold the dropout that
caused it. With a dropout that outlasts the loss, the sums at the next lock
therefore still hold the dropout windows that followed the loss, until A
windows have passed after the last of them. Such a dropout window has about
30 times the error power of a window at 22 dB, so a few of them among A
windows still pull SNR_EST and the scale far down. With CTRL.AUTO_REACQ set
the loss starts acquisition, and the rule after a start applies with the
same limit for a dropout that outlasts the stale windows.

5 LLR scale
===========

5.1 Mapping
-----------

For additive white Gaussian noise of variance E per complex symbol (E/2 per
dimension), the max-log LLR of a bit in natural-log units is the difference
of the squared distances divided by E. The LLR LSB is half a natural-log
unit, so the scale that matches the estimate is g = 2 / E, where
E = Esum / (4096 C) in squared grid units, with Esum and C of the sliding
sums (section 4.2). At the nominal signal power of 10 squared grid units
this is g = SNR / 5 with the SNR as a ratio. In Q4.12 this is
G = 2^25 C / Esum, formed from the normalization of Esum (b and i as in
section 4.3) as

.. code-block:: text

   X = C RC(i)
   G = saturate_u16(round_shift(X, b - 10))    for b > 10
   G = saturate_u16(X << (10 - b))             for b <= 10

The shift point 10 is 2 log2(SYM_UNIT) - 2, so G is the same for the same
symbols in grid units at any symbol width.

where saturate_u16 clips to 0 .. 65535. Sums with Esum = 0 give G = 65535.
The scale then follows the corrected estimate of the same sliding sums,
through a factor from the same step j of the bias table:

.. code-block:: text

   CF(j) = floor(32768 10^(-CR(j) / 2560) + 0.5)       Q1.15, at most 32768
   G'    = round_shift(G CF(j), 15)

For sums with Esum = 0, j is 255 and G' is 65535. G' at the end of window w
comes from the same sliding sums as ``o_snr.avg_db`` of that window, so the
scale and SNR_EST agree in dB within the rounding. The scale saturates at
about 16.0, which is reached above an SNR of about 19 dB at the nominal
power, where the LLRs of the grid points are clipped to 6 bits in any case.

5.2 Application
---------------

The scale G'(n) of the sliding sums at the end of window n is used for every
word of window n + 2, so window w uses G'(w - 2). It is taken in the clock of
the last word of window n + 1, whatever the gaps. Windows 0 and 1 after
reset use 4096 (1.0), and window w of 2 to A + 1 uses sums of w - 1 windows
less those left out (section 4.2). After a restart the scale follows the
sliding sums in the same way, and sums that hold no window give 4096. With
DM_CTRL.SCALE_OVR set in the settings of a word, every symbol of that word
uses DM_SCALE, and the SNR scale keeps being computed and replaced as above.
``o_snr.scale`` holds the scales that the latest valid word used, after this
selection and before the rounding of section 3.2, and 4096 for both
polarizations before the first word.

6 Differential decoding
=======================

6.1 Quadrant metrics
--------------------

With DM_CTRL.DIFF set the LLRs u0 and u2 are decoded from the plain sign-bit
LLRs l0 and l2 of the symbol and of the symbol before it, by the rules of the
interface specification, section 1.4 (Differential quadrant decoding). The
arithmetic is done on twice the quadrant metric, which is an integer:

.. code-block:: text

   M2(q) = sI(q) l0 + sQ(q) l2,
   with (sI, sQ) = (-1, -1), (+1, -1), (+1, +1), (-1, +1) for q = 0, 1, 2, 3

For each quadrant step d = 0 to 3 the best pair is

.. code-block:: text

   E(d) = max over p of  M2prev(p) + M2cur((p + d) mod 4)

and the two LLRs are

.. code-block:: text

   u0 = saturate(round_shift(max(E(0), E(1)) - max(E(2), E(3)), 1), 6)
   u2 = saturate(round_shift(max(E(0), E(3)) - max(E(1), E(2)), 1), 6)

where round_shift by 1 adds 1 and shifts right arithmetically. A clipped u0
or u2 counts once in ``o_sat``, in addition to any plain LLR clipped before.

6.2 Inner bits and the output
-----------------------------

The output carries u0, u1, u2, u3 at the positions of b0 to b3. u1 and u3 are
the plain l1 and l3 if the real and imaginary parts of the symbol have the
same sign, and l3 and l1 if they differ. A component of zero counts as
positive. With DM_CTRL.DIFF clear the output is l0 to l3.

6.3 Previous symbol
-------------------

The previous symbol of symbol s > 0 is symbol s - 1 of the same word and
polarization. For symbol 0 it is symbol S - 1 of the previous valid word.
The history of l0 + l2 and l0 - l2 is updated by every valid word whatever
the setting of DIFF, and it is zero after any reset of the datapath.

7 Polarization swap
===================

With DM_CTRL.POL_SWAP set, output polarization 0 carries the LLRs of input
polarization 1 and the other way round. The swap follows the differential
decoding, which always works on the input polarizations.

8 Settings
==========

The unit keeps an active copy of its settings and an active epoch. While
``i_rst_n`` is low it copies the pending settings and takes ``i_epoch`` on
every clock. A valid word whose epoch differs from the active epoch loads the
pending settings and takes its epoch. The settings that a word loads apply to
every symbol of that word, the scale, DIFF and POL_SWAP alike.

9 Timing
========

The latency is 5 clocks at every N, which is the budget LAT_DEMAP.
``o_valid`` is ``i_valid`` delayed by 5 clocks, and ``o_side`` is the
sideband of the same word. The pipeline stages are listed below.

=====  ==================================================================
Clock  Stage
=====  ==================================================================
1      rounded scale sources, select of gq, product v gq, regions
2      m gq from shifts and adds with the rounding offset, saturation,
       sums l0 + l2 and l0 - l2 passed to the next lane
3      quadrant metrics and best pair per step
4      differential LLRs, output select
5      polarization swap, clip count and output register
=====  ==================================================================

The scale multiply has a stage of its own because the input word arrives
late in the first stage. The rounding of the scale depends on registers only
and settles ahead of the word. Stages 3 and 4 work on values of at most 10
bits, so their several comparison levels fit the clock period. A lane forms
the sums l0 + l2 and l0 - l2 in stage 2, where it has time to spare, and
the next lane registers them at the end of that stage beside its own plain
LLRs. No path between two lanes therefore runs from a register into
arithmetic of the other lane. The history for lane 0 is written in the same
clock. In stage 3 a lane adds or subtracts the registered sums of the
previous symbol to its own quadrant metrics in one step.

The SNR estimator takes the same input words. Its stages are listed below,
counted from the clock in which the last word of a window enters. The
sliding sums pass the conversion one clock behind the window sums.

=========  ==================================================================
Clock      Stage
=========  ==================================================================
1          decisions and errors
2          error and signal power per symbol
3 to 5     adder trees over the S symbols of a word
6          window accumulation with saturation
7          sliding sums updated, conversion stage 1 of the window sums
8          conversion stage 1 of the sliding sums, stage 2 of the window sums
9 to 13    conversion stages 3 to 7 of the window sums, ``o_snr.valid`` at 13
9 to 14    conversion stages 2 to 7 of the sliding sums, ``o_snr.avg_valid`` at 14
=========  ==================================================================

The conversion stages are listed below, counted from the bit length.

=====  ==========================================================================================
Stage  Work
=====  ==========================================================================================
1      bit length of each sum
2      table index
3      table lookup
4      logarithm difference D, products of RC(i) with the two halves of C
5      product 12330 D, lookups CR(j) and CF(j), sum of the two products and the rounding offset
6      shift, bias subtraction, saturation
7      scale times CF(j), ``o_snr`` written
=====  ==========================================================================================

A window end adds one term to the sliding sums, and the subtraction takes a
clock of its own. C is a multiple of K, so the product C RC(i) leaves out
the low zero bits of C. The rest of C is split in two halves (4 bits each at
N = 64 and 448, 3 at N = 256), each half is multiplied by RC(i) in stage 4,
and stage 5 adds the two products with the rounding offset. C changes only at a window end, 16 clocks or more after
the product of the previous sums is taken. The latency of the LLRs does not
depend on the estimator.

10 Verification
===============

The unit tests are listed in the following table. ``demap_snr`` compares
every LLR, clip count, window estimate, estimate over the sliding sums and
scale in use with the integer model of sections 3 to 5. From 14 dB up it
also checks the mean window estimate of each SNR step, and the last estimate
over the sliding sums of each step in each polarization, with the channel
(section 4.4). Its steps are 10, 12, 14, 17, 20 and 23 dB for A + 4 windows
each (32 at N = 64, 8 at N = 448), so the sliding sums drop their oldest
window many times. Then follow a commit that selects DM_SCALE in mid-window
and another that returns to the SNR scale, gaps, and two datapath resets of
one clock, one with a window estimate in flight and one in mid-window.

=============================  ======  ===================================================
Make target                    N       Cases
=============================  ======  ===================================================
``make test-demap_unit``       64      LLRs at every grid point, DM_SCALE extremes,
                                       rounding and saturation of gq,
                                       differential decoding, slips, swap
``make test-demap_snr``        64      SNR steps, SNR scale, override, saturation,
                                       resets in mid-traffic
``make test-demap_snr_n448``   448     as ``demap_snr``
=============================  ======  ===================================================

The measured mean window estimates over both polarizations with Gaussian
noise at the input of the unit are given below. Below 14 dB they read low by
design, as section 4.4 explains, and they are not held to the channel there.

==========  ========================  ==============================
Channel     N = 64 (``demap_snr``)    N = 448 (``demap_snr_n448``)
==========  ========================  ==============================
10.0 dB     8.67 dB                   8.66 dB
12.0 dB     10.87 dB                  10.90 dB
14.0 dB     13.81 dB                  13.89 dB
17.0 dB     17.04 dB                  16.94 dB
20.0 dB     20.05 dB                  20.00 dB
23.0 dB     23.02 dB                  22.97 dB
==========  ========================  ==============================

Through the chain the tests ``top_lock_snr`` and ``top_lock_snr_low`` (N = 64)
compare the mean of 8 reads of SNR_EST with the demapper-input SNR.

11 Assertions
=============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the differential history changes only with a word and is zero after
reset, the scale in use changes only with a valid word, the operand gq lies
within half a step of the selected scale unless it is saturated, and no
unknown value leaves with a valid word. Each lane checks the range of its
step metrics. The SNR estimator checks that its accumulators change only
with a valid word and never wrap, that a scale is ready at every application
word, that the window and sliding sums never enter the conversion in the
same clock, that every window estimate is followed by an estimate over the
sliding sums, and that the bias correction is at most CR(0) and zero above
the table. The sliding sums check that they and their symbol count change
only at a window end, that window ends are at least three clocks apart, that
the count steps by K up to A K and stays there, and that a sum never falls
below the window that has just entered. The stage
tags of the estimator are checked in their own module.
