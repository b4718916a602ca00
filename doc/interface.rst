=======================
Interface specification
=======================

``ib_rxeq_top`` receives dual-polarization 16-QAM at 60 GBd, sampled at 8/7
samples per symbol on four 6-bit ADC lanes. It compensates chromatic
dispersion, recovers the symbol clock, separates the polarizations, removes
the carrier frequency offset and phase, and delivers four soft bits per
symbol to the FEC. All ports are synchronous to one clock, ``i_clk``, at
320 MHz. The host controls the block through an APB4 port and one interrupt.

The port widths depend on two sizes derived from the build parameter N: P,
the samples per ADC word and per lane (N/2), and S, the symbols per output
word and per polarization (7P/8). Their values for each build are given in
Architecture, section 2. The default build has P = 224 and S = 196.

1 Ports
=======

1.1 Port list
-------------

The ports of ``ib_rxeq_top`` are listed in the following table.

================  ===  ==========  =================================================
Port              Dir  Width       Meaning
================  ===  ==========  =================================================
i_clk             in   1           clock
i_rst_n           in   1           synchronous active-low reset
i_adc_valid       in   1           ADC word valid, any gap pattern
i_adc_xi          in   6P          X polarization, in-phase lane
i_adc_xq          in   6P          X polarization, quadrature lane
i_adc_yi          in   6P          Y polarization, in-phase lane
i_adc_yq          in   6P          Y polarization, quadrature lane
i_psel            in   1           APB select
i_penable         in   1           APB enable
i_pwrite          in   1           APB write
i_paddr           in   12          APB byte address
i_pwdata          in   32          APB write data
i_pstrb           in   4           APB write strobes
i_pprot           in   3           APB protection type
o_prdata          out  32          APB read data
o_pready          out  1           APB ready
o_pslverr         out  1           APB error
o_llr_tvalid      out  1           LLR word valid, no ready
o_llr_tdata       out  48S         LLR word
o_irq             out  1           interrupt, active high
================  ===  ==========  =================================================

1.2 ADC words
-------------

The four lanes are qualified together by ``i_adc_valid``. Each lane carries P
samples in 6-bit two's complement. Sample k (0 to P-1, 0 earliest) of a lane
is at bits [6k +: 6], so sample 0 occupies bits [5:0]. The complex sample of
a polarization is I + jQ. Every code from -32 to 31 is accepted, the
full-scale codes included. A word that is presented while
``i_adc_valid`` is low, or while the datapath is in reset (section 5), has no
effect.

1.3 LLR words
-------------

Each word on ``o_llr_tdata`` carries S symbols of both polarizations with four
6-bit LLRs per symbol. LLR b (0 to 3) of symbol s (0 to S-1, 0 earliest) of
polarization p (0 X, 1 Y) is at bits [6 (4 (S p + s) + b) +: 6], in two's
complement from -32 to 31.

The 16-QAM points are Gray-mapped per dimension. Bits b0 and b1 select the
in-phase level and bits b2 and b3 the quadrature level, as shown in the
following table. The first bit of each pair is 1 on the positive levels, and
the second is 1 on the inner levels.

==========  ===========  ===========
Level       b0 b1 (I)    b2 b3 (Q)
==========  ===========  ===========
-3          0 0          0 0
-1          0 1          0 1
+1          1 1          1 1
+3          1 0          1 0
==========  ===========  ===========

A positive LLR means that the bit is more likely 0. An LLR is the max-log
value, the squared distance to the nearest point with the bit at 1 less the
squared distance to the nearest point with the bit at 0, multiplied by the
LLR scale g and saturated. With the symbol component x in units of the grid
(levels at -3, -1, 1 and 3), the max-log values per dimension are

* -4x for \|x\| <= 2, -8 (x - 1) for x > 2 and -8 (x + 1) for x < -2, for a
  sign bit (b0 or b2),
* 4 (\|x\| - 2) for an inner bit (b1 or b3).

The grid is that of the radius-directed error of the equalizer, whose three
radii are those of the points (1, 1), (1, 3) and (3, 3). The scale is set per
polarization. While DM_CTRL.SCALE_OVR is clear, g is 2 / E, where E is the
estimated mean squared distance of that polarization's symbols from their
decisions, in squared grid units. An LSB is then half a natural-log unit, and
at the nominal signal power of 10 squared grid units g equals SNR / 5. While
DM_CTRL.SCALE_OVR is set, g is given by DM_SCALE. The demapper specification
gives the estimate of E, the format of DM_SCALE, the word lengths and the
order of rounding.

1.4 Differential quadrant decoding
----------------------------------

The phase search cannot tell the four quadrant rotations of 16-QAM apart, and
a cycle slip rotates every later symbol by 90 degrees. With DM_CTRL.DIFF set
the demapper expects quadrant-differential mapping and decodes it, so that a
constant rotation has no effect and a slip affects the quadrant bits of one
symbol. The mapping is defined per polarization on the symbol sequence in
transmit order, as follows.

The quadrants are numbered counterclockwise, 0 for I > 0 and Q > 0, 1 for
I < 0 and Q > 0, 2 for I < 0 and Q < 0, and 3 for I > 0 and Q < 0. Bits u0
and u2 of a symbol select the quadrant step d from the previous symbol, as
shown in the following table.

=======  ====================
u0 u2    Step d (quadrants)
=======  ====================
0 0      0
0 1      1 (+90 degrees)
1 1      2 (180 degrees)
1 0      3 (-90 degrees)
=======  ====================

The quadrant of symbol k is q(k) = (q(k-1) + d) mod 4, with q(-1) = 0 at the
transmitter. Bits u1 and u3 select the point inside the quadrant. The point
is (a + jb) j^q(k), with a = 1 if u1 = 1, else 3, and b = 1 if u3 = 1, else 3.
In quadrant 0 this is the point that the plain mapping gives to b1 = u1 and
b3 = u3.

The demapper first forms the plain LLRs l0 to l3 of each symbol as in
section 1.3, scaled and saturated, and then decodes them as follows. The metric of quadrant q of
symbol k is

.. code-block:: text

   M(k, q) = (sI l0(k) + sQ l2(k)) / 2

where sI is +1 if quadrant q has I < 0 and -1 otherwise, and sQ likewise for
Q < 0. The LLR of u0 of symbol k is the largest M(k-1, p) + M(k, c) over the
eight quadrant pairs (p, c) whose step (c - p) mod 4 has u0 = 0, less the
largest over the eight pairs with u0 = 1. The LLR of u2 is formed in the same
way. The LLRs of u1 and u3 are l1 and l3 of symbol k if its decided quadrant
is 0 or 2, and l3 and l1 if it is 1 or 3. The decided quadrant uses the signs
of I and Q, with zero taken as positive. The output carries u0 to u3 in the
positions of b0 to b3.

The previous symbol of symbol 0 of a word is symbol S-1 of the previous word
of the same polarization. For the first symbol after any reset of the
datapath the previous plain LLRs are taken as zero, so the LLRs of its u0 and
u2 are zero.

1.5 Polarization swap
---------------------

The equalizer can converge with its X output on the transmitted Y
polarization. With DM_CTRL.POL_SWAP set, the LLRs of the demapper's Y
polarization are placed at p = 0 and those of X at p = 1. The swap is applied
after the differential decoding, which always follows the demapper's own
polarizations, so a change of POL_SWAP corrupts no symbol. The SNR, lock and
slip registers keep the demapper's own polarizations.

1.6 APB port
------------

The APB port is an APB4 slave with 32-bit data and a 12-bit byte address.
Section 4.1 gives the address alignment, the wait states, the effect of
``i_pstrb`` and the sampling of read data, and section 4.14 the cases that
answer with ``o_pslverr``. An access that answers with an error has no
effect.

1.7 Interrupt
-------------

``o_irq`` is the OR over the bits of IRQ_STATUS that are enabled in
IRQ_ENABLE. The status bits are sticky, and section 4.4 gives their sources
and the timing of ``o_irq``.

2 Streams
=========

2.1 Valid and gaps
------------------

Both streams are qualified by a valid bit alone. There is no backpressure, so
the source never waits and the sink must take every word. ``i_adc_valid`` can
follow any pattern, including none and long gaps. Every unit advances its
state only on a valid word, so the results do not depend on where the gaps
fall, and a gap travels down the chain as an empty slot.

2.2 Latency and output pattern
------------------------------

The dispersion compensator has a fixed latency from input valid to output
valid whatever the gap pattern, and its output valid pattern is its input
pattern delayed by that latency. At full duty it is at most 96 clocks from
the ADC word to the CDC output.

The LLR stream is emitted by the symbol gearbox, which sends a word whenever
it holds S symbols of each polarization. Its valid pattern therefore follows
the recovered symbol count and not the input pattern. Every recovered symbol
appears in exactly one LLR word, in order, except symbols dropped by an
overflow (section 2.4). From the gearbox on the latency is fixed. At full
duty an LLR word is valid at most 320 clocks after the ADC word whose samples
gave its last symbol.

The LLR stream runs from the first word after the datapath leaves reset,
whether or not the receiver is locked. Its values have meaning only while
STATUS.LOCK_X and STATUS.LOCK_Y are set.

2.3 Sideband
------------

Inside the chain every block carries two sideband bits, the coefficient bank
tag and the configuration epoch, stamped by the commutator and carried to the
end of the chain. They are not visible at the ports. The host sees their
effect through STATUS.BANK and STATUS.EPOCH, through STATUS.SWAP_PENDING and
STATUS.COMMIT_BUSY, and through the interrupts IRQ_SWAP_DONE and
IRQ_COMMIT_DONE (section 3). A symbol word leaving the gearbox carries the
sideband of the newest block that supplied one of its symbols.

2.4 Symbol rate limit and overflow
----------------------------------

The mean symbol rate must not exceed S symbols per clock. At full duty this
means at least 8/7 samples per symbol, and at the operating point of 60 GBd
on 68.57 GSa/s with the valid high about 95.7 % of the clocks it leaves 4.5 %
headroom. The gearbox absorbs the short-term variation of the interpolator,
which gives S - 1, S or S + 1 symbols per word.

Beyond the limit the gearbox backlog overflows. The symbols of the word that
do not fit are dropped and counted in DROP_COUNT, and IRQ_STATUS.GB_OVERFLOW
is set. Lock and statistics treat an overflow as a loss of lock in both
polarizations. Symbols already in the gearbox are kept, and the output stays
in order.

3 Configuration
===============

3.1 Commit and epoch
--------------------

Shadowed registers reach the units through the staging and pending copies
and the commit of section 4.12. While the datapath runs, a commit toggles the
pending epoch (STATUS.EPOCH), and the commutator stamps the pending epoch on
every block it launches. Each unit behind the commutator keeps its own active
copy of its settings and loads the pending copy when the first block of the
new epoch reaches it, so the settings move with the data. The front end,
which is ahead of the commutator, loads the pending copy on its first valid
word after the commit. Words already inside the front end at the commit are
stamped with the new epoch, and a block also holds the word before its new
one. The first blocks of an epoch, as many as the front-end latency in words
plus one, can therefore hold samples that the front end processed with its
old settings.

The end of the chain is the demapper. The commit is complete when a word of
the pending epoch leaves it, which EPOCH.SEEN shows, and then
STATUS.COMMIT_BUSY clears and IRQ_STATUS.COMMIT_DONE is set. A commit needs
data to travel, so during a gap in the ADC stream it stays busy. While the
datapath is in reset every unit copies the pending copy on every clock, so a
commit then is applied at once.

A commit changes the settings that later words use and never loads the CFO
NCO. CFO_FREQ and CFO_CTRL.PRESET committed while the datapath runs take
effect at the next start of section 3.4, so a commit of any other setting
leaves the frequency of a tracking NCO as it is.

3.2 Coefficient banks
---------------------

Each polarization has two banks of N coefficients. The block's bank tag names
the active bank, and the other bank is inactive and can be written. The tag
for new blocks is STATUS.BANK. The inactive bank is written by its owner,
the generator while CD_CTRL.SRC is 1 and the host through the coefficient
window while it is 0.

A swap is requested by writing 1 to CD_CTRL.SWAP, or by the generator at the
end of a generation. It toggles STATUS.BANK and sets STATUS.SWAP_PENDING. The
commutator stamps the new tag on the next block it launches. SWAP_PENDING
clears and IRQ_STATUS.SWAP_DONE is set in the clock after the first block
with the new tag is at the multiply output. Every block uses one bank for all
its bins, the banks change only between blocks, and every block launched after the
request uses the new bank. At the ADC port these are the words that enter
at most the front-end latency (ib_fe: ADC front end, section 6) before the
cycle in which STATUS.BANK changes, and every word after them. While the swap is
pending both banks are locked. While the datapath is in reset a swap
completes at once.

The coefficients are the frequency response of a causal filter of at most
N - P + 1 taps. Entry k of a bank is the response at bin k in natural order,
where bin k is at k/N of the sample rate for k < N/2 and at (k - N)/N for
larger k. A centred response (a dispersion compensator designed
around time zero) must be multiplied by (-j)^k, a delay of N/4 samples, to
meet this. The coefficient format and the gain of the multiply are given in
ib_cmul: coefficient multiply, two banks, section 2. Coefficients that do not meet the
length limit give circular convolution on the kept outputs.

3.3 Dispersion generation and scan
----------------------------------

With CD_CTRL.SRC set, writing 1 to CD_CTRL.GEN starts the generator, which
writes the response for CD_DISP into the inactive bank of both polarizations
and then requests a swap. STATUS.GEN_BUSY is set until the swap has been
requested, and IRQ_STATUS.GEN_DONE is set with the request. The generator
works on the register side, so it also runs while the datapath is in reset.
The response, its window, its length and the generation time are given in
Dispersion coefficient generator, section 3.

The dispersion limit of the build is given in Architecture, section 2. A
programmed or scanned value beyond it in either sign is clamped to it, the
value used is reported in CD_STATUS, and IRQ_STATUS.CD_CLAMP is set. A
positive value compensates a channel of positive dispersion. The sign
convention and the response are given in Dispersion coefficient generator,
section 3.

With CD_CTRL.SCAN set, the acquisition sequencer runs the dispersion scan
before the first generation. The scan scores the candidates CD_SCAN_BASE
plus i times the step, for i from 0 to the candidate count less 1, over the
programmed number of blocks per group of candidates. It forms its products
X(k) X*(k + N/8) from the forward FFT output, ahead of the coefficient
multiply, so that it measures the total dispersion of the channel whatever
the active bank holds. The timing detector uses the spectrum after the
multiply. The strongest candidate is written to CD_STATUS and generated once.
With CD_CTRL.SRC clear the result is reported but not generated, and the scan
ends with the result. With CD_CTRL.SRC set the scan hands its winner to the
generator in the first clock in which the generator is idle and no swap is
pending, and it ends in that clock, so a generation or a swap in progress
delays the end of the scan (Dispersion coefficient generator, section 5.6).
STATUS.SCAN_BUSY is set while the scan runs, and IRQ_STATUS.SCAN_DONE is set
when it ends. Outside acquisition, writing 1 to CD_CTRL.SCAN_GO starts one
scan at once, with the same outcome. The scan needs the datapath to run, and
a reset of the datapath stops it with no done status set.

3.4 Acquisition and loops
-------------------------

With ACQ_CTRL.RUN set, the acquisition sequencer brings the loops up as soon
as each has what it needs. It starts when the datapath leaves reset, on a
write of 1 to CTRL.ACQ_RESTART and, with CTRL.AUTO_REACQ set, on a loss of
lock. A start belongs to the clock of the write, the release or the loss that
causes it. It shows in ACQ_STATUS, clears lock and sends the loops a restart
pulse in the next clock, so a lock in the clock of that write is not taken and
a loss in the clock after it is not counted. The restart returns the loops to
their presets as a release from reset does, and lock is cleared in both
polarizations without counting a loss. The sequencer then passes the states
listed in the following table, one state per clock at most and at least one
clock in each state that it passes. ACQ_STATUS.STATE shows the state.

=========  ===========================================  =========================================
State      Left when                                    Next state
=========  ===========================================  =========================================
SETTLE     ACQ_CTRL.SETTLE words have left the          SCAN if CD_CTRL.SCAN is set, else GEN if
           dispersion compensator since the state was   CD_CTRL.SRC is set and ACQ_CTRL.KEEP_BANK
           entered, at once if SETTLE is 0              is clear, else TRACK
SCAN       the scan that the sequencer started ends     BANK if CD_CTRL.SRC is set, else TRACK
GEN        the sequencer has started the generator      BANK, or TRACK if CD_CTRL.SRC is cleared
BANK       the next swap completes (SWAP_DONE)          TRACK
TRACK      both polarizations are locked                LOCKED
LOCKED     a polarization loses lock                    TRACK
=========  ===========================================  =========================================

SETTLE counts the words that leave the dispersion compensator, which are the
words that reach the timing recovery. Its reset value of 24 covers the front
end, whose gain preset first applies to word 23 after a release (ib_fe: ADC
front end, section 4.1), so the timing loop takes no word at the gain of the
reset. In SCAN the sequencer starts a scan in the first clock in which no
scan runs and none was started in the clock before. In GEN it starts the
generator for CD_DISP in the first clock in which neither the generator nor
the scan runs, no swap is pending or requested, and no write to CD_CTRL is
accepted. The sequencer starts the scan or the generator in a clock in which
ACQ_STATUS.STATE reads SCAN or GEN, as a host write in that clock would. A
swap counts as pending through the clock in which it completes. The
front-end loops run from release in every state, as FE_CTRL sets them.
Settings that are frozen or preset by register are respected in every state.

The register side drives three run bits, one per loop group, and a restart
pulse. A loop whose run bit is clear holds its preset. The run bits in each
state are given in the following table.

==================================  ===========  ==========================  ==========================
Condition                           Timing       Equalizer                   CFO averaging
                                    (``run``)    (``eq_run``)                (``cfo_run``)
==================================  ===========  ==========================  ==========================
datapath in reset                   0            0                           0
SETTLE, SCAN, GEN, BANK             0            0                           0
TRACK, LOCKED, and IDLE             1            1 from the first tone       1 from the first word
(ACQ_CTRL.RUN clear)                             taken by the running loop   with the outputs separated
==================================  ===========  ==========================  ==========================

In TRACK the timing loop runs from the first block. The equalizer bit is set
in the clock after the first ``tone_valid`` of the timing detector that
comes L_TED clocks or more after the first clock with the timing bit set,
which is the tone of the first block that the running loop takes (L_TED is
given in ib_tr: timing recovery, section 5). The CFO bit is set in the clock after the
equalizer reports its outputs separated (``eq_sts.sep``, ib_eq: 2x2
butterfly equalizer) while the equalizer bit is set. Both bits then stay set
until the next start, and LOCKED keeps them, except that a singularity
reinitialization of the equalizer clears the CFO bit, which is set again in
the clock after ``eq_sts.sep`` is next seen. ACQ_STATUS.TR_RUN, EQ_RUN and
CFO_RUN show the three bits. ib_cfo sees ``i_acq.cfo_run`` in the same clock
as ACQ_STATUS.CFO_RUN shows it, so the averaging starts with the first valid
word at the ib_cfo input in a clock in which CFO_RUN reads 1.

With ACQ_CTRL.RUN clear the sequencer stays in IDLE, and the three bits
follow the same rule as in TRACK, counted from the release or from the last
start. The CFO averaging therefore never starts on unseparated outputs,
whatever the state. A start in IDLE (the release, CTRL.ACQ_RESTART or a
loss with CTRL.AUTO_REACQ) returns the loops to their presets, clears the
equalizer and CFO bits until the tone and the separation are seen again,
and, as in the other states, clears lock in both polarizations without
counting a loss. A write of 1 to CTRL.ACQ_RESTART with RUN clear therefore
clears STATUS.LOCK_X and STATUS.LOCK_Y, and lock is detected again from the
next window. Clearing RUN moves the sequencer to IDLE in the next clock from
any state. In TRACK and LOCKED the equalizer and CFO bits are kept, and in
the other states the timing bit is set and the other two wait as after a
start. Setting RUN while the datapath runs takes effect at the next
start.

The CFO estimator needs separated polarizations, because with a 45-degree
launch the fourth-power sums of the two mixed outputs can cancel. Its
averaging therefore restarts when the CFO bit rises, and the first complete
estimate after that on which the two polarizations agree (ib_cfo: carrier
frequency offset removal, section 4.5) is loaded into the NCO at gain 1. The
separation condition, the load guard, the tracking after the load and the
frequency term of the phase search are specified by the two units. The NCO
takes CFO_FREQ if CFO_CTRL.PRESET is set, else zero, while the datapath is
in reset and at every start, from the settings active at that start, and
holds it until the first load. The first start after a loss of lock, from
CTRL.AUTO_REACQ or from CTRL.ACQ_RESTART and with no reset of the datapath
in between, keeps the NCO frequency instead, because the carrier has not
changed with the loss. A commit does not load the NCO (section 3.1). CFO_EST
reports the NCO frequency, shared by both polarizations, and CFO_EST_X and
CFO_EST_Y the last estimate of each polarization.

Lock is detected per polarization from the window estimate of the SNR, which
the demapper delivers once per window of 16 words (ib_demap: 16-QAM
decisions and soft bits, section 4.2). The detector does not use SNR_EST,
which the demapper forms over the sliding sums of the last windows that hold
12,544 symbols per polarization, and its windows, rates and reset values
below are those of the window estimate. The sliding sums restart in both
polarizations in the clock after every start and in one polarization in the
clock after its loss of lock, and leave out the windows that the detector
discards after a start, as described below. After a start, SNR_EST keeps its
value up to the first window end, then reads 0 while the discarded windows
pass, and then holds the estimate over the windows since the start. After a
loss, the next window end gives the estimate of that polarization over one
window. Windows of a dropout that follow the loss are summed like any other
(ib_demap: 16-QAM decisions and soft bits, section 4.5). After a start the
detector discards every window that holds a word that entered the equalizer
in or before the clock of the start, or as one of the two words after it,
because those words may have met the old taps. A discarded window counts
neither above nor below, and it neither ends nor extends a run. The window
grid and the words in flight are counted on the register side from the valid
bits of the equalizer input and of the demapper input, which give the same
grid as the estimator. A window counts as above when its estimate is at
least LOCK_CFG.THRESHOLD, in a signed comparison, and as below otherwise. A
WINDOWS of 0 acts as 1.

A lock means that the estimate has stopped rising as well as crossed the
threshold, because the estimate still climbs while the equalizer and phase
loops converge. The run of consecutive windows above of an unlocked
polarization is cut into sub-blocks, counted from the first window of the
run, and S consecutive sub-blocks form a block. A sub-block holds
G = floor(WINDOWS / 2S) windows, or one window when that is 0. S and the lag
L in blocks are fixed per build, as given in the sizing table below. At the
end of every sub-block, once the run holds at least (L + 1) S sub-blocks,
the sum of the block that ends there is compared with the sum of the block
that ended L blocks (L S sub-blocks) earlier. The check passes when the
newer sum exceeds the older one by less than S G times LOCK_CFG.RISE, that
is, when the mean estimate has risen by less than RISE over L blocks. With
S and L at 1 the check compares adjacent blocks of floor(WINDOWS / 2)
windows at every block end. The polarization is
locked in the clock after the end of a sub-block whose check passes, once
the run holds at least WINDOWS windows. A check that fails moves the next
chance one sub-block on, and a window below ends the run and discards its
sub-blocks. With RISE at 0, or WINDOWS at 0 or 1, there is no settle check,
and an unlocked polarization is locked in the clock after its WINDOWS-th
consecutive window above. Window estimates must arrive at least two clocks
apart, which the window of 16 words ensures.

The reset values of WINDOWS and RISE depend on the build, as given in the
following table. They are sized from three figures: the noise of the
difference of two block means once the estimate has settled, the time
constant of the slowest loop still converging at lock, and the lock-time
target of section 3.5. That loop is the equalizer after its switch to RDE.
Its approach was fitted to the window estimates of acquisitions from reset
through the RTL chain, in probe runs of the lock testbench outside the make
targets. From 1.5 dB to 0.1 dB short of the final value the time constants
are 130 to 390 words at N = 64 with 15 and 21 taps and with WD 9, 270 to
1,000 words at 7 taps, 90 to 330 words at N = 256 and 70 to 180 words at
N = 448. The check is sized on the slowest of them, tau = 1,000, 330 and
180 words. A loop that converges exponentially with tau makes the mean of a
block exceed the mean of the block that ended L words before it by
d (e^(L / tau) - 1) when the later block is d short of the final value. At
N = 64 and 256 the lag of two blocks is chosen so that this rise at
d = 0.5 dB lies above RISE, and RISE so that it lies well above the noise of
a settled difference. At N = 448 the lock-time target of section 3.5 leaves
room for two blocks of 64 words only, so the check compares adjacent blocks
there, and the rise at 0.5 dB short with the slowest tau lies below RISE.
The noise grows at low SNR with the slope of the bias
correction (section 4.4 of the demapper specification), so it is given at
13 dB, 1 dB above the reset threshold, and at 20 dB. The sizing is given in
the following table.

=====  ====  ====  ==========  ==========  =======  ==============  =============  ============
N      S     L     Sub-block   Block, lag  WINDOWS  RISE            Window noise,  Rise at
                   (words)     (words)                              13 / 20 dB     0.5 dB short
=====  ====  ====  ==========  ==========  =======  ==============  =============  ============
64     4     2     96          384, 768    48       77 (0.301 dB)   0.34 / 0.23    0.58 dB
256    4     2     32          128, 256    16       115 (0.449 dB)  0.15 / 0.12    0.59 dB
448    1     1     64          64, 64      8        90 (0.352 dB)   0.14 / 0.08    0.21 dB
=====  ====  ====  ==========  ==========  =======  ==============  =============  ============

The window noise is the standard deviation in dB of the corrected window
estimate of one window through the chain model, and the rise is that of an
approach with the tau of the build. The window stays at 16 words at every
build, because the blocks and not the window set the noise of the check,
and a shorter window would only shorten the alignment to the window grid.

The detector was simulated on Gaussian window estimates with the measured
noise. An approach starts 3 dB short of its final value and closes with the
tau of the build, and an early lock is a lock taken while the mean of the
last block is more than 0.5 dB below the final value. The lock delay is
counted from the window at which the block mean of the noiseless approach
comes within 0.5 dB, and a negative delay is a lock before that window. A
settled run has no approach, and its lock word is counted from the first
window of the run. The rates per acquisition and
the delays in words are given in the following table, for 20,000
acquisitions and 20,000 settled runs at each point (``make lock-study``).

=====  =======  ===========  ==========  ============  ============  =============
N      SNR      Early lock   Lock delay  Lock delay    Failed        Settled lock,
       (dB)                  median      99 %          checks        99.9 %
=====  =======  ===========  ==========  ============  ============  =============
64     13       4.5e-4       592         1,168         1.4e-3        1,248
64     20       none         688         1,072         none          1,152
256    13       1.5e-2       96          192           none          384
256    20       1.9e-3       96          192           none          384
448    13       0.95         -48         16            3.0e-4        128
448    20       0.99         -48         -48           none          128
=====  =======  ===========  ==========  ============  ============  =============

A run needs (L + 1) S sub-blocks before its first check, which is three
blocks at N = 64 and 256 (1,152 and 384 words) and two blocks at N = 448
(128 words), and a failed check costs one sub-block. At N = 256 the reset
RISE leaves early locks of about 1.5 % on an approach with the slowest tau
at 13 dB. At N = 448 nearly every approach with the slowest tau of 180 words
locks while it is still more than 0.5 dB short, because adjacent blocks of
64 words cannot tell it from a settled estimate. A longer lag or a smaller
RISE there would add to a lock time that the target of section 3.5 does not
hold. The simulation treats the window noise as white, so the rates of
failed checks are the least certain figures.

The detector was also run on the window estimates recorded from RTL
acquisitions from reset, in probe runs of the lock testbench outside the
make targets, on links A, B, D and E of the lock tests and on random links
of 18 to 22.9 dB with several draws each. At N = 64 and 448 they were
recorded with an EQ_CTRL.MU_CMA of 9 at every tap count and an
EQ_SWITCH.ERR of 1.0, and at N = 256 with the reset values of this release
(links A and D with three draws, B with four, E with eight, and six random
links with 45/45 and 45/0 launches). The lock words and the shortfall of
the last block at lock against the final value are given in the following
table.

=====  ==========================  ============  ===========  =========  ==========  ==========
N      Builds                      Acquisitions  Both locked  Last lock  Median      Largest
                                                                         lock        shortfall
=====  ==========================  ============  ===========  =========  ==========  ==========
64     7, 15 and 21 taps, and      219           218          6,455      2,566       0.49 dB
       15 taps at WD 9
256    15 taps                     24            24           1,100      924         0.22 dB
448    15 taps                     30            30           657        545         0.69 dB
=====  ==========================  ============  ===========  =========  ==========  ==========

At N = 64 and 256 no polarization locked more than 0.5 dB short. At N = 448,
9 of the 60 polarizations locked 0.5 to 0.69 dB short, and the window
estimates over the four windows after the lock were within 0.48 dB of the
final value in every acquisition. At N = 64 the locks after the target are
those of the 21-tap builds and of link E at 15 taps, where with a step of
2^-9 the switch to RDE came from EQ_SWITCH.WORDS near word 2,400. With the
reset values of this release the switch there comes from the error power
(ib_eq: 2x2 butterfly equalizer, section 5.8), and the lock tests lock
inside the target (section 3.5). An estimate 0.5 dB short with
tau = 1,000 words is told from a settled one in about 600 words at N = 64
(the median lock delay above), so a lock much closer to the settling of
the estimate must come from a faster equalizer approach.

A polarization whose estimate has a mean 1 dB or more below THRESHOLD needs
WINDOWS windows above in a row, and with the window noise at 11 dB (0.64,
0.25 and 0.21 dB) the chance of such a run within ten times the lock-time
target is below 1e-55 at N = 64, below 1e-71 at N = 256 and below 1e-43 at
N = 448 (``make lock-study``).

LOCK_CFG takes effect in the clock after its write. A window delivered in
the clock of the write is still judged under the old values. The write then
ends the run of every unlocked polarization and discards its sub-blocks, so
that no sum taken under the old values is compared under the new ones,
and the next window above starts a new run. A locked polarization keeps its
lock and its run of windows below, which is counted against the new
WINDOWS.

A locked polarization loses lock in the clock after its WINDOWS-th
consecutive window below, with no settle check. A gearbox overflow ends the
run of windows of both polarizations, and both lose lock if they were
locked. Detection runs in TRACK and LOCKED, and in IDLE while the datapath
runs. In the other states and while the datapath is in reset the runs are
held at zero and lock stays clear.

Two loop events step the estimate again, so a lock before them would not
be a lock to the final SNR: a gain-1 load of the CFO NCO, and the switch of
the equalizer from CMA to RDE. On a CMA plateau the estimate can stay flat
several decibels below its final value until EQ_SWITCH.WORDS forces the
switch, and a flat estimate passes the settle check. The run of every
unlocked polarization is therefore held at zero, and its sub-blocks are
discarded, in every clock in which either event is still due:

* a load is due while the CFO bit is set and the CFO unit reports a load
  still to come (``cfo_sts.load_due``, ib_cfo: carrier frequency offset
  removal, section 4.5). No load is due while CFO_CTRL.FREEZE is set or
  while the keep level of the phase search skips the load;
* a switch is due while the active EQ_CTRL.MODE leaves the switch to the
  equalizer (0, or 3, which acts as 0), EQ_CTRL.FREEZE is clear and the
  equalizer reports CMA (``eq_sts.mode``, read as EQ_STATUS.MODE). With the
  mode forced to CMA or RDE, or the taps frozen, no switch is due.

The next run starts with the first window delivered after the last of
them ends, that is after the update word that takes or skips the load and
after the equalizer reports RDE. A locked polarization keeps its lock and
its run of windows below, also when a start of the equalizer returns it to
CMA.

A lock sets STATUS.LOCK_X or STATUS.LOCK_Y and the matching IRQ_STATUS.LOCK
bit. A loss clears the STATUS bit, sets the matching IRQ_STATUS.LOCK_LOSS
bit, adds 1 to LOSS_COUNT for each polarization that lost lock, and with
CTRL.AUTO_REACQ set starts acquisition again. A reset of the datapath and a
start clear lock without counting a loss.

A cycle slip found by the phase search increments SLIP_X or SLIP_Y and sets
IRQ_STATUS.SLIP_X or SLIP_Y. A singularity reinitialization increments
SING_COUNT and sets IRQ_STATUS.SINGULAR.

3.5 Lock time
-------------

The lock time is counted in ADC words from the first valid word after the
datapath leaves reset to the clock in which STATUS.LOCK_X and STATUS.LOCK_Y
are both set. The target of 2^17 symbols per polarization is 669 words at
N = 448, 1,170 at N = 256 and 4,681 at N = 64. The budget of each step at
N = 448 and a duty of 95.7 % is given in the following table, with clocks
converted to words at that duty. The loops start one after the other as
section 3.4 describes, and the chain latency is counted once, because every
loop converges on the words at its own input. Rows marked as a budget are
allotments that the unit must confirm by measurement.

=================================================  =====  ===========================================
Step                                               Words  Basis
=================================================  =====  ===========================================
Front-end gain preset reaches the timing loop      24     ACQ_CTRL.SETTLE of 24 at the compensator
                                                          output, word 23 the first at the preset
                                                          gain (ib_fe: ADC front end, section 4.1)
Chain latency, ADC word to the SNR estimate        107    112 clocks: 104 to the LLR output
                                                          (``make test-top_chain_n448``) less the 5
                                                          of the demapper, and 13 to the estimate
                                                          (``make test-demap_snr_n448``)
First tone of the running timing loop              8      L_TED clocks (ib_tr: timing recovery,
                                                          section 5), design figure
Timing pull-in                                     0      during the CMA
Equalizer to separated outputs (``eq_sts.sep``)    160    budget, equalizer
CFO averaging and gain-1 load                      64     budget, CFO removal, two intervals of
                                                          32 words (AVG 5)
Phase-search pull-in of the load error             128    budget, CFO removal, residual within
                                                          83 MHz in 95 % of acquisitions
Alignment to the window grid                       16     one window, design figure
Two lock blocks of 64 words                        128    LOCK_CFG.WINDOWS 8, the first settle
                                                          check (section 3.4)
Total                                              635    target 669
=================================================  =====  ===========================================

At one sigma of the load error the pull-in takes 74 words (38 +
58 ln(158 / 83)), and the total is 581 words. A failed settle check adds
one block of 64 words, which the margin of 88 words at one sigma covers.
With the slowest pull-in the margin is 34 words, and a failed check there
passes the target by 30 words. The first block can start inside the
pull-in row when the estimate crosses the threshold before the pull-in
ends, which the table does not count.

The table assumes that the bank is generated while the datapath is still
held in reset and ACQ_CTRL.KEEP_BANK is set, or that the host loads the
bank. With CD_CTRL.SRC set and KEEP_BANK at its reset value of 0, every
start generates the bank in acquisition, which adds 241 words (223 clocks of
generation and 29 clocks for the first block with the new tag to reach the
multiply). With CD_CTRL.SCAN set as well, the scan at the reset values of
CD_SCAN_CFG adds 49 words (51 clocks, Dispersion coefficient generator,
section 5.5) ahead of the generation, 290 words in all, and the target is
not met with the scan in acquisition. A load error of three sigma adds
about 270 words to the pull-in row, which the target does not cover.

The budget is measured end to end by the lock-time tests, which acquire from
reset with every register at its reset value. At N = 448 the five cases of
``make test-top_lock_time_n448`` (launches of 0, 30/60 and 45/45 degrees,
16.94 and 20 dB, and a quarter-symbol skew with 1 dB of PDL) lock by word
579, median 547, with the SNR at word 669 within 0.42 dB of its final value.
At N = 256 the eight cases of ``make test-top_lock_time_n256`` lock by word
1,057, median 929, against 1,170, with the SNR at word 1,170 within 0.20 dB
of its final value. At N = 64 the 31 cases of ``make test-top_lock_time``
lock by word 2,715, median 2,427, against 4,681, with the SNR at word 4,681
within 0.24 dB of its final value. The lock tests after convergence (``make
test-top_lock_converge`` and its variants, links with several draws of
noise and of sampling and carrier phase) lock by word 3,606 at N = 64 (21
taps), 1,051 at N = 256 and 668 at N = 448, with SNR_EST after the lock
within 0.34 dB of its final value. The rows marked as a budget are not
measured one by one.

4 Register map
==============

The registers are described in the sections below.

.. include:: registers.rst

5 Reset
=======

5.1 Reset sources
-----------------

There is one clock, and the logic is in two reset domains. The register side
(APB port, registers, coefficient banks, statistics) takes ``i_rst_n`` only.
The datapath (front end to demapper, and the sequencer, lock and SNR state
that track it) is in reset while ``i_rst_n`` is low, while CTRL.DP_RESET is
set or while CTRL.ENABLE is clear. The datapath can therefore be reset alone,
with the register side working normally. The register side cannot be reset
without the datapath.

A write to CTRL that sets DP_RESET or clears ENABLE puts the datapath in reset
from the next cycle, and a write that releases it takes the datapath out of
reset from the next cycle.

5.2 What each reset clears
--------------------------

The effect of each reset is given in the following table. CTRL.DP_RESET and a
clear CTRL.ENABLE have the same effect, and the datapath stays in reset for
as long as either holds.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - State
     - i_rst_n
     - CTRL.DP_RESET or CTRL.ENABLE clear
   * - Registers, staging copy, pending copy, epoch bit
     - reset values
     - kept
   * - Commit in flight
     - cleared
     - the travelling epoch is dropped and the commit completes (COMMIT_BUSY
       clears, IRQ_STATUS.COMMIT_DONE is set)
   * - Coefficient banks
     - cleared to zero
     - kept, and the host window can write them
   * - Bank tag (STATUS.BANK)
     - 0
     - kept
   * - Swap pending and bank lock
     - cleared
     - the swap completes (SWAP_PENDING clears, IRQ_STATUS.SWAP_DONE is set)
   * - Generation in progress
     - stopped, with no swap requested and no done status set
     - continues, and its swap completes at once
   * - Dispersion scan in progress
     - stopped, with no done status set
     - stopped, with no done status set
   * - Acquisition sequencer
     - idle
     - idle, and acquisition starts again on release
   * - Lock, runs of SNR windows, SNR and CFO estimates, timing tone
       (STATUS and ACQ_STATUS lock bits, CFO_EST_X, CFO_EST_Y, TR_TONE)
     - cleared
     - cleared, with no loss of lock counted
   * - Statistics counters and the statistics snapshot
     - zero
     - kept
   * - Tap window and tap snapshot
     - reset values
     - kept
   * - IRQ_STATUS
     - zero
     - kept, apart from the completions above
   * - Histories (skew, commutator, interpolator, equalizer, phase window,
       differential reference)
     - zero
     - zero
   * - Words in flight and gearbox backlog
     - discarded
     - discarded
   * - Front-end loops
     - preset as set by FE_CTRL
     - preset as set by FE_CTRL
   * - Timing loop
     - reset, or preset from TR_PERIOD and TR_PHASE
     - reset, or preset from TR_PERIOD and TR_PHASE
   * - Equalizer taps
     - centre spike on xx and yy
     - centre spike, or the tap window if EQ_CTRL.LOAD_TAPS is set
   * - CFO NCO
     - zero, or CFO_FREQ if preset
     - zero, or CFO_FREQ if preset
   * - Phase unwrap
     - quadrant 0
     - quadrant 0
   * - Active settings of each unit
     - copied from the pending copy on every clock
     - copied from the pending copy on every clock

DROP_COUNT and IRQ_STATUS.GB_OVERFLOW may count symbols of a word that
reaches the gearbox in the first clock of a datapath reset.

On release every unit starts from the pending settings and the bank named by
STATUS.BANK, as a commit does, and the first block sees zeros ahead of its
first sample, so no stale word is output.

5.3 Transfers during reset
--------------------------

No port accepts a transfer while the logic behind it is in reset. While
``i_rst_n`` is low ``o_pready`` is low, so no APB access completes, and
``o_llr_tvalid`` and ``o_irq`` are low. An ADC word presented while the
datapath is in reset is dropped, and the datapath starts with the first valid
word after release. While the datapath alone is in reset the APB port works
normally, but an access through a window into logic that is in reset answers
with an error and has no effect. In the first cycle after either reset ends
every port works normally. An APB access in that cycle completes, and an ADC
word in the cycle after the write that releases the datapath is the first
word processed. After ``i_rst_n`` the datapath stays in reset until
CTRL.ENABLE is written, because ENABLE resets to 0.

In the first cycle of a datapath reset ``o_llr_tvalid`` can still carry the
word registered at the edge of the write that resets the datapath, and that
word's saturation count is counted.

6 Errors
========

Each error and its outcome are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Outcome
   * - APB error case of the register map
     - ``o_pslverr`` with the completing access, and no effect
   * - Symbol rate above the limit
     - excess symbols of the word dropped and counted in DROP_COUNT,
       IRQ_STATUS.GB_OVERFLOW set, loss of lock in both polarizations
   * - Dispersion beyond the build's limit
     - clamped to the limit, value used in CD_STATUS, IRQ_STATUS.CD_CLAMP set
   * - Saturation at a requantization point
     - the value is clipped to the nearest end of its range, the real
       components clipped are added to the counter of that stage, which
       stops at its largest value, and IRQ_STATUS.SAT is set

The saturation counters follow the stage order front end, FFT, coefficient
multiply, inverse FFT, inverse FFT output, timing, equalizer, CFO, phase
search and demapper. No arithmetic in the chain wraps.

7 Concurrent requests
=====================

Where two requests meet on one register or resource the outcome is fixed, as
listed in the following table. A request refused with an error has no effect.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - CTRL.COMMIT while a commit travels, including the cycle in which the
       previous one completes
     - refused with an error
   * - Write to a shadowed register while a commit travels
     - accepted into the staging copy, applied by the next commit
   * - CTRL.COMMIT in the same write that sets DP_RESET or clears ENABLE
     - accepted and applied at once, with COMMIT_DONE set, unless a commit
       travels, when the write is refused with an error and the datapath
       reset is not set
   * - CTRL.COMMIT in the same write that releases the datapath
     - accepted, and the commit travels with the first blocks
   * - Host swap while the generator writes the inactive bank
     - refused with an error
   * - Host swap in the cycle in which the generator requests its own swap
     - refused with an error, because the generator is busy through the
       cycle of its request
   * - Host window write while a swap is pending
     - refused with an error
   * - Host window write while CD_CTRL.SRC is 1
     - refused with an error
   * - CD_CTRL.GEN and CD_CTRL.SWAP in one write
     - refused with an error
   * - Tap window write while a commit with EQ_CTRL.LOAD_TAPS travels
     - refused with an error
   * - Change of CD_CTRL.SRC while the generator or the scan runs or a swap
       is pending
     - refused with an error
   * - Swap requested in the cycle in which the last word before a gap
       reaches the commutator (the front-end latency after that word entered
       the ADC port)
     - the first block with the new tag is the first block after the gap.
       SWAP_PENDING stays set and the banks stay locked through the gap,
       until the clock after that block is at the multiply output.
   * - DP_RESET or a disable while a commit travels
     - the commit completes, and the settings are loaded on release
   * - DP_RESET or a disable while a swap is pending
     - the swap completes at once
   * - STATS_CTRL.SNAP or CLEAR in the cycle of a counter increment
     - as given in section 4.11
   * - Write of 1 to a sticky status bit in the cycle in which it is set
     - the set wins, and the bit stays set
   * - Read of a counter or status in the cycle of its update
     - returns the value held in the setup cycle of the read
   * - Two events on the same sticky bit in one cycle
     - the bit is set once, and each counter counts every event
   * - CTRL.ACQ_RESTART while the datapath is in reset
     - no effect, because acquisition starts on release
   * - CTRL.ACQ_RESTART in the write that releases the datapath
     - one start, on release
   * - CTRL.ACQ_RESTART in the clock of a loss of lock with AUTO_REACQ
     - one start, and the loss is counted and its interrupt set
   * - Loss of lock in the clock after a start, such as the clock after a
       write of CTRL.ACQ_RESTART
     - the start has cleared lock, so no loss is counted and
       IRQ_STATUS.LOCK_LOSS is not set
   * - Loss of lock in the clock of the write that resets the datapath
     - lock is cleared and no loss is counted
   * - Lock of a polarization in the clock of a start (the clock of the
       write, the release or the loss that causes it)
     - the start wins, lock stays clear and IRQ_STATUS.LOCK is not set
   * - Gearbox overflow in the clock of an SNR estimate
     - the overflow wins, and the window does not count
   * - Sequencer start of the generator in the clock of a write to CD_CTRL
     - the write is taken, and the sequencer starts the generator in a
       later clock
   * - CD_CTRL.SCAN_GO during acquisition (ACQ_STATUS.STATE SETTLE to BANK)
     - refused with an error
   * - CD_CTRL.GEN or CD_CTRL.SWAP while the scan runs
     - refused with an error, because the scan starts the generator with its
       winner
   * - STATS_CTRL.SNAP in the clock of a lock change or an estimate
     - the snapshot holds the value before that clock
