// =============================================================================
// ib_cfo_loop.sv : estimator intervals, gain-1 load and tracking
// =============================================================================

module ib_cfo_loop
  import ib_pkg::*;
  import ib_cfo_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,

  // Input word and its settings
  input  logic                       i_valid,
  input  logic                       i_freeze,
  input  logic [W_AVG-1:0]           i_avg,
  input  logic [3:0]                 i_gain,
  input  logic                       i_preset_word,

  // Restart events and the sequencer run
  input  logic                       i_cma_met,
  input  logic                       i_singular,
  input  logic                       i_acq_restart,
  input  logic                       i_run,

  // NCO frequency and the combined estimate
  input  logic signed [W_FREQ-1:0]   i_freq,
  input  logic                       i_est_valid,
  input  logic signed [W_FREQ-1:0]   i_est,
  input  logic [NPOL-1:0][W_FREQ-1:0] i_est_pol,

  // Tags of the input word
  output logic                       o_first,
  output logic                       o_last,
  output logic                       o_acq_word,
  output logic                       o_apply,
  output logic                       o_apply_step,
  output logic signed [W_FREQ-1:0]   o_target,
  output logic                       o_track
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
  // Restart requests
  // ---------------------------------------------------------------------------
  // A word in the clock of a pulse still belongs to the old interval, so the
  // request waits in a register for the next word. A sequencer restart cancels
  // an equalizer request ahead of it, so the load waits for the next one.
  logic restart_pending_r;
  logic acq_pending_r;
  logic load_pending_r;
  logic eq_pulse;
  logic restart_word;

  assign eq_pulse = i_cma_met || i_singular;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_pending_r <= 1'b0;
      acq_pending_r     <= 1'b0;
      load_pending_r    <= 1'b0;
    end else begin
      restart_pending_r <= (restart_pending_r && !i_valid) || eq_pulse || i_acq_restart;
      acq_pending_r     <= (acq_pending_r && !i_valid) || i_acq_restart;
      load_pending_r    <= ((load_pending_r && !i_valid) || eq_pulse) && !i_acq_restart;
    end
  end

  assign restart_word = i_valid && (restart_pending_r || i_preset_word);
  assign o_acq_word   = i_valid && acq_pending_r;

  // ---------------------------------------------------------------------------
  // Interval counter
  // ---------------------------------------------------------------------------
  logic [W_INDEX-1:0] index_r;
  logic [W_AVG-1:0]   length_log2_r;
  logic [W_AVG-1:0]   word_log2;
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
  assign held   = i_freeze || !i_run;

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

  gap_t               gap_r;
  gap_t               limit;
  logic               agree_r;
  logic [W_GUARD-1:0] refused_r;
  loop_mode_e         mode_r;
  logic               fallback;
  logic               load_taken;
  logic               load_refused;

  assign limit = gap_t'({1'b0, GUARD_LIMIT[length_log2_r]});

  always_ff @(posedge i_clk) begin
    gap_r   <= gap_t'(i_est_pol[0]) - gap_t'(i_est_pol[1]);
    agree_r <= (gap_r <= limit) && (gap_r >= -limit);
  end

  assign fallback     = (refused_r == W_GUARD'(GUARD_WAIT));
  assign load_taken   = update && !held && (mode_r == LOOP_LOAD) && (agree_r || fallback);
  assign load_refused = update && !held && (mode_r == LOOP_LOAD) && !agree_r && !fallback;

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
  // Mode and target
  // ---------------------------------------------------------------------------
  // A tracking target is kept as a step and added to the frequency that the
  // NCO holds at the application word, so steps of the phase-search term
  // taken in between are kept.
  freq_t      target_r;
  logic       target_valid_r;
  logic       target_step_r;
  diff_t      step;
  freq_t      track;

  assign step  = diff_r >>> i_gain;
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
        if (load_pending_r) begin
          mode_r <= LOOP_LOAD;
        end else if (acq_pending_r) begin
          mode_r <= LOOP_HOLD;
        end
      end else if (load_taken) begin
        mode_r         <= LOOP_TRACK;
        target_r       <= est_r;
        target_valid_r <= 1'b1;
        target_step_r  <= 1'b0;
      end else if (update && !held && (mode_r == LOOP_TRACK)) begin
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
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Interval and loop state move only with a word
  a_word_only: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(i_valid) |-> $stable({index_r, length_log2_r, has_previous_r, mode_r,
                                                   target_r, target_valid_r}));

  // A waiting target meets the first word of the next interval
  a_apply_first: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && target_valid_r |-> first);

  // The estimate of the previous interval is ready at every update word
  a_est_ready: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update |-> est_new_r && $stable(est_r));

  // A tracking step moves the frequency toward the estimate, never past it
  a_step_toward: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update && !held && (mode_r == LOOP_TRACK) && !restart_word |=>
      ((target_r >= 0) && (diff_t'(target_r) <= $past(diff_r)))
   || ((target_r <= 0) && (diff_t'(target_r) >= $past(diff_r))));

  a_index_range: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    index_r <= last_index);

  // A refused load keeps the mode and sets no target, and the count stops at the fallback
  a_guard_wait: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_refused && !restart_word |=> (mode_r == LOOP_LOAD) && !target_valid_r);

  a_guard_count: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    refused_r <= W_GUARD'(GUARD_WAIT));

  // Every gain-1 load is taken on agreement or after the full wait
  a_guard_load: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !restart_word && (mode_r == LOOP_LOAD) ##1 (mode_r == LOOP_TRACK)
    |-> $past(agree_r) || ($past(refused_r) == W_GUARD'(GUARD_WAIT)));
`endif

endmodule
