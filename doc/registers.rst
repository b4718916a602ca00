4.1 Access
----------

The register file is an APB4 completer with 32-bit data and a 12-bit byte
address. Every register is one word at a multiple of 4, and an address with
``i_paddr[1:0]`` not zero is unmapped. ``i_pprot`` is accepted and ignored.
Every transfer completes with no wait state, except that ``o_pready`` is low
while ``i_rst_n`` is low, so a transfer started during the chip reset
completes in the first cycle after its release. Read data is taken in the
setup phase, so a read returns the value that the register held in that
cycle. The coefficient window is the one exception: its entry is taken in
the access phase (section 4.13).

``i_pstrb`` is honoured per byte. A byte whose strobe is low keeps its value,
and a write-one or write-one-to-clear bit acts only when the strobe of its
byte is high. A write with every strobe low to a writable register is
accepted with no error and has no effect: no byte is written, no action is
taken and no window index advances. A write to a read-only or unmapped
address answers with an error whatever its strobes.

The access types used in the tables are listed below.

======  ===================================================================
Type    Meaning
======  ===================================================================
RW      read and write, reads return the value written
RO      read only, a write answers with an error
W1C     sticky status, writing 1 clears the bit, writing 0 has no effect
W1      action, writing 1 starts it, writing 0 has no effect, reads 0
======  ===================================================================

A shadowed register is written into a staging copy and reaches the datapath
with the next commit (section 4.12). Its reads return the staging copy. An
immediate register takes effect in the cycle after the write. Reserved bits
read 0 and ignore writes.

4.2 Register summary
--------------------

The registers are listed below. The field tables of the sections that follow
give the bits, reset values and meanings.

=======  ==============  ===========  =========================================
Address  Name            Kind         Content
=======  ==============  ===========  =========================================
0x000    ID              RO           block identifier
0x004    VERSION         RO           register map version
0x008    BUILD0          RO           N and EQ_TAPS of the build
0x00C    BUILD1          RO           WD, WT, WF and WE of the build
0x010    CTRL            immediate    enable, datapath reset, commit
0x014    STATUS          RO           commit, swap, generator, lock state
0x018    IRQ_STATUS      W1C          sticky status
0x01C    IRQ_ENABLE      immediate    interrupt enables
0x020    EPOCH           RO           pending and seen epoch
0x040    FE_CTRL         shadowed     front-end loop control
0x044    FE_SKEW         shadowed     lane skew
0x048    FE_AGC_TGT      shadowed     gain target
0x04C    FE_DC_PRE_X     shadowed     DC preset, lanes XI and XQ
0x050    FE_DC_PRE_Y     shadowed     DC preset, lanes YI and YQ
0x054    FE_IQ_PRE       shadowed     rho preset, X and Y
0x058    FE_AGC_PRE_X    shadowed     gain preset, lanes XI and XQ
0x05C    FE_AGC_PRE_Y    shadowed     gain preset, lanes YI and YQ
0x060    FE_DC_X         RO           DC state, lanes XI and XQ
0x064    FE_DC_Y         RO           DC state, lanes YI and YQ
0x068    FE_IQ           RO           rho state, X and Y
0x06C    FE_AGC_X        RO           gain state, lanes XI and XQ
0x070    FE_AGC_Y        RO           gain state, lanes YI and YQ
0x080    CD_CTRL         immediate    coefficient source, generator, swap
0x084    CD_DISP         immediate    programmed dispersion
0x088    CD_STATUS       RO           generator, scan and bank state
0x08C    CD_WIN_INDEX    immediate    coefficient window index
0x090    CD_WIN_DATA     window       coefficient window data
0x094    CD_SCAN_CFG     immediate    scan step, count and length
0x098    CD_SCAN_BASE    immediate    first scan candidate
0x09C    CD_TONE         RO           clock tone of the dispersion scan
0x0A0    CD_SCAN_DISP    RO           winner of the dispersion scan
0x0C0    TR_CTRL         shadowed     timing loop control
0x0C4    TR_BINS         shadowed     timing detector bin window
0x0C8    TR_PERIOD       shadowed     NCO period preset
0x0CC    TR_PHASE        shadowed     NCO phase preset
0x0D0    TR_PERIOD_RD    RO           NCO period
0x0D4    TR_TONE         RO           timing detector tone
0x100    EQ_CTRL         shadowed     equalizer control and step sizes
0x104    EQ_SWITCH       shadowed     CMA to RDE switch
0x108    EQ_RADIUS       shadowed     CMA radius
0x10C    EQ_RDE_R01      shadowed     RDE radii 0 and 1
0x110    EQ_RDE_R2       shadowed     RDE radius 2
0x114    EQ_SING         shadowed     singularity threshold
0x118    EQ_TAP_INDEX    immediate    tap window index
0x11C    EQ_TAP_DATA     window       tap window data
0x120    EQ_SNAP_CTRL    W1           tap snapshot
0x124    EQ_SNAP_INDEX   immediate    snapshot window index
0x128    EQ_SNAP_DATA    RO           snapshot window data
0x12C    EQ_STATUS       RO           equalizer mode
0x140    CFO_CTRL        shadowed     frequency loop control
0x144    CFO_FREQ        shadowed     frequency preset
0x148    CFO_EST         RO           NCO frequency
0x14C    CFO_EST_X       RO           frequency estimate, X
0x150    CFO_EST_Y       RO           frequency estimate, Y
0x180    CPR_CTRL        shadowed     phase search control
0x1C0    DM_CTRL         shadowed     demapper control
0x1C4    DM_SCALE        shadowed     LLR scale
0x1C8    DM_SCALE_RD     RO           LLR scale in use, X and Y
0x200    ACQ_CTRL        immediate    acquisition sequencer
0x204    ACQ_STATUS      RO           sequencer state and lock
0x208    LOCK_CFG        immediate    lock threshold and windows
0x240    STATS_CTRL      W1           statistics snapshot and clear
0x244    SNR_X           RO           error and signal power, X
0x248    SNR_Y           RO           error and signal power, Y
0x24C    SLIP_X          RO           cycle slips, X
0x250    SLIP_Y          RO           cycle slips, Y
0x254    SING_COUNT      RO           singularity reinitializations
0x258    DROP_COUNT      RO           symbols dropped by the gearbox
0x25C    LOSS_COUNT      RO           losses of lock
0x260    SNR_EST         RO           SNR estimate, X and Y
0x264    STATS_CFO_X     RO           frequency estimate, X
0x268    STATS_CFO_Y     RO           frequency estimate, Y
0x26C    STATS_LOCK      RO           lock and sequencer state
0x280    SAT_0 .. SAT_9  RO           saturation counters, one per stage
=======  ==============  ===========  =========================================

4.3 Identification
------------------

The identification registers are given below. They hold constants of the
design and of the build.

=========  =======  ==========  ======  ==============================  ==========================
Register   Bits     Field       Type    Reset                           Meaning
=========  =======  ==========  ======  ==============================  ==========================
ID         31:0     ID          RO      0x49425251                      block identifier
VERSION    31:16    MAJOR       RO      0x0001                          map version, major
VERSION    15:0     MINOR       RO      0x0001                          map version, minor
BUILD0     23:16    EQ_TAPS     RO      EQ_TAPS                         taps per equalizer filter
BUILD0     15:0     N           RO      N                               FFT length
BUILD1     31:24    WE          RO      WE                              CDC output width
BUILD1     23:16    WF          RO      WF                              coefficient width
BUILD1     15:8     WT          RO      WT                              twiddle width
BUILD1     7:0      WD          RO      WD                              FFT data width
=========  =======  ==========  ======  ==============================  ==========================

4.4 Control and status
----------------------

The control and status registers are given below. CTRL, IRQ_ENABLE and the
fields of IRQ_STATUS are immediate.

===========  ======  ============  ======  =====  =================================================
Register     Bits    Field         Type    Reset  Meaning
===========  ======  ============  ======  =====  =================================================
CTRL         0       ENABLE        RW      0      datapath runs; 0 holds it in reset
CTRL         1       DP_RESET      RW      0      holds the datapath in reset
CTRL         2       AUTO_REACQ    RW      0      restart acquisition on a loss of lock
CTRL         8       COMMIT        W1      0      copy staging to pending (section 4.12)
CTRL         9       ACQ_RESTART   W1      0      restart acquisition
STATUS       0       COMMIT_BUSY   RO      0      a commit travels
STATUS       1       SWAP_PENDING  RO      0      a bank swap waits for the multiplier
STATUS       2       GEN_BUSY      RO      0      the coefficient generator runs
STATUS       3       SCAN_BUSY     RO      0      the dispersion scan runs
STATUS       4       BANK          RO      0      bank tag of new blocks
STATUS       5       EPOCH         RO      0      pending epoch
STATUS       6       LOCK_X        RO      0      X polarization locked
STATUS       7       LOCK_Y        RO      0      Y polarization locked
STATUS       8       DP_ACTIVE     RO      0      datapath out of reset
EPOCH        0       PENDING       RO      0      pending epoch, as STATUS.EPOCH
EPOCH        1       SEEN          RO      0      epoch at the end of the chain, PENDING in reset
===========  ======  ============  ======  =====  =================================================

The interrupt sources are listed below. Each bit of IRQ_STATUS is W1C and is
set by its event, and the bit at the same position of IRQ_ENABLE (RW, reset
0) lets it drive ``o_irq``. ``o_irq`` is high in exactly the cycles in which
an enabled bit of IRQ_STATUS reads 1, and low while ``i_rst_n`` is low. A bit
that is set by its event in the cycle of its clear stays set. The clock in
which an event sets its bit is given in section 4.11.

=====  ============  ==============================================================
Bit    Field         Set by
=====  ============  ==============================================================
0      SAT           a valid word with a nonzero saturation count at any stage
1      GB_OVERFLOW   symbols dropped by the timing gearbox
2      CD_CLAMP      a dispersion value clamped to the build's limit
3      LOCK_LOSS_X   loss of lock, X
4      LOCK_LOSS_Y   loss of lock, Y
5      SLIP_X        cycle slip candidate, X
6      SLIP_Y        cycle slip candidate, Y
7      SINGULAR      singularity reinitialization of the equalizer
8      LOCK_X        lock gained, X
9      LOCK_Y        lock gained, Y
10     SWAP_DONE     a bank swap completed
11     GEN_DONE      the generator finished and requested its swap
12     SCAN_DONE     the dispersion scan finished
13     COMMIT_DONE   a commit completed, including one applied at once
=====  ============  ==============================================================

4.5 Front end
-------------

The front-end registers are shadowed. Field formats are given in ib_fe: ADC
front end, section 2.1, and the loop states in section 2.2 of the same
document. By default the loops run and preset from the first word's
statistics, and the gain target puts the output RMS at 9/64 of full
scale. The gain preset is the gain that the loop settles at with the ADC RMS
12 dB below full scale (ib_fe: ADC front end, section 8).

=============  ======  ==========  ====  ==========  =========================================
Register       Bits    Field       Type  Reset       Meaning
=============  ======  ==========  ====  ==========  =========================================
FE_CTRL        0       DC_FREEZE   RW    0           hold the DC states
FE_CTRL        1       IQ_FREEZE   RW    0           hold the rho states
FE_CTRL        2       AGC_FREEZE  RW    0           hold the gain states
FE_CTRL        4       DC_PRESET   RW    0           1 preset from FE_DC_PRE, 0 from the first word
FE_CTRL        5       IQ_PRESET   RW    0           1 preset from FE_IQ_PRE, 0 from the first word
FE_CTRL        6       AGC_PRESET  RW    0           1 preset from FE_AGC_PRE, 0 from the first word
FE_CTRL        11:8    DC_MU       RW    8           DC step 2^-DC_MU
FE_CTRL        15:12   IQ_MU       RW    8           rho step 2^-IQ_MU
FE_CTRL        19:16   AGC_MU      RW    6           gain step 2^-AGC_MU
FE_SKEW        3:0     XI          RW    0           skew of lane XI in samples
FE_SKEW        11:8    XQ          RW    0           skew of lane XQ
FE_SKEW        19:16   YI          RW    0           skew of lane YI
FE_SKEW        27:24   YQ          RW    0           skew of lane YQ
FE_AGC_TGT     15:0    TARGET      RW    0x2400      output RMS, Q0.16 of full scale
FE_DC_PRE_X    15:0    XI          RW    0           DC preset of XI, Q6.10
FE_DC_PRE_X    31:16   XQ          RW    0           DC preset of XQ
FE_DC_PRE_Y    15:0    YI          RW    0           DC preset of YI
FE_DC_PRE_Y    31:16   YQ          RW    0           DC preset of YQ
FE_IQ_PRE      15:0    X           RW    0           rho preset of X, Q2.14
FE_IQ_PRE      31:16   Y           RW    0           rho preset of Y
FE_AGC_PRE_X   15:0    XI          RW    0x0900      gain preset of XI, Q4.12 (0.5625)
FE_AGC_PRE_X   31:16   XQ          RW    0x0900      gain preset of XQ
FE_AGC_PRE_Y   15:0    YI          RW    0x0900      gain preset of YI
FE_AGC_PRE_Y   31:16   YQ          RW    0x0900      gain preset of YQ
=============  ======  ==========  ====  ==========  =========================================

The loop states FE_DC_X, FE_DC_Y, FE_IQ, FE_AGC_X and FE_AGC_Y are RO and
hold two 16-bit values each: lane XI (or YI, or polarization X) in bits 15:0
and lane XQ (or YQ, or polarization Y) in bits 31:16. While the datapath is
in reset they show the pending presets one clock late (ib_fe: ADC front end,
section 2.2), so after the chip reset FE_DC_X, FE_DC_Y and FE_IQ read 0 and
FE_AGC_X and FE_AGC_Y read 0x09000900.

4.6 Dispersion compensation
---------------------------

The dispersion registers are immediate. The generator, its clamp and the scan
are described in Dispersion coefficient generator, section 3.

=============  ======  ==========  ====  ==========  =========================================
Register       Bits    Field       Type  Reset       Meaning
=============  ======  ==========  ====  ==========  =========================================
CD_CTRL        0       SRC         RW    0           owner of the inactive bank, 0 host, 1 generator
CD_CTRL        1       WINDOW      RW    0           window the generated response
CD_CTRL        2       SCAN        RW    0           scan instead of the programmed dispersion in acquisition
CD_CTRL        8       GEN         W1    0           start the generator
CD_CTRL        9       SWAP        W1    0           request a bank swap
CD_CTRL        10      SCAN_GO     W1    0           start one dispersion scan now
CD_DISP        15:0    DISP        RW    0           dispersion in ps/nm, signed
CD_STATUS      0       GEN_BUSY    RO    0           the generator runs
CD_STATUS      1       SCAN_BUSY   RO    0           the scan runs
CD_STATUS      2       SWAP_PEND   RO    0           a swap is pending
CD_STATUS      3       BANK        RO    0           bank tag of new blocks
CD_STATUS      31:16   DISP_USED   RO    0           dispersion used after the clamp, signed
CD_WIN_INDEX   11:0    INDEX       RW    0           bin, natural order, below N
CD_WIN_INDEX   16      POL         RW    0           polarization, 0 X, 1 Y
CD_WIN_DATA    15:0    RE          RW    0           real part, WF bits used
CD_WIN_DATA    31:16   IM          RW    0           imaginary part, WF bits used
CD_SCAN_CFG    15:0    STEP        RW    100         candidate step in ps/nm
CD_SCAN_CFG    23:16   COUNT       RW    16          candidates
CD_SCAN_CFG    31:24   BLOCKS      RW    4           blocks per group of candidates
CD_SCAN_BASE   15:0    BASE        RW    0           first candidate in ps/nm, signed
CD_TONE        31:0    TONE        RO    0           clock tone of the scan
CD_SCAN_DISP   15:0    DISP        RO    0           winning candidate after the clamp, signed
=============  ======  ==========  ====  ==========  =========================================

4.7 Timing recovery
-------------------

The timing registers are shadowed apart from the two read-only ones. The
period reset is 8/7 samples per symbol. While the datapath is in reset
TR_PERIOD_RD shows the pending period, clamped, 5 clocks after a commit
(ib_tr: timing recovery, section 2.1). TR_TONE holds the tone of the last
block that the detector completed and reads 0 until the first one after the
datapath leaves reset.

=============  ======  ==========  ====  ===========  ========================================
Register       Bits    Field       Type  Reset        Meaning
=============  ======  ==========  ====  ===========  ========================================
TR_CTRL        0       FREEZE      RW    0            hold the loop
TR_CTRL        1       PRESET      RW    0            load period and phase with the commit
TR_CTRL        11:8    KP          RW    4            proportional gain shift
TR_CTRL        15:12   KI          RW    10           integral gain shift
TR_BINS        9:0     LO          RW    see text     first bin of the detector window
TR_BINS        25:16   HI          RW    see text     last bin of the detector window
TR_PERIOD      31:0    PERIOD      RW    0x12492492   samples per symbol, Q4.28
TR_PHASE       31:0    PHASE       RW    0            fractional sample, Q0.32
TR_PERIOD_RD   31:0    PERIOD      RO    0x12492492   NCO period, Q4.28
TR_TONE        31:0    TONE        RO    0            timing detector tone
=============  ======  ==========  ====  ===========  ========================================

The detector window resets to the bins whose pair k + N/8 also lies in the
occupied band, where the clock tone is: LO = floor((63 N + 159) / 160) and
HI = floor(77 N / 160), that is 26 to 30 at N = 64, 101 to 123 at N = 256
and 177 to 215 at N = 448.

4.8 Equalizer
-------------

EQ_CTRL to EQ_SING are shadowed. Taps are Q2.14 and the windows are
described in section 4.13. The radii and the switch error are squared 16-QAM
level units in Q8.8, the levels being those of ib_eq: 2x2 butterfly
equalizer, section 2.1, so the CMA radius of 16-QAM is 13.2 and the three
RDE radii are 2, 10 and 18.

=============  ======  ==========  ====  ==========  =========================================
Register       Bits    Field       Type  Reset       Meaning
=============  ======  ==========  ====  ==========  =========================================
EQ_CTRL        0       FREEZE      RW    0           hold the taps
EQ_CTRL        1       LOAD_TAPS   RW    0           load the tap window with the commit
EQ_CTRL        5:4     MODE        RW    0           0 sequencer, 1 CMA, 2 RDE
EQ_CTRL        11:8    MU_CMA      RW    see text    CMA step 2^-MU_CMA
EQ_CTRL        15:12   MU_RDE      RW    11          RDE step 2^-MU_RDE
EQ_CTRL        19:16   LEAK        RW    0           tap leakage shift
EQ_CTRL        23:20   SING_K      RW    4           singularity check every 2^SING_K words
EQ_CTRL        24      EST         RW    1           start from the polarization estimate
EQ_SWITCH      15:0    WORDS       RW    2048        CMA words before the switch to RDE
EQ_SWITCH      31:16   ERR         RW    see text    CMA error power threshold
EQ_RADIUS      15:0    CMA_R2      RW    0x0D33      CMA radius squared (13.2)
EQ_RDE_R01     15:0    R0          RW    0x0200      inner radius squared (2)
EQ_RDE_R01     31:16   R1          RW    0x0A00      middle radius squared (10)
EQ_RDE_R2      15:0    R2          RW    0x1200      outer radius squared (18)
EQ_SING        15:0    THR         RW    0x2000      cross-correlation threshold, Q1.15 (0.25)
EQ_SING        31:16   SEP         RW    0x1000      separation threshold, Q1.15 (0.125)
EQ_TAP_INDEX   4:0     TAP         RW    0           tap, below EQ_TAPS
EQ_TAP_INDEX   9:8     FILTER      RW    0           0 xx, 1 xy, 2 yx, 3 yy
EQ_TAP_DATA    15:0    RE          RW    see text    real part, Q2.14
EQ_TAP_DATA    31:16   IM          RW    see text    imaginary part, Q2.14
EQ_SNAP_CTRL   0       TAKE        W1    0           copy the live taps to the snapshot
EQ_SNAP_INDEX  4:0     TAP         RW    0           tap, below EQ_TAPS
EQ_SNAP_INDEX  9:8     FILTER      RW    0           0 xx, 1 xy, 2 yx, 3 yy
EQ_SNAP_DATA   15:0    RE          RO    0           real part of the snapshot tap
EQ_SNAP_DATA   31:16   IM          RO    0           imaginary part of the snapshot tap
EQ_STATUS      1:0     MODE        RO    0           current error mode
=============  ======  ==========  ====  ==========  =========================================

MU_CMA resets to 10 in builds of more than 15 taps and at N = 64 from 9
taps on, and to 9 in the other builds. ERR resets to 0x0120 (1.125) at
N = 256 up to 15 taps and to 0x0100 (1.0) in the other builds (ib_eq: 2x2
butterfly equalizer, section 5.8).

The reset step sizes, switch count and singularity settings let a launch at
45 degrees with 45 degrees of phase between the polarizations separate them
in CMA before the switch. With the earlier values of 10, 12 and 256 words
the switch came first and the equalizer stayed near 0 to 3 dB. WORDS is the
fallback of the switch, which normally comes from the error power once the
outputs are at full power. It is long enough for the
45-degree launches of ``make test-top_lock_time``, at step sizes of 10 and
12, to separate in CMA.

The tap window resets to the equalizer's own initial taps, 1.0 (0x4000) in
the real part of tap (EQ_TAPS - 1) / 2 of xx and yy and zero elsewhere.

4.9 Frequency offset, carrier phase and demapper
------------------------------------------------

These registers are shadowed apart from the read-only ones. Formats are given in
ib_cfo: carrier frequency offset removal, section 2, ib_cpr: carrier phase
recovery, sections 3.3 and 5, and ib_demap: 16-QAM decisions and soft bits,
section 2.

=============  ======  ==========  ====  ==========  =========================================
Register       Bits    Field       Type  Reset       Meaning
=============  ======  ==========  ====  ==========  =========================================
CFO_CTRL       0       FREEZE      RW    0           hold the frequency loop
CFO_CTRL       1       PRESET      RW    0           load CFO_FREQ into the NCO at each start
CFO_CTRL       2       GEAR        RW    1           gear the loop gain after the gain-1 load
CFO_CTRL       11:8    GAIN        RW    4           loop gain shift
CFO_CTRL       15:12   AVG         RW    4           estimator average over 2^AVG words
CFO_CTRL       19:16   FINE        RW    6           phase-search term gain shift, 0 off
CFO_FREQ       31:0    FREQ        RW    0           preset, turns per symbol, signed Q0.32
CFO_EST        31:0    FREQ        RO    0           NCO frequency, signed Q0.32
CFO_EST_X      31:0    FREQ        RO    0           last estimate of X, signed Q0.32
CFO_EST_Y      31:0    FREQ        RO    0           last estimate of Y, signed Q0.32
CPR_CTRL       0       BYPASS      RW    0           derotate by PHASE, no search
CPR_CTRL       15:8    SLIP_THR    RW    16          slip candidate threshold, phase units
CPR_CTRL       31:16   PHASE       RW    0           fixed phase in turns, Q0.16
DM_CTRL        0       SCALE_OVR   RW    0           use DM_SCALE instead of the SNR scale
DM_CTRL        1       POL_SWAP    RW    0           swap the polarizations of the LLRs
DM_CTRL        2       DIFF        RW    0           quadrant-differential decoding
DM_SCALE       15:0    SCALE       RW    0x1000      LLR scale, Q4.12 (1.0)
DM_SCALE_RD    15:0    X           RO    live        LLR scale selected for X, Q4.12
DM_SCALE_RD    31:16   Y           RO    live        LLR scale selected for Y, Q4.12
=============  ======  ==========  ====  ==========  =========================================

The NCO takes its preset (CFO_FREQ with PRESET set, zero with it clear) only
while the datapath is in reset and at every start of the acquisition
sequencer, which follows the release, a write of 1 to CTRL.ACQ_RESTART and,
with CTRL.AUTO_REACQ set, a loss of lock. The settings active at that start
are used. The first start after a loss of lock keeps the NCO frequency
instead, because the carrier has not changed with the loss (interface
specification, section 3.4). A commit never loads the NCO. A change of
CFO_FREQ or PRESET committed while the datapath runs takes effect at the
next start, and a commit of any other shadowed register leaves a tracking
NCO as it is, whatever PRESET holds. To apply a new preset at once the host
commits it, waits until STATUS.COMMIT_BUSY is clear, and then writes 1 to
CTRL.ACQ_RESTART. A restart written while the commit still travels takes
the preset of the old epoch, because the start uses the settings that the
CFO unit holds in its clock. After a loss of lock the first start keeps the
NCO, so a host that wants the new preset then writes CTRL.ACQ_RESTART a
second time.

CFO_EST, CFO_EST_X, CFO_EST_Y and DM_SCALE_RD read live. CFO_EST_X and
CFO_EST_Y hold the last complete estimate of the frequency estimator for each
polarization and read 0 until the first one after the datapath leaves reset.
The gain-1 load waits until these two agree within a limit that CFO_CTRL.AVG
sets (ib_cfo: carrier frequency offset removal, section 4.5), and is skipped
while the phase search shows the NCO to be right (section 4.6 of the same).
DM_SCALE_RD holds the scale that the demapper selects for each polarization,
DM_SCALE while DM_CTRL.SCALE_OVR is set and the SNR-driven scale otherwise.
The SNR-driven scale comes from the same sliding sums as SNR_EST, and is
4096 (1.0) while they hold no window after a start. The sums
at the end of window n set the scale of every word of window n + 2, so it
changes only at the first word of a window, and SNR_EST and the scale agree
in dB within the rounding (ib_demap: 16-QAM decisions and soft bits, section
5). The LLR multiply takes this scale rounded to three fraction bits
(ib_demap: 16-QAM decisions and soft bits, section 3.2), so DM_SCALE and
DM_SCALE_RD read back every bit that was written or estimated.

4.10 Acquisition and lock
-------------------------

The acquisition registers are immediate. The sequencer and the lock
detector are described in section 3.4 of the interface specification.

=============  ======  ==========  ====  ==========  =========================================
Register       Bits    Field       Type  Reset       Meaning
=============  ======  ==========  ====  ==========  =========================================
ACQ_CTRL       0       RUN         RW    0           run the sequencer on release and restart
ACQ_CTRL       2       KEEP_BANK   RW    0           keep the active bank, no generation
ACQ_CTRL       15:8    SETTLE      RW    24          words at the compensator output to settle
ACQ_STATUS     3:0     STATE       RO    0           sequencer state (table below)
ACQ_STATUS     4       TR_RUN      RO    0           timing loop may adapt
ACQ_STATUS     5       EQ_RUN      RO    0           equalizer may adapt
ACQ_STATUS     6       CFO_RUN     RO    0           CFO averaging may run
ACQ_STATUS     8       LOCK_X      RO    0           X locked, as STATUS.LOCK_X
ACQ_STATUS     9       LOCK_Y      RO    0           Y locked, as STATUS.LOCK_Y
LOCK_CFG       15:0    THRESHOLD   RW    0x0C00      SNR threshold in dB, signed Q8.8 (12 dB)
LOCK_CFG       23:16   WINDOWS     RW    see below   consecutive windows, 0 acts as 1
LOCK_CFG       31:24   RISE        RW    see below   largest mean rise between the blocks
                                                     of a settle check for a lock, dB in
                                                     units of 1/256, 0 no check
=============  ======  ==========  ====  ==========  =========================================

The reset values of LOCK_CFG.WINDOWS and RISE depend on the build, as given
in the following table, together with the sub-blocks to a block and the lag
in blocks of the settle check, which are fixed per build. Their sizing and
the resulting rates of false fails and early locks are given in section 3.4
of the interface specification. A write to LOCK_CFG restarts the run of
windows of every unlocked polarization, as that section describes.

=====  =======  ====  ========  ==========  ==========
N      WINDOWS  RISE  RISE, dB  Sub-blocks  Lag
                                per block   (blocks)
=====  =======  ====  ========  ==========  ==========
64     48       77    0.301     4           2
256    16       115   0.449     4           2
448    8        90    0.352     1           1
=====  =======  ====  ========  ==========  ==========

Bit 1 of ACQ_CTRL is reserved. The dispersion scan in acquisition is
selected by CD_CTRL.SCAN. ACQ_STATUS reads live. The values of
ACQ_STATUS.STATE are listed below.

=====  ========  ================================================================
Value  State     Meaning
=====  ========  ================================================================
0      IDLE      datapath in reset, or ACQ_CTRL.RUN clear
1      SETTLE    the front-end preset reaches the timing loop (ACQ_CTRL.SETTLE words)
2      SCAN      the dispersion scan runs
3      GEN       waiting for the generator to start the programmed dispersion
4      BANK      waiting for the generated bank to reach the multiplier
5      TRACK     timing, equalizer, CFO and phase loops run
6      LOCKED    as TRACK, with both polarizations locked
=====  ========  ================================================================

4.11 Statistics
---------------

The statistics registers are listed below. Every counter is 32 bits and
saturates at 0xFFFFFFFF, so it never wraps. The counters are reset by the
chip reset and by STATS_CTRL.CLEAR, and never by the datapath reset.

Every register of this section apart from STATS_CTRL reads the snapshot.
Writing 1 to STATS_CTRL.SNAP copies every statistic to the snapshot in one
clock, so a sequence of reads after one SNAP sees one instant. The snapshot
is zero after the chip reset and is kept through the datapath reset and
through CLEAR. The live values of lock, sequencer state and frequency
estimates are read in STATUS, ACQ_STATUS and CFO_EST_X and CFO_EST_Y.

=============  ======  ==========  ====  =====  ==============================================
Register       Bits    Field       Type  Reset  Meaning
=============  ======  ==========  ====  =====  ==============================================
STATS_CTRL     0       SNAP        W1    0      copy every statistic to the snapshot
STATS_CTRL     1       CLEAR       W1    0      zero every counter
SNR_X          15:0    ERR_POW     RO    0      equalizer error power, X
SNR_X          31:16   SIG_POW     RO    0      equalizer signal power, X
SNR_Y          15:0    ERR_POW     RO    0      equalizer error power, Y
SNR_Y          31:16   SIG_POW     RO    0      equalizer signal power, Y
SLIP_X         31:0    COUNT       RO    0      slip candidates, X
SLIP_Y         31:0    COUNT       RO    0      slip candidates, Y
SING_COUNT     31:0    COUNT       RO    0      singularity reinitializations
DROP_COUNT     31:0    COUNT       RO    0      symbols dropped by the gearbox
LOSS_COUNT     31:0    COUNT       RO    0      losses of lock, one per polarization
SNR_EST        15:0    X           RO    0      SNR estimate of X over 12,544 symbols, dB, signed Q8.8
SNR_EST        31:16   Y           RO    0      SNR estimate of Y over 12,544 symbols, dB, signed Q8.8
STATS_CFO_X    31:0    FREQ        RO    0      CFO_EST_X
STATS_CFO_Y    31:0    FREQ        RO    0      CFO_EST_Y
STATS_LOCK     3:0     STATE       RO    0      ACQ_STATUS.STATE
STATS_LOCK     8       LOCK_X      RO    0      STATUS.LOCK_X
STATS_LOCK     9       LOCK_Y      RO    0      STATUS.LOCK_Y
SAT_k          31:0    COUNT       RO    0      saturated components of stage k
=============  ======  ==========  ====  =====  ==============================================

SAT_k is at 0x280 + 4k. The stages k = 0 to 9 are front end, FFT, coefficient
multiply, inverse FFT, inverse FFT output, timing, equalizer, CFO, phase
search and demapper. A saturation counter adds the count of each valid word
of its stage. A count is added when its word leaves the stage, so a word that
a datapath reset discards inside the stage adds nothing. SLIP_X and SLIP_Y
add 1 for each output word of the phase search that holds at least one slip
candidate of that polarization.

An event counter and its IRQ_STATUS bit take the event at the edge that ends
the clock in which the unit reports it (the slip, drop and singularity pulses
with their word at the unit output, a lock change), so they read the new
value from the next clock. Saturation counts and IRQ_STATUS.SAT follow one
clock later. A datapath reset drops the events of words still inside a
unit.

SNR_EST holds the last estimate over the sliding sums of the demapper
(ib_demap: 16-QAM decisions and soft bits, sections 4.2 to 4.5), and reads 0
until the first one after the datapath leaves reset. It changes once per
window of 16 valid words at the demapper input, 15 clocks after the last
word of the window entered the demapper (14 clocks to ``o_snr.avg_valid``
and one to the register), and then holds the estimate over the last A
windows, that is the last 448, 112 and 64 words (12,544 symbols per
polarization) at N = 64, 256 and 448. The sums hold only windows since the
last start of the acquisition sequencer, and for each polarization since its
last loss of lock. Windows that the lock detector discards after a start are
left out, which includes the first window after a release. After a start,
SNR_EST keeps the value from before it until the first window end after the
start, then reads 0 until a window that holds no older word has entered the
sums, and then the estimate over the windows since the start. After a loss
of lock, the next window end gives the estimate of that polarization over
one window and later ones the estimate over the windows since the loss. Its
accuracy is given in section 4.4 of the same specification, once the sums
hold A windows. The lock detector uses the estimates of single windows
instead (section 3.4 of the interface specification).

The outcome of a request that meets a statistic update in the same clock is
given below.

====================================================  ====================================================
Case                                                  Outcome
====================================================  ====================================================
SNAP in the clock of a saturation word                the snapshot holds every word presented before that
                                                      clock, and the live counter keeps the word of that
                                                      clock
SNAP in the clock of an event, an estimate or a       the snapshot holds the value before that clock, and
lock change                                           the live value takes the update
CLEAR in the clock of an increment                    the clear wins, and the counter reads zero after it
SNAP and CLEAR in one write                           the snapshot takes the counts, then they are cleared
CLEAR                                                 leaves the snapshot and the estimates as they were
====================================================  ====================================================

4.12 Staging, pending and commit
--------------------------------

The shadowed registers are written into a staging copy and read back from it.
Writing 1 to CTRL.COMMIT copies the whole staging copy into the pending copy,
which every unit loads as its settings.

While the datapath runs, a commit also toggles the pending epoch
(STATUS.EPOCH) and sets STATUS.COMMIT_BUSY. The epoch travels with the blocks,
and the commit completes when the end of the chain reports a block of the
pending epoch. Then COMMIT_BUSY clears and IRQ_STATUS.COMMIT_DONE is set.
Another commit written while COMMIT_BUSY is set is refused with an error. The
staging copy can be written at any time.

While the datapath is in reset (CTRL.ENABLE clear or CTRL.DP_RESET set, after
the write that holds the commit), the units copy the pending copy on every
clock, so the commit is applied at once. The epoch does not toggle,
COMMIT_BUSY is not set and COMMIT_DONE is set. A write that sets ENABLE and
COMMIT together, from reset, therefore makes the commit travel. Holding the
datapath in reset or disabling it completes a commit in flight and a pending
swap. COMMIT_BUSY and SWAP_PENDING read 0, and COMMIT_DONE and SWAP_DONE read
1, from the cycle after the write that resets the datapath.

4.13 Windows
------------

The coefficient window gives access to the inactive bank, not(STATUS.BANK).
CD_WIN_INDEX selects an entry, and a write of CD_WIN_DATA writes the entry and
advances the index. After bin N - 1 the index returns to 0 and POL toggles,
so 2N writes load both polarizations of a bank. A read of CD_WIN_DATA returns
the entry sign-extended to 16 bits per part and does not advance the index.
The entry is taken from the multiplier in the access phase, so the multiplier
may return it one clock after the index. A write with part of its strobes
keeps the bytes of the entry whose strobes are low, and only the low WF bits
of each part are stored. The host may write only while it owns the inactive
bank: CD_CTRL.SRC is 0, the generator is idle and no swap is pending.

Writing 1 to CD_CTRL.SWAP toggles STATUS.BANK and sets STATUS.SWAP_PENDING
until the multiplier reports a block with the new tag. The generator asks for
its own swap at the end of a generation, with the same effect. While the
datapath is in reset a swap completes at once. Every completed swap sets
IRQ_STATUS.SWAP_DONE. CD_CTRL.GEN starts the generator for one generation.

The tap window writes a staging table of taps that a commit with
EQ_CTRL.LOAD_TAPS set loads into the equalizer. EQ_TAP_INDEX selects the tap
and filter, and a write of EQ_TAP_DATA writes the entry and advances the
index to the next tap, and after tap EQ_TAPS - 1 to tap 0 of the next filter.
After tap EQ_TAPS - 1 of filter 3 the index returns to tap 0 of filter 0.
Reads do not advance it. Writes are refused while a commit with LOAD_TAPS
travels, so the table cannot change while the equalizer loads it.

Writing 1 to EQ_SNAP_CTRL.TAKE copies all live taps of the equalizer into
the snapshot table in one clock. EQ_SNAP_INDEX selects an entry in the same
layout as the tap window, and each read of EQ_SNAP_DATA advances it. The
snapshot is refused while the datapath is in reset.

4.14 Error responses
--------------------

The accesses that answer with ``o_pslverr`` are listed below. Such an access
has no effect at all: no field of its word is written and no action is
taken.

==============================================  ===========================================================
Access                                          Refused when
==============================================  ===========================================================
any access                                      the address is unmapped or not a multiple of 4
write                                           the register is read only (Type RO in the tables)
CTRL with COMMIT                                a commit travels (STATUS.COMMIT_BUSY)
CD_CTRL changing SRC                            the generator runs, the scan runs, a swap is pending, or
                                                the generator requests its swap in that clock
CD_CTRL with SWAP                               the generator runs, a swap is pending, the generator
                                                requests its swap in that clock, or the scan runs
CD_CTRL with GEN                                SRC is 0 after the write, the generator runs, the scan
                                                runs, a swap is pending or requested in that clock, or
                                                SWAP is also set
CD_WIN_DATA with any strobe                     SRC is 1, the generator runs, a swap is pending, or the
                                                generator requests its swap in that clock
CD_WIN_INDEX                                    the index after the write is N or more
EQ_TAP_INDEX or EQ_SNAP_INDEX                   the tap after the write is EQ_TAPS or more
EQ_TAP_DATA with any strobe                     a commit with EQ_CTRL.LOAD_TAPS travels
EQ_SNAP_CTRL with TAKE                          the datapath is in reset
CD_CTRL with SCAN_GO                            the datapath is in reset, the scan runs, ACQ_STATUS.STATE
                                                is SETTLE to BANK, or GEN is also set
==============================================  ===========================================================

The generator runs while STATUS.GEN_BUSY is set and in the clock after a
start. The scan runs while STATUS.SCAN_BUSY is set and in the clock after a
start. A swap is pending through the clock in which it completes, so
CD_CTRL.SWAP and window writes in that clock are refused, as CTRL.COMMIT is
in the clock in which a commit completes.
