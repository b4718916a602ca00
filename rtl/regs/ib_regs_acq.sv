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
    input  logic                  i_fe_word,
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
    output acq_ctl_t              o_acq_ctl
);

  acq_state_e       state_r;
  acq_state_e       state_nxt;
  logic       [7:0] settle_count_r;
  logic             scan_issued_r;
  logic             run_r;
  logic             restart_r;
  logic             lock_loss_r;

  // ---------------------------------------------------------------------------
  // Starts
  // ---------------------------------------------------------------------------
  // A release, a restart by the host and a loss with AUTO_REACQ all start
  // acquisition. A restart written while the datapath stays in reset is
  // dropped.
  logic             release_now;
  logic             start;

  assign release_now = i_dp_active_nxt && !i_dp_active;
  assign start = i_dp_active_nxt
              && (release_now || (i_dp_active && (i_restart || (i_auto_reacq && |i_loss))));

  // ---------------------------------------------------------------------------
  // Settle count
  // ---------------------------------------------------------------------------
  logic [8:0] settle_seen;
  logic       settle_done;

  assign settle_seen = {1'b0, settle_count_r} + 9'(i_fe_word);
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
  // State
  // ---------------------------------------------------------------------------
  logic run_nxt;

  assign run_nxt = i_dp_active_nxt
                && (state_nxt == ACQ_IDLE || state_nxt == ACQ_TRACK || state_nxt == ACQ_LOCKED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ACQ_IDLE;
      settle_count_r <= '0;
      scan_issued_r  <= 1'b0;
      run_r          <= 1'b0;
      restart_r      <= 1'b0;
      lock_loss_r    <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      run_r       <= run_nxt;
      restart_r   <= start;
      lock_loss_r <= |i_loss;

      if (state_nxt != ACQ_SETTLE || start) begin
        settle_count_r <= '0;
      end else if (i_fe_word && !settle_done) begin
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
  assign o_acq_ctl.eq_run = run_r;
  assign o_acq_ctl.cfo_run = run_r;
  assign o_acq_ctl.lock = i_lock;
  assign o_acq_ctl.lock_loss = lock_loss_r;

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
