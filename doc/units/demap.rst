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

==========  ===  =================================  ================================================
Port        Dir  Type                               Meaning
==========  ===  =================================  ================================================
i_clk       in   logic                              clock
i_rst_n     in   logic                              chip reset, synchronous, active low
i_dp_rst_n  in   logic                              datapath reset from the register side, synchronous, active low
i_valid     in   logic                              input word valid
i_data      in   csym_t [NPOL-1:0][S-1:0]           symbols, index 0 earliest
i_side      in   side_t                             sideband of the word
i_cfg       in   dm_cfg_t                           pending settings
i_epoch     in   logic                              pending epoch, taken while in reset
i_snr_ctl   in   snr_ctl_t                          restarts of the sliding sums (section 4.2)
o_valid     out  logic                              output word valid
o_data      out  llr_t [NPOL-1:0][S-1:0][3:0]       LLR b of symbol s of polarization p
o_side      out  side_t                             sideband of the word
o_sat       out  satword_t                          LLRs clipped in this word
o_snr       out  snr_sts_t                          SNR estimate and LLR scale
==========  ===  =================================  ================================================

The unit is in reset while ``i_rst_n`` or ``i_dp_rst_n`` is low. ``o_valid``
is low in every clock in which ``i_rst_n`` is low, the first included, in
which the pipeline still holds its words.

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
most 18 SYM_UNIT^2 = 73728 (17 bits). The correlation of the symbol with its
decision, Re(v conj(d)) / SYM_UNIT, is abs(vr) mr + abs(vi) mi, where m is
1 at an inner level and 3 at an outer one. It is at most 3 2^W_SYM = 3072
(12 bits).

4.2 Windows and sliding sums
----------------------------

A window is 16 valid words, K = 16 S symbols per polarization (448, 1792 and
3136 at N = 64, 256 and 448). The first valid word after reset starts window
0, and the windows follow each other without a gap. For each window and
polarization the sums Esum of the error power, Psum of the signal power and
Rsum of the correlation are exact, held in 30-bit unsigned accumulators that
saturate at 2^30 - 1 (they cannot reach it). The accumulator has 12 bits above the error power of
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

A window enters the sliding sums at the end of clock 7, in the numbering of
section 4.3 (clock 1 being the clock in which its last word entered the unit).
The sums of each polarization restart empty at a datapath reset and in every
clock in which ``i_snr_ctl.restart[p]`` is set. A restart pulse in the clock
of an entry (clock 7, sent by a start or a loss of lock in clock 6) wins, and
that window is dropped. A window that meets ``i_snr_ctl.stale`` at its entry
is left out of the sliding sums, although it still gives its window estimate.
The sliding sums of polarization p therefore hold the last A windows that
entered since its last restart, or all of them while there are fewer, and
their symbol count C is K times the number of those windows. Sums that hold no
window give ``o_snr.avg_db`` = 0 and the scale 4096 (1.0), the values after
reset.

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

The logarithm of x in Q.12 is lg(x) = 4096 (b - 1) + LG(i), with
lg(0) = LG(0) - 4096. The estimate in dB, signed Q8.8, is

.. code-block:: text

   D      = lg(Psum) - lg(Esum)
   L      = 2 (lg(Rsum) - lg(Psum) + 4096 log2(SYM_UNIT)) + 177
   U      = D + L                     for L >= 0
   U      = D + floor(L / 4)          for L < 0
   j      = min(max(floor((U - 10880) / 64), 0), 255)
   snr_db = saturate(round_shift(12330 D, 16) - CR(j), 16)

where 12330 is 10 log10(2) in Q.12 and CR is the bias table of section 4.4.
L is the power level of the symbols against the grid, (Rsum / Psum)^2 in
grid units, taken from -0.13 dB (-177 in Q.12), and it moves only the index
of the bias table. Psum, Esum and Rsum are the window sums for
``o_snr.snr_db`` and the sliding sums for ``o_snr.avg_db``. Sums with Esum = 0 give 32767. Both polarizations are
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
from the Gaussian model, so the correction is fitted on the chain model.

The bias also depends on the level of the symbols against the grid. The ADC
scales signal and noise together to its back-off, so a chain whose gain is
set on the noiseless signal (trained or frozen taps, a frozen front-end gain)
delivers its symbols below the grid at low SNR, by about 0.37 dB at a channel
SNR of 11 dB, while a chain that holds the signal itself on the grid does
not. With a table indexed by D alone, a read near an input SNR of 10.5 dB
falls by about 1.1 dB for each dB that the level lies above that of the
trained and clean chains of the next table, and rises by 0.5 to 0.8 dB for
each dB below it. Psum and Esum do not show the level, so the table is
indexed by U, in which the level term L of section 4.3 moves D by one step
per step of level above -0.13 dB and by a quarter step below it. The level
term leaves the estimate itself unchanged, and it has no effect above about
20 dB, where the correction is zero.

The chains are listed in the following table. Each runs the bit-exact chain
model from the ADC codes to the demapper input, with the frequency NCO at
the channel's zero offset and the phase search running, at 11 or 12 channel
SNRs from 10.8 to 26 dB with nine records per SNR (1,200 words at
N = 64, 420 at N = 256 and 300 at N = 448). Unless listed otherwise a chain
runs at N = 64 with WD 11, WT 9, WF 6 and 15 taps, and at 100 kHz of
linewidth.

=========  ====================================================  ==========================================
Chain      Link                                                  Builds and linewidths
=========  ====================================================  ==========================================
trained    400 ps/nm, 35/25 degree launch, taps trained by       linewidth 0, 100 and 200 kHz; WD 9, WT 6,
           least squares on a noiseless record, reset            WF 4 with 7 taps; WD 14, WT 12, WF 8 with
           front-end gain                                        21 taps; N = 256 and 448
clean      no dispersion and no rotation, zero-dispersion        as trained
           bank, centre-spike taps, front-end gain that puts
           the noiseless symbols on the grid
signal     clean, with the gain raised by the level that the     WD 9 and WD 14 as above; N = 256 and 448
           noise takes at the ADC, so that the signal lies on
           the grid at every SNR
level      clean at N = 64, with the front-end gain offset by    -1.0, -0.5, +0.3 and +0.6 dB
           a fixed level
=========  ====================================================  ==========================================

For each chain and channel SNR the single reads described below give a mean
index U and a mean correction, the value of D in dB less the
demapper-input SNR of the read's own symbols. Each chain's correction is
linear between its points. At each correction point of the following table
the correction lies halfway between the highest and the lowest correction
of the trained, clean and signal chains whose points reach it, at least six,
and the spread is the difference of the two. The level chains stay out of
the fit and check the level term. From the first point at which the
correction falls below half an LSB (0.002 dB) it is zero. The points were
fitted by ``make snr-chains``.

===========  ==========  ======  ===========  ==========  ======
Index        Correction  Spread  Index        Correction  Spread
(dB)         (dB)        (dB)    (dB)         (dB)        (dB)
===========  ==========  ======  ===========  ==========  ======
12.25        2.978       0.109   16.25        0.081       0.022
12.50        2.386       0.094   16.50        0.068       0.019
12.75        1.894       0.133   16.75        0.054       0.018
13.00        1.462       0.129   17.00        0.044       0.012
13.25        1.115       0.097   17.25        0.032       0.009
13.50        0.856       0.073   17.50        0.021       0.010
13.75        0.655       0.075   17.75        0.015       0.010
14.00        0.539       0.073   18.00        0.012       0.005
14.25        0.435       0.053   18.25        0.009       0.003
14.50        0.337       0.042   18.50        0.007       0.005
14.75        0.290       0.043   18.75        0.006       0.004
15.00        0.243       0.044   19.00        0.005       0.004
15.25        0.195       0.046   19.25        0.003       0.004
15.50        0.152       0.052   19.50        0.003       0.002
15.75        0.127       0.027   19.75        0.002       0.001
16.00        0.099       0.029   20.00        0           0.001
===========  ==========  ======  ===========  ==========  ======

The correction c(u) at an index u is linear between the points. Below the
first point it keeps the value of the first point, and above the last point
that of the last point (zero). The bias table holds the correction at the
middle of each step of U:

.. code-block:: text

   m(j)  = 10 log10(2) (10880 + 64 j + 32) / 4096      dB
   CR(j) = floor(256 max(c(m(j)), 0) + 0.5)            Q8.8 dB, j = 0 .. 255

The table spans index values from 8.0 to 20.0 dB in steps of 0.047 dB.
CR(0) is 762 (2.98 dB) and holds up to an index of 12.25 dB, and the
entries reach 0 at 19.76 dB. A value below 8.0 dB takes CR(0) and a value
above the table takes CR(255) = 0. The table and the scale table of section
5.1 are written by ``ib_demap_table_gen.py``, which holds the correction
points and the level reference.

The spread of the points is the systematic error of one table, up to
+/-0.07 dB at an input SNR from 10 to 12 dB, +/-0.04 dB near 13 dB and below
+/-0.03 dB above 14.5 dB. The random part has a standard deviation of about
4.3 / sqrt(C) dB before the correction, for C symbols, and the correction
multiplies it by its slope, about 3.4 at an input SNR of 10 dB, 1.8 at 13 dB
and 1.0 above 17 dB. One window of 448 symbols at N = 64 therefore spreads by
about 0.7 dB at 10 dB, and SNR_EST is taken from the sliding sums of 12,544
symbols, which every build shares. A larger part of the spread of single
reads comes from the cycle slips of the first paragraph, which fall in some
reads and not in others, and a read whose sums hold one lies above its
reference. The noise of the
window estimates after the correction, which the lock detector sees, is
listed in the interface specification, section 3.4.

SNR_EST is specified through the chain from 10 to 24 dB of demapper-input SNR,
once the sliding sums cover A windows of words at that SNR. The reference of a
read is the demapper-input SNR of the symbols that its sliding sums hold, and
at least 95 % of the reads at each SNR of the range lie within 0.5 dB. The
bias left after the correction counts against the same 0.5 dB.

The single reads of the chains are given in the following table. Every
window end at which the sliding sums hold A windows, none of them among the
first four of the record, gives one read of the integer estimate, which is
set against the demapper-input SNR of the read's symbols. For each chain the
table lists the SNR point from 10 to 24 dB with the lowest share of reads
within 0.5 dB, and the range of the mean error over the points. Reads at
consecutive window ends share words, so the 792 reads of a point at N = 64
hold about 45 independent ones. The figures were measured by ``make
snr-chains``, over the same records as the fit.

=========================  ===========  =======  ==========  ================
Chain                      Worst point  Within   Mean error  Mean error, all
                           (dB)                  (dB)        points (dB)
=========================  ===========  =======  ==========  ================
trained                    10.29        99.1 %   0.00        -0.07 to 0.00
trained, 0 kHz             11.08        98.2 %   -0.09       -0.09 to 0.00
trained, 200 kHz           10.31        99.2 %   -0.01       -0.07 to 0.00
trained, WD 9              10.41        99.7 %   -0.06       -0.07 to 0.00
trained, WD 14             10.39        97.1 %   -0.01       -0.06 to 0.00
trained, N = 256           10.41        100.0 %  -0.06       -0.06 to 0.00
trained, N = 448           10.35        97.7 %   -0.01       -0.06 to 0.00
clean                      11.62        97.0 %   +0.01       -0.08 to +0.01
clean, 0 kHz               10.48        99.1 %   +0.01       -0.11 to +0.01
clean, 200 kHz             13.01        98.9 %   0.00        -0.04 to +0.02
clean, WD 9                10.98        97.0 %   -0.01       -0.05 to 0.00
clean, WD 14               11.63        98.1 %   0.00        -0.05 to 0.00
clean, N = 256             11.04        96.5 %   -0.01       -0.04 to 0.00
clean, N = 448             11.75        98.6 %   -0.07       -0.07 to 0.00
signal                     11.41        96.0 %   +0.06       -0.02 to +0.06
signal, WD 9               12.06        97.9 %   +0.01       -0.01 to +0.04
signal, WD 14              10.91        99.6 %   -0.01       -0.01 to +0.05
signal, N = 256            10.80        97.2 %   +0.03       -0.01 to +0.05
signal, N = 448            10.21        98.6 %   +0.07       -0.03 to +0.07
clean, level -1.0 dB       10.12        95.1 %   +0.05       -0.20 to +0.05
clean, level -0.5 dB       10.25        95.1 %   +0.13       -0.08 to +0.13
clean, level +0.3 dB       10.29        99.7 %   -0.03       -0.03 to +0.06
clean, level +0.6 dB       12.18        98.2 %   +0.04       -0.02 to +0.04
=========================  ===========  =======  ==========  ================

The last four rows are the level chains. Every chain meets 95 % at every
point from 10 to 24 dB, the lowest point of the fitted chains being 96.0 %
and that of the level chains 95.1 %. The margin is small, and the shares
rest on nine records per point, so a point can move by a few per cent
between record sets. The trained chains reach 23.2 to 23.8 dB of input SNR,
and the clean and signal chains stop near 19 dB, because centre-spike taps
do not filter the pulse shape.

With Gaussian noise at the input of the unit the corrected estimate reads
low below 14 dB (about 1.1 dB at 10 dB), because the table corrects the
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
in reset it copies the pending settings and takes ``i_epoch`` on
every clock. A valid word whose epoch differs from the active epoch loads the
pending settings and takes its epoch. The settings that a word loads apply to
every symbol of that word, the scale, DIFF and POL_SWAP alike.

9 Timing
========

The latency is 5 clocks at every N, which is the budget LAT_DEMAP.
``o_valid`` is ``i_valid`` delayed by 5 clocks, and low while ``i_rst_n`` is
low (section 1.1). ``o_side`` is the sideband of the same word. The pipeline stages are listed below.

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
2          error power, signal power and correlation per symbol
3 to 5     adder trees over the S symbols of a word
6          window accumulation with saturation
7          sliding sums updated, conversion stage 1 of the window sums
8          conversion stage 1 of the sliding sums, stage 2 of the window sums
9 to 13    conversion stages 3 to 7 of the window sums, ``o_snr.valid`` at 13
9 to 14    conversion stages 2 to 7 of the sliding sums, ``o_snr.avg_valid`` at 14
=========  ==================================================================

The conversion stages are listed below, counted from the bit length.

=====  =====================================================================================================
Stage  Work
=====  =====================================================================================================
1      bit length of each sum
2      table index
3      table lookup
4      logarithm difference D, level term, products of RC(i) with the two halves of C
5      product 12330 D, index U, lookups CR(j) and CF(j), sum of the two products and the rounding offset
6      shift, bias subtraction, saturation
7      scale times CF(j), ``o_snr`` written
=====  =====================================================================================================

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
