// =============================================================================
// ib_regs_acq.sv : acquisition sequencer and loop control
// =============================================================================

module ib_regs_acq
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_dp_active,
  input  logic                  i_dp_active_nxt,
  input  acq_ctrl_t             i_cfg,
  input  logic                  i_scan_sel,
  input  logic                  i_src_gen,
  input  logic                  i_cdc_word,
  input  logic                  i_tone_valid,
  input  logic                  i_sep,
  input  logic                  i_singular,
  input  logic                  i_eq_word,
  input  logic                  i_snr_word,
  input  logic                  i_restart,
  input  logic                  i_auto_reacq,
  input  logic       [NPOL-1:0] i_loss,
  input  logic       [NPOL-1:0] i_lock,
  input  logic                  i_scan_busy,
  input  logic                  i_scan_started,
  input  logic                  i_scan_done,
  input  logic                  i_gen_free,
  input  logic                  i_swap_done,
  output acq_state_e            o_state,
  output logic                  o_start,
  output logic                  o_detect,
  output logic                  o_gen_start,
  output logic                  o_scan_start,
  output logic                  o_window_ok,
  output logic       [     2:0] o_run,
  output acq_ctl_t              o_acq_ctl,
  output snr_ctl_t              o_snr_ctl
);

  localparam int W_SETTLE = 8;
  localparam int TONE_DELAY = 4 + ($clog2(NPOL * N) + 2) / 3;
  localparam int W_TONE = $clog2(TONE_DELAY + 1);
  localparam int W_FLIGHT = 8;
  localparam int LOG2_WINDOW = 4;

  // Words in the two clocks after a start may still meet the old taps
  localparam int STALE_MARGIN = 2;

  acq_state_e                state_r;
  acq_state_e                state_nxt;
  logic       [W_SETTLE-1:0] settle_count_r;
  logic                      scan_issued_r;
  logic                      run_r;
  logic                      restart_r;
  logic                      lock_loss_r;
  logic       [    NPOL-1:0] snr_restart_r;

  // ---------------------------------------------------------------------------
  // Starts
  // ---------------------------------------------------------------------------
  // A release, a restart by the host and a loss with AUTO_REACQ all start
  // acquisition. A restart written while the datapath stays in reset is
  // dropped.
  logic                      release_now;
  logic                      start;

  assign release_now = i_dp_active_nxt && !i_dp_active;
  assign start = i_dp_active_nxt
              && (release_now || (i_dp_active && (i_restart || (i_auto_reacq && |i_loss))));

  // ---------------------------------------------------------------------------
  // Settle count
  // ---------------------------------------------------------------------------
  logic [W_SETTLE:0] settle_seen;
  logic              settle_done;

  assign settle_seen = {1'b0, settle_count_r} + (W_SETTLE + 1)'(i_cdc_word);
  assign settle_done = settle_seen >= {1'b0, i_cfg.settle};

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  logic scan_issue;
  logic gen_issue;
  logic after_settle_gen;

  assign after_settle_gen = i_src_gen && !i_cfg.keep_bank;

  always_comb begin
    state_nxt  = state_r;
    scan_issue = 1'b0;
    gen_issue  = 1'b0;

    if (!i_dp_active_nxt || !i_cfg.run) begin
      state_nxt = ACQ_IDLE;
    end else if (start) begin
      state_nxt = ACQ_SETTLE;
    end else begin
      unique case (state_r)
        ACQ_SETTLE: begin
          if (settle_done) begin
            if (i_scan_sel) state_nxt = ACQ_SCAN;
            else if (after_settle_gen) state_nxt = ACQ_GEN;
            else state_nxt = ACQ_TRACK;
          end
        end

        ACQ_SCAN: begin
          if (!scan_issued_r) begin
            scan_issue = !i_scan_busy && !i_scan_started;
          end else if (i_scan_done) begin
            state_nxt = i_src_gen ? ACQ_BANK : ACQ_TRACK;
          end
        end

        ACQ_GEN: begin
          if (!i_src_gen) begin
            state_nxt = ACQ_TRACK;
          end else if (i_gen_free) begin
            gen_issue = 1'b1;
            state_nxt = ACQ_BANK;
          end
        end

        ACQ_BANK: begin
          if (i_swap_done) state_nxt = ACQ_TRACK;
        end

        ACQ_TRACK: begin
          if (&i_lock) state_nxt = ACQ_LOCKED;
        end

        ACQ_LOCKED: begin
          if (!(&i_lock)) state_nxt = ACQ_TRACK;
        end

        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Run bits
  // ---------------------------------------------------------------------------
  // In IDLE, TRACK and LOCKED the equalizer waits for the tone of the first
  // block that the running timing loop takes, and the CFO averaging for
  // separated outputs. Both stay set until the next start. A singularity
  // reinitialization mixes the outputs again, so the CFO bit then waits for
  // the separation anew. IDLE follows the same rule because an average formed
  // on mixed outputs can cancel at a 45-degree launch and load a wrong value.
  logic              run_nxt;
  logic              tracking_nxt;
  logic              idle_nxt;
  logic              looping_nxt;
  logic [W_TONE-1:0] tone_wait_r;
  logic              tone_ready;
  logic              eq_run_r;
  logic              eq_run_nxt;
  logic              cfo_run_r;
  logic              cfo_run_nxt;

  assign idle_nxt     = state_nxt == ACQ_IDLE;
  assign tracking_nxt = state_nxt == ACQ_TRACK || state_nxt == ACQ_LOCKED;
  assign looping_nxt  = idle_nxt || tracking_nxt;
  assign run_nxt      = i_dp_active_nxt && looping_nxt;
  assign tone_ready   = run_r && tone_wait_r == W_TONE'(TONE_DELAY);
  assign eq_run_nxt   = run_nxt && !start && (eq_run_r || (tone_ready && i_tone_valid));
  assign cfo_run_nxt  = run_nxt && !start && ((cfo_run_r && !i_singular) || (eq_run_r && i_sep));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tone_wait_r <= '0;
      eq_run_r    <= 1'b0;
      cfo_run_r   <= 1'b0;
    end else begin
      eq_run_r  <= eq_run_nxt;
      cfo_run_r <= cfo_run_nxt;
      if (!run_nxt || start) begin
        tone_wait_r <= '0;
      end else if (run_r && !tone_ready) begin
        tone_wait_r <= tone_wait_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stale windows
  // ---------------------------------------------------------------------------
  // The words between the equalizer input and the SNR estimator are counted.
  // At a start those words, and the window that holds them, were equalized
  // with the old taps, so the detector drops their windows. The window grid
  // follows the estimator, which counts the same words from the same reset.
  // A release is a start in the last clock of the datapath reset, so that
  // clock is not cleared and the release marks the first window stale.
  logic [   W_FLIGHT-1:0] flight_r;
  logic [   W_FLIGHT-1:0] flight_nxt;
  logic [   W_FLIGHT-1:0] stale_left_r;
  logic [LOG2_WINDOW-1:0] grid_r;
  logic                   window_stale_r;
  logic                   result_stale_r;
  logic                   word_stale;
  logic                   window_last;

  assign flight_nxt  = flight_r + W_FLIGHT'(i_eq_word) - W_FLIGHT'(i_snr_word);
  assign word_stale  = i_snr_word && stale_left_r != '0;
  assign window_last = i_snr_word && grid_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (!i_dp_active && !start)) begin
      flight_r       <= '0;
      stale_left_r   <= '0;
      grid_r         <= '0;
      window_stale_r <= 1'b0;
      result_stale_r <= 1'b0;
    end else begin
      flight_r <= flight_nxt;
      if (i_snr_word) grid_r <= grid_r + 1'b1;

      if (start) begin
        stale_left_r <= flight_nxt + W_FLIGHT'(STALE_MARGIN);
      end else if (word_stale) begin
        stale_left_r <= stale_left_r - 1'b1;
      end

      if (start) begin
        window_stale_r <= (grid_r != '0 || i_snr_word) && !window_last;
      end else if (window_last) begin
        window_stale_r <= 1'b0;
      end else if (word_stale) begin
        window_stale_r <= 1'b1;
      end

      if (start) begin
        result_stale_r <= 1'b1;
      end else if (window_last) begin
        result_stale_r <= window_stale_r || word_stale;
      end
    end
  end

  assign o_window_ok = !result_stale_r;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ACQ_IDLE;
      settle_count_r <= '0;
      scan_issued_r  <= 1'b0;
      run_r          <= 1'b0;
      restart_r      <= 1'b0;
      lock_loss_r    <= 1'b0;
      snr_restart_r  <= '0;
    end else begin
      state_r     <= state_nxt;
      run_r       <= run_nxt;
      restart_r   <= start;
      lock_loss_r <= |i_loss;
      for (int p = 0; p < NPOL; p++) begin
        snr_restart_r[p] <= start || i_loss[p];
      end

      if (state_nxt != ACQ_SETTLE || start) begin
        settle_count_r <= '0;
      end else if (i_cdc_word && !settle_done) begin
        settle_count_r <= settle_count_r + 1'b1;
      end

      if (state_nxt != ACQ_SCAN || start) begin
        scan_issued_r <= 1'b0;
      end else if (scan_issue) begin
        scan_issued_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_state = state_r;
  assign o_start = start;
  assign o_detect             = i_dp_active
                             && (state_r == ACQ_IDLE || state_r == ACQ_TRACK
                             || state_r == ACQ_LOCKED);
  assign o_gen_start = gen_issue;
  assign o_scan_start = scan_issue;
  assign o_acq_ctl.restart = restart_r;
  assign o_acq_ctl.run = run_r;
  assign o_acq_ctl.eq_run = eq_run_r;
  assign o_acq_ctl.cfo_run = cfo_run_r;
  assign o_run = {cfo_run_r, eq_run_r, run_r};
  assign o_acq_ctl.lock = i_lock;
  assign o_acq_ctl.lock_loss = lock_loss_r;
  assign o_snr_ctl.restart = snr_restart_r;
  assign o_snr_ctl.stale = result_stale_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_idle_in_reset :
  assert property (!i_dp_active |-> state_r == ACQ_IDLE && !run_r);

  a_state_legal :
  assert property (state_r <= ACQ_LOCKED);

  a_settle_first :
  assert property (start && i_cfg.run |=> state_r == ACQ_SETTLE && restart_r);

  a_no_adapt_in_acquisition :
  assert property (state_r inside {ACQ_SETTLE, ACQ_SCAN, ACQ_GEN, ACQ_BANK} |-> !run_r);

  a_settle_leaves :
  assert property (state_r == ACQ_SETTLE && settle_done && i_cfg.run && !start
                   && i_dp_active_nxt |=> state_r != ACQ_SETTLE);

  a_gen_issue_owned :
  assert property (gen_issue |-> i_src_gen && i_gen_free && state_r == ACQ_GEN);

  a_scan_issue_once :
  assert property (scan_issue |=> !scan_issue);

  a_locked_both :
  assert property (state_r == ACQ_LOCKED |-> $past(&i_lock));

  a_run_order :
  assert property ((cfo_run_r |-> eq_run_r) and(eq_run_r |-> run_r));

  a_eq_after_tone :
  assert property ($rose(eq_run_r) |-> $past(tone_ready && i_tone_valid));

  a_cfo_after_sep :
  assert property ($rose(cfo_run_r) |-> $past(eq_run_r && i_sep));

  a_flight_no_wrap :
  assert property (i_dp_active |-> !(flight_r == '0 && i_snr_word && !i_eq_word)
                   && !(flight_r == '1 && i_eq_word && !i_snr_word));

  a_stale_after_start :
  assert property (start |=> !o_window_ok);

  // Progress: each acquisition state is left in the clock after its event
  a_settle_waits :
  assert property (state_r == ACQ_SETTLE && !settle_done && i_cfg.run && i_dp_active_nxt && !start
                   |=> state_r == ACQ_SETTLE);

  a_scan_leaves :
  assert property (state_r == ACQ_SCAN && scan_issued_r && i_scan_done && i_cfg.run && i_dp_active_nxt
                   && !start |=> state_r inside {ACQ_BANK, ACQ_TRACK});

  a_gen_leaves :
  assert property (state_r == ACQ_GEN && i_gen_free && i_cfg.run && i_dp_active_nxt && !start
                   |=> state_r inside {ACQ_BANK, ACQ_TRACK});

  a_bank_leaves :
  assert property (state_r == ACQ_BANK && i_swap_done && i_cfg.run && i_dp_active_nxt && !start
                   |=> state_r == ACQ_TRACK);

endmodule
