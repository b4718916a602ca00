=====================================
ib_eq: 2x2 butterfly equalizer
=====================================

1 Design
========

``ib_eq`` separates the two polarizations and removes the residual linear
distortion left after dispersion compensation. It is a 2x2 butterfly of four
complex FIR filters (xx, xy, yx, yy) of EQ_TAPS taps each, spaced by half a
symbol. Every clock with a valid word it forms S output symbols per
polarization from the 2S half-symbol samples of each input polarization and
the history of earlier words.

The unit is an array of S identical lanes, one per output symbol position.
A lane computes both polarizations of its symbol with 16 EQ_TAPS real
multipliers and a pipelined adder tree. A shared part holds the sample
history, the taps and the active settings, and counts the clipped
components.

The taps are held in registers. They are loaded from the tap window with a
new configuration epoch and are otherwise constant. The adaptive update and
the singularity check are not part of this revision.

1.1 Ports
---------

The ports are listed below. Complex words hold the real part in the low half.
``eq_cfg_t``, ``eq_taps_t`` and ``eq_sts_t`` are defined in the register
package.

=========  ===  ===============================  ==================================================
Port       Dir  Type                             Meaning
=========  ===  ===============================  ==================================================
i_clk      in   logic                            clock
i_rst_n    in   logic                            datapath reset, synchronous, active low
i_valid    in   logic                            input word valid
i_data     in   ce_t [NPOL-1:0][S-1:0][1:0]      samples, [p][s][0] on time, [p][s][1] T/2 later
i_side     in   side_t                           sideband of the word
i_cfg      in   eq_cfg_t                         pending settings
i_epoch    in   logic                            pending epoch, taken while in reset
i_taps     in   eq_taps_t                        tap window
o_valid    out  logic                            output word valid
o_data     out  csym_t [NPOL-1:0][S-1:0]         symbols, index 0 earliest
o_side     out  side_t                           sideband of the word
o_sat      out  satword_t                        real components clipped in this word
o_taps     out  eq_taps_t                        live taps, zero beyond EQ_TAPS
o_sts      out  eq_sts_t                         status
=========  ===  ===============================  ==================================================

2 Formats
=========

2.1 Samples and symbols
-----------------------

An input sample is a complex pair of WE-bit (10-bit) two's complement
integers. An output symbol is a complex pair of W_SYM-bit (12-bit) integers.

The symbol scale places the 16-QAM levels -3, -1, +1 and +3 at SYM_UNIT times
these values, with SYM_UNIT = 256, so the outer level is 768 and the full
scale of 2047 leaves 8.5 dB of headroom above it. The demapper and the phase
search assume this scale. With the centre spike taps the equalizer gain is 4,
so an input grid of 64 per level unit gives the nominal output scale.

2.2 Taps
--------

A tap is a complex pair of W_TAP-bit (16-bit) two's complement integers in
Q2.14, so 16384 is 1.0 and the range is -2.0 to 2.0 - 2^-14. Entry
``[f][t][r]`` of ``eq_taps_t`` is filter f (0 xx, 1 xy, 2 yx, 3 yy), tap t
(0 first) and part r (0 real, 1 imaginary). Only taps 0 to EQ_TAPS - 1 are
used, and ``o_taps`` reads zero beyond them.

3 Filtering
===========

3.1 Sample sequence
-------------------

For each polarization the valid input words form one half-symbol sequence u.
Sample 2s + h of word k (h = 0 on time, h = 1 half a symbol later) is
u(2 S k + 2s + h), where words are counted from 0 after the datapath leaves
reset and only valid words are counted. Samples before the first word are
zero.

3.2 Tap alignment
-----------------

Let c = (EQ_TAPS - 1) / 2 be the centre tap and D = floor((EQ_TAPS - 1) / 4)
the output delay in symbols. Output symbol s of word k is symbol
n = S k + s - D of the stream, and for output polarization o it is

.. code-block:: text

   A_o(n) = sum over t = 0 .. EQ_TAPS-1 of
            w_o0(t) u_X(2n + c - t) + w_o1(t) u_Y(2n + c - t)

where w_00 is xx, w_01 xy, w_10 yx and w_11 yy, all as integers. The centre
tap multiplies the on-time sample of symbol n, tap 0 the latest sample and
tap EQ_TAPS - 1 the earliest. Symbols with n < 0 are formed from the zeros
ahead of the stream. The delay D is the smallest that keeps the latest sample
inside the current word, and its values are given in the following table.

=========  ======  =====  =====================================
EQ_TAPS    c       D      Past samples read per polarization
=========  ======  =====  =====================================
7          3       1      5
15         7       3      13
21         10      5      20
=========  ======  =====  =====================================

The products and their sum are exact integers, so the order of summation has
no effect on the result.

3.3 Rounding and saturation
---------------------------

Each real part of A is rounded and saturated once:

.. code-block:: text

   y = saturate(round_shift(A, 12), 12)

where round_shift adds 2^11 and shifts right arithmetically by 12 bits, and
saturate clips to -2048 .. 2047. A real part that is clipped counts once in
``o_sat``, which is the number of clipped real parts of both polarizations in
the word (0 to 4S). No intermediate value is rounded or can wrap.

3.4 History
-----------

The history holds the last 2D + c samples of each polarization from earlier
valid words (table in section 3.2). This is within the history rule of the
architecture description, section 2 (a window of ceil(span / S) + 1 words for
a span of c + 1 symbols, the current word included), and it is checked at
elaboration. The
history is zeroed while the datapath is in reset and moves only with a valid
word.

4 Taps and settings
===================

The unit keeps an active copy of its settings and an active epoch. The taps
are loaded by the rules in the following table. ``i_cfg`` is the pending
copy.

==============================================  ===============================================
Event                                           Effect
==============================================  ===============================================
Every clock while ``i_rst_n`` is low            settings copied, epoch set to ``i_epoch``,
                                                taps set to the window if ``i_cfg.load_taps``
                                                is 1, else to the centre spike
Valid word whose epoch differs from the active  settings copied, epoch taken from the word,
epoch                                           taps set to the window if ``i_cfg.load_taps``
                                                is 1, else kept
Any other clock                                 nothing changes
==============================================  ===============================================

The centre spike is 1.0 (16384 real) at tap c of xx and yy, and zero
elsewhere. Every output symbol of the word that brings a new epoch is formed
with the taps that this word loads, including the D symbols whose samples
arrived with the previous word. ``o_taps`` shows the active taps from the
clock after a load.

5 Timing
========

5.1 Latency
-----------

The latency is 6 clocks at every EQ_TAPS and N, within the budget LAT_EQ of
14. ``o_valid`` is ``i_valid`` delayed by 6 clocks, and ``o_side`` is the
sideband of the same word. The pipeline stages are listed below.

=====  ==================================================================
Clock  Stage
=====  ==================================================================
1      sample window (current word and history)
2      real products, 16-bit by 10-bit
3      sums of groups of eight leaves (three adder levels)
4      sums of groups of eight group sums
5      last addition, shift, saturation
6      clip count and output register
=====  ==================================================================

The rounding offset 2^11 enters the tree as one more leaf. Each real output
has 4 EQ_TAPS + 1 leaves, at most 85, so two group stages leave at most two
terms for the last addition.

5.2 Status
----------

``o_sts.mode`` reports the mode field of the active settings. The error and
signal powers and the singularity pulse belong to the adaptive update and
read zero in this revision.

6 Assertions
============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the history changes only with a valid word and is zero after reset,
the taps change only on a load, and no unknown value leaves with a valid
word. The tap span and the latency are checked at elaboration.
