=================================
ib_osc: overlap-save commutator
=================================

1 Design
========

``ib_osc`` turns the stream of P-sample words from the front end into
overlapping N-sample blocks, N = 2P, one block per valid word. Each block is
the previous valid word followed by the current one, so each sample enters
two consecutive blocks. The block leaves in the input order of the forward
FFT, so the FFT needs no reordering network and no second
overlapping FFT is needed.

The unit holds one word of history per polarization. The history is loaded
only on a valid word, so a gap in the stream does not change the blocks that
follow it. The unit also stamps the block sideband (bank tag and epoch) that
travels with the block to the end of the chain.

1.1 Ports
---------

The ports are listed below. Complex samples are ``cd_t`` words, with the real
part in the low WD bits and the imaginary part in the high WD bits, both in
two's complement. Index 0 of a polarization array is X.

=========  ===  ===========================  ==============================================
Port       Dir  Type                         Meaning
=========  ===  ===========================  ==============================================
i_clk      in   logic                        clock
i_rst_n    in   logic                        datapath reset, synchronous, active low
i_valid    in   logic                        input word valid
i_data     in   cd_t [NPOL-1:0][P-1:0]       input word, sample 0 earliest
i_bank     in   logic                        bank tag for new blocks
i_epoch    in   logic                        configuration epoch for new blocks
o_valid    out  logic                        block valid
o_data     out  cd_t [NPOL-1:0][N-1:0]       block in FFT input order (section 2.2)
o_side     out  side_t                       sideband of the block
=========  ===  ===========================  ==============================================

2 Blocks
========

2.1 Block layout
----------------

Let w(m) be the m-th valid input word after reset (m = 0, 1, ...) and
w(m)[pol][i] its sample i. The block b(m) built from w(m) has the time indices
t = 0 to N - 1 given below, for each polarization.

==============  ===============================  ==============================
Time index t    Sample                           Source
==============  ===============================  ==============================
0 to P - 1      w(m - 1)[pol][t]                 previous valid word (history)
P to N - 1      w(m)[pol][t - P]                 current word
==============  ===============================  ==============================

For m = 0 the previous word w(-1) is all zeros. A sample of w(m) therefore
appears in block b(m) at time index P + i and in block b(m + 1) at time index
i. After the inverse FFT only time indices P to N - 1 are kept, so every
sample reaches exactly one kept output.

2.2 Output order
----------------

Output port p of a polarization carries time index t = pfa_in_index(p, N, N7),
the package function, which is the input map of the FFT:

    t = (N2 (p mod N7) + N7 floor(p / N7)) mod N,  N2 = N / N7

At N7 = 1 (N = 64 and 256) the map is the identity, so port p carries time
index p. At N = 448 port 1 carries time index 64 and port 7 carries time
index 7, for example. The map is a permutation, and its inverse is the
package function ``pfa_in_port``.

2.3 Sideband
------------

``o_side.bank`` and ``o_side.epoch`` are the values of ``i_bank`` and
``i_epoch`` in the cycle in which the current word was valid. The unit does
not interpret them.

3 History and reset
===================

The datapath reset (``i_rst_n`` low) clears the history to zero and clears
the output valid. It is asserted by the chip reset, by CTRL.DP_RESET and while
CTRL.ENABLE is 0, so after each of them the first block has zeros at time
indices 0 to P - 1. A word presented while ``i_rst_n`` is low is dropped and
does not enter the history. The first valid word after release is w(0).

The output data register is loaded only with a valid block and is not reset.
Its contents have no meaning while ``o_valid`` is low.

4 Timing
========

The latency is 1 clock. ``o_valid`` is ``i_valid`` of the previous cycle, and
it is low in the first cycle after ``i_rst_n`` rises. The block of a word
valid in cycle c leaves in cycle c + 1, whatever the gaps before it.

5 Checks
========

The unit carries the following assertions.

* The input map is a permutation of 0 to N - 1 and ``pfa_in_port`` inverts it.
* ``o_valid`` and ``o_side`` follow ``i_valid``, ``i_bank`` and ``i_epoch``
  with the latency of section 4.
* The current half of a block is the last valid input word.
* The previous half of a block is the current half of the block before
  it, and all zeros for the first block after reset.
* The history is zero in the cycle after reset.
