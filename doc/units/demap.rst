=============================================
ib_demap: 16-QAM decisions and soft bits
=============================================

1 Design
========

``ib_demap`` turns every symbol of both polarizations into four max-log LLRs
of Gray-mapped 16-QAM. The LLRs are computed per dimension from the symbol
component, multiplied by the LLR scale and saturated to W_LLR (6) bits. With
DM_CTRL.DIFF set the quadrant bits are decoded differentially across
consecutive symbols, and with DM_CTRL.POL_SWAP set the two polarizations
change places at the output.

The unit is an array of 2S identical lanes, one per polarization and symbol
position. Lane s takes the plain sign-bit LLRs of lane s - 1 for the
differential decoding, and lane 0 takes those of the last symbol of the
previous word from a small history. A shared part holds the active settings,
swaps the polarizations and counts the clipped LLRs.

1.1 Ports
---------

The ports are listed below. ``dm_cfg_t`` is defined in the register package.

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
o_valid    out  logic                              output word valid
o_data     out  llr_t [NPOL-1:0][S-1:0][3:0]       LLR b of symbol s of polarization p
o_side     out  side_t                             sideband of the word
o_sat      out  satword_t                          LLRs clipped in this word
=========  ===  =================================  ================================================

2 Formats
=========

An input symbol is a complex pair of 12-bit integers on the symbol scale of
the equalizer, with the 16-QAM levels at -768, -256, 256 and 768
(SYM_UNIT = 256). An LLR is a 6-bit two's complement integer from -32 to 31.

The LLR scale g is DM_SCALE, an unsigned 16-bit value in Q4.12, so 4096 is
1.0. The SNR-driven scale is not part of this revision. Both settings of
DM_CTRL.SCALE_OVR therefore use DM_SCALE.

3 Plain LLRs
============

3.1 Metrics
-----------

For a component v (the real part for bits b0 and b1, the imaginary part for
b2 and b3) the max-log values in units of 1/256 of the grid are given in the
following table. They are the interface values (-4x for a sign bit inside
the outer levels, and so on) multiplied by 256.

=========================  ============================
Bit and region             Metric m (integer)
=========================  ============================
sign bit, v > 512          -8 (v - 256)
sign bit, -512 <= v <= 512 -4 v
sign bit, v < -512         -8 (v + 256)
inner bit, any v           4 (abs(v) - 512)
=========================  ============================

3.2 Scale and saturation
------------------------

Each LLR is

.. code-block:: text

   l = saturate(round_shift(m g, 20), 6)

where m g is an exact integer product, round_shift adds 2^19 and shifts right
arithmetically by 20 bits (12 fraction bits of the scale and 8 of the grid
unit), and saturate clips to -32 .. 31. At g = 1.0 a point on the grid
therefore gets LLRs of magnitude 4 to 16. Every clipped plain LLR counts once
in ``o_sat``.

4 Differential decoding
=======================

4.1 Quadrant metrics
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

4.2 Inner bits and the output
-----------------------------

The output carries u0, u1, u2, u3 at the positions of b0 to b3. u1 and u3 are
the plain l1 and l3 if the real and imaginary parts of the symbol have the
same sign, and l3 and l1 if they differ. A component of zero counts as
positive. With DM_CTRL.DIFF clear the output is l0 to l3.

4.3 Previous symbol
-------------------

The previous symbol of symbol s > 0 is symbol s - 1 of the same word and
polarization. For symbol 0 it is symbol S - 1 of the previous valid word.
The history of l0 and l2 is updated by every valid word whatever the
setting of DIFF, and it is zero after any reset of the datapath.

5 Polarization swap
===================

With DM_CTRL.POL_SWAP set, output polarization 0 carries the LLRs of input
polarization 1 and the other way round. The swap follows the differential
decoding, which always works on the input polarizations.

6 Settings
==========

The unit keeps an active copy of its settings and an active epoch. While
``i_rst_n`` is low it copies the pending settings and takes ``i_epoch`` on
every clock. A valid word whose epoch differs from the active epoch loads the
pending settings and takes its epoch. The settings that a word loads apply to
every symbol of that word, the scale, DIFF and POL_SWAP alike.

7 Timing
========

The latency is 5 clocks at every N, which is the budget LAT_DEMAP.
``o_valid`` is ``i_valid`` delayed by 5 clocks, and ``o_side`` is the
sideband of the same word. The pipeline stages are listed below.

=====  ==================================================================
Clock  Stage
=====  ==================================================================
1      metrics m
2      product m g with the rounding offset, saturation (plain LLRs)
3      quadrant metrics and best pair per step
4      differential LLRs, output select
5      polarization swap, clip count and output register
=====  ==================================================================

Stages 3 and 4 work on values of at most 10 bits, so their several
comparison levels fit the clock period.

8 Assertions
============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the differential history changes only with a word and is zero after
reset, and no unknown value leaves with a valid word. Each lane checks the
range of its step metrics.
