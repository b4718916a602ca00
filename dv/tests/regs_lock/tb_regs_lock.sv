// =============================================================================
// tb_regs_lock.sv : lock detection, loss, reacquisition and sequencer
// =============================================================================

module tb_regs_lock;

  import ib_pkg::*;
  import ib_regs_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int GEN_CLOCKS = 23;  // generator stand-in, start to swap request
  localparam int SCAN_CLOCKS = 31;  // scan stand-in, start to done
  localparam int CMUL_DELAY = 5;  // clocks for a new bank tag to reach the multiplier
  localparam logic [31:0] STAT_MAX = 32'hFFFF_FFFF;
  localparam int FLIGHT = 20;  // clocks from the equalizer input to the SNR estimator
  localparam int SNR_CLOCKS = 13;  // last word of a window to its estimate
  localparam int WINDOW_WORDS = 16;
  // Timing detector latency, from the timing recovery specification
  localparam int L_TED = 4 + ($clog2(2 * N) + 2) / 3;
  // EQ_CTRL fields and reset value, and the error modes of EQ_STATUS
  localparam int EQ_CTRL_FREEZE = 0;
  localparam int EQ_CTRL_MODE = 4;
  localparam logic [31:0] EQ_CTRL_RESET = 32'h0140_B900;
  localparam logic [1:0] EQ_CMA = 2'd1;
  localparam logic [1:0] EQ_RDE = 2'd2;
  // Settle check per build, from the register map: sub-blocks to a block,
  // and blocks from the older block of a check to the newer one
  localparam int SETTLE_SUBS = (N <= 256) ? 4 : 1;
  localparam int SETTLE_LAG = (N <= 256) ? 2 : 1;
  localparam int SETTLE_DEPTH = (SETTLE_LAG + 1) * SETTLE_SUBS;

  `include "ib_regs_harness.svh"

  assign rd_data          = '0;
  assign epoch_seen       = epoch;
  assign epoch_seen_valid = 1'b1;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Datapath stand-ins
  // ---------------------------------------------------------------------------
  // Driven on the falling edge from the unit's outputs, so the register file
  // and the model both sample them settled on the rising edge.
  int fe_duty = 100;  // percent of clocks with a front-end word
  int eq_duty = 100;  // percent of clocks with an equalizer word
  int sep_toggle = 64;  // one toggle of the separation level in so many clocks
  bit load_due = 1'b0;  // a gain-1 CFO load still to come
  bit sing_off = 1'b0;  // no singularity pulses
  bit sep_low = 1'b0;  // outputs held unseparated
  bit cma_plateau = 1'b0;  // equalizer switch to RDE held back
  bit eq_switched = 1'b0;
  int window = WINDOW_WORDS;  // clocks per SNR window at full duty
  logic [FLIGHT-1:0] word_line = '0;
  int snr_grid = 0;
  int snr_wait = 0;
  logic [15:0] snr_level[NPOL];
  bit drop_now = 1'b0;
  int gen_left = 0;
  int scan_left = 0;
  bit gen_after_scan = 1'b0;
  logic [CMUL_DELAY-1:0] bank_line;

  always @(negedge clk) begin
    // Front-end and compensator words with gaps
    sat_valid[SAT_FE]  <= dp_rst_n && ($urandom_range(99) < fe_duty);
    sat_valid[SAT_IFO] <= dp_rst_n && ($urandom_range(99) < fe_duty);

    // Equalizer words reach the SNR estimator FLIGHT clocks later, and each
    // window of 16 words gives an estimate SNR_CLOCKS after its last word.
    // The estimate over the sliding sums follows one clock later with a value
    // of its own, so that SNR_EST shows which of the two it took.
    snr_sts.valid      <= 1'b0;
    snr_sts.avg_valid  <= snr_sts.valid && dp_rst_n;
    if (snr_sts.valid) begin
      snr_sts.avg_db[0] <= snr_sts.snr_db[0] ^ 16'($urandom_range(255));
      snr_sts.avg_db[1] <= snr_sts.snr_db[1] ^ 16'($urandom_range(255));
    end
    if (dp_rst_n) begin
      logic word_in;
      word_in = $urandom_range(99) < eq_duty;
      sat_valid[SAT_TR]  <= word_in;
      sat_valid[SAT_CPR] <= word_line[FLIGHT-2];
      word_line          <= {word_line[FLIGHT-2:0], word_in};
      if (snr_wait > 0) begin
        snr_wait <= snr_wait - 1;
        if (snr_wait == 1) begin
          snr_sts.valid     <= 1'b1;
          snr_sts.snr_db[0] <= snr_level[0];
          snr_sts.snr_db[1] <= snr_level[1];
        end
      end
      if (word_line[FLIGHT-2]) begin
        snr_grid <= (snr_grid + 1) % WINDOW_WORDS;
        if (snr_grid == WINDOW_WORDS - 1) snr_wait <= SNR_CLOCKS;
      end
    end else begin
      sat_valid[SAT_TR]  <= 1'b0;
      sat_valid[SAT_CPR] <= 1'b0;
      word_line          <= '0;
      snr_grid           <= 0;
      snr_wait           <= 0;
    end
    eq_sts.singular <= dp_rst_n && !sing_off && ($urandom_range(255) == 0);
    if (!dp_rst_n || sep_low) eq_sts.sep <= 1'b0;
    else if ($urandom_range(sep_toggle - 1) == 0) eq_sts.sep <= !eq_sts.sep;

    // Equalizer switch state: CMA from every start and lock loss, RDE from the
    // next equalizer word unless held on the plateau. MODE 1 and 2 force the
    // error mode, and 3 acts as 0.
    if (!dp_rst_n || acq_ctl.restart || acq_ctl.lock_loss) eq_switched = 1'b0;
    else if (sat_valid[SAT_TR] && !cma_plateau) eq_switched = 1'b1;
    case (cfg.eq.mode)
      EQ_CMA:  eq_sts.mode <= EQ_CMA;
      EQ_RDE:  eq_sts.mode <= EQ_RDE;
      default: eq_sts.mode <= eq_switched ? EQ_RDE : EQ_CMA;
    endcase
    tr_sts.drop       <= drop_now && dp_rst_n;
    tr_sts.drop_count <= 8'd3;
    drop_now = 1'b0;

    // Generator: busy from the clock after its start, requests its swap in
    // its last busy clock
    cd_sts.swap_req <= 1'b0;
    cd_sts.gen_done <= 1'b0;
    if (gen_left > 0) begin
      gen_left <= gen_left - 1;
      if (gen_left == 1) begin
        cd_sts.swap_req <= 1'b1;
        cd_sts.gen_done <= 1'b1;
      end
    end else if ((gen_start && cd_cfg.src_gen) || gen_after_scan) begin
      gen_left <= GEN_CLOCKS;
    end
    cd_sts.gen_busy <= (gen_left > 0) || (gen_start && cd_cfg.src_gen) || gen_after_scan;
    gen_after_scan = 1'b0;

    // Scan: ignores a start while busy or in reset, and with the generator
    // as owner starts a generation in the clock after it ends
    cd_sts.scan_done <= 1'b0;
    if (!dp_rst_n) begin
      scan_left <= 0;
    end else if (scan_left > 0) begin
      scan_left <= scan_left - 1;
      if (scan_left == 1) begin
        cd_sts.scan_done <= 1'b1;
        gen_after_scan = cd_cfg.src_gen;
      end
    end else if (scan_start) begin
      scan_left <= SCAN_CLOCKS;
    end
    cd_sts.scan_busy <= dp_rst_n && ((scan_left > 0) || scan_start);

    // Multiplier: the tag of the newest block follows the bank
    if (!dp_rst_n) begin
      bank_line <= {CMUL_DELAY{bank}};
      bank_seen <= bank;
    end else begin
      bank_line <= {bank_line[CMUL_DELAY-2:0], bank};
      bank_seen <= bank_line[CMUL_DELAY-1];
    end

    // Frequency estimate and tone on some clocks
    cfo_sts.est_valid <= ($urandom_range(15) == 0);
    cfo_sts.est       <= {$urandom(), $urandom()};
    cfo_sts.load_due  <= load_due;
    tr_sts.tone_valid <= ($urandom_range(15) == 0);
    tr_sts.tone       <= $urandom();
    // The scale reads live, so it holds while a transfer is selected
    if (!psel) snr_sts.scale <= $urandom();
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Written from the acquisition and lock rules of the interface
  // specification, section 3.4, and the statistics rules of the register map.
  // It steps on every rising edge from the inputs of that clock and the APB
  // write taken in it.
  typedef enum int {
    M_IDLE   = 0,
    M_SETTLE = 1,
    M_SCAN   = 2,
    M_GEN    = 3,
    M_BANK   = 4,
    M_TRACK  = 5,
    M_LOCKED = 6
  } m_state_e;

  bit                 m_enable;
  bit                 m_dp_reset;
  bit                 m_auto;
  bit                 m_dp;
  bit                 m_run_cfg;
  bit                 m_keep;
  int                 m_settle;
  logic signed [15:0] m_threshold;
  int                 m_windows;
  int                 m_rise;
  bit                 m_src;
  bit                 m_scan_sel;
  m_state_e           m_state;
  int                 m_seen;
  bit                 m_scan_issued;
  bit                 m_lock                                             [NPOL];
  int                 m_count                                            [NPOL];
  int                 m_sub_count                                        [NPOL];
  int                 m_sub_sum                                          [NPOL];
  int                 m_history                                          [NPOL]   [$];
  logic        [31:0] m_loss_count;
  logic        [ 3:0] m_irq;  // LOCK_LOSS_X, LOCK_LOSS_Y, LOCK_X, LOCK_Y
  logic        [15:0] m_snr                                              [NPOL];
  logic        [31:0] m_cfo                                              [NPOL];
  logic        [31:0] m_tone;
  bit                 m_restart;
  bit                 m_snr_restart                                      [NPOL];
  bit                 m_run;
  bit                 m_eq_run;
  bit                 m_cfo_run;
  int                 m_run_age;
  bit                 m_flight                                           [   $];
  int                 m_grid;
  bit                 m_window_stale;
  bit                 m_result_stale;
  int                 m_after_start;
  int                 m_held;
  int                 m_switch_held                                      [NPOL];
  bit                 m_eq_freeze;
  logic        [ 1:0] m_eq_mode;
  bit                 m_eq_freeze_staged;
  logic        [ 1:0] m_eq_mode_staged;
  int                 m_dropped;
  bit                 m_loss_pulse;
  bit                 m_scan_pulse;
  bit                 m_gen_pulse;
  bit                 m_bank;
  bit                 m_pending;
  logic        [31:0] m_snap                                             [string];
  int                 m_starts;
  int                 m_losses_seen;
  int                 m_gains_seen;
  int                 m_gen_to_track;
  bit                 m_state_seen                                       [   7];
  int                 m_entered                                          [   7];

  function automatic void model_reset();
    m_enable      = 0;
    m_dp_reset    = 0;
    m_auto        = 0;
    m_dp          = 0;
    m_run_cfg     = 0;
    m_keep        = 0;
    m_settle      = 24;
    m_threshold   = 16'sh0C00;
    m_windows     = (N == 64) ? 48 : (N == 256) ? 16 : 8;
    m_rise        = (N == 64) ? 77 : (N == 256) ? 115 : 90;
    m_src         = 0;
    m_scan_sel    = 0;
    m_state       = M_IDLE;
    m_seen        = 0;
    m_scan_issued = 0;
    m_loss_count  = '0;
    m_irq         = '0;
    m_tone        = '0;
    m_restart     = 0;
    m_snr_restart = '{default: 0};
    m_run         = 0;
    m_eq_run      = 0;
    m_cfo_run     = 0;
    m_run_age     = 0;
    m_flight.delete();
    m_grid         = 0;
    m_window_stale = 0;
    m_result_stale = 0;
    m_after_start  = 0;
    m_loss_pulse   = 0;
    m_scan_pulse   = 0;
    m_gen_pulse    = 0;
    m_bank         = 0;
    m_pending      = 0;
    for (int p = 0; p < NPOL; p++) begin
      m_lock[p]  = 0;
      m_count[p] = 0;
      m_snr[p]   = '0;
      m_cfo[p]   = '0;
      clear_blocks(p);
    end
    m_eq_freeze        = EQ_CTRL_RESET[EQ_CTRL_FREEZE];
    m_eq_mode          = EQ_CTRL_RESET[EQ_CTRL_MODE+:2];
    m_eq_freeze_staged = m_eq_freeze;
    m_eq_mode_staged   = m_eq_mode;
    foreach (m_snap[key]) m_snap[key] = '0;
    m_snap["SNR_EST"]     = '0;
    m_snap["STATS_CFO_X"] = '0;
    m_snap["STATS_CFO_Y"] = '0;
    m_snap["STATS_LOCK"]  = '0;
    m_snap["LOSS_COUNT"]  = '0;
  endfunction

  function automatic void clear_blocks(int p);
    m_sub_count[p] = 0;
    m_sub_sum[p]   = 0;
    m_history[p].delete();
  endfunction

  function automatic logic [31:0] m_lock_word();
    return 32'(m_state) | (32'(m_lock[0]) << 8) | (32'(m_lock[1]) << 9);
  endfunction

  function automatic logic [31:0] m_acq_status();
    return m_lock_word() | (32'(m_run) << 4) | (32'(m_eq_run) << 5) | (32'(m_cfo_run) << 6);
  endfunction

  // The APB write of each clock is captured on the falling edge, before the
  // register file's flops move its combinational response
  bit            cap_wr;
  logic [AW-1:0] cap_addr;
  logic [  31:0] cap_data;
  logic [   3:0] cap_strb;

  always @(negedge clk) begin
    cap_wr   = psel && penable && pready && pwrite && !pslverr;
    cap_addr = paddr;
    cap_data = pwdata;
    cap_strb = pstrb;
  end

  always @(posedge clk) begin
    bit                wr;
    logic     [AW-1:0] paddr;
    logic     [  31:0] pwdata;
    logic     [   3:0] pstrb;
    bit                w_ctrl;
    bit                w_restart;
    bit                w_cd_ctrl;
    bit                w_scan_go;
    bit                w_gen;
    bit                enable_next;
    bit                reset_next;
    bit                dp_next;
    bit                detect;
    bit                start;
    bit                gain         [NPOL];
    bit                loss         [NPOL];
    bit                any_loss;
    bit                above;
    int                target;
    int                sub;
    int                newer;
    int                older;
    bit                settle_on;
    bit                settled;
    m_state_e          next;
    bit                seq_scan;
    bit                seq_gen;
    bit                swap_now;
    bit                pending_next;
    bit                swap_done;
    bit                gen_running;
    bit                scan_running;
    bit                fresh;
    bit                word_tag;
    bit                tone_ok;
    bit                looping_next;
    bit                w_commit;
    bit                load_hold;
    bit                switch_hold;

    if (!rst_n) begin
      model_reset();
    end else begin
      // Words between the equalizer input and the estimator, each tagged
      // when it entered before a start or in the two words after it
      fresh = 1;
      if (!m_dp) begin
        m_flight.delete();
        m_grid         = 0;
        m_window_stale = 0;
        m_result_stale = 0;
        m_after_start  = 0;
      end else begin
        fresh = !m_result_stale;
        if (sat_valid[SAT_CPR]) begin
          word_tag = m_flight.pop_front();
          m_window_stale |= word_tag;
          m_grid++;
          if (m_grid == WINDOW_WORDS) begin
            m_result_stale = m_window_stale;
            m_window_stale = 0;
            m_grid         = 0;
          end
        end
        if (sat_valid[SAT_TR]) begin
          m_flight.push_back(m_after_start > 0);
          if (m_after_start > 0) m_after_start--;
        end
      end
      if (snr_sts.valid && !fresh) m_dropped++;

      // Write taken in this clock
      wr          = cap_wr;
      paddr       = cap_addr;
      pwdata      = cap_data;
      pstrb       = cap_strb;
      w_ctrl      = wr && paddr == A_CTRL && pstrb[0];
      w_restart   = wr && paddr == A_CTRL && pstrb[1] && pwdata[CTRL_ACQ_RESTART];
      w_cd_ctrl   = wr && paddr == A_CD_CTRL;
      w_scan_go   = w_cd_ctrl && pstrb[1] && pwdata[CD_CTRL_SCAN_GO];
      w_gen       = w_cd_ctrl && pstrb[1] && pwdata[CD_CTRL_GEN];
      w_commit    = wr && paddr == A_CTRL && pstrb[1] && pwdata[CTRL_COMMIT];

      enable_next = w_ctrl ? pwdata[CTRL_ENABLE] : m_enable;
      reset_next  = w_ctrl ? pwdata[CTRL_DP_RESET] : m_dp_reset;
      dp_next     = enable_next && !reset_next;

      // Lock detection on this clock's estimate
      detect      = m_dp && (m_state == M_IDLE || m_state == M_TRACK || m_state == M_LOCKED);
      target      = (m_windows == 0) ? 1 : m_windows;
      sub         = (target < 4 * SETTLE_SUBS) ? 1 : target / (2 * SETTLE_SUBS);
      settle_on   = m_rise != 0 && target > 1;
      any_loss    = 0;

      // A gain-1 load still due, or a switch to RDE still to come with the
      // active EQ_CTRL, holds an unlocked run at zero
      load_hold   = m_cfo_run && cfo_sts.load_due;
      switch_hold = (m_eq_mode inside {2'd0, 2'd3}) && !m_eq_freeze && eq_sts.mode == EQ_CMA;

      for (int p = 0; p < NPOL; p++) begin
        gain[p] = 0;
        loss[p] = 0;
        if ((load_hold || switch_hold) && !m_lock[p]) begin
          m_count[p] = 0;
          clear_blocks(p);
          if (detect && snr_sts.valid && fresh && load_hold) m_held++;
          if (detect && snr_sts.valid && fresh && switch_hold) m_switch_held[p]++;
        end else if (detect && tr_sts.drop) begin
          loss[p]    = m_lock[p];
          m_count[p] = 0;
          clear_blocks(p);
        end else if (detect && snr_sts.valid && fresh) begin
          above = $signed(snr_sts.snr_db[p]) >= m_threshold;
          if (above != m_lock[p]) begin
            // Sub-blocks of WINDOWS / (2 SUBS) windows, SUBS to a block.
            // The block ending at a sub-block end is compared with the
            // block that ended LAG blocks before.
            settled = !settle_on;
            if (!m_lock[p] && settle_on) begin
              m_sub_sum[p] += int'($signed(snr_sts.snr_db[p]));
              m_sub_count[p]++;
              if (m_sub_count[p] >= sub) begin
                m_history[p].push_front(m_sub_sum[p]);
                if (m_history[p].size() > SETTLE_DEPTH) void'(m_history[p].pop_back());
                if (m_history[p].size() == SETTLE_DEPTH) begin
                  newer = 0;
                  older = 0;
                  for (int k = 0; k < SETTLE_SUBS; k++) newer += m_history[p][k];
                  for (int k = SETTLE_DEPTH - SETTLE_SUBS; k < SETTLE_DEPTH; k++) begin
                    older += m_history[p][k];
                  end
                  settled = newer - older < SETTLE_SUBS * sub * m_rise;
                end
                m_sub_sum[p]   = 0;
                m_sub_count[p] = 0;
              end
            end
            m_count[p]++;
            if (m_count[p] >= target && (m_lock[p] || settled)) begin
              gain[p]    = !m_lock[p];
              loss[p]    = m_lock[p];
              m_count[p] = 0;
              clear_blocks(p);
            end else if (m_count[p] >= target) begin
              m_count[p]--;
            end
          end else begin
            m_count[p] = 0;
            clear_blocks(p);
          end
        end
        if (!dp_next) loss[p] = 0;
        any_loss |= loss[p];
      end

      start = dp_next && ((!m_dp) || w_restart || (m_auto && any_loss));
      for (int p = 0; p < NPOL; p++) begin
        if (start || !dp_next) gain[p] = 0;
        if (gain[p]) m_gains_seen++;
        if (loss[p]) m_losses_seen++;
      end

      // Sequencer
      gen_running  = cd_sts.gen_busy || m_gen_pulse;
      scan_running = cd_sts.scan_busy || m_scan_pulse;
      seq_scan     = 0;
      seq_gen      = 0;
      next         = m_state;
      if (!dp_next || !m_run_cfg) begin
        next = M_IDLE;
      end else if (start) begin
        next = M_SETTLE;
      end else begin
        case (m_state)
          M_SETTLE: begin
            if (m_seen + int'(sat_valid[SAT_IFO]) >= m_settle) begin
              if (m_scan_sel) next = M_SCAN;
              else if (m_src && !m_keep) next = M_GEN;
              else next = M_TRACK;
            end
          end
          M_SCAN: begin
            if (!m_scan_issued) begin
              seq_scan = !scan_running;
            end else if (cd_sts.scan_done) begin
              next = m_src ? M_BANK : M_TRACK;
            end
          end
          M_GEN: begin
            if (!m_src) begin
              next = M_TRACK;
            end else if (!gen_running && !scan_running && !cd_sts.swap_req && !m_pending
                         && !w_cd_ctrl) begin
              seq_gen = 1;
              next    = M_BANK;
            end
          end
          M_BANK:   ;
          M_TRACK:  if (m_lock[0] && m_lock[1]) next = M_LOCKED;
          M_LOCKED: if (!(m_lock[0] && m_lock[1])) next = M_TRACK;
          default:  ;
        endcase
      end

      // Bank swap by the generator
      swap_now     = cd_sts.swap_req && !m_pending;
      pending_next = dp_next && (swap_now || (m_pending && bank_seen != m_bank));
      swap_done    = (swap_now && !dp_next) || (m_pending && !pending_next);
      if (m_state == M_BANK && next == M_BANK && swap_done) next = M_TRACK;

      // Snapshot holds the values of this clock
      if (wr && paddr == A_STATS_CTRL && pstrb[0] && pwdata[STATS_SNAP]) begin
        m_snap["SNR_EST"]     = {m_snr[1], m_snr[0]};
        m_snap["STATS_CFO_X"] = m_cfo[0];
        m_snap["STATS_CFO_Y"] = m_cfo[1];
        m_snap["STATS_LOCK"]  = m_lock_word();
        m_snap["LOSS_COUNT"]  = m_loss_count;
      end

      // Register updates
      if (wr && paddr == A_IRQ_STATUS) begin
        if (pstrb[0] && pwdata[IRQ_LOCK_LOSS_X]) m_irq[0] = 0;
        if (pstrb[0] && pwdata[IRQ_LOCK_LOSS_Y]) m_irq[1] = 0;
        if (pstrb[1] && pwdata[IRQ_LOCK_X]) m_irq[2] = 0;
        if (pstrb[1] && pwdata[IRQ_LOCK_Y]) m_irq[3] = 0;
      end
      for (int p = 0; p < NPOL; p++) begin
        if (loss[p]) m_irq[p] = 1;
        if (gain[p]) m_irq[2+p] = 1;
        if (loss[p] && m_loss_count != STAT_MAX) m_loss_count++;
        if (!dp_next || start) begin
          m_lock[p]  = 0;
          m_count[p] = 0;
          clear_blocks(p);
        end else if (!detect) begin
          m_count[p] = 0;
          clear_blocks(p);
        end else begin
          m_lock[p] = (m_lock[p] || gain[p]) && !loss[p];
        end
      end
      if (wr && paddr == A_STATS_CTRL && pstrb[0] && pwdata[STATS_CLEAR]) m_loss_count = '0;

      if (next == M_SETTLE && (m_state != M_SETTLE || start)) m_seen = 0;
      else if (next == M_SETTLE) m_seen += int'(sat_valid[SAT_IFO]);
      if (next != M_SCAN || start) m_scan_issued = 0;
      else if (seq_scan) m_scan_issued = 1;
      if (start) m_starts++;
      m_state_seen[int'(next)] = 1;
      if (next != m_state || (start && next == M_SETTLE)) m_entered[int'(next)]++;
      if (m_state == M_GEN && next == M_TRACK) m_gen_to_track++;

      // Stale words and windows at a start
      if (start) begin
        foreach (m_flight[k]) m_flight[k] = 1;
        if (sat_valid[SAT_TR]) m_flight[$] = 1;
        m_after_start  = 2;
        m_window_stale = m_grid != 0;
        m_result_stale = 1;
      end

      // Run bits
      looping_next = next == M_IDLE || next == M_TRACK || next == M_LOCKED;
      tone_ok = m_run && m_run_age >= L_TED;
      m_cfo_run     = dp_next && looping_next && !start
                      && ((m_cfo_run && !eq_sts.singular) || (m_eq_run && eq_sts.sep));
      m_eq_run = dp_next && looping_next && !start && (m_eq_run || (tone_ok && tr_sts.tone_valid));
      if (!(dp_next && looping_next) || start) m_run_age = 0;
      else if (m_run && m_run_age < L_TED) m_run_age++;
      m_restart = start;
      for (int p = 0; p < NPOL; p++) m_snr_restart[p] = start || loss[p];
      m_run        = dp_next && (next == M_IDLE || next == M_TRACK || next == M_LOCKED);
      m_loss_pulse = any_loss;
      m_scan_pulse = dp_next && ((w_scan_go) || seq_scan);
      m_gen_pulse  = w_gen || seq_gen;
      m_state      = next;
      m_bank       = m_bank ^ swap_now;
      m_pending    = pending_next;

      // Estimates follow the datapath reset
      for (int p = 0; p < NPOL; p++) begin
        if (!dp_next) begin
          m_snr[p] = '0;
          m_cfo[p] = '0;
        end else begin
          if (snr_sts.avg_valid) m_snr[p] = snr_sts.avg_db[p];
          if (cfo_sts.est_valid) m_cfo[p] = cfo_sts.est[p];
        end
      end
      if (!dp_next) m_tone = '0;
      else if (tr_sts.tone_valid) m_tone = tr_sts.tone;

      // Register values after the write
      m_enable   = enable_next;
      m_dp_reset = reset_next;
      m_dp       = dp_next;
      if (w_ctrl) m_auto = pwdata[CTRL_AUTO_REACQ];
      if (wr && paddr == A_ACQ_CTRL) begin
        if (pstrb[0]) begin
          m_run_cfg = pwdata[ACQ_CTRL_RUN];
          m_keep    = pwdata[ACQ_CTRL_KEEP_BANK];
        end
        if (pstrb[1]) m_settle = int'(pwdata[15:8]);
      end
      if (wr && paddr == A_LOCK_CFG) begin
        for (int p = 0; p < NPOL; p++) begin
          if (!m_lock[p]) begin
            m_count[p] = 0;
            clear_blocks(p);
          end
        end
        if (pstrb[0]) m_threshold[7:0] = pwdata[7:0];
        if (pstrb[1]) m_threshold[15:8] = pwdata[15:8];
        if (pstrb[2]) m_windows = int'(pwdata[23:16]);
        if (pstrb[3]) m_rise = int'(pwdata[31:24]);
      end
      if (w_cd_ctrl && pstrb[0]) begin
        m_src      = pwdata[CD_CTRL_SRC];
        m_scan_sel = pwdata[CD_CTRL_SCAN];
      end
      // EQ_CTRL is staged, and a commit makes it active from the next clock
      if (w_commit) begin
        m_eq_freeze = m_eq_freeze_staged;
        m_eq_mode   = m_eq_mode_staged;
      end
      if (wr && paddr == A_EQ_CTRL && pstrb[0]) begin
        m_eq_freeze_staged = pwdata[EQ_CTRL_FREEZE];
        m_eq_mode_staged   = pwdata[EQ_CTRL_MODE+:2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void expect_value(string what, longint got, longint want);
    checks++;
    if (got != want) begin
      errors++;
      $error("%s: got 0x%0h, expected 0x%0h", what, got, want);
    end
  endfunction

  // Loop control and the start pulses are compared on every clock
  always @(negedge clk) begin
    if (rst_n) begin
      expect_value($sformatf("cycle %0d: acq_ctl.run", cycle), acq_ctl.run, m_run);
      expect_value($sformatf("cycle %0d: acq_ctl.eq_run", cycle), acq_ctl.eq_run, m_eq_run);
      expect_value($sformatf("cycle %0d: acq_ctl.cfo_run", cycle), acq_ctl.cfo_run, m_cfo_run);
      expect_value($sformatf("cycle %0d: acq_ctl.restart", cycle), acq_ctl.restart, m_restart);
      expect_value($sformatf("cycle %0d: acq_ctl.lock", cycle), acq_ctl.lock, {m_lock[1], m_lock[0]
                   });
      expect_value($sformatf("cycle %0d: acq_ctl.lock_loss", cycle), acq_ctl.lock_loss,
                   m_loss_pulse);
      expect_value($sformatf("cycle %0d: snr_ctl.restart", cycle), snr_ctl.restart, {
                   m_snr_restart[1], m_snr_restart[0]});
      expect_value($sformatf("cycle %0d: snr_ctl.stale", cycle), snr_ctl.stale, m_result_stale);
      expect_value($sformatf("cycle %0d: o_scan_start", cycle), scan_start, m_scan_pulse);
      expect_value($sformatf("cycle %0d: o_gen_start", cycle), gen_start, m_gen_pulse);
    end
  end

  // Scan starts. A start seen on this falling edge was decided on the rising
  // edge before it, from the busy flag still held here and the start seen on
  // the previous falling edge.
  int scan_starts = 0;
  int scan_start_cycle = 0;
  int scan_end_cycle = 0;
  bit scan_busy_before = 1'b0;
  bit scan_start_before = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      scan_busy_before  = 1'b0;
      scan_start_before = 1'b0;
    end else begin
      if (scan_start) begin
        scan_starts++;
        scan_start_cycle = cycle;
        expect_value($sformatf("cycle %0d: scan start with a scan running or just started", cycle),
                     cd_sts.scan_busy || scan_start_before, 0);
      end
      if (scan_busy_before && !cd_sts.scan_busy) scan_end_cycle = cycle;
      scan_busy_before  = cd_sts.scan_busy;
      scan_start_before = scan_start;
    end
  end

  // Every read is checked against the model's value in its setup clock. Both
  // phases are looked at on the falling edge, where the model holds the
  // values of that clock.
  logic [31:0] setup_want;
  logic [31:0] setup_mask;
  bit          setup_known = 0;

  always @(negedge clk) begin
    if (rst_n && psel && !penable && !pwrite) begin
      setup_known = 1;
      setup_mask  = '1;
      case (paddr)
        A_STATUS: begin
          setup_want = (32'(m_lock[0]) << STATUS_LOCK_X) | (32'(m_lock[1]) << STATUS_LOCK_Y)
                     | (32'(m_dp) << STATUS_DP_ACTIVE);
          setup_mask = (32'(1) << STATUS_LOCK_X) | (32'(1) << STATUS_LOCK_Y)
                     | (32'(1) << STATUS_DP_ACTIVE);
        end
        A_ACQ_STATUS:  setup_want = m_acq_status();
        A_IRQ_STATUS: begin
          setup_want = (32'(m_irq[0]) << IRQ_LOCK_LOSS_X) | (32'(m_irq[1]) << IRQ_LOCK_LOSS_Y)
                     | (32'(m_irq[2]) << IRQ_LOCK_X) | (32'(m_irq[3]) << IRQ_LOCK_Y);
          setup_mask = (32'(1) << IRQ_LOCK_LOSS_X) | (32'(1) << IRQ_LOCK_LOSS_Y)
                     | (32'(1) << IRQ_LOCK_X) | (32'(1) << IRQ_LOCK_Y);
        end
        A_CFO_EST_X:   setup_want = m_cfo[0];
        A_CFO_EST_Y:   setup_want = m_cfo[1];
        A_TR_TONE:     setup_want = m_tone;
        A_DM_SCALE_RD: setup_want = {snr_sts.scale[1], snr_sts.scale[0]};
        A_SNR_EST:     setup_want = m_snap["SNR_EST"];
        A_STATS_CFO_X: setup_want = m_snap["STATS_CFO_X"];
        A_STATS_CFO_Y: setup_want = m_snap["STATS_CFO_Y"];
        A_STATS_LOCK:  setup_want = m_snap["STATS_LOCK"];
        A_LOSS_COUNT:  setup_want = m_snap["LOSS_COUNT"];
        default:       setup_known = 0;
      endcase
    end
    if (rst_n && psel && penable && pready && !pwrite && setup_known) begin
      expect_value($sformatf("cycle %0d: read 0x%03h", cycle, paddr), prdata & setup_mask,
                   setup_want & setup_mask);
      setup_known = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic set_snr(int x_db_q8, int y_db_q8);
    snr_level[0] = 16'(x_db_q8);
    snr_level[1] = 16'(y_db_q8);
  endtask

  task automatic windows_pass(int count);
    repeat (count * window + 2) @(posedge clk);
  endtask

  // A state held for one clock only is caught by its entry count
  task automatic wait_state(m_state_e want, int limit, string what);
    int entries;
    entries = m_entered[int'(want)];
    for (int k = 0; k < limit; k++) begin
      if (m_state == want || m_entered[int'(want)] != entries) return;
      @(posedge clk);
    end
    checks++;
    errors++;
    $error("%s: model never reached state %0d", what, want);
  endtask

  task automatic read_all(string what);
    logic [31:0] data;
    u_apb.read(A_STATUS, data);
    u_apb.read(A_ACQ_STATUS, data);
    u_apb.read(A_IRQ_STATUS, data);
    u_apb.read(A_CFO_EST_X, data);
    u_apb.read(A_CFO_EST_Y, data);
    u_apb.read(A_TR_TONE, data);
    u_apb.read(A_DM_SCALE_RD, data);
  endtask

  task automatic snap_and_read();
    logic [31:0] data;
    u_apb.write(A_STATS_CTRL, 32'(1 << STATS_SNAP));
    u_apb.idle($urandom_range(20));
    u_apb.read(A_SNR_EST, data);
    u_apb.read(A_STATS_LOCK, data);
    u_apb.read(A_STATS_CFO_X, data);
    u_apb.read(A_STATS_CFO_Y, data);
    u_apb.read(A_LOSS_COUNT, data);
  endtask

  task automatic enable_run(logic [31:0] acq_ctrl);
    u_apb.write(A_ACQ_CTRL, acq_ctrl);
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    read_all("after enable");
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // Lock in each polarization at its own time, then loss of one
  task automatic lock_and_loss();
    u_apb.write(A_LOCK_CFG, 32'h0004_0A00);  // 10 dB over 4 windows
    set_snr(16'h0400, 16'h0400);
    fe_duty = 70;
    enable_run(32'h0000_0A01);  // RUN, settle 10 words
    wait_state(M_TRACK, 200, "settle to track");
    read_all("track");
    windows_pass(3);
    set_snr(16'h0F00, 16'h0400);
    windows_pass(5);
    read_all("X locked");
    set_snr(16'h0F00, 16'h0A00);  // exactly at the threshold counts as above
    windows_pass(5);
    read_all("both locked");
    expect_value("state after both locks", m_state, M_LOCKED);
    snap_and_read();

    // A short dip does not lose lock, a long one does
    set_snr(16'hFF00, 16'h0B00);  // -1 dB on X
    windows_pass(2);
    set_snr(16'h0F00, 16'h0B00);
    windows_pass(2);
    read_all("dip");
    set_snr(16'h09FF, 16'h0B00);
    windows_pass(5);
    read_all("X lost");
    snap_and_read();
    u_apb.write(A_IRQ_STATUS, 32'h3FFF);
    read_all("irq cleared");
  endtask

  // Loss with AUTO_REACQ restarts acquisition, and the other lock goes too
  task automatic auto_reacquire();
    set_snr(16'h0F00, 16'h0F00);
    wait_state(M_LOCKED, 400, "relock");
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_AUTO_REACQ)));
    set_snr(16'h0F00, 16'h0100);
    wait_state(M_SETTLE, 200, "auto reacquisition");
    read_all("reacquiring");
    set_snr(16'h0F00, 16'h0F00);
    wait_state(M_LOCKED, 400, "lock after reacquisition");
    read_all("relocked");

    // Overflow loses both
    drop_now = 1'b1;
    wait_state(M_SETTLE, 20, "overflow restart");
    read_all("after overflow");
    snap_and_read();
    wait_state(M_LOCKED, 400, "lock after overflow");
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
  endtask

  // Host restart in tracking and while acquiring
  // A restart while locked with one window per lock: the windows of words
  // equalized before it are good, the later ones below the threshold, so no
  // lock may follow
  task automatic stale_windows();
    int dropped;
    u_apb.write(A_LOCK_CFG, 32'h0001_0A00);  // 10 dB, one window, no settle check
    set_snr(16'h0F00, 16'h0F00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_LOCKED, 400, "lock before the stale restart");
    dropped = m_dropped;
    eq_duty = 60;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track after the stale restart");
    set_snr(16'h0200, 16'h0200);
    windows_pass(6);
    expect_value("no lock from windows before the restart", m_lock[0] || m_lock[1], 0);
    checks++;
    if (m_dropped == dropped) begin
      errors++;
      $error("no stale window was dropped after the restart");
    end
    read_all("stale restart");
    eq_duty = 100;
    set_snr(16'h0F00, 16'h0F00);
    wait_state(M_LOCKED, 400, "lock after the stale restart");
  endtask

  // While the CFO bit is set and a gain-1 load is due, an unlocked run is held
  // at zero. A locked polarization keeps its lock.
  task automatic load_due_hold();
    u_apb.write(A_LOCK_CFG, 32'h0001_0A00);  // 10 dB, one window, no settle check
    set_snr(16'h0200, 16'h0200);
    sing_off = 1'b1;
    load_due = 1'b1;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before the load is due");
    wait_cfo_run("CFO averaging with a load due");
    set_snr(16'h0F00, 16'h0F00);
    windows_pass(6);
    expect_value("no lock while a gain-1 load is due", m_lock[0] || m_lock[1], 0);
    read_all("load due");
    load_due = 1'b0;
    wait_state(M_LOCKED, 400, "lock after the load");
    load_due = 1'b1;
    windows_pass(6);
    expect_value("lock kept while a load is due", m_lock[0] && m_lock[1], 1);
    read_all("load due while locked");
    load_due = 1'b0;
    sing_off = 1'b0;
    checks++;
    if (m_held == 0) begin
      errors++;
      $error("no window was held while a load was due");
    end
  endtask

  // EQ_CTRL written and committed while the datapath runs
  task automatic eq_ctrl_commit(logic [31:0] value);
    u_apb.write(A_EQ_CTRL, value);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_COMMIT)));
  endtask

  task automatic restart_to_track(string what);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, what);
  endtask

  // While the equalizer reports CMA and its switch to RDE is still to come,
  // an unlocked run is held at zero. Each hold must cover at least WINDOWS
  // windows above, which would have locked without it. A forced CMA mode and
  // a frozen equalizer have no switch to come and lock as before.
  task automatic switch_due_hold();
    int          held  [NPOL];
    int          total;
    logic [31:0] value;

    u_apb.write(A_LOCK_CFG, 32'h0004_0A00);  // 10 dB over 4 windows, no settle check
    set_snr(16'h0F00, 16'h0F00);
    cma_plateau = 1'b1;
    total       = m_switch_held[0] + m_switch_held[1];

    // Sequencer switch, MODE 0 and 3
    for (int mode = 0; mode < 4; mode += 3) begin
      eq_ctrl_commit(EQ_CTRL_RESET | (32'(mode) << EQ_CTRL_MODE));
      held = m_switch_held;
      restart_to_track($sformatf("track with the switch due, MODE %0d", mode));
      windows_pass(12);
      expect_value($sformatf("CMA reported, MODE %0d", mode), eq_sts.mode, EQ_CMA);
      expect_value($sformatf("no lock while the switch is due, MODE %0d", mode),
                   m_lock[0] || m_lock[1], 0);
      for (int p = 0; p < NPOL; p++) begin
        checks++;
        if (m_switch_held[p] - held[p] < 4) begin
          errors++;
          $error("MODE %0d: %0d windows of polarization %0d held while the switch was due", mode,
                 m_switch_held[p] - held[p], p);
        end
      end
      read_all($sformatf("switch due, MODE %0d", mode));
    end

    // RDE reported: lock follows
    cma_plateau = 1'b0;
    wait_state(M_LOCKED, 400, "lock after the switch to RDE");
    expect_value("RDE reported at lock", eq_sts.mode, EQ_RDE);
    read_all("locked in RDE");

    // A loss of X sends the equalizer back to CMA. Y keeps its lock and its
    // windows below, while X is held.
    cma_plateau = 1'b1;
    set_snr(16'h0200, 16'h0F00);
    windows_pass(6);
    expect_value("X lost, Y locked", {m_lock[1], m_lock[0]}, 2'b10);
    expect_value("CMA reported again after the loss", eq_sts.mode, EQ_CMA);
    held = m_switch_held;
    set_snr(16'h0F00, 16'h0F00);
    windows_pass(8);
    expect_value("Y keeps its lock, X held in CMA", {m_lock[1], m_lock[0]}, 2'b10);
    checks++;
    if (m_switch_held[0] - held[0] < 4) begin
      errors++;
      $error("%0d windows of X held in CMA after its loss", m_switch_held[0] - held[0]);
    end
    read_all("Y locked in CMA");
    set_snr(16'h0F00, 16'h0200);
    windows_pass(6);
    expect_value("Y loses lock on windows below in CMA", m_lock[1], 0);
    read_all("Y lost in CMA");
    set_snr(16'h0F00, 16'h0F00);
    cma_plateau = 1'b0;
    wait_state(M_LOCKED, 400, "lock after the second switch to RDE");

    // No switch to come: forced CMA, then FREEZE
    cma_plateau = 1'b1;
    for (int k = 0; k < 2; k++) begin
      value = (k == 0) ? (EQ_CTRL_RESET | (32'(1) << EQ_CTRL_MODE))
                       : (EQ_CTRL_RESET | (32'(1) << EQ_CTRL_FREEZE));
      eq_ctrl_commit(value);
      held = m_switch_held;
      restart_to_track($sformatf("track with EQ_CTRL 0x%08h", value));
      wait_state(M_LOCKED, 400, $sformatf("lock with EQ_CTRL 0x%08h", value));
      expect_value($sformatf("CMA reported with EQ_CTRL 0x%08h", value), eq_sts.mode, EQ_CMA);
      expect_value($sformatf("no window held with EQ_CTRL 0x%08h", value),
                   m_switch_held[0] + m_switch_held[1] - held[0] - held[1], 0);
      read_all($sformatf("locked with EQ_CTRL 0x%08h", value));
    end

    eq_ctrl_commit(EQ_CTRL_RESET);
    cma_plateau = 1'b0;
    checks++;
    if (m_switch_held[0] + m_switch_held[1] == total) begin
      errors++;
      $error("no window was held while the switch to RDE was due");
    end
  endtask

  // The second restart follows the first at once, so that it comes while
  // the sequencer still settles
  task automatic host_restart();
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    read_all("restart in settle");
    wait_state(M_LOCKED, 400, "lock after restart");
    read_all("locked after restart");
  endtask

  // Lock waits until the estimate stops rising. The checks on the model
  // state hold the rule itself, and every read compares the unit with it.
  task automatic settle_rule();
    int level;
    int sub_five;
    int first;
    u_apb.write(A_LOCK_CFG, 32'h2008_0A00);  // 10 dB over 8 windows, rise 0.125 dB
    level = 16'h0B00;
    set_snr(level, level);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before the ramp");
    for (int k = 0; k < 24; k++) begin
      windows_pass(1);
      level += 64;  // 0.25 dB a step
      set_snr(level, level);
      expect_value($sformatf("no lock while rising, step %0d", k), m_lock[0] || m_lock[1], 0);
    end
    read_all("rising");
    windows_pass(16);
    expect_value("lock once settled", m_lock[0] && m_lock[1], 1);
    read_all("settled");
    snap_and_read();

    // A rise of 6/256 dB a window lifts a block by less than RISE over the
    // block just before it, but by more over the block two before it. A lag
    // of two blocks holds the lock back while it lasts, and adjacent blocks
    // take it.
    set_snr(level, level);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before the slow ramp");
    for (int k = 0; k < 40; k++) begin
      windows_pass(1);
      level += 6;
      set_snr(level, level);
      if (SETTLE_LAG > 1) begin
        expect_value($sformatf("no lock on the slow ramp, step %0d", k), m_lock[0] || m_lock[1], 0);
      end
    end
    if (SETTLE_LAG == 1) begin
      expect_value("lock on the slow ramp with adjacent blocks", m_lock[0] && m_lock[1], 1);
    end
    read_all("slow ramp");
    windows_pass(16);
    expect_value("lock once the slow ramp ends", m_lock[0] && m_lock[1], 1);
    read_all("slow ramp ended");

    // A slower rise locks, and a rise on X alone holds X back
    set_snr(level, level);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before the slow rise");
    for (int k = 0; k < 18; k++) begin
      windows_pass(1);
      level += (k % 8 == 0) ? 16 : 0;
      set_snr(level + 64 * k, level);
    end
    expect_value("Y locked, X rising", {m_lock[1], m_lock[0]}, 2'b10);
    read_all("X rising");
    windows_pass(16);
    read_all("X settled");

    // WINDOWS below 8 and a RISE that turns the check off
    u_apb.write(A_LOCK_CFG, 32'h4005_0A00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track with 5 windows");
    // The first check comes at the sub-block end that fills the history
    // and the run. Up to three windows after the start hold words equalized
    // before it.
    sub_five = (5 < 4 * SETTLE_SUBS) ? 1 : 5 / (2 * SETTLE_SUBS);
    first    = SETTLE_DEPTH * sub_five;
    while (first < 5) first += sub_five;
    windows_pass(first - 2);
    expect_value("no lock before the first check", m_lock[0] || m_lock[1], 0);
    windows_pass(6);
    expect_value("5 windows lock at the first check", m_lock[0] && m_lock[1], 1);
    read_all("odd windows");
    u_apb.write(A_LOCK_CFG, 32'h0003_0A00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track with the check off");
    for (int k = 0; k < 6; k++) begin
      windows_pass(1);
      level += 256;
      set_snr(level, level);
    end
    expect_value("lock while rising with RISE at 0", m_lock[0] && m_lock[1], 1);
    read_all("rise off");
    u_apb.write(A_LOCK_CFG, 32'h0004_0A00);
    set_snr(16'h0F00, 16'h0F00);
  endtask

  // Generation and scan steps with the generator as owner
  task automatic bank_steps();
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SRC));
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_GEN, 100, "generation step");
    read_all("gen");
    u_apb.write_error(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_SCAN_GO)), 4'hF,
                      "SCAN_GO while acquiring");
    wait_state(M_BANK, 100, "bank step");
    read_all("bank");
    wait_state(M_TRACK, 200, "track after the bank");
    wait_state(M_LOCKED, 400, "lock after generation");

    // KEEP_BANK skips the generation
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A05);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 100, "keep bank");
    read_all("keep bank");

    // Scan, then its generation
    u_apb.write(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_SCAN)));
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_SCAN, 100, "scan step");
    read_all("scan");
    wait_state(M_BANK, 200, "bank after scan");
    read_all("bank after scan");
    wait_state(M_LOCKED, 600, "lock after scan");

    // Scan started by the host in tracking
    u_apb.write(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_SCAN_GO)));
    read_all("scan go");
    u_apb.write_error(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_SCAN_GO)), 4'hF,
                      "SCAN_GO while the scan runs");
    u_apb.idle(SCAN_CLOCKS + GEN_CLOCKS + 20);
    u_apb.write(A_CD_CTRL, 32'h0);
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
  endtask

  // CD_CTRL.SRC cleared in GEN. With SETTLE at 0 a restart reaches GEN two
  // clocks after its write, where the next write takes the generator's
  // start clock and clears SRC.
  task automatic gen_to_track();
    logic [31:0] rdata;
    bit          slverr;
    int          seen;
    seen = m_gen_to_track;
    u_apb.write(A_ACQ_CTRL, 32'h0000_0001);  // RUN, SETTLE 0
    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SRC));
    u_apb.idle(GEN_CLOCKS + 20);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    u_apb.transfer(1'b1, A_CD_CTRL, 32'h0, 4'hF, rdata, slverr);
    wait_state(M_TRACK, 100, "track after SRC cleared");
    read_all("SRC cleared in GEN");
    expect_value("GEN left for TRACK when SRC is cleared", m_gen_to_track - seen, 1);
    u_apb.idle(GEN_CLOCKS + 20);
    u_apb.write(A_CD_CTRL, 32'h0);
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
  endtask

  // Restart while the sequencer's own scan runs. With SETTLE at 0 the
  // sequencer is back in SCAN a few clocks later, long before that scan ends.
  task automatic restart_in_scan();
    int starts;
    int limit;
    bit ended;

    u_apb.write(A_CD_CTRL, 32'(1 << CD_CTRL_SCAN));
    u_apb.write(A_ACQ_CTRL, 32'h0000_0001);  // RUN, SETTLE 0
    starts = scan_starts;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    limit = 20;
    while (scan_starts == starts && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    expect_value("scan started in SCAN", scan_starts - starts, 1);

    // Restart taken while the scan runs
    starts = scan_starts;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    expect_value("scan runs at the restart", cd_sts.scan_busy, 1);
    wait_state(M_SCAN, 10, "scan step after the restart");

    // No start before the running scan ends
    ended = 1'b0;
    for (int k = 0; k < SCAN_CLOCKS + 10 && !ended; k++) begin
      @(posedge clk);
      ended = cd_sts.scan_done;
    end
    expect_value("running scan ended", ended, 1);
    expect_value("no scan start while the scan runs", scan_starts - starts, 0);

    // Then one start, in the first clock with no scan running
    repeat (4) @(posedge clk);
    expect_value("one scan start after the scan ends", scan_starts - starts, 1);
    expect_value("scan start in the first clock with no scan running",
                 scan_start_cycle - scan_end_cycle, 0);
    read_all("scan after the restart");
    wait_state(M_TRACK, SCAN_CLOCKS + 40, "track after the second scan");
    expect_value("exactly one scan start for the restart", scan_starts - starts, 1);
    read_all("track after the restart in scan");

    u_apb.write(A_CD_CTRL, 32'h0);
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
  endtask

  // Each reset alone in mid-acquisition, with an access in the first clock
  // after its release
  task automatic resets_mid_acquisition();
    logic [31:0] rdata;
    bit          slverr;
    int          held;

    // Datapath reset in tracking with lock: no loss is counted
    wait_state(M_LOCKED, 400, "lock before DP_RESET");
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_DP_RESET)));
    read_all("in DP_RESET");
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART) | (1 << CTRL_DP_RESET)));
    read_all("restart in DP_RESET");
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.read(A_ACQ_STATUS, rdata);
    read_all("after DP_RESET");
    snap_and_read();

    // Disable while the settle count runs
    fe_duty = 20;
    u_apb.write(A_ACQ_CTRL, 32'h0000_4001);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    u_apb.idle(30);
    expect_value("settling before disable", m_state, M_SETTLE);
    u_apb.write(A_CTRL, 32'h0);
    read_all("disabled");
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    u_apb.read(A_ACQ_STATUS, rdata);
    read_all("after disable");
    fe_duty = 90;
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);

    // Datapath reset during the scan stops it with no done status
    u_apb.write(A_CD_CTRL, 32'((1 << CD_CTRL_SRC) | (1 << CD_CTRL_SCAN)));
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_SCAN, 100, "scan before DP_RESET");
    u_apb.idle(5);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_DP_RESET)));
    read_all("scan stopped");
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.read(A_ACQ_STATUS, rdata);
    wait_state(M_LOCKED, 800, "lock after the scan reset");
    u_apb.write(A_CD_CTRL, 32'h0);

    // Chip reset in tracking, with a read held across its release
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 100, "track before chip reset");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    fork
      begin
        repeat (4) @(posedge clk);
        rst_n <= 1'b1;
      end
      u_apb.transfer_across_reset(1'b0, A_ACQ_STATUS, '0, rdata, slverr, held);
    join
    expect_value("ACQ_STATUS held across chip reset", rdata, 0);
    expect_value("ACQ_STATUS held across chip reset: PSLVERR", slverr, 0);
    read_all("after chip reset");
    snap_and_read();
  endtask

  // With RUN clear the loops run from enable and lock is still detected
  task automatic run_clear();
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A00);
    u_apb.write(A_LOCK_CFG, 32'h0000_0A00);  // WINDOWS 0 acts as 1
    set_snr(16'h0F00, 16'h0F00);
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    read_all("run clear");
    // The release discards the first window
    windows_pass(3);
    read_all("run clear locked");
    expect_value("locked with RUN clear", m_lock[0] && m_lock[1], 1);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    expect_value("ACQ_RESTART with RUN clear clears lock", m_lock[0] || m_lock[1], 0);
    read_all("run clear restart");
    windows_pass(2);
    set_snr(16'hF000, 16'h0F00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_AUTO_REACQ)));
    windows_pass(2);
    read_all("run clear loss");

    // RUN set while running waits for the next start
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
    read_all("run set while running");
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    read_all("run set, restart");
    // Clearing RUN during acquisition
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A00);
    read_all("run cleared in settle");
    snap_and_read();
  endtask

  // With RUN clear, and after RUN is cleared in TRACK, the CFO bit waits for
  // separated outputs
  task automatic wait_cfo_run(string what);
    for (int k = 0; k < 4000 && !m_cfo_run; k++) @(posedge clk);
    expect_value(what, m_cfo_run, 1);
  endtask

  task automatic idle_run_bits();
    u_apb.write(A_CTRL, 32'(1 << CTRL_ENABLE));
    u_apb.write(A_LOCK_CFG, 32'h0004_0A00);
    set_snr(16'h0F00, 16'h0F00);
    sep_low = 1'b1;
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A00);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    windows_pass(8);
    expect_value("IDLE: timing runs", m_run, 1);
    expect_value("IDLE: equalizer runs after the first tone", m_eq_run, 1);
    expect_value("IDLE: no CFO averaging before separation", m_cfo_run, 0);
    read_all("idle unseparated");
    sep_low = 1'b0;
    wait_cfo_run("IDLE: CFO averaging after separation");
    read_all("idle separated");

    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
    sep_low = 1'b1;
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before RUN is cleared");
    windows_pass(2);
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A00);
    windows_pass(4);
    expect_value("RUN cleared in TRACK: still IDLE", m_state, M_IDLE);
    expect_value("RUN cleared in TRACK: no CFO averaging before separation", m_cfo_run, 0);
    read_all("run cleared unseparated");
    sep_low = 1'b0;
    wait_cfo_run("RUN cleared in TRACK: CFO averaging after separation");
    u_apb.write(A_ACQ_CTRL, 32'h0000_0A01);
  endtask

  // A LOCK_CFG write during a run restarts the run of an unlocked
  // polarization, and a locked one keeps its lock and its windows below
  task automatic lock_cfg_write();
    int level;
    u_apb.write(A_LOCK_CFG, 32'hC010_0A00);  // 10 dB over 16 windows, rise 0.75 dB
    level = 16'h0B00;
    set_snr(level, level);
    u_apb.write(A_CTRL, 32'((1 << CTRL_ENABLE) | (1 << CTRL_ACQ_RESTART)));
    wait_state(M_TRACK, 200, "track before the LOCK_CFG write");
    // Steps of 1 dB a window, so a block rises by several dB over the
    // block two before it
    for (int k = 0; k < 12; k++) begin
      windows_pass(1);
      level += 256;
      set_snr(level, level);
    end
    expect_value("no lock before the write", m_lock[0] || m_lock[1], 0);
    u_apb.write(A_LOCK_CFG, 32'hC004_0A00);  // 4 windows, same rise
    for (int k = 0; k < 6; k++) begin
      windows_pass(1);
      level += 256;
      set_snr(level, level);
    end
    expect_value("no lock while rising after the write", m_lock[0] || m_lock[1], 0);
    read_all("rising after the LOCK_CFG write");
    windows_pass(16);
    expect_value("lock once settled after the write", m_lock[0] && m_lock[1], 1);

    // Locked: a run of windows below survives the write
    set_snr(16'h0200, level);
    windows_pass(2);
    u_apb.write(A_LOCK_CFG, 32'hC004_0A00);
    windows_pass(3);
    expect_value("loss counted across the write", {m_lock[1], m_lock[0]}, 2'b10);
    read_all("loss across the LOCK_CFG write");
    u_apb.write(A_LOCK_CFG, 32'h0004_0A00);
    set_snr(16'h0F00, 16'h0F00);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    m_starts       = 0;
    m_losses_seen  = 0;
    m_gains_seen   = 0;
    m_gen_to_track = 0;
    foreach (m_state_seen[s]) begin
      m_state_seen[s] = 0;
      m_entered[s]    = 0;
    end
    set_snr(0, 0);
    sep_toggle = 16 + $urandom_range(112);

    rst_n      = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    read_all("reset");

    lock_and_loss();
    auto_reacquire();
    host_restart();
    stale_windows();
    load_due_hold();
    switch_due_hold();
    settle_rule();
    bank_steps();
    gen_to_track();
    restart_in_scan();
    resets_mid_acquisition();
    run_clear();
    idle_run_bits();
    lock_cfg_write();

    // The scenarios must have reached what they aimed at
    foreach (m_state_seen[s]) expect_value($sformatf("state %0d visited", s), m_state_seen[s], 1);
    checks++;
    if (m_losses_seen < 4 || m_gains_seen < 8 || m_starts < 10) begin
      errors++;
      $error("too few events: %0d losses, %0d locks, %0d starts", m_losses_seen, m_gains_seen,
             m_starts);
    end
    $display("%0d losses, %0d locks, %0d starts", m_losses_seen, m_gains_seen, m_starts);
    report_result();
    $finish;
  end

endmodule
