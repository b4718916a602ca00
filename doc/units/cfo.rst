===========================================
ib_cfo: carrier frequency offset removal
===========================================

1 Design
========

``ib_cfo`` removes the carrier frequency offset from both polarizations with
one phase NCO. The NCO gives every symbol position of a word its own phase,
a quarter-wave sine table turns the phase into a phasor, and each symbol is
multiplied by the conjugate phasor and requantized.

The unit is an array of S identical lanes, one per symbol position, each
derotating both polarizations of its symbol. A shared part holds the NCO and
the active settings, and counts the clipped components.

In this revision the frequency is set by register and held. The fourth-power
estimator and its loop are not part of it.

1.1 Ports
---------

The ports are listed below. ``cfo_cfg_t`` and ``cfo_sts_t`` are defined in
the register package.

=========  ===  ============================  ================================================
Port       Dir  Type                          Meaning
=========  ===  ============================  ================================================
i_clk      in   logic                         clock
i_rst_n    in   logic                         datapath reset, synchronous, active low
i_valid    in   logic                         input word valid
i_data     in   csym_t [NPOL-1:0][S-1:0]      symbols, index 0 earliest
i_side     in   side_t                        sideband of the word
i_cfg      in   cfo_cfg_t                     pending settings
i_epoch    in   logic                         pending epoch, taken while in reset
o_valid    out  logic                         output word valid
o_data     out  csym_t [NPOL-1:0][S-1:0]      derotated symbols
o_side     out  side_t                        sideband of the word
o_sat      out  satword_t                     real components clipped in this word
o_sts      out  cfo_sts_t                     NCO frequency
=========  ===  ============================  ================================================

2 NCO
=====

2.1 Formats
-----------

Phase and frequency are W_PHASE-bit (32-bit) words in turns. The phase is
unsigned Q0.32 and wraps modulo one turn. The frequency is signed Q0.32 in
turns per symbol, so the offset range of +/-2 GHz at 60 GBd (about 0.033
turns per symbol) is well inside it. All NCO arithmetic is modulo 2^32.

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

The frequency is set by the rules in the following table. ``i_cfg`` is the
pending copy.

=================================================  ==========================================
Event                                              Frequency
=================================================  ==========================================
Every clock while ``i_rst_n`` is low               ``i_cfg.freq`` if ``i_cfg.preset`` is 1,
                                                   else zero
Valid word whose epoch differs from the active     ``i_cfg.freq`` if ``i_cfg.preset`` is 1,
epoch                                              else kept
Any other clock                                    kept
=================================================  ==========================================

A frequency loaded with a word applies to that word, both to its symbol
phases and to the advance of theta after it. ``o_sts.freq`` is the current
frequency. The gain, average and freeze fields are held in the active copy
for the estimator and have no effect yet.

3 Derotation
============

3.1 Sine table
--------------

The table has 2^8 + 1 = 257 entries of 12 bits:

.. code-block:: text

   T(i) = floor(2^11 sin(pi i / 512) + 0.5),   i = 0 .. 256

so T(0) = 0 and T(256) = 2048, which is 1.0. The table is a constant package
written by its generator script, which is kept beside the RTL.

3.2 Phasor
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

3.3 Product and requantization
------------------------------

For an input symbol x = xr + j xi of either polarization the output is
x exp(-j 2 pi phi), computed as

.. code-block:: text

   yr = saturate(round_shift(xr C + xi S, 11), 12)
   yi = saturate(round_shift(xi C - xr S, 11), 12)

with exact integer products and sums. round_shift adds 2^10 and shifts right
arithmetically by 11 bits, and saturate clips to -2048 .. 2047. Each clipped
real part counts once in ``o_sat`` (0 to 4S per word). Because |C + jS| can
exceed 2048 slightly and a full-scale corner grows by up to sqrt(2) when it is
rotated, saturation is possible only near full scale.

4 Timing
========

The latency is 7 clocks at every N, within the budget LAT_CFO of 10.
``o_valid`` is ``i_valid`` delayed by 7 clocks, and ``o_side`` is the
sideband of the same word. The pipeline stages are listed below.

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

5 Assertions
============

The module checks the following properties in simulation: the output valid
is the input valid delayed by the latency, the sideband travels with its
word, the NCO phase and frequency change only with a valid word, the phase
advances by S times the frequency of the word, the phase is zero after
reset, and no unknown value leaves with a valid word. Each lane checks that
its phasor stays within 1.0 in magnitude per component.
