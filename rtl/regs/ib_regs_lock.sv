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
    input  logic             i_detect,
    input  logic             i_valid,
    input  logic      [15:0] i_snr,
    input  logic             i_overflow,
    input  lock_cfg_t        i_cfg,
    output logic             o_lock,
    output logic             o_gain,
    output logic             o_loss
);

  localparam int W_RUN = 8;

  logic             lock_r;
  logic [W_RUN-1:0] run_r;

  // ---------------------------------------------------------------------------
  // Window count
  // ---------------------------------------------------------------------------
  // A window of 0 acts as 1, so that lock still needs one estimate
  logic [W_RUN-1:0] target;
  logic             above;
  logic             counts;
  logic             run_end;
  logic             window;

  assign target  = (i_cfg.windows == '0) ? W_RUN'(1) : i_cfg.windows;
  assign above   = $signed(i_snr) >= i_cfg.threshold;
  assign window  = i_detect && i_valid && !i_overflow;
  assign counts  = window && (above != lock_r);
  assign run_end = counts && ((run_r + 1'b1) >= target);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  // A start in the same clock wins over a gain, but a loss in that clock is
  // still reported, because it may be the loss that caused the start.
  assign o_gain  = run_end && !lock_r && !i_start && !i_clear;
  assign o_loss  = lock_r && !i_clear && (run_end || (i_detect && i_overflow));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start || !i_detect) begin
      lock_r <= 1'b0;
      run_r  <= '0;
    end else begin
      if (o_gain) lock_r <= 1'b1;
      if (o_loss) lock_r <= 1'b0;

      if (i_overflow || run_end) begin
        run_r <= '0;
      end else if (window) begin
        run_r <= counts ? run_r + 1'b1 : '0;
      end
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

endmodule
