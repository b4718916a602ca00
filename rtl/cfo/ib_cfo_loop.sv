// =============================================================================
// ib_cfo_loop.sv : estimator intervals, gain-1 load, gear and tracking
// =============================================================================

module ib_cfo_loop
  import ib_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Input word and its settings
  input logic             i_valid,
  input logic             i_freeze,
  input logic [W_AVG-1:0] i_avg,
  input logic [      3:0] i_gain,
  input logic             i_gear,
  input logic             i_fine_on,

  // Restart events, the CFO run level and the keep decision
  input logic i_singular,
  input logic i_acq_restart,
  input logic i_lock_loss,
  input logic i_cfo_run,
  input logic i_keep,

  // NCO frequency and the combined estimate
  input logic signed [W_FREQ-1:0]             i_freq,
  input logic                                 i_est_valid,
  input logic signed [W_FREQ-1:0]             i_est,
  input logic        [  NPOL-1:0][W_FREQ-1:0] i_est_pol,

  // Tags of the input word
  output logic                     o_first,
  output logic                     o_last,
  output logic                     o_acq_word,
  output logic                     o_nco_kept,
  output logic                     o_start,
  output logic                     o_apply,
  output logic                     o_apply_step,
  output logic signed [W_FREQ-1:0] o_target,
  output logic                     o_track,
  output logic                     o_load_due
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_DIFF = W_FREQ + 1;

  typedef logic signed [W_FREQ-1:0] freq_t;
  typedef logic signed [W_DIFF-1:0] diff_t;

  localparam diff_t STEP_MAX = diff_t'({1'b0, {(W_FREQ - 1) {1'b1}}});
  localparam diff_t STEP_MIN = -STEP_MAX - 1'b1;

  // ---------------------------------------------------------------------------
  // Restart and start requests
  // ---------------------------------------------------------------------------
  // A word in the clock of a pulse still belongs to the old interval, so each
  // request waits in a register for the next word. The start is armed until
  // a word arrives with the CFO run level high. A loss of lock is held until
  // the restart that follows it, whose word then keeps the NCO.
  logic acq_pending_r;
  logic arm_r;
  logic loss_r;
  logic acq_word;
  logic start_word;
  logic restart_word;

  assign acq_word   = i_valid && acq_pending_r;
  assign start_word = i_valid && i_cfo_run && arm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_pending_r <= 1'b0;
      arm_r         <= 1'b1;
      loss_r        <= 1'b0;
    end else begin
      acq_pending_r <= (acq_pending_r && !i_valid) || i_acq_restart;
      arm_r         <= (arm_r && !start_word) || !i_cfo_run || i_singular || i_acq_restart;
      loss_r        <= (loss_r && !acq_word) || i_lock_loss;
    end
  end

  assign restart_word = acq_word || start_word;
  assign o_acq_word   = acq_word;
  assign o_nco_kept   = acq_word && loss_r;
  assign o_start      = start_word;

  // ---------------------------------------------------------------------------
  // Interval counter
  // ---------------------------------------------------------------------------
  logic [W_INDEX-1:0] index_r;
  logic [  W_AVG-1:0] length_log2_r;
  logic [  W_AVG-1:0] word_log2;
  logic [W_INDEX-1:0] last_index;
  logic               has_previous_r;
  logic               first;
  logic               last;

  assign word_log2  = (i_avg < W_AVG'(AVG_MIN)) ? W_AVG'(AVG_MIN) : i_avg;
  assign last_index = W_INDEX'((32'd1 << length_log2_r) - 1);
  assign first      = restart_word || (index_r == '0);
  assign last       = !first && (index_r == last_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r        <= '0;
      length_log2_r  <= W_AVG'(AVG_MIN);
      has_previous_r <= 1'b0;
    end else if (i_valid) begin
      if (first) begin
        length_log2_r <= word_log2;
      end
      if (restart_word) begin
        index_r        <= W_INDEX'(1);
        has_previous_r <= 1'b0;
      end else if (last) begin
        index_r        <= '0;
        has_previous_r <= 1'b1;
      end else begin
        index_r <= index_r + 1'b1;
      end
    end
  end

  assign o_first = i_valid && first;
  assign o_last  = i_valid && last;

  // ---------------------------------------------------------------------------
  // Estimate and difference
  // ---------------------------------------------------------------------------
  // The difference is registered on every clock. The estimate reaches est_r
  // at least one clock ahead of an update word, so diff_r holds E - F at the
  // update word. A phase-search step taken by the word just before it is
  // missing from F there, which is far below one estimate's error. This keeps
  // the subtract and the add of the update in separate stages.
  freq_t est_r;
  logic  est_new_r;
  diff_t diff_r;
  logic  update;
  logic  held;

  assign update = i_valid && last && has_previous_r;
  assign held   = i_freeze || !i_cfo_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      est_r     <= '0;
      est_new_r <= 1'b0;
    end else begin
      if (i_est_valid) begin
        est_r <= i_est;
      end
      est_new_r <= i_est_valid || (est_new_r && !update);
    end
  end

  always_ff @(posedge i_clk) begin
    diff_r <= diff_t'(est_r) - diff_t'(i_freq);
  end

  // ---------------------------------------------------------------------------
  // Guard on the gain-1 load
  // ---------------------------------------------------------------------------
  // The per-polarization estimates are registered by the estimator and held
  // until the next one, so the gap and the comparison follow them in two
  // stages and are ready with diff_r. The gap wraps modulo 1/4 turn per
  // symbol on purpose: the fourth-power estimates are ambiguous by that much.
  typedef logic signed [W_GAP-1:0] gap_t;

  gap_t                     gap_r;
  gap_t                     limit;
  logic                     agree_r;
  logic       [W_GUARD-1:0] refused_r;
  loop_mode_e               mode_r;
  logic                     keep_on;
  logic                     load_kept;
  logic                     fallback;
  logic                     load_taken;
  logic                     load_refused;

  assign limit = gap_t'({1'b0, GUARD_LIMIT[length_log2_r]});

  always_ff @(posedge i_clk) begin
    gap_r   <= gap_t'(i_est_pol[0]) - gap_t'(i_est_pol[1]);
    agree_r <= (gap_r <= limit) && (gap_r >= -limit);
  end

  // The keep level of the phase search skips the load only while its term
  // runs, because without it a kept residual would be left to the tracking
  assign keep_on = i_keep && i_fine_on;
  assign fallback = (refused_r == W_GUARD'(GUARD_WAIT));
  assign load_kept = update && !held && (mode_r == LOOP_LOAD) && keep_on;
  assign load_taken = update && !held && (mode_r == LOOP_LOAD) && !keep_on && (agree_r || fallback);
  assign load_refused = update && !held && (mode_r == LOOP_LOAD) && !keep_on
                     && !agree_r && !fallback;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refused_r <= '0;
    end else if (i_valid) begin
      if (restart_word) begin
        refused_r <= '0;
      end else if (load_refused) begin
        refused_r <= refused_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gear
  // ---------------------------------------------------------------------------
  // Update n after the load steps by 2^-G with G the bit length of n, which
  // follows the running mean of the estimates. The shift of the next update
  // and its count are registered, so only a compare with GAIN and a select
  // sit ahead of the step shifter.
  typedef logic [W_GEAR-1:0] gear_count_t;

  logic              gear_r;
  gear_count_t       gear_count_r;
  logic        [3:0] gear_shift_r;
  logic              track_update;
  logic              gear_step;
  logic        [3:0] shift;

  assign track_update = update && !held && (mode_r == LOOP_TRACK);
  assign gear_step    = gear_r && !keep_on && (gear_shift_r < i_gain);
  assign shift        = gear_step ? gear_shift_r : i_gain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gear_r       <= 1'b0;
      gear_count_r <= gear_count_t'(1);
      gear_shift_r <= 4'd1;
    end else if (i_valid) begin
      if (restart_word) begin
        gear_r <= 1'b0;
      end else if (load_taken) begin
        gear_r       <= i_gear && (i_gain >= 4'd2);
        gear_count_r <= gear_count_t'(1);
        gear_shift_r <= 4'd1;
      end else if (track_update && gear_r) begin
        gear_r       <= gear_step;
        gear_count_r <= gear_count_r + 1'b1;
        if ((gear_count_r & (gear_count_r + 1'b1)) == '0) begin
          gear_shift_r <= gear_shift_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode and target
  // ---------------------------------------------------------------------------
  // A tracking target is kept as a step and added to the frequency that the
  // NCO holds at the application word, so steps of the phase-search term
  // taken in between are kept.
  freq_t target_r;
  logic  target_valid_r;
  logic  target_step_r;
  diff_t step;
  freq_t track;

  assign step = diff_r >>> shift;
  assign track = (step > STEP_MAX) ? freq_t'(STEP_MAX)
               : (step < STEP_MIN) ? freq_t'(STEP_MIN) : freq_t'(step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= LOOP_HOLD;
      target_r       <= '0;
      target_valid_r <= 1'b0;
      target_step_r  <= 1'b0;
    end else if (i_valid) begin
      if (restart_word) begin
        target_valid_r <= 1'b0;
        if (start_word) begin
          mode_r <= LOOP_LOAD;
        end else if (acq_word) begin
          mode_r <= LOOP_HOLD;
        end
      end else if (load_kept) begin
        mode_r         <= LOOP_TRACK;
        target_valid_r <= 1'b0;
      end else if (load_taken) begin
        mode_r         <= LOOP_TRACK;
        target_r       <= est_r;
        target_valid_r <= 1'b1;
        target_step_r  <= 1'b0;
      end else if (track_update) begin
        target_r       <= track;
        target_valid_r <= 1'b1;
        target_step_r  <= 1'b1;
      end else begin
        target_valid_r <= 1'b0;
      end
    end
  end

  assign o_apply      = i_valid && target_valid_r && !restart_word;
  assign o_apply_step = target_step_r;
  assign o_target     = target_r;
  assign o_track      = (mode_r == LOOP_TRACK);

  // ---------------------------------------------------------------------------
  // Load still due
  // ---------------------------------------------------------------------------
  // From the arming of a start until its update word takes or skips the
  // gain-1 load. A frozen loop and a keep level that would skip the load
  // leave nothing due.
  logic load_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_due_r <= 1'b0;
    end else begin
      load_due_r <= !i_freeze && !keep_on && (arm_r || mode_r != LOOP_TRACK);
    end
  end

  assign o_load_due = load_due_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Interval and loop state move only with a word
  a_word_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_valid
  ) |-> $stable(
      {index_r, length_log2_r, has_previous_r, mode_r, target_r, target_valid_r}
  ));

  // A waiting target meets the first word of the next interval
  a_apply_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && target_valid_r |-> first);

  // The estimate of the previous interval is ready at every update word
  a_est_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> est_new_r && $stable(est_r));

  // A tracking step moves the frequency toward the estimate, never past it
  a_step_toward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update && !held && (mode_r == LOOP_TRACK) && !restart_word |=>
      ((target_r >= 0) && (diff_t'(target_r) <= $past(
      diff_r
  ))) || ((target_r <= 0) && (diff_t'(target_r) >= $past(
      diff_r
  ))));

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= last_index);

  // A refused load keeps the mode and sets no target, and the count stops at the fallback
  a_guard_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_refused && !restart_word |=> (mode_r == LOOP_LOAD) && !target_valid_r);

  a_guard_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refused_r <= W_GUARD'(GUARD_WAIT));

  // Every move to track is a load on agreement or after the full wait, or a kept NCO
  a_guard_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !restart_word && (mode_r == LOOP_LOAD) ##1 (mode_r == LOOP_TRACK)
    |-> $past(
      agree_r
  ) || ($past(
      refused_r
  ) == W_GUARD'(GUARD_WAIT)) || $past(
      keep_on
  ));

  // No gain-1 load while the phase search keeps the NCO
  a_keep_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_kept && !restart_word |=> !target_valid_r && (mode_r == LOOP_TRACK) && !gear_r);

  // The gear shift stays below GAIN while it runs, and a keep level ends it
  a_gear_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_update && gear_step |-> (shift >= 4'd1) && (shift < i_gain));

  a_gear_keep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    track_update && keep_on && !restart_word |=> !gear_r);

  // The start request is taken only by a word with the run level high
  a_start_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_word |-> i_cfo_run && i_valid);
`endif

endmodule
