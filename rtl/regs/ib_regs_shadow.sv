// =============================================================================
// ib_regs_shadow.sv : staging, pending and immediate register words
// =============================================================================

module ib_regs_shadow
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic      [  AW-1:0] i_paddr,
  input  logic                 i_write,
  input  logic      [    31:0] i_word,
  input  logic                 i_commit,
  output logic                 o_hit,
  output logic      [    31:0] o_word,
  output dp_cfg_t              o_cfg,
  output logic      [NIRQ-1:0] o_irq_enable_nxt,
  output logic      [    15:0] o_cd_disp,
  output logic      [    31:0] o_scan_cfg,
  output logic      [    15:0] o_scan_base,
  output acq_ctrl_t            o_acq_ctrl,
  output lock_cfg_t            o_lock_cfg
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
    32'h000F_FF07,  // CFO_CTRL
    32'hFFFF_FFFF,  // EQ_SING
    32'h0000_FFFF,  // EQ_RDE_R2
    32'hFFFF_FFFF,  // EQ_RDE_R01
    32'h0000_FFFF,  // EQ_RADIUS
    32'hFFFF_FFFF,  // EQ_SWITCH
    32'h01FF_FF33,  // EQ_CTRL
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
  localparam logic [31:0] TR_BINS_RESET = {
    6'd0, 10'((77 * N) / 160), 6'd0, 10'((63 * N + 159) / 160)
  };

  localparam logic [NSHADOW-1:0][31:0] SHADOW_RESET = {
    32'h0000_1000,  // DM_SCALE: 1.0 in Q4.12
    32'h0000_0000,  // DM_CTRL
    32'h0000_1000,  // CPR_CTRL: slip threshold 16
    32'h0000_0000,  // CFO_FREQ
    32'h0006_4404,  // CFO_CTRL: gear, gain 4, average 4, fine 6
    32'h1000_2000,  // EQ_SING: 0.25 and 0.125 in Q1.15
    32'h0000_1200,  // EQ_RDE_R2: 18
    32'h0A00_0200,  // EQ_RDE_R01: 2 and 10
    32'h0000_0D33,  // EQ_RADIUS: 13.2, the CMA radius of 16-QAM
    EQ_SWITCH_RESET,  // EQ_SWITCH
    EQ_CTRL_RESET,  // EQ_CTRL: estimate on, check every 2^4 words
    32'h0000_0000,  // TR_PHASE
    32'h1249_2492,  // TR_PERIOD: 8/7 in Q4.28
    TR_BINS_RESET,
    32'h0000_A400,  // TR_CTRL: kp 4, ki 10
    FE_AGC_PRE_RESET,  // FE_AGC_PRE_Y
    FE_AGC_PRE_RESET,  // FE_AGC_PRE_X
    32'h0000_0000,  // FE_IQ_PRE
    32'h0000_0000,  // FE_DC_PRE_Y
    32'h0000_0000,  // FE_DC_PRE_X
    FE_AGC_TGT_RESET,  // FE_AGC_TGT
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
    LOCK_CFG_MASK,  // LOCK_CFG
    32'h0000_FF05,  // ACQ_CTRL
    32'h0000_FFFF,  // CD_SCAN_BASE
    32'hFFFF_FFFF,  // CD_SCAN_CFG
    32'h0000_FFFF,  // CD_DISP
    32'((1 << NIRQ) - 1)  // IRQ_ENABLE
  };

  localparam logic [NPLAIN-1:0][31:0] PLAIN_RESET = {
    LOCK_CFG_RESET,  // LOCK_CFG
    32'(ACQ_SETTLE_RESET << ACQ_CTRL_SETTLE),  // ACQ_CTRL
    32'h0000_0000,  // CD_SCAN_BASE
    32'h0410_0064,  // CD_SCAN_CFG: step 100 ps/nm, 16 candidates, 4 blocks
    32'h0000_0000,  // CD_DISP
    32'h0000_0000  // IRQ_ENABLE
  };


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
    cfg.eq.est                  = word[SH_EQ_CTRL][24];
    cfg.eq.switch_words         = word[SH_EQ_SWITCH][15:0];
    cfg.eq.switch_err           = word[SH_EQ_SWITCH][31:16];
    cfg.eq.cma_r2               = word[SH_EQ_RADIUS][15:0];
    cfg.eq.rde_r2[0]            = word[SH_EQ_RDE_R01][15:0];
    cfg.eq.rde_r2[1]            = word[SH_EQ_RDE_R01][31:16];
    cfg.eq.rde_r2[2]            = word[SH_EQ_RDE_R2][15:0];
    cfg.eq.sing_thr             = word[SH_EQ_SING][15:0];
    cfg.eq.sep_thr              = word[SH_EQ_SING][31:16];

    // Frequency offset
    cfg.cfo.freeze              = word[SH_CFO_CTRL][0];
    cfg.cfo.preset              = word[SH_CFO_CTRL][1];
    cfg.cfo.gear                = word[SH_CFO_CTRL][2];
    cfg.cfo.gain                = word[SH_CFO_CTRL][11:8];
    cfg.cfo.avg                 = word[SH_CFO_CTRL][15:12];
    cfg.cfo.fine                = word[SH_CFO_CTRL][19:16];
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
  // Decode
  // ---------------------------------------------------------------------------
  logic [NSHADOW-1:0] shadow_hit;
  logic [ NPLAIN-1:0] plain_hit;

  always_comb begin
    for (int r = 0; r < NSHADOW; r++) shadow_hit[r] = (i_paddr == SHADOW_ADDR[r]);
    for (int r = 0; r < NPLAIN; r++) plain_hit[r] = (i_paddr == PLAIN_ADDR[r]);
  end

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  logic [NSHADOW-1:0][31:0] stage_r;
  logic [NSHADOW-1:0][31:0] pending_r;
  logic [ NPLAIN-1:0][31:0] plain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r   <= SHADOW_RESET;
      pending_r <= SHADOW_RESET;
      plain_r   <= PLAIN_RESET;
    end else begin
      for (int r = 0; r < NSHADOW; r++) begin
        if (i_write && shadow_hit[r]) stage_r[r] <= i_word & SHADOW_MASK[r];
      end
      if (i_commit) pending_r <= stage_r;

      for (int r = 0; r < NPLAIN; r++) begin
        if (i_write && plain_hit[r]) plain_r[r] <= i_word & PLAIN_MASK[r];
      end
    end
  end

  always_comb begin
    o_word = '0;
    for (int r = 0; r < NSHADOW; r++) if (shadow_hit[r]) o_word = stage_r[r];
    for (int r = 0; r < NPLAIN; r++) if (plain_hit[r]) o_word = plain_r[r];
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // The interrupt enable takes a write in its own clock, so that o_irq
  // follows IRQ_ENABLE one clock after the write.
  assign o_hit = (|shadow_hit) || (|plain_hit);
  assign o_cfg = cfg_from_words(pending_r);
  assign o_irq_enable_nxt = (i_write && plain_hit[PL_IRQ_ENABLE]) ? NIRQ'(i_word)
                                                                : NIRQ'(plain_r[PL_IRQ_ENABLE]);
  assign o_cd_disp = plain_r[PL_CD_DISP][15:0];
  assign o_scan_cfg = plain_r[PL_CD_SCAN_CFG];
  assign o_scan_base = plain_r[PL_CD_SCAN_BASE][15:0];
  assign o_acq_ctrl.run = plain_r[PL_ACQ_CTRL][ACQ_CTRL_RUN];
  assign o_acq_ctrl.keep_bank = plain_r[PL_ACQ_CTRL][ACQ_CTRL_KEEP_BANK];
  assign o_acq_ctrl.settle = plain_r[PL_ACQ_CTRL][ACQ_CTRL_SETTLE+:8];
  assign o_lock_cfg.threshold = plain_r[PL_LOCK_CFG][LOCK_CFG_THRESHOLD+:16];
  assign o_lock_cfg.windows = plain_r[PL_LOCK_CFG][LOCK_CFG_WINDOWS+:8];
  assign o_lock_cfg.rise = plain_r[PL_LOCK_CFG][LOCK_CFG_RISE+:8];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_stage_written :
  assert property (!i_write |=> $stable(stage_r) && $stable(plain_r));

  a_pending_committed :
  assert property (!i_commit |=> $stable(pending_r));

  a_one_hit :
  assert property ($onehot0({shadow_hit, plain_hit}));

  for (genvar r = 0; r < NSHADOW; r++) begin : g_mask
    a_stage_mask :
    assert property ((stage_r[r] & ~SHADOW_MASK[r]) == '0);
  end

  // A commit moves every staging word in the same clock
  a_commit_all_new :
  assert property (i_commit |=> pending_r == $past(stage_r));
`endif

endmodule
