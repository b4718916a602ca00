=========
Test plan
=========

Every test is a self-checking testbench in a folder under ``dv/tests``. Its
expected values come from the NumPy model, the floating-point chain model or
``scipy.signal.oaconvolve``, never from the design. Stimulus is generated at
test time from a fixed seed. Unit tests run at N = 64 unless a case needs a
larger build. Every test checks the saturation counts of its unit against
the model, and every chain test that does not target an overflow checks that
DROP_COUNT stays at zero.

A case marked as not built yet is not covered, and it stays open until its
test exists.

1 Invariants
============

The invariants of the requirements are covered as shown in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Invariant
     - Check
     - Test
   * - Overlap-save output equals linear convolution
     - CDC output against ``oaconvolve`` of the same taps, at N = 64, 256
       and 448, at the dispersion limit
     - ``cdc_impulse`` (N = 64), ``cdc_host_n64_wd9``, ``cdc_host_n64_wd14``,
       ``cdc_host_n256_wd9``, ``cdc_host_n256_wd14``, N = 448 not built yet
   * - Every input sample reaches exactly one output position, in order
     - stimulus through the front end and the compensator under every gap
       pattern, every output position compared with the model
     - ``cdc_gaps``
   * - A coefficient bank changes only between blocks
     - concurrent assertion at the multiply that no write reaches a bank in
       use, swaps in traffic, and the swap protocol of the register side
     - ``cdc_impulse``, ``cdc_host_n64_wd9`` and the other ``cdc_host`` tests
       (bank written and swapped in traffic), ``regs_control``
   * - Saturation never wraps
     - full-scale stimulus at every stage, clipped values and counts
       compared with the model, counters held at their largest value
     - ``fe_unit``, ``fft_n64``, ``fft_n256``, ``fft_n448``, ``regs_stats``,
       the later stages not built yet

2 Corner cases
==============

The corner cases of the requirements are covered as shown in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Corner case
     - Check
     - Test
   * - Impulse on the first and on the last sample of a block
     - both positions at the largest dispersion of the build, against
       ``oaconvolve``
     - ``cdc_impulse``
   * - Bank swap requested on the last valid cycle before a gap
     - the new bank applies from the first block after the gap, and
       SWAP_PENDING stays set through the gap
     - not built yet
   * - Full-scale codes on all four lanes
     - codes -32 and 31 on every lane, outputs and saturation counts against
       the model
     - ``fe_unit``, ``fe_unit_n256``
   * - 45-degree launch that invites the singular solution
     - reinitialization counted, both polarizations recovered, lock within
       the target
     - not built yet
   * - CFO at the range edge with phase noise, with a quadrant decision at a
       word seam
     - unwrap continuous across the seam, no extra slip, LLRs against the
       model
     - ``cpr_seam`` (phase search alone, residual frequency near the
       tracking edge), the full chain not built yet

3 Targets
=========

The measured targets are listed in the following table. A target is never
changed to fit a result.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Target
     - Run
     - Test
   * - CDC output SNR within 0.3 dB of a double-precision model with the
       same coefficients
     - N = 64, 256 and 448 at default widths
     - not built yet
   * - Chain SNR within 0.6 dB of the floating-point chain after
       convergence
     - N = 448
     - not built yet
   * - Latency at most 96 clocks to the CDC output and 320 to the LLR output
       at full duty
     - every tested size
     - not built yet
   * - Lock within 0.5 dB of the final SNR inside 2^17 symbols
     - N = 448 over a grid of rotations and CFOs, scan on and off
     - not built yet
   * - At most one cycle slip in 2^20 symbols at the SNR of BER 1e-3 in the
       floating-point chain
     - N = 448
     - not built yet

4 Builds
========

The builds named in the requirements are covered as shown in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Build
     - Test
   * - N = 64
     - every unit test unless named below
   * - N = 256
     - ``fe_unit_n256``, ``fft_n256``, ``cdest_n256``, ``cdc_host_n256_wd9``,
       ``cdc_host_n256_wd14``
   * - N = 448
     - ``fft_n448``, the compensator and the chain not built yet
   * - WD = 9 and 14
     - ``cdc_host_n64_wd9``, ``cdc_host_n64_wd14``, ``cdc_host_n256_wd9``,
       ``cdc_host_n256_wd14``
   * - WT = 6 and 12, WF = 4 and 8
     - ``cdc_host_n64_wt6_wf4``, ``cdc_host_n64_wt12_wf8``
   * - EQ_TAPS = 7, 15 and 21
     - ``eq_t7``, ``eq_t15``, ``eq_t21``

5 Design review cases
=====================

Each finding of the design review is covered as shown in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 10 65 25

   * - ID
     - Check
     - Test
   * - DR-01
     - impulse on the first and last sample of a block at the largest
       dispersion, against ``oaconvolve``
     - ``cdc_impulse``
   * - DR-02
     - interpolation error at every mu step, at least 30 dB below the signal
     - not built yet
   * - DR-03
     - full duty at exactly 8/7 and slightly above with DROP_COUNT at zero,
       and a run below the limit that checks DROP_COUNT, GB_OVERFLOW and
       loss of lock
     - not built yet
   * - DR-04
     - the reset cases of section 6
     - see section 6
   * - DR-05
     - CDC SNR and saturation counts at N = 64, 256 and 448
     - ``fft_n64``, ``fft_n256``, ``fft_n448`` and ``fft_roundtrip`` for the
       FFT alone, the ``cdc_host`` tests at N = 64 and 256 for the
       compensator, the SNR at N = 448 not built yet
   * - DR-06
     - lock time at N = 448
     - not built yet
   * - DR-07
     - full-size synthesis and layout of the N = 64 build
     - not built yet
   * - DR-08
     - scan result within one step at both ends and the middle of the range
     - not built yet
   * - DR-09
     - a dispersion past the limit, checked for the clamp, CD_STATUS and
       CD_CLAMP
     - ``cdest_n64``, ``cdest_n256`` (clamp and value used), the status and
       interrupt at the ports not built yet
   * - DR-10
     - phase step and slow ramp at N = 64, every lane against the model
     - ``cpr_track``, ``cpr_seam``
   * - DR-11
     - static phases between coarse points and a slow ramp, error within one
       fine step
     - ``cpr_static``, ``cpr_track``
   * - DR-12
     - convergence with mu near 0.5 against the floating-point chain
     - not built yet
   * - DR-13
     - generator start under SRC = 0, SRC change while the generator is busy
       or a swap is pending, swap while disabled, SRC change during a scan
     - ``regs_control``, ``cdest_n64``, ``cdest_n256``, the scan case not
       built yet
   * - DR-14
     - scan with a non-zero dispersion already in the active bank, result
       within one step of the channel's total
     - not built yet
   * - DR-15
     - differentially mapped stimulus rotated by 0, 90, 180 and 270 degrees
       and with a forced slip, LLRs against the model, errors limited to the
       symbol at the slip, and POL_SWAP with exchanged polarizations
     - ``demap_unit`` (rotations by 90 and 180 degrees, POL_SWAP, reset),
       the forced slip through the chain not built yet
   * - DR-16
     - 45-degree launch with 45 degrees between the polarizations and CFO at
       the range edge, NCO within the tracking range after the load, and a
       second load after a forced singularity reinitialization
     - not built yet
   * - DR-17
     - bank against the generator model, whose wrap bound is given in the
       generator specification
     - ``cdest_n64``, ``cdest_n256``, N = 448 not built yet

6 Reset cases
=============

The reset cases are listed in the following table. Each runs in mid-traffic
with a commit, a swap and a lock in progress once the full chain exists. The
unit tests cover the part of a case that their unit holds.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Check
     - Test
   * - ``i_rst_n`` alone in mid-traffic
     - every item of the reset table, PREADY low throughout
     - ``regs_control`` (register side), ``fe_unit``, ``fft_reset``, the
       full chain not built yet
   * - CTRL.DP_RESET alone in mid-traffic
     - every item of the reset table, APB working throughout, banks kept
     - ``regs_control`` (commit and swap in flight), ``cdc_impulse``, the
       full chain not built yet
   * - CTRL.ENABLE cleared in mid-traffic
     - as DP_RESET
     - ``regs_control`` (commit in flight), the full chain not built yet
   * - APB access and ADC word in the first cycle after each reset ends
     - the access completes normally and the word is the first one processed
     - ``regs_control`` (access held across the release of ``i_rst_n``),
       the ADC side and DP_RESET not built yet
   * - ADC words while the datapath is in reset
     - dropped, and the output after release equals the model run from the
       first word after release with zero history
     - ``fe_unit``, ``cdc_impulse``, the full chain not built yet
   * - Window access into logic in reset
     - error answer and no effect
     - ``regs_control`` (snapshot in DP_RESET)
   * - Host bank load while the datapath is disabled, then a swap
     - the writes are taken and the swap completes at once
     - ``regs_control``

7 Concurrent requests and errors
================================

Every row of the concurrent request table and of the error table of the
interface specification is a directed case, run with the request placed in
each cycle of a window around the competing event. The coverage is listed in
the following table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - Commit while a commit travels
     - ``regs_control``
   * - Commit while the datapath is in reset or disabled
     - ``regs_control``
   * - Host swap, window write or SRC change while the generator is busy
     - ``regs_control``
   * - Window write, SRC change or second swap while a swap is pending
     - ``regs_control``
   * - Generator start with SRC at 0, or while busy
     - ``regs_control``, ``cdest_n64``, ``cdest_n256``
   * - Tap window write while a tap load travels
     - ``regs_control``
   * - Snapshot or clear in the cycle of a counter increment
     - ``regs_stats``
   * - Write of 1 to a sticky bit in the cycle in which it is set
     - ``regs_stats``
   * - DP_RESET with a commit in flight and a swap pending
     - ``regs_control``
   * - Swap requested on the last valid cycle before a gap
     - not built yet
   * - Every APB error case of the register map
     - ``regs_access``, ``regs_control``
   * - Gearbox overflow
     - not built yet
   * - Dispersion past the limit
     - ``cdest_n64``, ``cdest_n256`` (generator side)

8 Cover points
==============

The cover points are listed in the following table. Each is collected in the
test that exercises it and counts towards the coverage target.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Bins
   * - ADC valid pattern
     - no gap, single-cycle gap, gap longer than the front-end latency,
       random gaps
   * - Gearbox symbols per word
     - S - 1, S, S + 1, overflow
   * - Bank swap
     - host, generator, during a gap, on the last valid cycle before a gap,
       in reset
   * - Commit
     - running, during a gap, in reset, refused while busy
   * - APB error
     - every case of the register map
   * - Sticky status
     - every IRQ_STATUS bit set, cleared, and set in the cycle of its clear
   * - Counters
     - increment, clear, snapshot, clear or snapshot in the cycle of an
       increment, held at the largest value
   * - Saturation
     - every stage of the stage order
   * - Equalizer
     - CMA, RDE, switch by count, switch by error, singularity
       reinitialization
   * - CFO
     - gain-1 load after the CMA threshold, load after reinitialization,
       tracking at both range edges
   * - Phase search
     - slip in each direction, quadrant step at a word seam
   * - Demapper
     - DIFF on and off, POL_SWAP on and off, scale from SNR and by override
   * - Reset
     - each source, with each of commit, swap, generation and scan in
       progress
