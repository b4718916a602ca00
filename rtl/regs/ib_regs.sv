// =============================================================================
// ib_regs.sv : APB4 register file, commit and bank control
// =============================================================================

module ib_regs
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic          i_psel,
    input  logic          i_penable,
    input  logic          i_pwrite,
    input  logic [AW-1:0] i_paddr,
    input  logic [  31:0] i_pwdata,
    input  logic [   3:0] i_pstrb,
    input  logic [   2:0] i_pprot,
    output logic [  31:0] o_prdata,
    output logic          o_pready,
    output logic          o_pslverr,

    // Datapath configuration
    output logic    o_dp_rst_n,
    output dp_cfg_t o_cfg,
    output logic    o_epoch,
    output cd_cfg_t o_cd_cfg,

    // Coefficient banks
    output logic                 o_bank,
    output coef_wr_t             o_host_wr,
    output logic                 o_rd_pol,
    output logic     [LOG2N-1:0] o_rd_index,
    input  logic     [ 2*WF-1:0] i_rd_data,
    output logic                 o_gen_start,

    // Equalizer taps
    output eq_taps_t o_taps,
    input  eq_taps_t i_taps,

    // Returns from the end of the chain and the multiplier
    input logic i_epoch_seen,
    input logic i_epoch_seen_valid,
    input logic i_bank_seen,

    // Statistics and status
    input  satword_t [NSAT-1:0] i_sat,
    input  logic     [NSAT-1:0] i_sat_valid,
    input  fe_sts_t             i_fe_sts,
    input  cd_sts_t             i_cd_sts,
    input  tr_sts_t             i_tr_sts,
    input  eq_sts_t             i_eq_sts,
    input  cfo_sts_t            i_cfo_sts,
    input  cpr_sts_t            i_cpr_sts,
    output logic                o_irq
);

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  // Shadowed registers are kept as words. The staging word is written by the
  // host, a commit copies every staging word to its pending word, and the
  // configuration structure is wired from the pending words.
  localparam int NSHADOW = 23;

  typedef enum int {
    SH_FE_CTRL      = 0,
    SH_FE_SKEW      = 1,
    SH_FE_AGC_TGT   = 2,
    SH_FE_DC_PRE_X  = 3,
    SH_FE_DC_PRE_Y  = 4,
    SH_FE_IQ_PRE    = 5,
    SH_FE_AGC_PRE_X = 6,
    SH_FE_AGC_PRE_Y = 7,
    SH_TR_CTRL      = 8,
    SH_TR_BINS      = 9,
    SH_TR_PERIOD    = 10,
    SH_TR_PHASE     = 11,
    SH_EQ_CTRL      = 12,
    SH_EQ_SWITCH    = 13,
    SH_EQ_RADIUS    = 14,
    SH_EQ_RDE_R01   = 15,
    SH_EQ_RDE_R2    = 16,
    SH_EQ_SING      = 17,
    SH_CFO_CTRL     = 18,
    SH_CFO_FREQ     = 19,
    SH_CPR_CTRL     = 20,
    SH_DM_CTRL      = 21,
    SH_DM_SCALE     = 22
  } shadow_e;

  localparam logic [NSHADOW-1:0][AW-1:0] SHADOW_ADDR = {
    A_DM_SCALE,
    A_DM_CTRL,
    A_CPR_CTRL,
    A_CFO_FREQ,
    A_CFO_CTRL,
    A_EQ_SING,
    A_EQ_RDE_R2,
    A_EQ_RDE_R01,
    A_EQ_RADIUS,
    A_EQ_SWITCH,
    A_EQ_CTRL,
    A_TR_PHASE,
    A_TR_PERIOD,
    A_TR_BINS,
    A_TR_CTRL,
    A_FE_AGC_PRE_Y,
    A_FE_AGC_PRE_X,
    A_FE_IQ_PRE,
    A_FE_DC_PRE_Y,
    A_FE_DC_PRE_X,
    A_FE_AGC_TGT,
    A_FE_SKEW,
    A_FE_CTRL
  };

  localparam logic [NSHADOW-1:0][31:0] SHADOW_MASK = {
    32'h0000_FFFF,  // DM_SCALE
    32'h0000_0007,  // DM_CTRL
    32'hFFFF_FF01,  // CPR_CTRL
    32'hFFFF_FFFF,  // CFO_FREQ
    32'h0000_FF03,  // CFO_CTRL
    32'h0000_FFFF,  // EQ_SING
    32'h0000_FFFF,  // EQ_RDE_R2
    32'hFFFF_FFFF,  // EQ_RDE_R01
    32'h0000_FFFF,  // EQ_RADIUS
    32'hFFFF_FFFF,  // EQ_SWITCH
    32'h00FF_FF33,  // EQ_CTRL
    32'hFFFF_FFFF,  // TR_PHASE
    32'hFFFF_FFFF,  // TR_PERIOD
    32'h03FF_03FF,  // TR_BINS
    32'h0000_FF03,  // TR_CTRL
    32'hFFFF_FFFF,  // FE_AGC_PRE_Y
    32'hFFFF_FFFF,  // FE_AGC_PRE_X
    32'hFFFF_FFFF,  // FE_IQ_PRE
    32'hFFFF_FFFF,  // FE_DC_PRE_Y
    32'hFFFF_FFFF,  // FE_DC_PRE_X
    32'h0000_FFFF,  // FE_AGC_TGT
    32'h0F0F_0F0F,  // FE_SKEW
    32'h000F_FF77  // FE_CTRL
  };

  // Reset values. The equalizer radii are squared 16-QAM level units in
  // Q8.8, so the rings of levels 1 and 3 are 2, 10 and 18. The TR bin window
  // covers every bin.
  localparam logic [31:0] TR_BINS_RESET = {6'd0, 10'(N - 1), 16'd0};

  localparam logic [NSHADOW-1:0][31:0] SHADOW_RESET = {
    32'h0000_1000,  // DM_SCALE: 1.0 in Q4.12
    32'h0000_0000,  // DM_CTRL
    32'h0000_1000,  // CPR_CTRL: slip threshold 16
    32'h0000_0000,  // CFO_FREQ
    32'h0000_4400,  // CFO_CTRL: gain 4, average 4
    32'h0000_4000,  // EQ_SING: 0.5 in Q1.15
    32'h0000_1200,  // EQ_RDE_R2: 18
    32'h0A00_0200,  // EQ_RDE_R01: 2 and 10
    32'h0000_0D33,  // EQ_RADIUS: 13.2, the CMA radius of 16-QAM
    32'h0100_0100,  // EQ_SWITCH: 256 words, error 1.0
    32'h0060_CA00,  // EQ_CTRL: mu 10 and 12, check every 2^6 words
    32'h0000_0000,  // TR_PHASE
    32'h1249_2492,  // TR_PERIOD: 8/7 in Q4.28
    TR_BINS_RESET,
    32'h0000_A400,  // TR_CTRL: kp 4, ki 10
    32'h1000_1000,  // FE_AGC_PRE_Y: gain 1.0 in Q4.12
    32'h1000_1000,  // FE_AGC_PRE_X: gain 1.0 in Q4.12
    32'h0000_0000,  // FE_IQ_PRE
    32'h0000_0000,  // FE_DC_PRE_Y
    32'h0000_0000,  // FE_DC_PRE_X
    32'h0000_3000,  // FE_AGC_TGT: RMS 3/16 of full scale
    32'h0000_0000,  // FE_SKEW
    32'h0006_8800  // FE_CTRL: mu 8, 8 and 6
  };

  // Immediate read-write words
  localparam int NPLAIN = 6;

  typedef enum int {
    PL_IRQ_ENABLE   = 0,
    PL_CD_DISP      = 1,
    PL_CD_SCAN_CFG  = 2,
    PL_CD_SCAN_BASE = 3,
    PL_ACQ_CTRL     = 4,
    PL_LOCK_CFG     = 5
  } plain_e;

  localparam logic [NPLAIN-1:0][AW-1:0] PLAIN_ADDR = {
    A_LOCK_CFG, A_ACQ_CTRL, A_CD_SCAN_BASE, A_CD_SCAN_CFG, A_CD_DISP, A_IRQ_ENABLE
  };

  localparam logic [NPLAIN-1:0][31:0] PLAIN_MASK = {
    32'h00FF_FFFF,  // LOCK_CFG
    32'h0000_FF03,  // ACQ_CTRL
    32'h0000_FFFF,  // CD_SCAN_BASE
    32'hFFFF_FFFF,  // CD_SCAN_CFG
    32'h0000_FFFF,  // CD_DISP
    32'((1 << NIRQ) - 1)  // IRQ_ENABLE
  };

  localparam logic [NPLAIN-1:0][31:0] PLAIN_RESET = {
    32'h0008_0C00,  // LOCK_CFG: 12 dB over 8 windows
    32'h0000_1000,  // ACQ_CTRL: settle 16 words
    32'h0000_0000,  // CD_SCAN_BASE
    32'h0410_0064,  // CD_SCAN_CFG: step 100 ps/nm, 16 candidates, 4 blocks
    32'h0000_0000,  // CD_DISP
    32'h0000_0000  // IRQ_ENABLE
  };

  // Register fields outside the package
  localparam int WIN_INDEX_LSB = 0;
  localparam int WIN_INDEX_WIDTH = 12;
  localparam int WIN_POL = 16;
  localparam int WORD_RE_LSB = 0;
  localparam int WORD_IM_LSB = 16;
  localparam int TAP_FIELD_LSB = 0;
  localparam int TAP_FIELD_WIDTH = 5;
  localparam int EPOCH_PENDING = 0;
  localparam int EPOCH_SEEN = 1;
  localparam int CD_STS_GEN_BUSY = 0;
  localparam int CD_STS_SCAN_BUSY = 1;
  localparam int CD_STS_SWAP = 2;
  localparam int CD_STS_BANK = 3;
  localparam int CD_STS_DISP_LSB = 16;
  localparam int ACQ_STS_LOCK_X = 8;
  localparam int ACQ_STS_LOCK_Y = 9;

  localparam logic [31:0] BUILD0_VALUE = {8'd0, 8'(EQ_TAPS), 16'(N)};
  localparam logic [31:0] BUILD1_VALUE = {8'(WE), 8'(WF), 8'(WT), 8'(WD)};

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~byte_mask(strb)) | (data & byte_mask(strb));
  endfunction

  function automatic logic [31:0] coef_word(logic [2*WF-1:0] entry);
    logic [31:0] word;
    word                  = '0;
    word[WORD_RE_LSB+:16] = 16'($signed(entry[WF-1:0]));
    word[WORD_IM_LSB+:16] = 16'($signed(entry[2*WF-1:WF]));
    return word;
  endfunction

  function automatic logic [31:0] pair(logic [15:0] low, logic [15:0] high);
    return {high, low};
  endfunction

  // Configuration wired from the pending words
  function automatic dp_cfg_t cfg_from_words(logic [NSHADOW-1:0][31:0] word);
    dp_cfg_t cfg;
    cfg = '0;

    // Front end
    for (int l = 0; l < NLANE; l++) begin
      cfg.fe.skew[l] = word[SH_FE_SKEW][8*l+:W_SKEW];
    end
    cfg.fe.dc_freeze            = word[SH_FE_CTRL][0];
    cfg.fe.iq_freeze            = word[SH_FE_CTRL][1];
    cfg.fe.agc_freeze           = word[SH_FE_CTRL][2];
    cfg.fe.dc_preset            = word[SH_FE_CTRL][4];
    cfg.fe.iq_preset            = word[SH_FE_CTRL][5];
    cfg.fe.agc_preset           = word[SH_FE_CTRL][6];
    cfg.fe.dc_mu                = word[SH_FE_CTRL][11:8];
    cfg.fe.iq_mu                = word[SH_FE_CTRL][15:12];
    cfg.fe.agc_mu               = word[SH_FE_CTRL][19:16];
    cfg.fe.agc_target           = word[SH_FE_AGC_TGT][15:0];
    cfg.fe.dc_init[LANE_XI]     = word[SH_FE_DC_PRE_X][15:0];
    cfg.fe.dc_init[LANE_XQ]     = word[SH_FE_DC_PRE_X][31:16];
    cfg.fe.dc_init[LANE_YI]     = word[SH_FE_DC_PRE_Y][15:0];
    cfg.fe.dc_init[LANE_YQ]     = word[SH_FE_DC_PRE_Y][31:16];
    cfg.fe.iq_init[int'(POL_X)] = word[SH_FE_IQ_PRE][15:0];
    cfg.fe.iq_init[int'(POL_Y)] = word[SH_FE_IQ_PRE][31:16];
    cfg.fe.agc_init[LANE_XI]    = word[SH_FE_AGC_PRE_X][15:0];
    cfg.fe.agc_init[LANE_XQ]    = word[SH_FE_AGC_PRE_X][31:16];
    cfg.fe.agc_init[LANE_YI]    = word[SH_FE_AGC_PRE_Y][15:0];
    cfg.fe.agc_init[LANE_YQ]    = word[SH_FE_AGC_PRE_Y][31:16];

    // Timing recovery
    cfg.tr.freeze               = word[SH_TR_CTRL][0];
    cfg.tr.preset               = word[SH_TR_CTRL][1];
    cfg.tr.kp                   = word[SH_TR_CTRL][11:8];
    cfg.tr.ki                   = word[SH_TR_CTRL][15:12];
    cfg.tr.bin_lo               = word[SH_TR_BINS][9:0];
    cfg.tr.bin_hi               = word[SH_TR_BINS][25:16];
    cfg.tr.period               = word[SH_TR_PERIOD];
    cfg.tr.phase                = word[SH_TR_PHASE];

    // Equalizer
    cfg.eq.freeze               = word[SH_EQ_CTRL][0];
    cfg.eq.load_taps            = word[SH_EQ_CTRL][1];
    cfg.eq.mode                 = word[SH_EQ_CTRL][5:4];
    cfg.eq.mu_cma               = word[SH_EQ_CTRL][11:8];
    cfg.eq.mu_rde               = word[SH_EQ_CTRL][15:12];
    cfg.eq.leak                 = word[SH_EQ_CTRL][19:16];
    cfg.eq.sing_k               = word[SH_EQ_CTRL][23:20];
    cfg.eq.switch_words         = word[SH_EQ_SWITCH][15:0];
    cfg.eq.switch_err           = word[SH_EQ_SWITCH][31:16];
    cfg.eq.cma_r2               = word[SH_EQ_RADIUS][15:0];
    cfg.eq.rde_r2[0]            = word[SH_EQ_RDE_R01][15:0];
    cfg.eq.rde_r2[1]            = word[SH_EQ_RDE_R01][31:16];
    cfg.eq.rde_r2[2]            = word[SH_EQ_RDE_R2][15:0];
    cfg.eq.sing_thr             = word[SH_EQ_SING][15:0];

    // Frequency offset
    cfg.cfo.freeze              = word[SH_CFO_CTRL][0];
    cfg.cfo.preset              = word[SH_CFO_CTRL][1];
    cfg.cfo.gain                = word[SH_CFO_CTRL][11:8];
    cfg.cfo.avg                 = word[SH_CFO_CTRL][15:12];
    cfg.cfo.freq                = word[SH_CFO_FREQ];

    // Carrier phase
    cfg.cpr.bypass              = word[SH_CPR_CTRL][0];
    cfg.cpr.slip_thr            = word[SH_CPR_CTRL][15:8];
    cfg.cpr.phase               = word[SH_CPR_CTRL][31:16];

    // Demapper
    cfg.dm.scale_ovr            = word[SH_DM_CTRL][0];
    cfg.dm.pol_swap             = word[SH_DM_CTRL][1];
    cfg.dm.diff                 = word[SH_DM_CTRL][2];
    cfg.dm.scale                = word[SH_DM_SCALE][15:0];
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  logic       ready;
  logic       access;
  logic       write;
  logic [3:0] strb;
  logic       any_strb;

  assign ready    = i_rst_n;
  assign access   = i_psel && i_penable && ready;
  assign write    = access && i_pwrite;
  assign strb     = i_pstrb;
  assign any_strb = |i_pstrb;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [NSHADOW-1:0] shadow_hit;
  logic [ NPLAIN-1:0] plain_hit;
  logic               sat_addr_hit;
  logic               hit_ctrl;
  logic               hit_irq_status;
  logic               hit_cd_ctrl;
  logic               hit_win_index;
  logic               hit_win_data;
  logic               hit_tap_index;
  logic               hit_tap_data;
  logic               hit_snap_ctrl;
  logic               hit_snap_index;
  logic               hit_snap_data;
  logic               hit_stats_ctrl;
  logic               hit_read_only;
  logic               mapped;

  always_comb begin
    for (int r = 0; r < NSHADOW; r++) shadow_hit[r] = (i_paddr == SHADOW_ADDR[r]);
    for (int r = 0; r < NPLAIN; r++) plain_hit[r] = (i_paddr == PLAIN_ADDR[r]);
  end

  assign sat_addr_hit = (i_paddr[1:0] == 2'b00) && (i_paddr >= A_SAT_BASE)
                && (i_paddr < A_SAT_BASE + AW'(4 * NSAT));

  assign hit_ctrl = (i_paddr == A_CTRL);
  assign hit_irq_status = (i_paddr == A_IRQ_STATUS);
  assign hit_cd_ctrl = (i_paddr == A_CD_CTRL);
  assign hit_win_index = (i_paddr == A_CD_WIN_INDEX);
  assign hit_win_data = (i_paddr == A_CD_WIN_DATA);
  assign hit_tap_index = (i_paddr == A_EQ_TAP_INDEX);
  assign hit_tap_data = (i_paddr == A_EQ_TAP_DATA);
  assign hit_snap_ctrl = (i_paddr == A_EQ_SNAP_CTRL);
  assign hit_snap_index = (i_paddr == A_EQ_SNAP_INDEX);
  assign hit_snap_data = (i_paddr == A_EQ_SNAP_DATA);
  assign hit_stats_ctrl = (i_paddr == A_STATS_CTRL);

  always_comb begin
    unique case (i_paddr)
      A_ID, A_VERSION, A_BUILD0, A_BUILD1, A_STATUS, A_EPOCH,
      A_FE_DC_X, A_FE_DC_Y, A_FE_IQ, A_FE_AGC_X, A_FE_AGC_Y,
      A_CD_STATUS, A_CD_TONE, A_TR_PERIOD_RD, A_TR_TONE,
      A_EQ_SNAP_DATA, A_EQ_STATUS, A_CFO_EST, A_ACQ_STATUS,
      A_SNR_X, A_SNR_Y, A_SLIP_X, A_SLIP_Y, A_SING_COUNT,
      A_DROP_COUNT, A_LOSS_COUNT:
      hit_read_only = 1'b1;
      default: hit_read_only = sat_addr_hit;
    endcase
  end

  assign mapped = hit_read_only || (|shadow_hit) || (|plain_hit) || hit_ctrl || hit_irq_status
               || hit_cd_ctrl || hit_win_index || hit_win_data || hit_tap_index || hit_tap_data
               || hit_snap_ctrl || hit_snap_index || hit_stats_ctrl;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [NSHADOW-1:0][      31:0] stage_r;
  logic [NSHADOW-1:0][      31:0] pending_r;
  logic [ NPLAIN-1:0][      31:0] plain_r;
  logic                           enable_r;
  logic                           dp_reset_r;
  logic                           auto_reacq_r;
  logic                           dp_rst_n_r;
  logic                           epoch_r;
  logic                           epoch_seen_r;
  logic                           commit_busy_r;
  logic                           cd_src;
  logic                           cd_window;
  logic                           cd_scan;
  logic                           bank;
  logic                           swap_pending;
  logic                           swap_done;
  logic [  LOG2N-1:0]             win_index;
  logic                           win_pol;
  logic [   NIRQ-1:0]             irq_status_r;
  logic                           irq_r;
  logic [       31:0]             rdata_r;

  // Acquisition, lock and SNR state are cleared with the datapath
  logic [   NPOL-1:0]             lock_r;
  logic [   NPOL-1:0]             lock_loss;
  logic [   NPOL-1:0]             lock_gain;

  // ---------------------------------------------------------------------------
  // Tap window and statistics
  // ---------------------------------------------------------------------------
  logic [       31:0]             tap_index_word;
  logic [       31:0]             tap_data_word;
  logic [       31:0]             snap_index_word;
  logic [       31:0]             snap_data_word;
  logic [       31:0]             merged_word;
  logic                           tap_index_wr;
  logic                           tap_data_wr;
  logic                           snap_index_wr;
  logic                           snap_data_rd;
  logic                           take;
  logic                           stats_snap;
  logic                           stats_clear;
  logic [   NSAT-1:0][W_STAT-1:0] sat_snap;
  logic [ W_STAT-1:0]             drop_count;
  logic [   NPOL-1:0][W_STAT-1:0] slip_count;
  logic [ W_STAT-1:0]             sing_count;
  logic [ W_STAT-1:0]             loss_count;
  logic                           sat_event;

  ib_regs_taps u_taps (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_word           (merged_word),
      .i_tap_index_wr   (tap_index_wr),
      .i_tap_data_wr    (tap_data_wr),
      .i_snap_index_wr  (snap_index_wr),
      .i_snap_data_rd   (snap_data_rd),
      .i_take           (take),
      .i_taps           (i_taps),
      .o_taps           (o_taps),
      .o_tap_index_word (tap_index_word),
      .o_tap_data_word  (tap_data_word),
      .o_snap_index_word(snap_index_word),
      .o_snap_data_word (snap_data_word)
  );

  ib_regs_stats u_stats (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sat       (i_sat),
      .i_sat_valid (i_sat_valid),
      .i_drop      (i_tr_sts.drop),
      .i_drop_count(i_tr_sts.drop_count),
      .i_slip      (i_cpr_sts.slip),
      .i_singular  (i_eq_sts.singular),
      .i_loss      (|lock_loss),
      .i_snap      (stats_snap),
      .i_clear     (stats_clear),
      .o_sat_snap  (sat_snap),
      .o_drop_count(drop_count),
      .o_slip_count(slip_count),
      .o_sing_count(sing_count),
      .o_loss_count(loss_count),
      .o_sat_event (sat_event)
  );

  // ---------------------------------------------------------------------------
  // Word written by this access
  // ---------------------------------------------------------------------------
  logic [31:0] current_word;

  always_comb begin
    current_word = '0;
    for (int r = 0; r < NSHADOW; r++) if (shadow_hit[r]) current_word = stage_r[r];
    for (int r = 0; r < NPLAIN; r++) if (plain_hit[r]) current_word = plain_r[r];
    if (hit_win_index) begin
      current_word[WIN_INDEX_LSB+:WIN_INDEX_WIDTH] = WIN_INDEX_WIDTH'(win_index);
      current_word[WIN_POL]                        = win_pol;
    end
    if (hit_win_data) current_word = coef_word(i_rd_data);
    if (hit_tap_index) current_word = tap_index_word;
    if (hit_tap_data) current_word = tap_data_word;
    if (hit_snap_index) current_word = snap_index_word;
  end

  assign merged_word = merge(current_word, i_pwdata, strb);

  // ---------------------------------------------------------------------------
  // Requests and refusals
  // ---------------------------------------------------------------------------
  logic dp_active;
  logic commit_req;
  logic src_change;
  logic src_next;
  logic host_swap_req;
  logic gen_req;
  logic generator_blocked;
  logic win_data_req;
  logic win_index_bad;
  logic tap_index_bad;
  logic tap_locked;
  logic take_req;
  logic refused;
  logic error;
  logic write_ok;

  assign dp_active = dp_rst_n_r;
  assign commit_req = hit_ctrl && strb[1] && i_pwdata[CTRL_COMMIT];
  assign src_next = strb[0] ? i_pwdata[CD_CTRL_SRC] : cd_src;
  assign src_change = hit_cd_ctrl && (src_next != cd_src);
  assign host_swap_req = hit_cd_ctrl && strb[1] && i_pwdata[CD_CTRL_SWAP];
  assign gen_req = hit_cd_ctrl && strb[1] && i_pwdata[CD_CTRL_GEN];
  assign generator_blocked = i_cd_sts.gen_busy || i_cd_sts.swap_req || swap_pending;
  assign win_data_req = hit_win_data && any_strb;
  assign win_index_bad     = hit_win_index
                          && (merged_word[WIN_INDEX_LSB+:WIN_INDEX_WIDTH] >= WIN_INDEX_WIDTH'(N));
  assign tap_index_bad     = (hit_tap_index || hit_snap_index)
                          && (merged_word[TAP_FIELD_LSB+:TAP_FIELD_WIDTH] >= TAP_FIELD_WIDTH'(EQ_TAPS));
  assign tap_locked = hit_tap_data && any_strb && commit_busy_r && o_cfg.eq.load_taps;
  assign take_req = hit_snap_ctrl && strb[0] && i_pwdata[EQ_SNAP_TAKE];

  // A write that would change SRC, swap or start the generator is refused
  // as a whole, so none of its other fields take effect either.
  assign refused = (commit_req && commit_busy_r)
                || (src_change && (generator_blocked || i_cd_sts.scan_busy))
                || (host_swap_req && generator_blocked)
                || (gen_req && (generator_blocked || !src_next || host_swap_req))
                || (win_data_req && (cd_src || generator_blocked))
                || win_index_bad
                || tap_index_bad
                || tap_locked
                || (take_req && !dp_active);

  assign error = access && (!mapped || (i_pwrite && (hit_read_only || refused)));
  assign write_ok = write && mapped && !hit_read_only && !refused;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic enable_nxt;
  logic dp_reset_nxt;
  logic dp_active_nxt;
  logic commit_accept;
  logic commit_travel;
  logic commit_busy_nxt;
  logic commit_done;
  logic epoch_match;

  always_comb begin
    enable_nxt   = enable_r;
    dp_reset_nxt = dp_reset_r;
    if (write_ok && hit_ctrl && strb[0]) begin
      enable_nxt   = i_pwdata[CTRL_ENABLE];
      dp_reset_nxt = i_pwdata[CTRL_DP_RESET];
    end
  end

  assign dp_active_nxt   = enable_nxt && !dp_reset_nxt;

  // A commit travels only when the datapath runs after this write. Otherwise
  // every unit is held in reset and copies the pending words at once.
  assign epoch_match     = i_epoch_seen_valid && (i_epoch_seen == epoch_r);
  assign commit_accept   = write_ok && commit_req;
  assign commit_travel   = commit_accept && dp_active_nxt;
  assign commit_busy_nxt = dp_active_nxt && (commit_travel || (commit_busy_r && !epoch_match));
  assign commit_done     = (commit_accept && !dp_active_nxt) || (commit_busy_r && !commit_busy_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      dp_reset_r    <= 1'b0;
      auto_reacq_r  <= 1'b0;
      dp_rst_n_r    <= 1'b0;
      epoch_r       <= 1'b0;
      epoch_seen_r  <= 1'b0;
      commit_busy_r <= 1'b0;
      stage_r       <= SHADOW_RESET;
      pending_r     <= SHADOW_RESET;
      plain_r       <= PLAIN_RESET;
    end else begin
      enable_r      <= enable_nxt;
      dp_reset_r    <= dp_reset_nxt;
      dp_rst_n_r    <= dp_active_nxt;
      epoch_r       <= epoch_r ^ commit_travel;
      commit_busy_r <= commit_busy_nxt;
      if (write_ok && hit_ctrl && strb[0]) auto_reacq_r <= i_pwdata[CTRL_AUTO_REACQ];

      if (!dp_active) begin
        epoch_seen_r <= epoch_r;
      end else if (i_epoch_seen_valid) begin
        epoch_seen_r <= i_epoch_seen;
      end

      for (int r = 0; r < NSHADOW; r++) begin
        if (write_ok && shadow_hit[r]) stage_r[r] <= merged_word & SHADOW_MASK[r];
      end
      if (commit_accept) pending_r <= stage_r;

      for (int r = 0; r < NPLAIN; r++) begin
        if (write_ok && plain_hit[r]) plain_r[r] <= merged_word & PLAIN_MASK[r];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  ib_regs_bank u_bank (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_active_nxt(dp_active_nxt),
      .i_word         (merged_word),
      .i_ctrl_wr      (write_ok && hit_cd_ctrl && strb[0]),
      .i_host_swap    (write_ok && host_swap_req),
      .i_gen_swap     (i_cd_sts.swap_req),
      .i_gen_start    (write_ok && gen_req),
      .i_index_wr     (write_ok && hit_win_index),
      .i_data_wr      (write_ok && win_data_req),
      .i_bank_seen    (i_bank_seen),
      .o_src_gen      (cd_src),
      .o_window       (cd_window),
      .o_scan         (cd_scan),
      .o_bank         (bank),
      .o_swap_pending (swap_pending),
      .o_swap_done    (swap_done),
      .o_host_wr      (o_host_wr),
      .o_rd_pol       (win_pol),
      .o_rd_index     (win_index),
      .o_gen_start    (o_gen_start)
  );

  // ---------------------------------------------------------------------------
  // Windows and statistics controls
  // ---------------------------------------------------------------------------
  assign tap_index_wr  = write_ok && hit_tap_index;
  assign tap_data_wr   = write_ok && hit_tap_data && any_strb;
  assign snap_index_wr = write_ok && hit_snap_index;
  assign snap_data_rd  = access && !i_pwrite && hit_snap_data;
  assign take          = write_ok && take_req;
  assign stats_snap    = write_ok && hit_stats_ctrl && strb[0] && i_pwdata[STATS_SNAP];
  assign stats_clear   = write_ok && hit_stats_ctrl && strb[0] && i_pwdata[STATS_CLEAR];

  // ---------------------------------------------------------------------------
  // Lock
  // ---------------------------------------------------------------------------
  // Lock detection is not built yet. The state exists so that the reset,
  // status and interrupt paths are in place.
  assign lock_loss     = '0;
  assign lock_gain     = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_active_nxt) begin
      lock_r <= '0;
    end else begin
      lock_r <= (lock_r | lock_gain) & ~lock_loss;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [NIRQ-1:0] irq_set;
  logic [NIRQ-1:0] irq_clear;
  logic [NIRQ-1:0] irq_status_nxt;
  logic [NIRQ-1:0] irq_enable;

  always_comb begin
    irq_set                  = '0;
    irq_set[IRQ_SAT]         = sat_event;
    irq_set[IRQ_GB_OVERFLOW] = i_tr_sts.drop;
    irq_set[IRQ_CD_CLAMP]    = i_cd_sts.clamp;
    irq_set[IRQ_LOCK_LOSS_X] = lock_loss[int'(POL_X)];
    irq_set[IRQ_LOCK_LOSS_Y] = lock_loss[int'(POL_Y)];
    irq_set[IRQ_SLIP_X]      = i_cpr_sts.slip[int'(POL_X)];
    irq_set[IRQ_SLIP_Y]      = i_cpr_sts.slip[int'(POL_Y)];
    irq_set[IRQ_SINGULAR]    = i_eq_sts.singular;
    irq_set[IRQ_LOCK_X]      = lock_gain[int'(POL_X)];
    irq_set[IRQ_LOCK_Y]      = lock_gain[int'(POL_Y)];
    irq_set[IRQ_SWAP_DONE]   = swap_done;
    irq_set[IRQ_GEN_DONE]    = i_cd_sts.gen_done;
    irq_set[IRQ_SCAN_DONE]   = i_cd_sts.scan_done;
    irq_set[IRQ_COMMIT_DONE] = commit_done;
  end

  // A bit set and cleared in the same clock stays set, so no event is lost
  assign irq_clear = (write_ok && hit_irq_status) ? NIRQ'(i_pwdata & byte_mask(strb)) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;
  assign irq_enable     = (write_ok && plain_hit[PL_IRQ_ENABLE]) ? NIRQ'(merged_word)
                                                                : NIRQ'(plain_r[PL_IRQ_ENABLE]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // Read data is sampled in the setup phase, except the coefficient window,
  // whose entry is taken in the access phase so that the multiplier may
  // return it one clock after the index.
  logic [31:0] read_word;
  logic [31:0] status_word;
  logic [31:0] cd_status_word;

  always_comb begin
    status_word                         = '0;
    status_word[STATUS_COMMIT_BUSY]     = commit_busy_r;
    status_word[STATUS_SWAP_PENDING]    = swap_pending;
    status_word[STATUS_GEN_BUSY]        = i_cd_sts.gen_busy;
    status_word[STATUS_SCAN_BUSY]       = i_cd_sts.scan_busy;
    status_word[STATUS_BANK]            = bank;
    status_word[STATUS_EPOCH]           = epoch_r;
    status_word[STATUS_LOCK_X]          = lock_r[int'(POL_X)];
    status_word[STATUS_LOCK_Y]          = lock_r[int'(POL_Y)];
    status_word[STATUS_DP_ACTIVE]       = dp_rst_n_r;

    cd_status_word                      = '0;
    cd_status_word[CD_STS_GEN_BUSY]     = i_cd_sts.gen_busy;
    cd_status_word[CD_STS_SCAN_BUSY]    = i_cd_sts.scan_busy;
    cd_status_word[CD_STS_SWAP]         = swap_pending;
    cd_status_word[CD_STS_BANK]         = bank;
    cd_status_word[CD_STS_DISP_LSB+:16] = i_cd_sts.disp_used;
  end

  always_comb begin
    read_word = '0;
    for (int r = 0; r < NSHADOW; r++) if (shadow_hit[r]) read_word = stage_r[r];
    for (int r = 0; r < NPLAIN; r++) if (plain_hit[r]) read_word = plain_r[r];
    for (int k = 0; k < NSAT; k++) begin
      if (i_paddr == A_SAT_BASE + AW'(4 * k)) read_word = sat_snap[k];
    end
    unique case (i_paddr)
      A_ID: read_word = ID_VALUE;
      A_VERSION: read_word = VERSION_VALUE;
      A_BUILD0: read_word = BUILD0_VALUE;
      A_BUILD1: read_word = BUILD1_VALUE;
      A_CTRL: read_word = 32'({auto_reacq_r, dp_reset_r, enable_r});
      A_STATUS: read_word = status_word;
      A_IRQ_STATUS: read_word = 32'(irq_status_r);
      A_EPOCH: read_word = (32'(epoch_r) << EPOCH_PENDING) | (32'(epoch_seen_r) << EPOCH_SEEN);
      A_FE_DC_X: read_word = pair(i_fe_sts.dc[LANE_XI], i_fe_sts.dc[LANE_XQ]);
      A_FE_DC_Y: read_word = pair(i_fe_sts.dc[LANE_YI], i_fe_sts.dc[LANE_YQ]);
      A_FE_IQ: read_word = pair(i_fe_sts.rho[int'(POL_X)], i_fe_sts.rho[int'(POL_Y)]);
      A_FE_AGC_X: read_word = pair(i_fe_sts.gain[LANE_XI], i_fe_sts.gain[LANE_XQ]);
      A_FE_AGC_Y: read_word = pair(i_fe_sts.gain[LANE_YI], i_fe_sts.gain[LANE_YQ]);
      A_CD_CTRL: read_word = 32'({cd_scan, cd_window, cd_src});
      A_CD_STATUS: read_word = cd_status_word;
      A_CD_WIN_INDEX: read_word = {15'd0, win_pol, 16'(win_index)};
      A_CD_TONE: read_word = i_cd_sts.tone;
      A_TR_PERIOD_RD: read_word = i_tr_sts.period;
      A_TR_TONE: read_word = i_tr_sts.tone;
      A_EQ_TAP_INDEX: read_word = tap_index_word;
      A_EQ_TAP_DATA: read_word = tap_data_word;
      A_EQ_SNAP_INDEX: read_word = snap_index_word;
      A_EQ_SNAP_DATA: read_word = snap_data_word;
      A_EQ_STATUS: read_word = 32'(i_eq_sts.mode);
      A_CFO_EST: read_word = i_cfo_sts.freq;
      A_ACQ_STATUS:
      read_word = (32'(lock_r[int'(POL_X)]) << ACQ_STS_LOCK_X) | (32'(lock_r[int'(POL_Y)]) << ACQ_STS_LOCK_Y);
      A_SNR_X: read_word = pair(i_eq_sts.err_pow[int'(POL_X)], i_eq_sts.sig_pow[int'(POL_X)]);
      A_SNR_Y: read_word = pair(i_eq_sts.err_pow[int'(POL_Y)], i_eq_sts.sig_pow[int'(POL_Y)]);
      A_SLIP_X: read_word = slip_count[int'(POL_X)];
      A_SLIP_Y: read_word = slip_count[int'(POL_Y)];
      A_SING_COUNT: read_word = sing_count;
      A_DROP_COUNT: read_word = drop_count;
      A_LOSS_COUNT: read_word = loss_count;
      default: ;
    endcase
  end

  // The read word is not reset. It is loaded in every selected cycle before
  // the access phase, so an access held through the chip reset returns the
  // reset values.
  always_ff @(posedge i_clk) begin
    if (i_psel && !access) rdata_r <= read_word;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_pready = ready;
  assign o_pslverr = error;
  assign o_prdata = (access && !i_pwrite) ? (hit_win_data ? coef_word(i_rd_data) : rdata_r) : '0;
  assign o_dp_rst_n = dp_rst_n_r && i_rst_n;
  assign o_cfg = cfg_from_words(pending_r);
  assign o_epoch = epoch_r;
  assign o_bank = bank;
  assign o_rd_pol = win_pol;
  assign o_rd_index = win_index;
  assign o_irq = irq_r && i_rst_n;

  assign o_cd_cfg.src_gen = cd_src;
  assign o_cd_cfg.window = cd_window;
  assign o_cd_cfg.scan = cd_scan;
  assign o_cd_cfg.disp = plain_r[PL_CD_DISP][15:0];
  assign o_cd_cfg.scan_base = plain_r[PL_CD_SCAN_BASE][15:0];
  assign o_cd_cfg.scan_step = plain_r[PL_CD_SCAN_CFG][15:0];
  assign o_cd_cfg.scan_count = plain_r[PL_CD_SCAN_CFG][23:16];
  assign o_cd_cfg.scan_blocks = plain_r[PL_CD_SCAN_CFG][31:24];

  // Protection attributes carry no meaning here
  logic unused_pprot;
  assign unused_pprot = ^i_pprot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  localparam int W_HOST = 32 * (2 * NSHADOW + NPLAIN);

  logic [W_HOST-1:0] host_words;
  logic [       6:0] host_bits;
  logic              host_owned;

  assign host_words = {stage_r, pending_r, plain_r};
  assign host_bits  = {enable_r, dp_reset_r, epoch_r, cd_src, cd_window, cd_scan, win_pol};
  assign host_owned = !swap_pending && !cd_src && !generator_blocked;

  // APB response, also in reset
  a_outputs_in_reset :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_pready && !o_dp_rst_n && !o_irq);

  a_pslverr_access :
  assert property (disable iff (1'b0) o_pslverr |-> i_psel && i_penable && o_pready);

  a_prdata_idle :
  assert property (disable iff (1'b0) !(access && !i_pwrite) |-> o_prdata == '0);

  // A refused access leaves the host state as it was
  a_error_no_effect :
  assert property (o_pslverr |=> $stable(host_words) && $stable(host_bits) && $stable(win_index));

  a_error_no_action :
  assert property (o_pslverr |=> $stable(o_taps) && !o_host_wr.valid && !o_gen_start);

  a_error_no_host_swap :
  assert property (o_pslverr && !i_cd_sts.swap_req |=> $stable(bank));

  // Commit
  a_commit_refused :
  assert property (write && commit_req && commit_busy_r |-> o_pslverr);

  a_epoch_toggle :
  assert property (##1 $changed(o_epoch) |-> $past(commit_travel));

  a_commit_clear :
  assert property (commit_busy_r && !commit_busy_nxt |-> epoch_match || !dp_active_nxt);

  a_commit_idle_in_reset :
  assert property (!o_dp_rst_n |-> !commit_busy_r && !swap_pending);

  // Coefficient ownership
  a_host_write_owned :
  assert property (o_host_wr.valid |-> $past(host_owned));

  a_gen_start_owned :
  assert property (o_gen_start |-> cd_src && $past(!generator_blocked));

endmodule
