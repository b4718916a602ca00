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

  localparam int W_RUN = 8;
  localparam int W_HALF = W_RUN - 1;
  localparam int W_BLOCK = 16 + W_HALF;
  localparam int W_RISE = 8;
  localparam int W_LIMIT = W_HALF + W_RISE;

  typedef logic signed [W_BLOCK-1:0] block_sum_t;
  typedef logic signed [W_BLOCK:0] block_diff_t;

  logic                    lock_r;
  logic       [ W_RUN-1:0] run_r;
  logic       [W_HALF-1:0] block_count_r;
  block_sum_t              block_sum_r;
  block_sum_t              previous_sum_r;
  logic                    previous_valid_r;

  // ---------------------------------------------------------------------------
  // Window count
  // ---------------------------------------------------------------------------
  // A window of 0 acts as 1, so that lock still needs one estimate
  logic       [ W_RUN-1:0] target;
  logic                    above;
  logic                    counts;
  logic                    run_full;
  logic                    window;

  assign target   = (i_cfg.windows == '0) ? W_RUN'(1) : i_cfg.windows;
  assign above    = $signed(i_snr) >= i_cfg.threshold;
  assign window   = i_detect && i_valid && !i_overflow;
  assign counts   = window && (above != lock_r);
  assign run_full = counts && (({1'b0, run_r} + 1'b1) >= {1'b0, target});

  // ---------------------------------------------------------------------------
  // Settle check
  // ---------------------------------------------------------------------------
  // The run above the threshold is cut into blocks of half the windows. A
  // gain is taken only at the end of a block whose sum of estimates exceeds
  // that of the block before by less than half times RISE.
  logic        [ W_HALF-1:0] half;
  logic        [W_LIMIT-1:0] limit;
  logic                      settle_on;
  logic                      block_step;
  logic                      block_end;
  block_sum_t                block_sum_nxt;
  block_diff_t               block_rise;
  logic                      settled;

  assign half = W_HALF'(target >> 1);
  assign limit = half * i_cfg.rise;
  assign settle_on = (i_cfg.rise != '0) && (half != '0);
  assign block_step = counts && !lock_r && settle_on;
  assign block_end = ({1'b0, block_count_r} + 1'b1) >= {1'b0, half};
  assign block_sum_nxt = block_sum_r + block_sum_t'($signed(i_snr));
  assign block_rise = block_diff_t'(block_sum_nxt) - block_diff_t'(previous_sum_r);
  assign settled       = !settle_on
                      || (block_end && previous_valid_r && (block_rise < block_diff_t'({1'b0, limit})));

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
  // window of its own clock, so that no block summed under the old values is
  // compared under the new ones. A locked run of windows below is kept.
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
  // block end may take the gain.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || !i_detect) begin
      block_count_r    <= '0;
      block_sum_r      <= '0;
      previous_sum_r   <= '0;
      previous_valid_r <= 1'b0;
    end else if (i_overflow || cfg_restart || hold_run || o_gain || lock_r || !settle_on
                 || (window && !counts)) begin
      block_count_r    <= '0;
      block_sum_r      <= '0;
      previous_sum_r   <= '0;
      previous_valid_r <= 1'b0;
    end else if (block_step && block_end) begin
      block_count_r    <= '0;
      block_sum_r      <= '0;
      previous_sum_r   <= block_sum_nxt;
      previous_valid_r <= 1'b1;
    end else if (block_step) begin
      block_count_r <= block_count_r + 1'b1;
      block_sum_r   <= block_sum_nxt;
    end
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
  assert property (o_gain && settle_on |-> block_end && previous_valid_r
                   && block_rise < block_diff_t'({1'b0, limit}));

  a_blocks_idle_locked :
  assert property (lock_r |-> !previous_valid_r && block_count_r == '0 && block_sum_r == '0);

  a_cfg_restart :
  assert property (cfg_restart && !i_clear |=> run_r == '0 && !previous_valid_r
                   && block_count_r == '0);

  a_hold_no_run :
  assert property (hold_run |=> run_r == '0 && !previous_valid_r && block_count_r == '0);

  a_block_count_range :
  assert property (block_count_r != '1);

endmodule
