// =============================================================================
// ib_regs_pkg.sv : register map, unit configuration and status
// =============================================================================

package ib_regs_pkg;

  import ib_pkg::*;

  localparam int AW = 12;  // byte address bits decoded

  localparam logic [31:0] ID_VALUE = 32'h4942_5251;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  // Identification
  localparam logic [AW-1:0] A_ID = 12'h000;
  localparam logic [AW-1:0] A_VERSION = 12'h004;
  localparam logic [AW-1:0] A_BUILD0 = 12'h008;
  localparam logic [AW-1:0] A_BUILD1 = 12'h00C;

  // Control and status
  localparam logic [AW-1:0] A_CTRL = 12'h010;
  localparam logic [AW-1:0] A_STATUS = 12'h014;
  localparam logic [AW-1:0] A_IRQ_STATUS = 12'h018;
  localparam logic [AW-1:0] A_IRQ_ENABLE = 12'h01C;
  localparam logic [AW-1:0] A_EPOCH = 12'h020;

  // Front end, shadowed
  localparam logic [AW-1:0] A_FE_CTRL = 12'h040;
  localparam logic [AW-1:0] A_FE_SKEW = 12'h044;
  localparam logic [AW-1:0] A_FE_AGC_TGT = 12'h048;
  localparam logic [AW-1:0] A_FE_DC_PRE_X = 12'h04C;
  localparam logic [AW-1:0] A_FE_DC_PRE_Y = 12'h050;
  localparam logic [AW-1:0] A_FE_IQ_PRE = 12'h054;
  localparam logic [AW-1:0] A_FE_AGC_PRE_X = 12'h058;
  localparam logic [AW-1:0] A_FE_AGC_PRE_Y = 12'h05C;
  // Front end loop state, read only
  localparam logic [AW-1:0] A_FE_DC_X = 12'h060;
  localparam logic [AW-1:0] A_FE_DC_Y = 12'h064;
  localparam logic [AW-1:0] A_FE_IQ = 12'h068;
  localparam logic [AW-1:0] A_FE_AGC_X = 12'h06C;
  localparam logic [AW-1:0] A_FE_AGC_Y = 12'h070;

  // Dispersion compensation, immediate
  localparam logic [AW-1:0] A_CD_CTRL = 12'h080;
  localparam logic [AW-1:0] A_CD_DISP = 12'h084;
  localparam logic [AW-1:0] A_CD_STATUS = 12'h088;
  localparam logic [AW-1:0] A_CD_WIN_INDEX = 12'h08C;
  localparam logic [AW-1:0] A_CD_WIN_DATA = 12'h090;
  localparam logic [AW-1:0] A_CD_SCAN_CFG = 12'h094;
  localparam logic [AW-1:0] A_CD_SCAN_BASE = 12'h098;
  localparam logic [AW-1:0] A_CD_TONE = 12'h09C;
  localparam logic [AW-1:0] A_CD_SCAN_DISP = 12'h0A0;

  // Timing recovery, shadowed
  localparam logic [AW-1:0] A_TR_CTRL = 12'h0C0;
  localparam logic [AW-1:0] A_TR_BINS = 12'h0C4;
  localparam logic [AW-1:0] A_TR_PERIOD = 12'h0C8;
  localparam logic [AW-1:0] A_TR_PHASE = 12'h0CC;
  // Timing recovery state, read only
  localparam logic [AW-1:0] A_TR_PERIOD_RD = 12'h0D0;
  localparam logic [AW-1:0] A_TR_TONE = 12'h0D4;

  // Equalizer, shadowed
  localparam logic [AW-1:0] A_EQ_CTRL = 12'h100;
  localparam logic [AW-1:0] A_EQ_SWITCH = 12'h104;
  localparam logic [AW-1:0] A_EQ_RADIUS = 12'h108;
  localparam logic [AW-1:0] A_EQ_RDE_R01 = 12'h10C;
  localparam logic [AW-1:0] A_EQ_RDE_R2 = 12'h110;
  localparam logic [AW-1:0] A_EQ_SING = 12'h114;
  // Equalizer windows, immediate
  localparam logic [AW-1:0] A_EQ_TAP_INDEX = 12'h118;
  localparam logic [AW-1:0] A_EQ_TAP_DATA = 12'h11C;
  localparam logic [AW-1:0] A_EQ_SNAP_CTRL = 12'h120;
  localparam logic [AW-1:0] A_EQ_SNAP_INDEX = 12'h124;
  localparam logic [AW-1:0] A_EQ_SNAP_DATA = 12'h128;
  localparam logic [AW-1:0] A_EQ_STATUS = 12'h12C;

  // Frequency offset, shadowed
  localparam logic [AW-1:0] A_CFO_CTRL = 12'h140;
  localparam logic [AW-1:0] A_CFO_FREQ = 12'h144;
  localparam logic [AW-1:0] A_CFO_EST = 12'h148;
  localparam logic [AW-1:0] A_CFO_EST_X = 12'h14C;
  localparam logic [AW-1:0] A_CFO_EST_Y = 12'h150;

  // Carrier phase, shadowed
  localparam logic [AW-1:0] A_CPR_CTRL = 12'h180;

  // Demapper, shadowed
  localparam logic [AW-1:0] A_DM_CTRL = 12'h1C0;
  localparam logic [AW-1:0] A_DM_SCALE = 12'h1C4;
  localparam logic [AW-1:0] A_DM_SCALE_RD = 12'h1C8;

  // Acquisition and lock, immediate
  localparam logic [AW-1:0] A_ACQ_CTRL = 12'h200;
  localparam logic [AW-1:0] A_ACQ_STATUS = 12'h204;
  localparam logic [AW-1:0] A_LOCK_CFG = 12'h208;

  // Statistics, read only unless noted
  localparam logic [AW-1:0] A_STATS_CTRL = 12'h240;
  localparam logic [AW-1:0] A_SNR_X = 12'h244;
  localparam logic [AW-1:0] A_SNR_Y = 12'h248;
  localparam logic [AW-1:0] A_SLIP_X = 12'h24C;
  localparam logic [AW-1:0] A_SLIP_Y = 12'h250;
  localparam logic [AW-1:0] A_SING_COUNT = 12'h254;
  localparam logic [AW-1:0] A_DROP_COUNT = 12'h258;
  localparam logic [AW-1:0] A_LOSS_COUNT = 12'h25C;
  localparam logic [AW-1:0] A_SNR_EST = 12'h260;
  localparam logic [AW-1:0] A_STATS_CFO_X = 12'h264;
  localparam logic [AW-1:0] A_STATS_CFO_Y = 12'h268;
  localparam logic [AW-1:0] A_STATS_LOCK = 12'h26C;
  localparam logic [AW-1:0] A_SAT_BASE = 12'h280;  // NSAT words

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  // CTRL
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_DP_RESET = 1;
  localparam int CTRL_AUTO_REACQ = 2;
  localparam int CTRL_COMMIT = 8;  // write 1, reads 0
  localparam int CTRL_ACQ_RESTART = 9;  // write 1, reads 0

  // STATUS
  localparam int STATUS_COMMIT_BUSY = 0;
  localparam int STATUS_SWAP_PENDING = 1;
  localparam int STATUS_GEN_BUSY = 2;
  localparam int STATUS_SCAN_BUSY = 3;
  localparam int STATUS_BANK = 4;
  localparam int STATUS_EPOCH = 5;
  localparam int STATUS_LOCK_X = 6;
  localparam int STATUS_LOCK_Y = 7;
  localparam int STATUS_DP_ACTIVE = 8;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int IRQ_SAT = 0;
  localparam int IRQ_GB_OVERFLOW = 1;
  localparam int IRQ_CD_CLAMP = 2;
  localparam int IRQ_LOCK_LOSS_X = 3;
  localparam int IRQ_LOCK_LOSS_Y = 4;
  localparam int IRQ_SLIP_X = 5;
  localparam int IRQ_SLIP_Y = 6;
  localparam int IRQ_SINGULAR = 7;
  localparam int IRQ_LOCK_X = 8;
  localparam int IRQ_LOCK_Y = 9;
  localparam int IRQ_SWAP_DONE = 10;
  localparam int IRQ_GEN_DONE = 11;
  localparam int IRQ_SCAN_DONE = 12;
  localparam int IRQ_COMMIT_DONE = 13;
  localparam int NIRQ = 14;

  // FE_AGC_TGT and FE_AGC_PRE
  // The preset is a quarter of the target code, which is the gain that the
  // loop settles at with the ADC RMS 12 dB below full scale.
  localparam logic [15:0] FE_AGC_TGT_RESET_VALUE = 16'h2400;  // RMS 9/64 of full scale
  localparam logic [15:0] FE_AGC_PRE_RESET_VALUE = FE_AGC_TGT_RESET_VALUE >> 2;
  localparam logic [31:0] FE_AGC_TGT_RESET = {16'h0000, FE_AGC_TGT_RESET_VALUE};
  localparam logic [31:0] FE_AGC_PRE_RESET = {2{FE_AGC_PRE_RESET_VALUE}};

  // CD_CTRL
  localparam int CD_CTRL_SRC = 0;  // 0 host, 1 generator
  localparam int CD_CTRL_WINDOW = 1;
  localparam int CD_CTRL_SCAN = 2;
  localparam int CD_CTRL_GEN = 8;  // write 1, reads 0
  localparam int CD_CTRL_SWAP = 9;  // write 1, reads 0
  localparam int CD_CTRL_SCAN_GO = 10;  // write 1, reads 0

  // ACQ_CTRL
  localparam int ACQ_CTRL_RUN = 0;
  localparam int ACQ_CTRL_KEEP_BANK = 2;
  localparam int ACQ_CTRL_SETTLE = 8;  // 8 bits

  // The gain preset of the front end first applies to word 23
  localparam int ACQ_SETTLE_RESET = 24;

  // ACQ_STATUS and STATS_LOCK
  localparam int ACQ_STS_STATE = 0;  // 4 bits
  localparam int ACQ_STS_LOCK_X = 8;
  localparam int ACQ_STS_LOCK_Y = 9;

  // ACQ_STATUS only
  localparam int ACQ_STS_TR_RUN = 4;
  localparam int ACQ_STS_EQ_RUN = 5;
  localparam int ACQ_STS_CFO_RUN = 6;

  // LOCK_CFG
  localparam int LOCK_CFG_THRESHOLD = 0;  // 16 bits
  localparam int LOCK_CFG_WINDOWS = 16;  // 8 bits
  localparam int LOCK_CFG_RISE = 24;  // 8 bits

  // Settle check: SUBS sub-blocks of WINDOWS / (2 SUBS) windows to a block,
  // each block compared with the one that ended LAG blocks earlier. One and
  // one give adjacent blocks of WINDOWS / 2, checked at block ends, which is
  // all that fits the lock-time budget of 669 words at N = 448.
  localparam int LOCK_BLOCK_SUBS = (N <= 256) ? 4 : 1;
  localparam int LOCK_LAG_BLOCKS = (N <= 256) ? 2 : 1;

  // Blocks of 384, 128 and 64 words at N = 64, 256 and 448
  localparam int LOCK_THRESHOLD_RESET = 'h0C00;  // 12 dB
  localparam int LOCK_WINDOWS_RESET = (N <= 64) ? 48 : (N <= 256) ? 16 : 8;
  localparam int LOCK_RISE_RESET = (N <= 64) ? 77 : (N <= 256) ? 115 : 90;  // 0.301, 0.449, 0.352 dB

  localparam logic [31:0] LOCK_CFG_MASK = 32'hFFFF_FFFF;
  localparam logic [31:0] LOCK_CFG_RESET = {
    8'(LOCK_RISE_RESET), 8'(LOCK_WINDOWS_RESET), 16'(LOCK_THRESHOLD_RESET)
  };

  // STATS_CTRL
  localparam int STATS_SNAP = 0;  // write 1, reads 0
  localparam int STATS_CLEAR = 1;  // write 1, reads 0

  // Statistics snapshot, SN_SNR_X to SN_LOCK in address order from SNR_X
  localparam int SN_SNR_X = 0;
  localparam int SN_SNR_Y = 1;
  localparam int SN_SLIP_X = 2;
  localparam int SN_SLIP_Y = 3;
  localparam int SN_SING = 4;
  localparam int SN_DROP = 5;
  localparam int SN_LOSS = 6;
  localparam int SN_SNR_EST = 7;
  localparam int SN_CFO_X = 8;
  localparam int SN_CFO_Y = 9;
  localparam int SN_LOCK = 10;
  localparam int SN_SAT = 11;  // NSAT words
  localparam int NSNAP = SN_SAT + NSAT;

  // EQ_CTRL
  // The CMA step is 2^-10 at N = 64 from 9 taps on, and above 15 taps at
  // every N. At 2^-9 the excess error of CMA holds the error power above
  // EQ_SWITCH.ERR on a low-SNR link, so the switch waits for EQ_SWITCH.WORDS.
  // At N = 256 up to 15 taps the step stays 2^-9 and ERR is raised instead,
  // because with the smaller step the CFO load can come on a closed eye of a
  // link with differential group delay.
  localparam int EQ_MU_CMA_RESET = (EQ_TAPS > 15 || (EQ_TAPS > 7 && N <= 64)) ? 10 : 9;
  localparam int EQ_MU_RDE_RESET = 11;
  localparam int EQ_SING_K_RESET = 4;

  localparam logic [31:0] EQ_CTRL_RESET = {
    7'd0, 1'b1, 4'(EQ_SING_K_RESET), 4'd0, 4'(EQ_MU_RDE_RESET), 4'(EQ_MU_CMA_RESET), 8'd0
  };

  // EQ_SWITCH
  localparam int EQ_SWITCH_WORDS_RESET = 2048;
  localparam int EQ_SWITCH_ERR_RESET = (N > 64 && N <= 256 && EQ_TAPS <= 15) ? 'h0120 : 'h0100;
  localparam logic [31:0] EQ_SWITCH_RESET = {16'(EQ_SWITCH_ERR_RESET), 16'(EQ_SWITCH_WORDS_RESET)};

  // EQ_SNAP_CTRL
  localparam int EQ_SNAP_TAKE = 0;  // write 1, reads 0

  // ---------------------------------------------------------------------------
  // Unit configuration, as committed
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NLANE-1:0][W_SKEW-1:0] skew;        // XI, XQ, YI, YQ
    logic                         dc_freeze;
    logic                         iq_freeze;
    logic                         agc_freeze;
    logic                         dc_preset;   // 1 preset from register, 0 from first word
    logic                         iq_preset;
    logic                         agc_preset;
    logic [3:0]                   dc_mu;
    logic [3:0]                   iq_mu;
    logic [3:0]                   agc_mu;
    logic [15:0]                  agc_target;
    logic [NLANE-1:0][15:0]       dc_init;
    logic [NPOL-1:0][15:0]        iq_init;
    logic [NLANE-1:0][15:0]       agc_init;
  } fe_cfg_t;

  typedef struct packed {
    logic               src_gen;      // generator owns the inactive bank
    logic               window;
    logic               scan;
    logic signed [15:0] disp;         // ps/nm
    logic signed [15:0] scan_base;    // ps/nm
    logic [15:0]        scan_step;    // ps/nm
    logic [7:0]         scan_count;   // candidates
    logic [7:0]         scan_blocks;  // blocks per candidate group
  } cd_cfg_t;

  typedef struct packed {
    logic        freeze;
    logic        preset;  // load period and phase with this epoch
    logic [3:0]  kp;
    logic [3:0]  ki;
    logic [9:0]  bin_lo;
    logic [9:0]  bin_hi;
    logic [31:0] period;  // samples per symbol, Q4.28
    logic [31:0] phase;   // fractional sample, Q0.32
  } tr_cfg_t;

  typedef struct packed {
    logic             freeze;
    logic             load_taps;     // copy the tap window with this epoch
    logic [1:0]       mode;          // 0 sequencer, 1 CMA, 2 RDE
    logic [3:0]       mu_cma;
    logic [3:0]       mu_rde;
    logic [3:0]       leak;
    logic [3:0]       sing_k;
    logic             est;           // start from the polarization estimate
    logic [15:0]      switch_words;
    logic [15:0]      switch_err;
    logic [15:0]      cma_r2;
    logic [2:0][15:0] rde_r2;
    logic [15:0]      sing_thr;
    logic [15:0]      sep_thr;       // separation threshold, Q1.15
  } eq_cfg_t;

  typedef struct packed {
    logic        freeze;
    logic        preset;
    logic        gear;    // gear the loop gain after the gain-1 load
    logic [3:0]  gain;
    logic [3:0]  avg;
    logic [3:0]  fine;    // phase-search term shift, 0 off
    logic [31:0] freq;    // turns per symbol, signed Q0.32
  } cfo_cfg_t;

  typedef struct packed {
    logic        bypass;    // fixed phase, no search
    logic [7:0]  slip_thr;
    logic [15:0] phase;     // turns, Q0.16, used in bypass
  } cpr_cfg_t;

  typedef struct packed {
    logic        scale_ovr;
    logic        pol_swap;
    logic        diff;       // quadrant-differential decoding
    logic [15:0] scale;
  } dm_cfg_t;

  // ACQ_CTRL
  typedef struct packed {
    logic       run;        // sequencer runs the loops in order
    logic       keep_bank;  // no generation in acquisition
    logic [7:0] settle;     // words for the front-end loops
  } acq_ctrl_t;

  // LOCK_CFG
  typedef struct packed {
    logic signed [15:0] threshold;  // dB, Q8.8
    logic [7:0]         windows;    // SNR windows above or below the threshold
    logic [7:0]         rise;       // largest mean rise between blocks, dB, Q0.8
  } lock_cfg_t;

  // ACQ_STATUS.STATE
  localparam int W_ACQ_STATE = 4;

  typedef enum logic [W_ACQ_STATE-1:0] {
    ACQ_IDLE   = 4'd0,
    ACQ_SETTLE = 4'd1,
    ACQ_SCAN   = 4'd2,
    ACQ_GEN    = 4'd3,
    ACQ_BANK   = 4'd4,
    ACQ_TRACK  = 4'd5,
    ACQ_LOCKED = 4'd6
  } acq_state_e;

  typedef struct packed {
    fe_cfg_t  fe;
    tr_cfg_t  tr;
    eq_cfg_t  eq;
    cfo_cfg_t cfo;
    cpr_cfg_t cpr;
    dm_cfg_t  dm;
  } dp_cfg_t;

  // Equalizer tap window, filters xx, xy, yx, yy
  typedef logic [3:0][EQ_TAPS_MAX-1:0][1:0][15:0] eq_taps_t;

  // ---------------------------------------------------------------------------
  // Acquisition control, register side to the loops
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic            restart;    // pulse, loops return to their presets
    logic            run;        // timing loop may adapt
    logic            eq_run;     // equalizer may adapt
    logic            cfo_run;    // CFO averaging may run
    logic [NPOL-1:0] lock;       // lock per polarization
    logic            lock_loss;  // pulse, a polarization lost lock
  } acq_ctl_t;

  // SNR average, register side to the demapper
  typedef struct packed {
    logic [NPOL-1:0] restart;  // pulse, sums restart at a start or a loss
    logic            stale;    // last window holds a word from before a start
  } snr_ctl_t;

  // ---------------------------------------------------------------------------
  // Coefficient bank write port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic                 bank;   // bank written, always the inactive one
    logic                 pol;
    logic [LOG2N-1:0]     index;  // natural bin order
    logic signed [WF-1:0] im;
    logic signed [WF-1:0] re;
  } coef_wr_t;

  // ---------------------------------------------------------------------------
  // Unit status
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NLANE-1:0][15:0] dc;
    logic [NPOL-1:0][15:0]  rho;
    logic [NLANE-1:0][15:0] gain;
  } fe_sts_t;

  typedef struct packed {
    logic               gen_busy;
    logic               gen_done;   // pulse
    logic               swap_req;   // pulse, generator asks for a swap
    logic               clamp;      // pulse
    logic               scan_busy;
    logic               scan_done;  // pulse
    logic signed [15:0] disp_used;
    logic [31:0]        tone;
  } cd_sts_t;

  typedef struct packed {
    logic        drop;        // pulse, symbols dropped in this word
    logic [7:0]  drop_count;  // symbols dropped in this word
    logic [31:0] period;
    logic        tone_valid;  // pulse, tone of one block
    logic [31:0] tone;
  } tr_sts_t;

  typedef struct packed {
    logic [1:0]            mode;
    logic                  singular;  // pulse
    logic                  cma_met;   // pulse, CMA switch condition met
    logic                  sep;       // outputs separated for the CFO estimate
    logic [NPOL-1:0][15:0] err_pow;
    logic [NPOL-1:0][15:0] sig_pow;
  } eq_sts_t;

  typedef struct packed {
    logic [31:0]           freq;       // NCO, turns per symbol, Q0.32
    logic                  keep;       // phase-search residual inside its range
    logic                  load_due;   // gain-1 load still to come
    logic                  est_valid;
    logic [NPOL-1:0][31:0] est;        // per polarization, Q0.32
  } cfo_sts_t;

  typedef struct packed {
    logic                  valid;      // pulse, one estimate per window
    logic [NPOL-1:0][15:0] snr_db;     // dB, Q8.8
    logic                  avg_valid;  // pulse, estimate over the last windows
    logic [NPOL-1:0][15:0] avg_db;     // dB, Q8.8, SNR_EST
    logic [NPOL-1:0][15:0] scale;      // LLR scale in use, Q4.12
  } snr_sts_t;

  typedef struct packed {
    logic [NPOL-1:0] slip;  // pulse per polarization
  } cpr_sts_t;

endpackage
