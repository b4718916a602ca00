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
  output logic     o_dp_rst_n,
  output dp_cfg_t  o_cfg,
  output logic     o_epoch,
  output cd_cfg_t  o_cd_cfg,
  output acq_ctl_t o_acq_ctl,
  output snr_ctl_t o_snr_ctl,

  // Coefficient banks and scan
  output logic                 o_bank,
  output coef_wr_t             o_host_wr,
  output logic                 o_rd_pol,
  output logic     [LOG2N-1:0] o_rd_index,
  input  logic     [ 2*WF-1:0] i_rd_data,
  output logic                 o_swap_pending,
  output logic                 o_gen_start,
  output logic                 o_scan_start,
  input  logic     [     15:0] i_scan_disp,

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
  input  snr_sts_t            i_snr_sts,
  output logic                o_irq
);

  // ---------------------------------------------------------------------------
  // Register fields outside the package
  // ---------------------------------------------------------------------------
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
  localparam logic [1:0] EQ_MODE_SEQUENCER = 2'd0;
  localparam logic [1:0] EQ_MODE_RESERVED = 2'd3;  // runs as the sequencer switch
  localparam logic [1:0] EQ_STATUS_CMA = 2'd1;

  localparam logic [31:0] BUILD0_VALUE = {8'd0, 8'(EQ_TAPS), 16'(N)};
  localparam logic [31:0] BUILD1_VALUE = {8'(WE), 8'(WF), 8'(WT), 8'(WD)};

  // Statistics block read through the snapshot, SN_SNR_X at SNR_X
  localparam int NSTATS_WORDS = SN_SAT;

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
  // State
  // ---------------------------------------------------------------------------
  logic                         enable_r;
  logic                         dp_reset_r;
  logic                         auto_reacq_r;
  logic                         dp_rst_n_r;
  logic                         epoch_r;
  logic                         epoch_seen_r;
  logic                         commit_busy_r;
  logic                         scan_start_r;
  logic                         cd_src;
  logic                         cd_window;
  logic                         cd_scan;
  logic                         bank;
  logic                         swap_pending;
  logic                         swap_done;
  logic       [LOG2N-1:0]       win_index;
  logic                         win_pol;
  logic       [ NIRQ-1:0]       irq_status_r;
  logic                         irq_r;
  logic       [     31:0]       rdata_r;

  // Register words
  logic                         shadow_hit;
  logic       [     31:0]       shadow_word;
  logic       [ NIRQ-1:0]       irq_enable;
  logic       [     15:0]       cd_disp;
  logic       [     31:0]       scan_cfg;
  logic       [     15:0]       scan_base;
  acq_ctrl_t                    acq_ctrl;
  lock_cfg_t                    lock_cfg;

  // Acquisition and lock, cleared with the datapath
  acq_state_e                   acq_state;
  logic                         acq_start;
  logic                         acq_detect;
  logic                         window_ok;
  logic       [      2:0]       acq_run;
  logic                         seq_gen_start;
  logic                         seq_scan_start;
  logic       [ NPOL-1:0]       lock;
  logic       [ NPOL-1:0]       lock_loss;
  logic       [ NPOL-1:0]       lock_gain;
  logic       [     31:0]       lock_word;

  // Windows and statistics
  logic       [     31:0]       tap_index_word;
  logic       [     31:0]       tap_data_word;
  logic       [     31:0]       snap_index_word;
  logic       [     31:0]       snap_data_word;
  logic       [     31:0]       merged_word;
  logic                         tap_index_wr;
  logic                         tap_data_wr;
  logic                         snap_index_wr;
  logic                         snap_data_rd;
  logic                         take;
  logic                         stats_snap;
  logic                         stats_clear;
  logic       [NSNAP-1:0][31:0] stats_snapshot;
  logic       [ NPOL-1:0][31:0] cfo_est;
  logic       [     31:0]       tone;
  logic                         sat_event;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic                         hit_ctrl;
  logic                         hit_irq_status;
  logic                         hit_cd_ctrl;
  logic                         hit_win_index;
  logic                         hit_win_data;
  logic                         hit_tap_index;
  logic                         hit_tap_data;
  logic                         hit_snap_ctrl;
  logic                         hit_snap_index;
  logic                         hit_snap_data;
  logic                         hit_stats_ctrl;
  logic                         hit_stats_word;
  logic                         hit_sat;
  logic                         hit_read_only;
  logic                         mapped;

  assign hit_stats_word = (i_paddr[1:0] == 2'b00) && (i_paddr >= A_SNR_X)
                       && (i_paddr < A_SNR_X + AW'(4 * NSTATS_WORDS));
  assign hit_sat = (i_paddr[1:0] == 2'b00) && (i_paddr >= A_SAT_BASE)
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
      A_CD_STATUS, A_CD_TONE, A_CD_SCAN_DISP, A_TR_PERIOD_RD, A_TR_TONE,
      A_EQ_SNAP_DATA, A_EQ_STATUS, A_CFO_EST, A_CFO_EST_X, A_CFO_EST_Y,
      A_DM_SCALE_RD, A_ACQ_STATUS:
      hit_read_only = 1'b1;
      default: hit_read_only = hit_stats_word || hit_sat;
    endcase
  end

  assign mapped = hit_read_only || shadow_hit || hit_ctrl || hit_irq_status
               || hit_cd_ctrl || hit_win_index || hit_win_data || hit_tap_index || hit_tap_data
               || hit_snap_ctrl || hit_snap_index || hit_stats_ctrl;

  // ---------------------------------------------------------------------------
  // Word written by this access
  // ---------------------------------------------------------------------------
  logic [31:0] current_word;

  always_comb begin
    current_word = shadow_word;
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
  logic restart_req;
  logic src_change;
  logic src_next;
  logic host_swap_req;
  logic gen_req;
  logic scan_go_req;
  logic scan_running;
  logic acquiring;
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
  assign restart_req = hit_ctrl && strb[1] && i_pwdata[CTRL_ACQ_RESTART];
  assign src_next = strb[0] ? i_pwdata[CD_CTRL_SRC] : cd_src;
  assign src_change = hit_cd_ctrl && (src_next != cd_src);
  assign host_swap_req = hit_cd_ctrl && strb[1] && i_pwdata[CD_CTRL_SWAP];
  assign gen_req = hit_cd_ctrl && strb[1] && i_pwdata[CD_CTRL_GEN];
  assign scan_go_req = hit_cd_ctrl && strb[1] && i_pwdata[CD_CTRL_SCAN_GO];

  // A start sent to the generator or the scan counts as running from the
  // clock after it, before the unit raises its own busy bit.
  assign generator_blocked = i_cd_sts.gen_busy || i_cd_sts.swap_req || swap_pending || o_gen_start;
  assign scan_running = i_cd_sts.scan_busy || scan_start_r;
  assign acquiring = acq_state inside {ACQ_SETTLE, ACQ_SCAN, ACQ_GEN, ACQ_BANK};

  assign win_data_req = hit_win_data && any_strb;
  assign win_index_bad     = hit_win_index
                          && (merged_word[WIN_INDEX_LSB+:WIN_INDEX_WIDTH] >= WIN_INDEX_WIDTH'(N));
  assign tap_index_bad     = (hit_tap_index || hit_snap_index)
                          && (merged_word[TAP_FIELD_LSB+:TAP_FIELD_WIDTH] >= TAP_FIELD_WIDTH'(EQ_TAPS));
  assign tap_locked = hit_tap_data && any_strb && commit_busy_r && o_cfg.eq.load_taps;
  assign take_req = hit_snap_ctrl && strb[0] && i_pwdata[EQ_SNAP_TAKE];

  // A write that would change SRC, swap or start the generator or the scan is
  // refused as a whole, so none of its other fields take effect either.
  assign refused = (commit_req && commit_busy_r)
                || (src_change && (generator_blocked || scan_running))
                || (host_swap_req && (generator_blocked || scan_running))
                || (gen_req && (generator_blocked || scan_running || !src_next || host_swap_req))
                || (scan_go_req && (!dp_active || scan_running || acquiring || gen_req))
                || (win_data_req && (cd_src || generator_blocked))
                || win_index_bad
                || tap_index_bad
                || tap_locked
                || (take_req && !dp_active);

  assign error = access && (!mapped || (i_pwrite && (hit_read_only || refused)));
  assign write_ok = write && mapped && !hit_read_only && !refused;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic commit_accept;

  ib_regs_shadow u_shadow (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_paddr         (i_paddr),
    .i_write         (write_ok),
    .i_word          (merged_word),
    .i_commit        (commit_accept),
    .o_hit           (shadow_hit),
    .o_word          (shadow_word),
    .o_cfg           (o_cfg),
    .o_irq_enable_nxt(irq_enable),
    .o_cd_disp       (cd_disp),
    .o_scan_cfg      (scan_cfg),
    .o_scan_base     (scan_base),
    .o_acq_ctrl      (acq_ctrl),
    .o_lock_cfg      (lock_cfg)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic enable_nxt;
  logic dp_reset_nxt;
  logic dp_active_nxt;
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
      scan_start_r  <= 1'b0;
    end else begin
      enable_r      <= enable_nxt;
      dp_reset_r    <= dp_reset_nxt;
      dp_rst_n_r    <= dp_active_nxt;
      epoch_r       <= epoch_r ^ commit_travel;
      commit_busy_r <= commit_busy_nxt;
      scan_start_r  <= dp_active_nxt && ((write_ok && scan_go_req) || seq_scan_start);
      if (write_ok && hit_ctrl && strb[0]) auto_reacq_r <= i_pwdata[CTRL_AUTO_REACQ];

      if (!dp_active) begin
        epoch_seen_r <= epoch_r;
      end else if (i_epoch_seen_valid) begin
        epoch_seen_r <= i_epoch_seen;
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
    .i_gen_start    ((write_ok && gen_req) || seq_gen_start),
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
  // Acquisition sequencer
  // ---------------------------------------------------------------------------
  ib_regs_acq u_acq (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dp_active    (dp_active),
    .i_dp_active_nxt(dp_active_nxt),
    .i_cfg          (acq_ctrl),
    .i_scan_sel     (cd_scan),
    .i_src_gen      (cd_src),
    .i_cdc_word     (i_sat_valid[SAT_IFO]),
    .i_tone_valid   (i_tr_sts.tone_valid),
    .i_sep          (i_eq_sts.sep),
    .i_singular     (i_eq_sts.singular),
    .i_eq_word      (i_sat_valid[SAT_TR]),
    .i_snr_word     (i_sat_valid[SAT_CPR]),
    .i_restart      (write_ok && restart_req),
    .i_auto_reacq   (auto_reacq_r),
    .i_loss         (lock_loss),
    .i_lock         (lock),
    .i_scan_busy    (i_cd_sts.scan_busy),
    .i_scan_started (scan_start_r),
    .i_scan_done    (i_cd_sts.scan_done),
    .i_gen_free     (!generator_blocked && !scan_running && !(write_ok && hit_cd_ctrl)),
    .i_swap_done    (swap_done),
    .o_state        (acq_state),
    .o_start        (acq_start),
    .o_detect       (acq_detect),
    .o_gen_start    (seq_gen_start),
    .o_scan_start   (seq_scan_start),
    .o_window_ok    (window_ok),
    .o_run          (acq_run),
    .o_acq_ctl      (o_acq_ctl),
    .o_snr_ctl      (o_snr_ctl)
  );

  // ---------------------------------------------------------------------------
  // Lock detection
  // ---------------------------------------------------------------------------
  logic lock_cfg_write;
  logic load_due;
  logic switch_due;
  logic lock_hold;

  assign lock_cfg_write = write_ok && (i_paddr == A_LOCK_CFG);

  // Gain-1 CFO load still due
  assign load_due = acq_run[2] && i_cfo_sts.load_due;

  // Equalizer switch to RDE still due
  assign switch_due = (o_cfg.eq.mode inside {EQ_MODE_SEQUENCER, EQ_MODE_RESERVED})
                   && !o_cfg.eq.freeze && (i_eq_sts.mode == EQ_STATUS_CMA);

  assign lock_hold = load_due || switch_due;

  for (genvar p = 0; p < NPOL; p++) begin : g_lock
    ib_regs_lock u_lock (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (!dp_active_nxt),
      .i_start    (acq_start),
      .i_cfg_write(lock_cfg_write),
      .i_detect   (acq_detect),
      .i_hold     (lock_hold),
      .i_valid    (i_snr_sts.valid && window_ok),
      .i_snr      (i_snr_sts.snr_db[p]),
      .i_overflow (i_tr_sts.drop),
      .i_cfg      (lock_cfg),
      .o_lock     (lock[p]),
      .o_gain     (lock_gain[p]),
      .o_loss     (lock_loss[p])
    );
  end

  always_comb begin
    lock_word                             = '0;
    lock_word[ACQ_STS_STATE+:W_ACQ_STATE] = acq_state;
    lock_word[ACQ_STS_LOCK_X]             = lock[int'(POL_X)];
    lock_word[ACQ_STS_LOCK_Y]             = lock[int'(POL_Y)];
  end

  // ---------------------------------------------------------------------------
  // Windows and statistics
  // ---------------------------------------------------------------------------
  assign tap_index_wr  = write_ok && hit_tap_index;
  assign tap_data_wr   = write_ok && hit_tap_data && any_strb;
  assign snap_index_wr = write_ok && hit_snap_index;
  assign snap_data_rd  = access && !i_pwrite && hit_snap_data;
  assign take          = write_ok && take_req;
  assign stats_snap    = write_ok && hit_stats_ctrl && strb[0] && i_pwdata[STATS_SNAP];
  assign stats_clear   = write_ok && hit_stats_ctrl && strb[0] && i_pwdata[STATS_CLEAR];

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
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_dp_active_nxt(dp_active_nxt),
    .i_sat          (i_sat),
    .i_sat_valid    (i_sat_valid),
    .i_drop         (i_tr_sts.drop),
    .i_drop_count   (i_tr_sts.drop_count),
    .i_slip         (i_cpr_sts.slip),
    .i_singular     (i_eq_sts.singular),
    .i_loss         (lock_loss),
    .i_err_pow      (i_eq_sts.err_pow),
    .i_sig_pow      (i_eq_sts.sig_pow),
    .i_snr_valid    (i_snr_sts.avg_valid),
    .i_snr_db       (i_snr_sts.avg_db),
    .i_cfo_valid    (i_cfo_sts.est_valid),
    .i_cfo_est      (i_cfo_sts.est),
    .i_tone_valid   (i_tr_sts.tone_valid),
    .i_tone         (i_tr_sts.tone),
    .i_lock_word    (lock_word),
    .i_snap         (stats_snap),
    .i_clear        (stats_clear),
    .o_cfo_est      (cfo_est),
    .o_tone         (tone),
    .o_sat_event    (sat_event),
    .o_snap         (stats_snapshot)
  );

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [NIRQ-1:0] irq_set;
  logic [NIRQ-1:0] irq_clear;
  logic [NIRQ-1:0] irq_status_nxt;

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
  assign irq_clear      = (write_ok && hit_irq_status) ? NIRQ'(i_pwdata & byte_mask(strb)) : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_set;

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
  logic [             31:0] read_word;
  logic [             31:0] status_word;
  logic [             31:0] cd_status_word;
  logic [$clog2(NSNAP)-1:0] stats_index;

  always_comb begin
    status_word                         = '0;
    status_word[STATUS_COMMIT_BUSY]     = commit_busy_r;
    status_word[STATUS_SWAP_PENDING]    = swap_pending;
    status_word[STATUS_GEN_BUSY]        = i_cd_sts.gen_busy;
    status_word[STATUS_SCAN_BUSY]       = i_cd_sts.scan_busy;
    status_word[STATUS_BANK]            = bank;
    status_word[STATUS_EPOCH]           = epoch_r;
    status_word[STATUS_LOCK_X]          = lock[int'(POL_X)];
    status_word[STATUS_LOCK_Y]          = lock[int'(POL_Y)];
    status_word[STATUS_DP_ACTIVE]       = dp_rst_n_r;

    cd_status_word                      = '0;
    cd_status_word[CD_STS_GEN_BUSY]     = i_cd_sts.gen_busy;
    cd_status_word[CD_STS_SCAN_BUSY]    = i_cd_sts.scan_busy;
    cd_status_word[CD_STS_SWAP]         = swap_pending;
    cd_status_word[CD_STS_BANK]         = bank;
    cd_status_word[CD_STS_DISP_LSB+:16] = i_cd_sts.disp_used;
  end

  // The statistics block and the saturation counters are contiguous words of
  // the snapshot, so they are indexed by address.
  always_comb begin
    stats_index = '0;
    if (hit_stats_word) stats_index = $bits(stats_index)'((i_paddr - A_SNR_X) >> 2);
    if (hit_sat) begin
      stats_index = $bits(stats_index)'(SN_SAT) + $bits(stats_index)'((i_paddr - A_SAT_BASE) >> 2);
    end
  end

  always_comb begin
    read_word = shadow_word;
    if (hit_stats_word || hit_sat) read_word = stats_snapshot[stats_index];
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
      A_CD_SCAN_DISP: read_word = 32'(i_scan_disp);
      A_TR_PERIOD_RD: read_word = i_tr_sts.period;
      A_TR_TONE: read_word = tone;
      A_EQ_TAP_INDEX: read_word = tap_index_word;
      A_EQ_TAP_DATA: read_word = tap_data_word;
      A_EQ_SNAP_INDEX: read_word = snap_index_word;
      A_EQ_SNAP_DATA: read_word = snap_data_word;
      A_EQ_STATUS: read_word = 32'(i_eq_sts.mode);
      A_CFO_EST: read_word = i_cfo_sts.freq;
      A_CFO_EST_X: read_word = cfo_est[int'(POL_X)];
      A_CFO_EST_Y: read_word = cfo_est[int'(POL_Y)];
      A_DM_SCALE_RD: read_word = pair(i_snr_sts.scale[int'(POL_X)], i_snr_sts.scale[int'(POL_Y)]);
      A_ACQ_STATUS: read_word = lock_word | (32'(acq_run) << ACQ_STS_TR_RUN);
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
  assign o_dp_rst_n = dp_rst_n_r;
  assign o_epoch = epoch_r;
  assign o_bank = bank;
  assign o_swap_pending = swap_pending;
  assign o_rd_pol = win_pol;
  assign o_rd_index = win_index;
  assign o_scan_start = scan_start_r;
  assign o_irq = irq_r && i_rst_n;

  assign o_cd_cfg.src_gen = cd_src;
  assign o_cd_cfg.window = cd_window;
  assign o_cd_cfg.scan = cd_scan;
  assign o_cd_cfg.disp = cd_disp;
  assign o_cd_cfg.scan_base = scan_base;
  assign o_cd_cfg.scan_step = scan_cfg[15:0];
  assign o_cd_cfg.scan_count = scan_cfg[23:16];
  assign o_cd_cfg.scan_blocks = scan_cfg[31:24];

  // Protection attributes carry no meaning here, and the CMA switch goes to
  // the frequency estimator only
  logic unused_inputs;
  assign unused_inputs = ^{i_pprot, i_eq_sts.cma_met, i_cfo_sts.keep};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  logic [6:0] host_bits;
  logic       host_owned;

  assign host_bits  = {enable_r, dp_reset_r, epoch_r, cd_src, cd_window, cd_scan, win_pol};
  assign host_owned = !swap_pending && !cd_src && !generator_blocked;

  // APB response, also in reset
  a_outputs_in_reset :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_pready && !o_irq);

  a_dp_reset_follows :
  assert property (disable iff (1'b0) !i_rst_n |=> !o_dp_rst_n);

  a_pslverr_access :
  assert property (disable iff (1'b0) o_pslverr |-> i_psel && i_penable && o_pready);

  a_prdata_idle :
  assert property (disable iff (1'b0) !(access && !i_pwrite) |-> o_prdata == '0);

  // A refused access leaves the host state as it was
  a_error_no_effect :
  assert property (o_pslverr |=> $stable(host_bits) && $stable(win_index));

  a_error_no_write :
  assert property (o_pslverr |-> !write_ok && !commit_accept);

  a_error_no_action :
  assert property (o_pslverr && !seq_gen_start |=> $stable(
      o_taps
  ) && !o_host_wr.valid && !o_gen_start);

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

  // Scan and loops
  a_scan_start_running :
  assert property (o_scan_start |-> o_dp_rst_n && $past(!scan_running));

  a_no_acq_in_reset :
  assert property (!o_dp_rst_n |-> acq_state == ACQ_IDLE && lock == '0 && !o_acq_ctl.run);

  a_lock_irq :
  assert property (|lock_gain |=> |(irq_status_r & (NIRQ'(1) << IRQ_LOCK_X | NIRQ'(1) << IRQ_LOCK_Y)));

  a_switch_due_no_gain :
  assert property (switch_due |-> lock_gain == '0);

endmodule
