=========
Test plan
=========

Every test is a self-checking testbench in a folder under ``dv/tests``. Its
expected values come from the NumPy models, ``numpy.fft``,
``scipy.signal.oaconvolve``, the floating-point chain model or the register
model of the testbench, never from the design. Stimulus is generated at test
time from a fixed seed. Unit tests run at N = 64 unless a case needs a larger
build. Every unit test of a datapath stage checks the clip counts of its
stage against the expected values.

The top tests (``top_*``) drive the whole chain through the ports at N = 64,
in the simulator only, and compare every LLR word with the model. The timing
NCO, the equalizer taps and the CFO NCO are preset by register in these
tests, because the adaptive loops are not built yet. ``top_chain`` and
``top_rate`` check that DROP_COUNT and IRQ_STATUS.GB_OVERFLOW stay at zero in
every run that does not target an overflow.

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
     - ``cdc_impulse`` (N = 64, at the limit), ``cdc_host_n64_wd9``,
       ``cdc_host_n64_wd14``, ``cdc_host_n256_wd9``, ``cdc_host_n256_wd14``
       (host banks at 80 % and 40 % of the limit), ``cdc_gen_bank``
       (generated banks), N = 448 not built yet
   * - Every input sample reaches exactly one output position, in order
     - stimulus through the front end and the compensator under every gap
       pattern, every output position compared with the model
     - ``cdc_gaps`` (no gap, 22 of 23, random at 95.7 %, bursts of 37 on and
       19 off, a single gap), ``tr_unit`` (seven gap patterns through the
       interpolator and the gearbox), ``top_chain`` (five gap patterns, every
       LLR word against the model)
   * - A coefficient bank changes only between blocks
     - concurrent assertion at the multiply that no write reaches a bank in
       use, swaps in traffic, and the swap protocol of the register side
     - ``cdc_host_n64_wd9`` and the other ``cdc_host`` tests, ``cdc_swap_gap``
       and ``cdc_reset_chip`` (bank written and swapped in traffic),
       ``regs_control``
   * - Saturation never wraps
     - full-scale stimulus at every stage, clipped values and counts
       compared with the model, counters held at their largest value
     - ``fe_unit``, ``fft_n64``, ``fft_n256``, ``fft_n448``,
       ``cdc_fullscale``, ``tr_unit``, ``eq_t7``, ``eq_t15``, ``eq_t21``,
       ``cfo_unit``, ``cpr_n64``, ``demap_unit``, ``top_fullscale`` (the ten
       saturation counters through the ports), ``regs_stats`` (counters held
       at their largest value)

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
     - ``cdc_impulse`` (N = 64), N = 256 and 448 not built yet
   * - Bank swap requested on the last valid cycle before a gap
     - the new bank applies from the first block after the gap, and
       SWAP_PENDING stays set through the gap
     - ``cdc_swap_gap`` (new bank from the first word after a gap of seven
       clocks, of one clock and of none), ``regs_control`` (SWAP_PENDING and
       the bank lock held while no block flows)
   * - Full-scale codes on all four lanes
     - codes -32 and 31 on every lane, outputs and saturation counts against
       the model
     - ``fe_unit``, ``fe_unit_n256``, ``cdc_fullscale`` (front end and
       compensator at unit gain and at gain 2), ``top_fullscale`` (LLR words,
       saturation counters, IRQ_STATUS.SAT and no unknown value at the
       ports)
   * - 45-degree launch that invites the singular solution
     - reinitialization counted, both polarizations recovered, lock within
       the target
     - not built yet (needs the CMA and RDE update, singularity detection
       and lock)
   * - CFO at the range edge with phase noise, with a quadrant decision at a
       word seam
     - unwrap continuous across the seam, no extra slip, LLRs against the
       model
     - ``top_cfo_seam`` (1.95 GHz with 100 kHz linewidth, NCO preset near
       it, differential mapping, a quadrant step at a word seam, LLRs against
       the model and no bit error), ``cpr_n64`` (unwrap continuity at a seam
       on the design output), ``cfo_unit`` (NCO at both range edges across
       words and gaps), the CFO estimator not built yet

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
     - ``cdc_snr_n64`` (0.018 and 0.010 dB), ``cdc_snr_n256`` (0.013 and
       0.010 dB), ``cdc_snr_n448`` (0.017 and 0.017 dB)
   * - Chain SNR within 0.6 dB of the floating-point chain after
       convergence
     - N = 448
     - not built yet (needs the adaptive loops and a chain run at N = 448)
   * - Latency at most 96 clocks to the CDC output and 320 to the LLR output
       at full duty
     - every tested size
     - ``cdc_latency_n64`` (36 clocks), ``cdc_latency_n256`` (42 clocks),
       ``top_chain`` (94 clocks to the LLR output at N = 64), ``top_rate``
       (LLR limit at exactly 8/7), N = 448 not built yet
   * - Lock within 0.5 dB of the final SNR inside 2^17 symbols
     - N = 448 over a grid of rotations and CFOs, scan on and off
     - not built yet (needs acquisition, the adaptive loops, lock and the
       scan)
   * - At most one cycle slip in 2^20 symbols at the SNR of BER 1e-3 in the
       floating-point chain
     - N = 448
     - not built yet (needs the adaptive loops and a chain run at N = 448)

Every CDC test also checks that the latency is fixed and within 96 clocks.
The top tests with an SNR check compare the sign-bit LLRs with a floor 1 dB
below the rounded floating-point chain with the same preset settings, which
does not cover the chain SNR target.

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
     - every unit test unless named below, and every ``top_*`` test
   * - N = 256
     - ``fe_unit_n256``, ``fft_n256``, ``fft_roundtrip``, ``cdest_n256``,
       ``cdc_host_n256_wd9``, ``cdc_host_n256_wd14``, ``cdc_snr_n256``,
       ``cdc_latency_n256``
   * - N = 448
     - ``fft_n448``, the generator, the compensator and the chain not built
       yet
   * - WD = 9 and 14
     - ``cdc_host_n64_wd9``, ``cdc_host_n64_wd14``, ``cdc_host_n256_wd9``,
       ``cdc_host_n256_wd14``, and ``fft_n64``, ``fft_n256``, ``fft_n448``
       for the FFT alone
   * - WT = 6 and 12, WF = 4 and 8
     - ``cdc_host_n64_wt6_wf4``, ``cdc_host_n64_wt12_wf8``, and ``fft_n64``,
       ``fft_n256``, ``fft_n448`` for WT in the FFT alone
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
     - ``cdc_impulse`` (N = 64, and the check rejects a centred response),
       N = 256 and 448 not built yet
   * - DR-02
     - interpolation error at every mu step, at least 30 dB below the signal
     - ``tr_unit`` (all 256 codes measured, worst -32.3 dB, and the design
       against the model at every code)
   * - DR-03
     - full duty at exactly 8/7 and slightly above with DROP_COUNT at zero,
       and a run below the limit that checks DROP_COUNT, GB_OVERFLOW and
       loss of lock
     - ``tr_unit`` (drops against the model), ``top_rate`` (exactly 8/7 and
       400 ppm more samples per symbol with DROP_COUNT at zero, a period
       1.5 % short with DROP_COUNT and GB_OVERFLOW), loss of lock not built
       yet
   * - DR-04
     - the reset cases of section 6
     - see section 6
   * - DR-05
     - CDC SNR and saturation counts at N = 64, 256 and 448
     - ``fft_n64``, ``fft_n256``, ``fft_n448`` and ``fft_roundtrip`` for the
       FFT alone, ``cdc_snr_n64``, ``cdc_snr_n256``, ``cdc_fullscale`` and
       the ``cdc_host`` tests for the compensator, N = 448 on the model only
       and not built yet on the design
   * - DR-06
     - lock time at N = 448
     - not built yet (needs acquisition, the adaptive loops and lock)
   * - DR-07
     - full-size synthesis and layout of the N = 64 build
     - not built yet (synthesis and layout not run)
   * - DR-08
     - scan result within one step at both ends and the middle of the range
     - not built yet (needs the dispersion scan)
   * - DR-09
     - a dispersion past the limit, checked for the clamp, CD_STATUS and
       CD_CLAMP
     - ``cdest_n64``, ``cdest_n256`` and ``cdc_gen_bank`` (clamp on both
       sides and value used), ``regs_access`` (CD_STATUS fields),
       ``regs_stats`` (IRQ_STATUS.CD_CLAMP), a clamp through the ports not
       built yet
   * - DR-10
     - phase step and slow ramp at N = 64, every lane against the model
     - ``cpr_n64`` (step, slow ramp, and a quadrant step at a word seam)
   * - DR-11
     - static phases between coarse points and a slow ramp, error within one
       fine step
     - ``cpr_n64`` (8.4 and 87.3 degrees, and a ramp of 0.03 degrees per
       symbol)
   * - DR-12
     - convergence with mu near 0.5 against the floating-point chain
     - not built yet (needs the LMS update)
   * - DR-13
     - generator start under SRC = 0, SRC change while the generator is busy
       or a swap is pending, swap while disabled, SRC change during a scan
     - ``regs_control`` (each refusal, with the scan busy flag driven by the
       testbench), ``cdest_n64``, ``cdest_n256`` and ``cdc_gen_bank`` (start
       ignored with the host as owner), a change during a real scan not built
       yet
   * - DR-14
     - scan with a non-zero dispersion already in the active bank, result
       within one step of the channel's total
     - not built yet (needs the dispersion scan)
   * - DR-15
     - differentially mapped stimulus rotated by 0, 90, 180 and 270 degrees
       and with a forced slip, LLRs against the model, errors limited to the
       symbol at the slip, and POL_SWAP with exchanged polarizations
     - ``demap_unit`` (rotations by 90, 180 and 270 degrees, a slip inside a
       word, POL_SWAP, reset), ``top_cfo_seam`` (differential decoding
       through the chain), the case at 0 degrees and a forced slip through
       the chain not built yet
   * - DR-16
     - 45-degree launch with 45 degrees between the polarizations and CFO at
       the range edge, NCO within the tracking range after the load, and a
       second load after a forced singularity reinitialization
     - not built yet (needs the CFO estimator, the LMS update and
       singularity detection)
   * - DR-17
     - bank against the generator model, whose wrap bound is given in the
       generator specification
     - ``cdest_n64``, ``cdest_n256``, ``cdc_gen_bank`` (generated banks
       against ``oaconvolve``), ``make cd-accuracy`` (wrap below -37 dB up
       to each limit on the model), the design at N = 448 not built yet

6 Reset cases
=============

The reset cases are listed in the following table. ``top_reset`` runs each
reset alone in mid-traffic through the ports, and the unit tests cover the
part of a case that their unit holds. A commit and a swap in progress at the
reset are covered on the register side only, and a lock in progress is not
built yet.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Check
     - Test
   * - ``i_rst_n`` alone in mid-traffic
     - every item of the reset table, PREADY low throughout
     - ``regs_control`` (register side), ``cdc_reset_chip`` (banks cleared,
       tag back to 0), ``fe_unit``, ``fft_reset``, ``top_reset`` (outputs
       quiet and PREADY low while held), the sequencer, lock, SNR and scan
       items not built yet
   * - CTRL.DP_RESET alone in mid-traffic
     - every item of the reset table, APB working throughout, banks kept
     - ``regs_control`` (commit and swap in flight), ``cdc_reset_dp``,
       ``top_reset`` (registers read while held, bank kept, LLRs after
       release against the model)
   * - CTRL.ENABLE cleared in mid-traffic
     - as DP_RESET
     - ``regs_control`` (commit in flight), ``top_reset``
   * - APB access and ADC word in the first cycle after each reset ends
     - the access completes normally and the word is the first one processed
     - ``regs_control`` and ``top_reset`` (an access held across the release
       of ``i_rst_n``, and in ``top_reset`` a STATUS read in the first cycle
       after DP_RESET and ENABLE release), ``fe_unit``, ``cdc_reset_dp`` and
       ``cdc_reset_chip`` (a word in the first cycle after release), an ADC
       word in that cycle through the ports not built yet
   * - ADC words while the datapath is in reset
     - dropped, and the output after release equals the model run from the
       first word after release with zero history
     - ``fe_unit``, ``cdc_reset_dp``, ``cdc_reset_chip``, ``top_reset`` (no
       LLR word while held)
   * - Window access into logic in reset
     - error answer and no effect
     - ``regs_control`` (snapshot in DP_RESET)
   * - Host bank load while the datapath is disabled, then a swap
     - the writes are taken and the swap completes at once
     - ``regs_control``, ``cdc_reset_dp``, every ``top_*`` test (bank loaded
       through the window before enable)
   * - Timing NCO preset from TR_PERIOD and TR_PHASE on release
     - the first symbol position and the period status after a commit in
       reset, after release and after traffic
     - ``top_timing`` (two presets seen through the LLRs), ``tr_unit``

7 Concurrent requests and errors
================================

Every row of the concurrent request table and of the error table of the
interface specification is a directed case, with the request placed at one
chosen point of the competing event. The coverage is listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - Commit while a commit travels
     - ``regs_control``
   * - Write to a shadowed register while a commit travels
     - ``regs_control``
   * - Commit while the datapath is in reset or disabled
     - ``regs_control``
   * - Commit in the same write that sets DP_RESET, clears ENABLE or
       releases the datapath
     - random CTRL writes in ``regs_access`` only, a directed case not built
       yet
   * - Host swap, window write or SRC change while the generator is busy
     - ``regs_control``
   * - Window write, SRC change or second swap while a swap is pending
     - ``regs_control``
   * - Host window write while CD_CTRL.SRC is 1, and GEN with SWAP in one
       write
     - ``regs_control``
   * - Generator start with SRC at 0, or while busy
     - ``regs_control``, ``cdest_n64``, ``cdest_n256``
   * - Tap window write while a tap load travels
     - ``regs_control``
   * - Snapshot or clear in the cycle of a counter increment
     - ``regs_stats``
   * - Write of 1 to a sticky bit in the cycle in which it is set
     - ``regs_stats``
   * - Read of a counter or status in the cycle of its update, and two
       events on one sticky bit in one cycle
     - not built yet (no directed case)
   * - DP_RESET with a commit in flight and a swap pending
     - ``regs_control``
   * - ACQ_RESTART while the datapath is in reset
     - not built yet (needs the acquisition sequencer)
   * - Swap requested on the last valid cycle before a gap
     - ``cdc_swap_gap``, ``regs_control``
   * - Every APB error case of the register map
     - ``regs_access``, ``regs_control``
   * - Gearbox overflow
     - ``tr_unit``, ``top_rate``, loss of lock not built yet
   * - Dispersion past the limit
     - ``cdest_n64``, ``cdest_n256``, ``cdc_gen_bank`` (generator side),
       ``regs_stats`` (interrupt)
   * - Saturation at a requantization point
     - the tests of section 1, ``top_fullscale`` (counters and
       IRQ_STATUS.SAT through the ports)

8 Cover points
==============

The cover points are listed in the following table. No cover point is
collected yet, because coverage is not run. The bins are the target for the
tests named in the sections above.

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
