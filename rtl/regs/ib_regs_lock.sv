// =============================================================================
// ib_regs_lock.sv : lock detector of one polarization
// =============================================================================

module ib_regs_lock
  import ib_regs_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_clear,
  input  logic             i_start,
  input  logic             i_cfg_write,
  input  logic             i_detect,
  input  logic             i_hold,
  input  logic             i_valid,
  input  logic      [15:0] i_snr,
  input  logic             i_overflow,
  input  lock_cfg_t        i_cfg,
  output logic             o_lock,
  output logic             o_gain,
  output logic             o_loss
);

  // Sub-blocks per block, and the distance in sub-blocks from the end of the
  // older block of a check to the end of the newer one
  localparam int SUBS = LOCK_BLOCK_SUBS;
  localparam int LAG = LOCK_LAG_BLOCKS * SUBS;
  localparam int SUBS_LOG = $clog2(SUBS);

  // Sub-blocks kept besides the one in progress: the rest of the newer
  // block, the blocks between and the older block
  localparam int DEPTH = LAG + SUBS - 1;
  localparam int W_FILL = $clog2(DEPTH + 1);

  localparam int W_RUN = 8;
  localparam int W_SUB_COUNT = W_RUN - SUBS_LOG - 1;
  localparam int W_SUB = 16 + W_SUB_COUNT;
  localparam int W_DIFF = W_SUB + SUBS_LOG + 2;
  localparam int W_RISE = 8;
  localparam int W_LIMIT = W_SUB_COUNT + SUBS_LOG + W_RISE;

  typedef logic signed [W_SUB-1:0] sub_sum_t;
  typedef logic signed [W_DIFF-1:0] diff_t;

  logic                       lock_r;
  logic     [      W_RUN-1:0] run_r;
  logic     [W_SUB_COUNT-1:0] sub_count_r;
  sub_sum_t                   sub_sum_r;
  sub_sum_t                   history_r   [DEPTH];
  logic     [     W_FILL-1:0] fill_r;
  diff_t                      gap_r;

  // ---------------------------------------------------------------------------
  // Window count
  // ---------------------------------------------------------------------------
  // A window of 0 acts as 1, so that lock still needs one estimate
  logic     [      W_RUN-1:0] target;
  logic                       above;
  logic                       counts;
  logic                       run_full;
  logic                       window;

  assign target   = (i_cfg.windows == '0) ? W_RUN'(1) : i_cfg.windows;
  assign above    = $signed(i_snr) >= i_cfg.threshold;
  assign window   = i_detect && i_valid && !i_overflow;
  assign counts   = window && (above != lock_r);
  assign run_full = counts && (({1'b0, run_r} + 1'b1) >= {1'b0, target});

  // ---------------------------------------------------------------------------
  // Settle check
  // ---------------------------------------------------------------------------
  // The run above the threshold is cut into sub-blocks of WINDOWS / (2 SUBS)
  // windows, SUBS to a block. At the end of every sub-block the block that
  // ends there is compared with the block that ended LOCK_LAG_BLOCKS blocks
  // before it.
  logic     [W_SUB_COUNT-1:0] sub_target;
  logic     [W_SUB_COUNT-1:0] sub_windows;
  logic     [    W_LIMIT-1:0] limit;
  logic                       settle_on;
  logic                       sub_step;
  logic                       sub_end;
  logic                       history_full;
  sub_sum_t                   sub_sum_nxt;
  diff_t                      rise;
  logic                       settled;

  assign sub_target   = target[W_RUN-1:SUBS_LOG+1];
  assign sub_windows  = (sub_target == '0) ? W_SUB_COUNT'(1) : sub_target;
  assign limit        = (W_LIMIT'(sub_windows) << SUBS_LOG) * W_LIMIT'(i_cfg.rise);
  assign settle_on    = (i_cfg.rise != '0) && (target > W_RUN'(1));
  assign sub_step     = counts && !lock_r && settle_on;
  assign sub_end      = ({1'b0, sub_count_r} + 1'b1) >= {1'b0, sub_windows};
  assign history_full = fill_r == W_FILL'(DEPTH);
  assign sub_sum_nxt  = sub_sum_r + sub_sum_t'($signed(i_snr));
  assign rise         = gap_r + diff_t'(sub_sum_nxt);
  assign settled      = !settle_on || (sub_end && history_full && (rise < diff_t'({1'b0, limit})));

  // Newer block less its newest sub-block, less the older block, registered
  // one clock after the history moves. Sub-block ends are a window or more
  // apart, so the value is always current at the next end.
  diff_t gap_nxt;

  always_comb begin
    gap_nxt = '0;
    for (int k = 0; k < SUBS - 1; k++) gap_nxt += diff_t'(history_r[k]);
    for (int k = LAG - 1; k < DEPTH; k++) gap_nxt -= diff_t'(history_r[k]);
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A start in the same clock wins over a gain, but a loss in that clock is
  // still reported, because it may be the loss that caused the start.
  // An unlocked run is held at zero while a loop still has a step change to
  // make, because the estimate will step again. A locked polarization keeps counting.
  logic hold_run;

  assign hold_run = i_hold && !lock_r;
  assign o_gain   = run_full && !lock_r && settled && !i_start && !i_clear && !hold_run;
  assign o_loss   = lock_r && !i_clear && (run_full || (i_detect && i_overflow));

  // A LOCK_CFG write restarts the run of an unlocked polarization after the
  // window of its own clock, so that no sub-block summed under the old values
  // is compared under the new ones. A locked run of windows below is kept.
  logic cfg_restart;

  assign cfg_restart = i_cfg_write && !lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || !i_detect) begin
      lock_r <= 1'b0;
      run_r  <= '0;
    end else begin
      if (o_gain) lock_r <= 1'b1;
      if (o_loss) lock_r <= 1'b0;

      if (i_overflow || cfg_restart || hold_run || (run_full && (lock_r || settled))) begin
        run_r <= '0;
      end else if (window && !counts) begin
        run_r <= '0;
      end else if (counts && !run_full) begin
        run_r <= run_r + 1'b1;
      end
    end
  end

  // A run that is full but not settled holds its count, so that every later
  // sub-block end may take the gain.
  logic blocks_clear;

  assign blocks_clear = i_overflow || cfg_restart || hold_run || o_gain || lock_r || !settle_on
                     || (window && !counts);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || !i_detect || blocks_clear) begin
      sub_count_r <= '0;
      sub_sum_r   <= '0;
      fill_r      <= '0;
    end else if (sub_step && sub_end) begin
      sub_count_r <= '0;
      sub_sum_r   <= '0;
      if (!history_full) fill_r <= fill_r + 1'b1;
    end else if (sub_step) begin
      sub_count_r <= sub_count_r + 1'b1;
      sub_sum_r   <= sub_sum_nxt;
    end
  end

  // The history is not cleared with the run, because fill_r marks which
  // entries belong to it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < DEPTH; k++) history_r[k] <= '0;
    end else if (sub_step && sub_end && !blocks_clear) begin
      history_r[0] <= sub_sum_nxt;
      for (int k = 1; k < DEPTH; k++) history_r[k] <= history_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gap_r <= '0;
    else gap_r <= gap_nxt;
  end

  assign o_lock = lock_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n); a_gain_unlocked :
  assert property (o_gain |-> !lock_r);

  a_loss_locked :
  assert property (o_loss |-> lock_r);

  a_run_no_wrap :
  assert property (run_r != '1);

  a_lock_rises :
  assert property ($rose(lock_r) |-> $past(o_gain));

  a_lock_falls :
  assert property ($fell(lock_r) |-> $past(o_loss || i_clear || i_start || !i_detect));

  a_clear_holds :
  assert property (i_clear |=> !lock_r && run_r == '0);

  a_gain_full_run :
  assert property (o_gain |-> ({1'b0, run_r} + 1'b1) >= {1'b0, target});

  a_gain_settled :
  assert property (o_gain && settle_on |-> sub_end && history_full
                   && rise < diff_t'({1'b0, limit}));

  a_blocks_idle_locked :
  assert property (lock_r |-> fill_r == '0 && sub_count_r == '0 && sub_sum_r == '0);

  a_cfg_restart :
  assert property (cfg_restart && !i_clear |=> run_r == '0 && fill_r == '0 && sub_count_r == '0);

  a_hold_no_run :
  assert property (hold_run |=> run_r == '0 && fill_r == '0 && sub_count_r == '0);

  a_sub_count_range :
  assert property (sub_count_r == '0 || sub_count_r < sub_windows);

  a_structure :
  assert property (SUBS == (1 << SUBS_LOG) && LAG >= 1);

  // A history of one sub-block fills the count range, and the check would
  // be constant
  if (DEPTH < (1 << W_FILL) - 1) begin : g_fill_range
    a_fill_range :
    assert property (fill_r <= W_FILL'(DEPTH));
  end

  // The next sub-block end is at least one clock after the history moves
  a_gap_current :
  assert property (sub_step && sub_end |=> !(sub_step && sub_end));

endmodule
