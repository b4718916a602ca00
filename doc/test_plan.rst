=========
Test plan
=========

Every test is a self-checking testbench in a folder under ``dv/tests``. Its
expected values come from the NumPy models, ``numpy.fft``,
``scipy.signal.oaconvolve``, the floating-point chain model, the clock-exact
equalizer model or the register model of the testbench, never from the
design. Stimulus is generated at test time from a fixed seed. Unit tests run
at N = 64 unless a case needs a larger build. Every unit test of a datapath
stage checks the clip counts of its stage against the expected values. A test
is named by its folder, and a figure is given with the make target that
measured it.

The top tests (``top_*``) drive the whole chain through the ports and run in
the simulator. ``top_chain``, ``top_cfo_seam``, ``top_rate``, ``top_timing``,
``top_reset`` and ``top_fullscale`` also run one seed in Verilator from one
shared model. In these tests, in their versions at N = 256 and 448
(``top_chain_n256``, ``top_chain_n448``, ``top_reset_n256``,
``top_reset_n448``, ``top_fullscale_n256``, ``top_fullscale_n448``) and in
``top_chain_t7`` and ``top_chain_t21``, the front-end loops are frozen and
the timing NCO, the equalizer taps and the CFO NCO are preset by register and
held, so every LLR word is compared with the bit-exact model. ``top_chain``
and ``top_rate`` check that DROP_COUNT and IRQ_STATUS.GB_OVERFLOW stay at
zero in every run that does not target an overflow.

The loops run in the other top tests, all at N = 64 unless named otherwise.
In ``top_adapt_converge``, ``top_adapt_sco``, ``top_adapt_snapshot`` and
``top_adapt_reset`` the timing loop, the equalizer and the phase search adapt
from their presets, and the SNR taken from the LLR words must stay within
0.6 dB of the floating-point chain on the same ADC words at the same loop
settings. ``top_adapt_converge`` runs every loop at its reset settings, and
the other three hold the front-end gain loop and the frequency loop.
``top_adapt_exact`` holds the front-end loops, the timing NCO and the
frequency loop, and compares the tap snapshot after a stopped stream with the
clock-exact equalizer model. ``top_lock_ctrl`` and
``top_lock_slips`` run the SNR estimate, the SNR-scaled LLRs, lock and the
sequencer with the timing NCO and the taps preset, and ``top_lock_slips``
also closes the frequency loop in one of its two runs. ``top_cfo_loop_pull``
and ``top_cfo_loop_edge`` close the frequency loop, and ``top_lock_time`` and
``top_lock_time_n256`` acquire from reset with every loop adapting and the
sequencer running.

``top_lock_slips`` runs for longer than continuous integration allows. It is
listed in LONG_TESTS of the Makefile, so ``make test`` leaves it out, and it
runs with ``make long`` or ``make slips``.

A test listed in ``dv/tests/known_failing.txt`` fails today and covers
nothing until it passes. The tables name it as failing, with its reason. A
case marked as not built yet is not covered, and it stays open until its test
exists.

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
       (generated banks). At N = 448 the compensator is compared with the
       double-precision filter at 90 % of the limit (``cdc_snr_n448``) and
       with the bit-exact model word for word (``top_chain_n448``), and a
       check against ``oaconvolve`` is not built yet.
   * - Every input sample reaches exactly one output position, in order
     - stimulus through the front end and the compensator under every gap
       pattern, every output position compared with the model
     - ``cdc_gaps`` (no gap, 22 of 23, random at 95.7 %, bursts of 37 on and
       19 off, a single gap), ``tr_unit`` (seven gap patterns through the
       interpolator and the gearbox), ``top_chain``, ``top_chain_n256`` and
       ``top_chain_n448`` (five gap patterns, every LLR word against the
       model)
   * - A coefficient bank changes only between blocks
     - concurrent assertion at the multiply that no write reaches a bank in
       use, swaps in traffic, and the swap protocol of the register side
     - ``cdc_host_n64_wd9`` and the other ``cdc_host`` tests, ``cdc_swap_gap``
       and ``cdc_reset_chip`` (bank written and swapped in traffic),
       ``cdc_scan_n64``, ``cdc_scan_n256`` and ``cdc_scan_n448`` (the scan
       winner generated, swapped in traffic and seen at the multiply),
       ``regs_control``
   * - Saturation never wraps
     - full-scale stimulus at every stage, clipped values and counts
       compared with the model, counters held at their largest value
     - ``fe_unit``, ``fft_n64``, ``fft_n256``, ``fft_n448``,
       ``cdc_fullscale``, ``tr_unit``, ``eq_t7``, ``eq_t15``, ``eq_t21``,
       ``cfo_unit``, ``cpr_n64``, ``demap_unit``, ``demap_snr``,
       ``top_fullscale``, ``top_fullscale_n256`` and ``top_fullscale_n448``
       (the ten saturation counters through the ports), ``regs_stats``
       (counters held at their largest value)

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
     - ``cdc_impulse`` (N = 64). N = 256 and 448 are not built yet.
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
       compensator at unit gain and at gain 2), ``top_fullscale``,
       ``top_fullscale_n256`` and ``top_fullscale_n448`` (LLR words,
       saturation counters, IRQ_STATUS.SAT and no unknown value at the
       ports)
   * - 45-degree launch that invites the singular solution
     - reinitialization counted, both polarizations recovered, lock within
       the target
     - On the equalizer alone, ``make test-eq_adapt_rotation`` (a grid of
       rotations that includes a 45-degree launch with 45 degrees between
       the polarizations, 18.00 to 18.99 dB against bounds of 16.45 to
       18.25 dB) and ``make test-eq_adapt_singular`` (singular start, one
       recovery, then 18.72 and 18.97 dB against 18.16 dB), and
       ``cfo_launch45`` for the CFO load. Through the chain it is not
       covered. ``make test-top_adapt_converge`` fails (every loop at its
       reset settings stays 3 to 4 dB below the floating-point chain), and
       ``top_lock_time`` fails (the 45-degree and 30/60-degree launches do
       not lock).
   * - CFO at the range edge with phase noise, with a quadrant decision at a
       word seam
     - unwrap continuous across the seam, no extra slip, LLRs against the
       model
     - ``top_cfo_seam`` (1.95 GHz with 100 kHz linewidth, NCO preset near
       it, differential mapping, a quadrant step at a word seam, LLRs against
       the model and no bit error), ``cpr_n64`` (unwrap continuity at a seam
       on the design output), ``cfo_unit`` (NCO at both range edges across
       words and gaps), ``cfo_pullin`` (estimator load and tracking at
       +/-2 GHz), ``top_cfo_loop_edge`` (frequency loop closed through the
       chain at +/-1.98 GHz with 200 kHz linewidth, quadrant steps at word
       seams, no bit error in 928,256 bits per case).

3 Targets
=========

The measured targets are listed in the following table. A target is never
changed to fit a result.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Run
     - Test
   * - CDC output SNR within 0.3 dB of a double-precision model with the
       same coefficients
     - N = 64, 256 and 448 at default widths
     - ``make test-cdc_snr_n64`` (0.018 and 0.010 dB),
       ``make test-cdc_snr_n256`` (0.013 and 0.010 dB),
       ``make test-cdc_snr_n448`` (0.017 and 0.017 dB)
   * - Chain SNR within 0.6 dB of the floating-point chain after
       convergence
     - N = 448
     - Not covered, because no adaptive chain runs at N = 448. At N = 64
       the chain stays within the bound with the front-end gain loop and
       the frequency loop held: ``make test-top_adapt_sco`` (+100 ppm,
       18.51 and 18.52 dB against 18.69 dB for the floating-point chain,
       converged in 768 words against a bound of 1,024, and -100 ppm, 18.58
       and 18.54 dB against 18.73 dB), ``make test-top_adapt_snapshot``
       (18.86 and 18.85 dB against 19.01 dB), ``make test-top_adapt_reset``
       (18.76 to 18.84 dB after each of four starts, against 18.88 dB).
       ``make test-top_adapt_converge`` fails with every loop at its reset
       settings (14.91 and 14.74 dB against a bound of 18.11 dB).
   * - Latency at most 96 clocks to the CDC output and 320 to the LLR output
       at full duty
     - every tested size
     - ``make test-cdc_latency_n64`` (36 clocks),
       ``make test-cdc_latency_n256`` (42 clocks), ``make test-top_chain``
       (36 and 94 clocks at N = 64), ``make test-top_chain_n256`` (42 and
       100 clocks), ``make test-top_chain_n448`` (44 and 102 clocks), each
       fixed, and ``top_rate`` (LLR limit at exactly 8/7)
   * - Lock within 0.5 dB of the final SNR inside 2^17 symbols
     - N = 448 over a grid of rotations and CFOs, scan on and off
     - Not covered. No lock-time run exists at N = 448, with or without the
       scan. ``top_lock_time`` fails at N = 64 (the 45-degree and
       30/60-degree launches do not lock, and the CFO pull-in residual
       exceeds what the phase search tracks), and ``top_lock_time_n256``
       fails at N = 256 for the same launches and at -1.98 GHz. With the
       loops preset, ``make test-top_lock_ctrl`` locks in 233 words against
       213 to 245 words for the model. On the frequency loop alone,
       ``make test-cfo_pullin_n448`` loads 64 words after the restart with
       errors of -144 to +132 MHz, tracked to -21 to +58 MHz at 16 dB.
   * - At most one cycle slip in 2^20 symbols at the SNR of BER 1e-3 in the
       floating-point chain
     - N = 448
     - Not covered at N = 448. At N = 64, ``make test-top_lock_slips`` (a
       long test, outside CI) counts no slip in about 1.05 million symbols
       per polarization at 16.88 dB, with the taps preset, once with the
       frequency preset and held and once with the frequency loop closed
       at 1 GHz.

Every CDC test also checks that the latency is fixed and within 96 clocks.
The preset top tests with an SNR check compare the sign-bit LLRs with a floor
1 dB below the rounded floating-point chain with the same preset settings,
which does not cover the chain SNR target.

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
     - every unit test unless named below, and every ``top_*`` test unless
       named below
   * - N = 256
     - ``fe_unit_n256``, ``fft_n256``, ``fft_roundtrip``, ``cdest_n256``,
       ``cdest_scan_n256``, ``cdc_host_n256_wd9``, ``cdc_host_n256_wd14``,
       ``cdc_snr_n256``, ``cdc_latency_n256``, ``cdc_scan_n256``,
       ``eq_adapt_n256``, ``top_chain_n256``, ``top_reset_n256``,
       ``top_fullscale_n256``, and ``top_lock_time_n256``, which fails (lock
       inside 2^17 symbols missed for the 45-degree and 30/60-degree launches
       and at -1.98 GHz)
   * - N = 448
     - ``fft_n448``, ``cdest_n448``, ``cdest_scan_n448``, ``cdc_snr_n448``,
       ``cdc_scan_n448``, ``cfo_pullin_n448``, ``demap_snr_n448``,
       ``top_chain_n448``, ``top_reset_n448``, ``top_fullscale_n448``. The
       loops are not run together at N = 448.
   * - WD = 9 and 14
     - ``cdc_host_n64_wd9``, ``cdc_host_n64_wd14``, ``cdc_host_n256_wd9``,
       ``cdc_host_n256_wd14``, ``cdc_wd10``, ``cdc_wd12`` and ``cdc_wd13``
       for the widths between, and ``fft_n64``, ``fft_n256``, ``fft_n448``
       for the FFT alone
   * - WT = 6 and 12, WF = 4 and 8
     - ``cdc_host_n64_wt6_wf4``, ``cdc_host_n64_wt12_wf8``, and ``fft_n64``,
       ``fft_n256``, ``fft_n448`` for WT in the FFT alone
   * - EQ_TAPS = 7, 15 and 21
     - ``eq_t7``, ``eq_t15``, ``eq_t21``, ``eq_adapt_t7``, ``eq_adapt_t21``
       and the other ``eq_adapt`` tests at 15 taps, ``top_chain_t7``,
       ``top_chain_t21`` and ``top_chain`` at 15 taps

5 Design review cases
=====================

Each finding of the design review is covered as shown in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - ID
     - Check
     - Test
   * - DR-01
     - impulse on the first and last sample of a block at the largest
       dispersion, against ``oaconvolve``
     - ``cdc_impulse`` (N = 64, and the check rejects a centred response).
       N = 256 and 448 are not built yet.
   * - DR-02
     - interpolation error at every mu step, at least 30 dB below the signal
     - ``make test-tr_unit`` (all 256 codes measured, worst -32.3 dB, and
       the design against the model at every code)
   * - DR-03
     - full duty at exactly 8/7 and slightly above with DROP_COUNT at zero,
       and a run below the limit that checks DROP_COUNT, GB_OVERFLOW and
       loss of lock
     - ``tr_unit`` (drops against the model), ``top_rate`` (exactly 8/7 and
       400 ppm more samples per symbol with DROP_COUNT at zero, a period
       1.5 % short with DROP_COUNT and GB_OVERFLOW), ``top_adapt_sco``
       (+/-100 ppm with the timing loop closed and DROP_COUNT at zero),
       ``regs_lock`` (an overflow ends lock in both polarizations, on the
       register side). Loss of lock at an overflow through the ports is not
       built yet.
   * - DR-04
     - the reset cases of section 6
     - see section 6
   * - DR-05
     - CDC SNR and saturation counts at N = 64, 256 and 448
     - ``fft_n64``, ``fft_n256``, ``fft_n448`` and ``fft_roundtrip`` for the
       FFT alone, ``cdc_snr_n64``, ``cdc_snr_n256``, ``cdc_snr_n448``,
       ``cdc_fullscale`` and the ``cdc_host`` tests for the compensator,
       ``top_chain_n448`` and ``top_fullscale_n448`` for the chain and its
       saturation counters at N = 448
   * - DR-06
     - lock time at N = 448
     - Not covered, because no lock-time run exists at N = 448.
       ``top_lock_time`` (N = 64) and ``top_lock_time_n256`` fail, as
       section 3 states. The generator now takes 223 clocks per bank at
       N = 448 (``make test-cdest_n448``).
   * - DR-07
     - full-size synthesis and layout of the N = 64 build
     - Not covered (full-size synthesis and layout not run).
   * - DR-08
     - scan result within one step at both ends and the middle of the range
     - ``cdest_scan_n64``, ``cdest_scan_n256`` and ``cdest_scan_n448``
       (winner and tone against the scan model), ``make test-cdc_scan_n64``
       (five links, every winner within one step of 100 ps/nm, the nearest
       grid point for four), ``make test-cdc_scan_n256`` (step 500 ps/nm,
       nearest for five of five), ``make test-cdc_scan_n448`` (step
       883 ps/nm, nearest for five of five). The lock-time run with the scan
       on is not built yet.
   * - DR-09
     - a dispersion past the limit, checked for the clamp, CD_STATUS and
       CD_CLAMP
     - ``cdest_n64``, ``cdest_n256``, ``cdest_n448`` and ``cdc_gen_bank``
       (clamp on both sides and value used), ``cdest_scan_n64``,
       ``cdest_scan_n256`` and ``cdest_scan_n448`` (candidates past the
       limit clamped and each clamp pulse counted), ``regs_access``
       (CD_STATUS fields), ``regs_stats`` (IRQ_STATUS.CD_CLAMP). A clamp
       through the ports is not built yet.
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
     - ``eq_adapt_exact`` (the gradient start lane advancing each word,
       clock for clock against the clock-exact model, in both simulators),
       ``top_adapt_sco`` (convergence within 0.6 dB of the floating-point
       chain at +/-100 ppm, figures in section 3). A run with mu held near
       0.5 is not built yet.
   * - DR-13
     - generator start under SRC = 0, SRC change while the generator is busy
       or a swap is pending, swap while disabled, SRC change during a scan
     - ``regs_control`` (each refusal, with the scan busy flag driven by the
       testbench), ``regs_lock`` (SCAN_GO refused during acquisition and
       while a scan runs, with a testbench scan), ``cdest_n64``,
       ``cdest_n256``, ``cdest_n448`` and ``cdc_gen_bank`` (start ignored
       with the host as owner), ``cdc_scan_n64``, ``cdc_scan_n256`` and
       ``cdc_scan_n448`` (no generation with the host as owner). An SRC
       change during a scan of the real unit is not built yet.
   * - DR-14
     - scan with a non-zero dispersion already in the active bank, result
       within one step of the channel's total
     - ``cdc_scan_n64``, ``cdc_scan_n256`` and ``cdc_scan_n448`` (each link
       scanned with and without another dispersion in the active bank, same
       winner and tone, winner within one step)
   * - DR-15
     - differentially mapped stimulus rotated by 0, 90, 180 and 270 degrees
       and with a forced slip, LLRs against the model, errors limited to the
       symbol at the slip, and POL_SWAP with exchanged polarizations
     - ``demap_unit`` (rotations by 90, 180 and 270 degrees, a slip inside a
       word, POL_SWAP, reset), ``top_cfo_seam`` (differential decoding
       through the chain). The case at 0 degrees and a forced slip through
       the chain are not built yet.
   * - DR-16
     - 45-degree launch with 45 degrees between the polarizations and CFO at
       the range edge, NCO within the tracking range after the load, and a
       second load after a forced singularity reinitialization
     - On the CFO unit, ``make test-cfo_launch45`` (+/-2 GHz with a
       45-degree launch, the load after the CMA threshold within 40 MHz) and
       ``cfo_loop`` (a load after a singularity reinitialization). Through
       the chain the 45-degree launch is not covered, because ``top_lock_time``
       fails (the 45-degree launches do not lock).
   * - DR-17
     - bank against the generator model, whose wrap bound is given in the
       generator specification
     - ``cdest_n64``, ``cdest_n256``, ``cdest_n448``, ``cdc_gen_bank``
       (generated banks against ``oaconvolve``), ``make cd-accuracy`` (wrap
       below -37 dB up to each limit on the model)

6 Reset cases
=============

The reset cases are listed in the following table. ``top_reset``,
``top_reset_n256`` and ``top_reset_n448`` run each reset alone in mid-traffic
through the ports with the loops preset, and ``top_adapt_reset`` does the
same with the loops adapting. The unit tests cover the part of a case that
their unit holds. A commit and a swap in progress at the reset are covered on
the register side only, and so is a lock in progress (``regs_lock``).

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Check
     - Test
   * - ``i_rst_n`` alone in mid-traffic
     - every item of the reset table, PREADY low throughout
     - ``regs_control`` (register side), ``regs_lock`` (sequencer and lock
       in tracking), ``cdc_reset_chip`` (banks cleared, tag back to 0),
       ``cdest_n64``, ``cdest_n256`` and ``cdest_n448`` (generation stopped,
       dispersion in use cleared), ``fe_unit``, ``fft_reset``,
       ``top_reset``, ``top_reset_n256`` and ``top_reset_n448`` (outputs
       quiet and PREADY low while held), ``top_adapt_reset`` (taps back to
       the centre spike, then converged again). A chip reset during a scan
       is not built yet.
   * - CTRL.DP_RESET alone in mid-traffic
     - every item of the reset table, APB working throughout, banks kept
     - ``regs_control`` (commit and swap in flight), ``regs_lock`` (lock
       cleared without a loss, a scan stopped with no done status),
       ``cdc_reset_dp``, ``cdest_scan_n64``, ``cdest_scan_n256`` and
       ``cdest_scan_n448`` (no scan result after the reset), ``cfo_loop``
       and ``demap_snr`` (estimates and SNR windows in flight dropped as the
       model says), ``top_reset``, ``top_reset_n256`` and ``top_reset_n448``
       (registers read while held, bank kept, LLRs after release against the
       model), ``top_adapt_reset`` (taps and timing period back to their
       presets, then converged again)
   * - CTRL.ENABLE cleared in mid-traffic
     - as DP_RESET
     - ``regs_control`` (commit in flight), ``regs_lock`` (while the settle
       count runs), ``top_reset``, ``top_reset_n256``, ``top_reset_n448``,
       ``top_adapt_reset``
   * - APB access and ADC word in the first cycle after each reset ends
     - the access completes normally and the word is the first one processed
     - ``regs_control`` and ``top_reset`` (an access held across the release
       of ``i_rst_n``, and in ``top_reset`` a STATUS read in the first cycle
       after DP_RESET and ENABLE release), ``regs_lock`` (an ACQ_STATUS read
       after each release and a read held across the chip reset),
       ``top_adapt_reset``, ``fe_unit``, ``cdc_reset_dp`` and
       ``cdc_reset_chip`` (a word in the first cycle after release). An ADC
       word in that cycle through the ports is not built yet.
   * - ADC words while the datapath is in reset
     - dropped, and the output after release equals the model run from the
       first word after release with zero history
     - ``fe_unit``, ``cdc_reset_dp``, ``cdc_reset_chip``, ``top_reset``,
       ``top_reset_n256`` and ``top_reset_n448`` (no LLR word while held),
       ``top_adapt_reset`` (no LLR word while held)
   * - Window access into logic in reset
     - error answer and no effect
     - ``regs_control`` (snapshot in DP_RESET), ``top_adapt_reset`` (tap
       snapshot refused in DP_RESET and while disabled)
   * - Host bank load while the datapath is disabled, then a swap
     - the writes are taken and the swap completes at once
     - ``regs_control``, ``cdc_reset_dp``, every ``top_*`` test (bank loaded
       through the window before enable)
   * - Timing NCO preset from TR_PERIOD and TR_PHASE on release
     - the first symbol position and the period status after a commit in
       reset, after release and after traffic
     - ``top_timing`` (two presets seen through the LLRs), ``tr_unit``,
       ``tr_loop`` (freeze, hold, restart and preset with the loop closed),
       ``top_adapt_reset`` (TR_PERIOD_RD back to its preset)
   * - Loops returned to their presets by an acquisition start
     - each loop restarts as on release, and lock is cleared without a loss
     - ``cfo_loop`` (singularity and sequencer restarts, PRESET by commit and
       by reset), ``tr_loop``, ``regs_lock`` (start pulses and loop control
       on every clock), ``top_lock_ctrl`` (ACQ_RESTART through the ports)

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
     - random CTRL writes in ``regs_access`` only. A directed case is not
       built yet.
   * - Host swap, window write or SRC change while the generator is busy
     - ``regs_control``
   * - Window write, SRC change or second swap while a swap is pending
     - ``regs_control``
   * - Host window write while CD_CTRL.SRC is 1, and GEN with SWAP in one
       write
     - ``regs_control``
   * - Generator start with SRC at 0, or while busy
     - ``regs_control``, ``cdest_n64``, ``cdest_n256``, ``cdest_n448``
   * - Tap window write while a tap load travels
     - ``regs_control``
   * - SRC change while the scan runs
     - ``regs_control`` (scan busy flag driven by the testbench). A case
       with the real scan is not built yet.
   * - SCAN_GO during acquisition or while a scan runs
     - ``regs_lock``
   * - GEN or SWAP while the scan runs
     - not built yet (no directed case)
   * - Snapshot or clear in the cycle of a counter increment
     - ``regs_stats``
   * - Write of 1 to a sticky bit in the cycle in which it is set
     - ``regs_stats``
   * - Read of a counter or status in the cycle of its update, and two
       events on one sticky bit in one cycle
     - not built yet (no directed case)
   * - DP_RESET with a commit in flight and a swap pending
     - ``regs_control``
   * - ACQ_RESTART while the datapath is in reset, and in the write that
       releases the datapath
     - ``regs_lock`` (register side)
   * - ACQ_RESTART in the clock of a loss of lock with AUTO_REACQ, loss of
       lock in the clock of a datapath reset, lock in the clock of a start,
       overflow in the clock of an SNR estimate, and a snapshot in the clock
       of a lock change
     - not built yet (no directed case)
   * - Sequencer start of the generator in the clock of a write to CD_CTRL
     - not built yet (no directed case)
   * - Swap requested on the last valid cycle before a gap
     - ``cdc_swap_gap``, ``regs_control``
   * - Every APB error case of the register map
     - ``regs_access``, ``regs_control``, ``regs_lock``
   * - Gearbox overflow
     - ``tr_unit``, ``top_rate``, ``regs_lock`` (loss of lock in both
       polarizations, register side). Loss of lock through the ports is not
       built yet.
   * - Dispersion past the limit
     - ``cdest_n64``, ``cdest_n256``, ``cdest_n448``, ``cdc_gen_bank``
       (generator side), ``cdest_scan_n64``, ``cdest_scan_n256``,
       ``cdest_scan_n448`` (scan candidates), ``regs_stats`` (interrupt)
   * - Saturation at a requantization point
     - the tests of section 1, ``top_fullscale``, ``top_fullscale_n256`` and
       ``top_fullscale_n448`` (counters and IRQ_STATUS.SAT through the
       ports)

8 Cover points
==============

The cover points are listed in the following table with the directed tests
that aim at their bins. No cover point is collected yet, because coverage is
not run, so a bin counts as reached only through the check of the test named
for it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Cover point
     - Bins
     - Test
   * - ADC valid pattern
     - no gap, single-cycle gap, gap longer than the front-end latency,
       random gaps
     - ``cdc_gaps``, ``tr_unit``, ``top_chain``, ``top_chain_n256``,
       ``top_chain_n448``
   * - Gearbox symbols per word
     - S - 1, S, S + 1, overflow
     - ``tr_unit``, ``top_rate``
   * - Bank swap
     - host, generator, during a gap, on the last valid cycle before a gap,
       in reset
     - ``cdc_host`` tests (host), ``cdc_gen_bank`` and ``cdc_scan_n64``,
       ``cdc_scan_n256``, ``cdc_scan_n448`` (generator), ``cdc_swap_gap``
       (gap and last cycle), ``cdc_gen_bank`` and ``regs_control`` (in
       reset)
   * - Commit
     - running, during a gap, in reset, refused while busy
     - ``regs_control``
   * - APB error
     - every case of the register map
     - ``regs_access``, ``regs_control``, ``regs_lock``
   * - Sticky status
     - every IRQ_STATUS bit set, cleared, and set in the cycle of its clear
     - ``regs_stats``, ``regs_lock`` and ``top_lock_ctrl`` (LOCK and
       LOCK_LOSS)
   * - Counters
     - increment, clear, snapshot, clear or snapshot in the cycle of an
       increment, held at the largest value
     - ``regs_stats``, ``regs_lock`` and ``top_lock_ctrl`` (LOSS_COUNT and
       the statistics snapshot)
   * - Saturation
     - every stage of the stage order
     - the tests of section 1
   * - Equalizer
     - CMA, RDE, switch by count, switch by error, singularity
       reinitialization
     - ``eq_adapt_exact``, ``eq_adapt_switch`` (both switches),
       ``eq_adapt_singular`` (reinitialization)
   * - CFO
     - gain-1 load after the CMA threshold, load after reinitialization,
       tracking at both range edges
     - ``cfo_pullin``, ``cfo_pullin_n448`` and ``cfo_launch45`` (load after
       the threshold, tracking at +/-2 GHz), ``cfo_loop`` (load after
       reinitialization), ``top_cfo_loop_pull`` and ``top_cfo_loop_edge``
       (load after the CMA threshold and tracking through the chain at 0,
       +/-1 and +/-1.98 GHz).
   * - Phase search
     - slip in each direction, quadrant step at a word seam
     - ``cpr_n64`` (slip flags of every word against the model, and a
       quadrant step at a seam), ``top_cfo_seam`` (quadrant step at a seam).
       A directed slip in each direction is not built yet.
   * - Demapper
     - DIFF on and off, POL_SWAP on and off, scale from SNR and by override
     - ``demap_unit`` (DIFF and POL_SWAP), ``demap_snr``,
       ``demap_snr_n448`` and ``top_lock_ctrl`` (scale from SNR and by
       override)
   * - Reset
     - each source, with each of commit, swap, generation and scan in
       progress
     - ``regs_control`` (commit and swap), ``cdest_n64``, ``cdest_n256`` and
       ``cdest_n448`` (chip reset during generation), ``regs_lock`` and
       ``cdest_scan_n64``, ``cdest_scan_n256``, ``cdest_scan_n448``
       (datapath reset during a scan). A chip reset during a scan is not
       built yet.
