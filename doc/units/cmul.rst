==========================================
ib_cmul: coefficient multiply, two banks
==========================================

1 Design
========

``ib_cmul`` multiplies each bin of the forward FFT output by the dispersion
compensation response, for both polarizations, one block per clock. The
response is held in two banks per polarization of N complex coefficients,
built from flip-flops because all N are read every clock. The block's bank
tag selects the active bank, and the other bank can be written by its owner
(the coefficient generator or the host) without disturbing the blocks in
flight. A swap therefore takes effect between two blocks and loses nothing.

The unit is an array of 2N identical lanes, one per polarization and bin. A
lane holds the two coefficients of its bin and computes its product. A shared
part decodes the writes, counts the clipped components and provides the
read-back of the inactive bank.

1.1 Ports
---------

The ports are listed below. ``cd_t`` words hold the real part in the low WD
bits and the imaginary part in the high WD bits. ``coef_wr_t`` is defined in
the register package.

=============  ===  ============================  ==============================================
Port           Dir  Type                          Meaning
=============  ===  ============================  ==============================================
i_clk          in   logic                         clock
i_rst_n        in   logic                         datapath reset, synchronous, active low
i_cfg_rst_n    in   logic                         chip reset, clears the banks only
i_valid        in   logic                         spectrum block valid
i_data         in   cd_t [NPOL-1:0][N-1:0]        forward FFT output, bin k at port k
i_side         in   side_t                        sideband of the block
i_bank         in   logic                         tag stamped on new blocks (STATUS.BANK)
i_host_wr      in   coef_wr_t                     host window write
i_gen_wr       in   coef_wr_t [G_COEF-1:0]        generator writes
i_src_gen      in   logic                         owner of the inactive bank, 1 generator
i_rd_pol       in   logic                         read-back polarization
i_rd_index     in   logic [LOG2N-1:0]             read-back bin
o_rd_data      out  logic [2WF-1:0]               read-back entry, {im, re}
o_valid        out  logic                         weighted spectrum valid
o_data         out  cd_t [NPOL-1:0][N-1:0]        weighted spectrum, bin k at port k
o_side         out  side_t                        sideband of the block
o_sat          out  satword_t                     real components clipped in this block
o_bank_seen    out  logic                         tag of the last block that left the unit
=============  ===  ============================  ==============================================

2 Coefficients
==============

2.1 Format
----------

Entry k of a bank (k = 0 to N - 1) is the response at bin k in natural order.
Bin k is the frequency k/N of the sample rate for k < N/2 and (k - N)/N for
k >= N/2, the same numbering as the forward FFT output. An entry holds two
WF-bit two's complement integers, C = Cre + j Cim, packed as {Cim, Cre} with
Cre in the low WF bits. Its value is C / 2^(WF-1), so the gain of one is
2^(WF-1), which is just outside the range. At WF = 6 the largest real
coefficient is 31, a gain of 31/32.

2.2 Convention
--------------

The banks must hold the response of a causal filter of at most N - P + 1 taps.
With taps h(n), n = 0 to N - P, the entry of bin k is the integer nearest to

    C(k) = 2^(WF-1) sum over n of h(n) exp(-j 2 pi k n / N)

per real part, clipped to WF bits. A response designed centred on time zero,
hc(n) for n = -P/2 to P/2, meets this after a delay of N/4 samples, which is a
factor of (-j)^k on bin k:

    C(k) = 2^(WF-1) (-j)^k sum over n of hc(n) exp(-j 2 pi k n / N)

The factor (-j)^k is 1, -j, -1, j for k mod 4 = 0, 1, 2, 3. The coefficient
generator, host-loaded coefficients and the models all use this convention.
With it the kept outputs of the overlap-save filter are the linear
convolution of the input stream with h(n), as the subsystem specification
states. Coefficients that do not meet the length limit give circular
convolution on the kept outputs.

2.3 Writes
----------

A write stores one entry. Its fields select the bank (``bank``), the
polarization (``pol``) and the bin (``index``), and ``re`` and ``im`` give the
value. A write presented with ``valid`` set in cycle c is stored at the end of
cycle c, so a block at the input in cycle c + 1 or later sees it.

The writes come from one port at a time, chosen by ``i_src_gen``, as shown
below. The other port is ignored.

===========  =====================================================================
i_src_gen    Writes taken
===========  =====================================================================
0            ``i_host_wr``, one entry per clock
1            ``i_gen_wr[g]`` for g = 0 to G_COEF - 1, up to G_COEF entries per clock
===========  =====================================================================

Generator port g serves only the bins whose index is congruent to g modulo
G_COEF, so each entry has a single write source and no wide multiplexer. A
generator writing G_COEF consecutive bins starting at a multiple of G_COEF
meets this. A write on port g to another bin, and any write to a bin of N or
more, is not stored. N must be a multiple of G_COEF (16), which holds at all
tested size.

The unit stores each write it is given, whichever bank it names. The
register unit is responsible for writing only the inactive bank and only
while no swap is pending (section 2.4).

2.4 Bank selection and swap
---------------------------

A block at the input in cycle c uses bank ``i_side.bank`` for all its bins,
with the entries as they stand at the start of cycle c. The block reads the
bank in that cycle only. So a bank changes only between blocks, and a swap is
seen by the first block that carries the new tag.

``o_bank_seen`` reports the tag of the last block that left the unit. It
changes only in a cycle with ``o_valid`` high, where it equals
``o_side.bank``, and it holds through gaps. While ``i_rst_n`` is low it
follows ``i_bank`` with one clock of delay, so a swap requested while the
datapath is in reset is seen in the next cycle. After release it holds the
last value of ``i_bank`` until the first block leaves the unit.

The register unit toggles the stamped tag on a swap and refuses writes until
``o_bank_seen`` equals the new tag. Because ``o_bank_seen`` changes only when
the first new-tag block leaves, all blocks that used the old bank have left
the unit by then. The unit checks the following by assertion. A write does not
name the bank given by ``i_bank``, the bank given by ``o_bank_seen`` (out of
datapath reset), or the tag of a valid block at the input, inside the unit or
at the output.

2.5 Read-back
-------------

``o_rd_data`` in cycle c + 1 is the entry at (``i_rd_pol``, ``i_rd_index``)
of bank not(``i_bank``), all three taken in cycle c, as stored at the start of
cycle c. An index of N or more reads zero. The register is cleared by the chip
reset and works while the datapath is in reset.

2.6 Reset
---------

The chip reset (``i_cfg_rst_n`` low) clears all entries of both banks to zero.
The datapath reset does not change the banks, and writes are taken while it
is asserted.

3 Arithmetic
============

For bin k with input X = a + jb (WD bits per part) and coefficient C = c + jd
of the bank chosen by the block tag, the exact sums

    SR = a c - b d
    SI = a d + b c

are formed on WD + WF + 1 bits, which holds all cases. The output is

    Y = sat(rs(SR, WF - 1)) + j sat(rs(SI, WF - 1))

with rs(x, s) = floor((x + 2^(s-1)) / 2^s), the package function
``round_shift``, and sat clipping to [-2^(WD-1), 2^(WD-1) - 1]. Each real part
that sat changes counts as one clipped component. ``o_sat`` is the count over
all bins and both polarizations of the block, from 0 to 4N.

As an example at WD = 11 and WF = 6, X = 1000 - 7j and C = 31 + 0j give
SR = 31000 and SI = -217, so Y = 969 - 7j. X = -1024 - 1024j and C = -32 - 32j
give SR = 0 and SI = 65536, so Y = 0 + 1023j with one clipped component.

4 Timing
========

The latency is 3 clocks. The first registers the bank selection, the second
the complex sums and the third the rounded and clipped result with its clip
count. ``o_valid`` is ``i_valid`` delayed by 3 clocks whatever the gaps, and
``o_side`` is ``i_side`` of the same block. The datapath reset clears the
valid pipeline, so nothing that entered before or during reset leaves the
unit. The data registers are loaded only with valid blocks and are not reset.

5 Checks
========

The unit carries the following assertions.

* No write names the stamped bank, the seen bank or the bank of a block in
  the unit (section 2.4).
* Host writes only while ``i_src_gen`` is 0, generator writes only while it
  is 1.
* Generator port g writes only bins congruent to g modulo G_COEF, and no write
  names a bin of N or more.
* ``o_valid`` and ``o_side`` follow ``i_valid`` and ``i_side`` with the
  latency of section 4.
* ``o_bank_seen`` follows ``i_bank`` in reset, changes only with a valid
  output block and equals its tag.
