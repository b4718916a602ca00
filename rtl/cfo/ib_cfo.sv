// =============================================================================
// ib_cfo.sv : carrier frequency offset removal, shared NCO
// =============================================================================

module ib_cfo
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_dp_rst_n,

  input logic                    i_valid,
  input csym_t [NPOL-1:0][S-1:0] i_data,
  input side_t                   i_side,

  // Pending settings from the register side
  input cfo_cfg_t i_cfg,
  input logic     i_epoch,

  // Restart events from the equalizer and the sequencer
  input logic     i_cma_met,
  input logic     i_singular,
  input acq_ctl_t i_acq,

  // Segment-end phases from the phase search
  input ib_cpr_pkg::cpr_phase_t i_phase,

  output logic                       o_valid,
  output csym_t    [NPOL-1:0][S-1:0] o_data,
  output side_t                      o_side,
  output satword_t                   o_sat,
  output cfo_sts_t                   o_sts
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Chip reset or datapath reset from the register side
  logic rst_n;

  assign rst_n = i_rst_n && i_dp_rst_n;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 7;
  localparam int NFLAG = 2 * NPOL * S;

  typedef logic [W_PHASE-1:0] phase_t;

  if (LATENCY > LAT_CFO) begin : g_latency_check
    $error("ib_cfo latency exceeds its budget");
  end

  // ---------------------------------------------------------------------------
  // Valid and side pipeline
  // ---------------------------------------------------------------------------
  logic  [LATENCY-1:0] valid_r;
  side_t [LATENCY-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      side_r  <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      if (i_valid) begin
        side_r[0] <= i_side;
      end
      for (int d = 1; d < LATENCY; d++) begin
        if (valid_r[d-1]) begin
          side_r[d] <= side_r[d-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active settings
  // ---------------------------------------------------------------------------
  cfo_cfg_t cfg_r;
  logic     epoch_r;
  logic     load;
  cfo_cfg_t word_cfg;

  assign load     = i_valid && (i_side.epoch != epoch_r);
  assign word_cfg = load ? i_cfg : cfg_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_epoch;
    end else if (load) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_side.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  phase_t                  freq_r;
  logic                    word_first;
  logic                    word_last;
  logic                    acq_word;
  logic                    nco_kept;
  logic                    start_word;
  logic                    keep;
  logic                    apply;
  logic                    apply_step;
  phase_t                  target;
  logic                    track;
  logic                    load_due;
  logic                    est_valid;
  phase_t                  est_combined;
  logic   [NPOL-1:0][31:0] est;

  ib_cfo_loop u_loop (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_valid      (i_valid),
    .i_freeze     (word_cfg.freeze),
    .i_avg        (word_cfg.avg),
    .i_gain       (word_cfg.gain),
    .i_gear       (word_cfg.gear),
    .i_fine_on    (word_cfg.fine != '0),
    .i_singular   (i_singular),
    .i_acq_restart(i_acq.restart),
    .i_lock_loss  (i_acq.lock_loss),
    .i_cfo_run    (i_acq.cfo_run),
    .i_keep       (keep),
    .i_freq       (freq_r),
    .i_est_valid  (est_valid),
    .i_est        (est_combined),
    .i_est_pol    (est),
    .o_first      (word_first),
    .o_last       (word_last),
    .o_acq_word   (acq_word),
    .o_nco_kept   (nco_kept),
    .o_start      (start_word),
    .o_apply      (apply),
    .o_apply_step (apply_step),
    .o_target     (target),
    .o_track      (track),
    .o_load_due   (load_due)
  );

  // The start follows the CFO run level alone, so the CMA threshold, the
  // lock state and the other run levels are not used here
  logic unused_acq;
  assign unused_acq = ^{i_cma_met, i_acq.run, i_acq.lock, i_acq.eq_run};

  // ---------------------------------------------------------------------------
  // Phase-search term
  // ---------------------------------------------------------------------------
  logic   fine_enable;
  logic   fine_pending;
  phase_t fine_step;
  logic   nco_load;
  logic   fine_taken;

  assign fine_enable = track && (word_cfg.fine != '0) && !word_cfg.freeze && i_acq.cfo_run;
  assign nco_load    = i_valid && (acq_word || (apply && !apply_step));
  assign fine_taken  = i_valid && !acq_word && !apply && fine_pending && fine_enable;

  localparam int NSEG = ib_cpr_pkg::NSEG;
  localparam int W_PH = ib_cpr_pkg::W_PHASE_CPR;
  localparam int W_ADVANCE = W_PH + $clog2(NPOL * NSEG + 1);

  logic                                     diff_valid;
  logic [     NPOL-1:0][NSEG-1:0][W_PH-1:0] diff;
  logic [W_ADVANCE-1:0]                     advance;
  logic                                     accept;
  logic                                     fresh;

  ib_cfo_fine u_fine (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_valid        (i_valid),
    .i_phase        (i_phase),
    .i_shift        (cfg_r.fine),
    .i_shift_pending(i_cfg.fine),
    .i_shift_load   (load),
    .i_enable       (fine_enable),
    .i_nco_load     (nco_load),
    .i_start        (start_word),
    .i_taken        (fine_taken),
    .o_pending      (fine_pending),
    .o_step         (fine_step),
    .o_diff_valid   (diff_valid),
    .o_diff         (diff),
    .o_advance      (advance),
    .o_accept       (accept),
    .o_fresh        (fresh)
  );

  // ---------------------------------------------------------------------------
  // Keep decision
  // ---------------------------------------------------------------------------
  ib_cfo_keep #(
    .NSEG     (NSEG),
    .W_PH     (W_PH),
    .W_ADVANCE(W_ADVANCE)
  ) u_keep (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_diff_valid(diff_valid),
    .i_diff      (diff),
    .i_advance   (advance),
    .i_accept    (accept),
    .i_fresh     (fresh),
    .i_clear     (nco_load || start_word),
    .o_keep      (keep)
  );

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  // The frequency of a word applies to its own lanes and to the advance that
  // follows it. Tracking and phase-search steps share one saturating adder.
  localparam int W_FREQ_SUM = W_PHASE + 1;

  typedef logic signed [W_FREQ_SUM-1:0] freq_sum_t;

  localparam freq_sum_t LIMIT_HIGH = freq_sum_t'(FREQ_LIMIT);
  localparam freq_sum_t LIMIT_LOW = -freq_sum_t'(FREQ_LIMIT);

  phase_t    freq_nxt;
  phase_t    addend;
  freq_sum_t freq_sum;
  phase_t    freq_add;
  phase_t    phase_r;

  assign addend = apply ? target : fine_step;
  assign freq_sum = freq_sum_t'($signed(freq_r)) + freq_sum_t'($signed(addend));
  assign freq_add = (freq_sum > LIMIT_HIGH) ? phase_t'(LIMIT_HIGH)
                  : (freq_sum < LIMIT_LOW) ? phase_t'(LIMIT_LOW) : phase_t'(freq_sum);

  always_comb begin
    if (acq_word) begin
      freq_nxt = nco_kept ? freq_r : (word_cfg.preset ? word_cfg.freq : '0);
    end else if (apply && !apply_step) begin
      freq_nxt = target;
    end else if (apply || fine_taken) begin
      freq_nxt = freq_add;
    end else begin
      freq_nxt = freq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      freq_r <= i_cfg.preset ? i_cfg.freq : '0;
    end else if (i_valid) begin
      freq_r <= freq_nxt;
    end
  end

  // The phase advances one clock after the word, from the registered
  // frequency, which keeps the adder out of the multiply by S
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      phase_r <= '0;
    end else if (valid_r[0]) begin
      phase_r <= phase_r + phase_t'(S) * freq_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  csym_t [NPOL-1:0][S-1:0] in_data_r;
  logic                    in_first_r;
  logic                    in_last_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_data_r  <= i_data;
      in_first_r <= word_first;
      in_last_r  <= word_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimator
  // ---------------------------------------------------------------------------
  ib_cfo_est u_est (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_load        (valid_r[0]),
    .i_first       (in_first_r),
    .i_last        (in_last_r),
    .i_data        (in_data_r),
    .o_est_valid   (est_valid),
    .o_est         (est),
    .o_est_combined(est_combined)
  );

  assign o_sts.freq      = freq_r;
  assign o_sts.keep      = keep;
  assign o_sts.load_due  = load_due;
  assign o_sts.est_valid = est_valid;
  assign o_sts.est       = est;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  csym_t [NPOL-1:0][   S-1:0]      result;
  logic  [   S-1:0][NPOL-1:0][1:0] clip;

  for (genvar k = 0; k < S; k++) begin : g_lane
    phase_t            lane_phase;
    csym_t  [NPOL-1:0] lane_in;
    csym_t  [NPOL-1:0] lane_out;

    assign lane_phase = phase_r + phase_t'(k) * freq_r;

    for (genvar p = 0; p < NPOL; p++) begin : g_pol
      assign lane_in[p]   = in_data_r[p][k];
      assign result[p][k] = lane_out[p];
    end

    ib_cfo_lane u_lane (
      .i_clk         (i_clk),
      .i_load_index  (valid_r[0]),
      .i_load_phasor (valid_r[1]),
      .i_load_product(valid_r[2]),
      .i_load_result (valid_r[3]),
      .i_phase       (lane_phase),
      .i_data        (lane_in),
      .o_data        (lane_out),
      .o_clip        (clip[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Output stage and clip count
  // ---------------------------------------------------------------------------
  // The lane result is held one more clock so that the count of a wide word
  // has a stage of its own.
  csym_t    [NPOL-1:0][   S-1:0]      hold_data_r;
  logic     [   S-1:0][NPOL-1:0][1:0] hold_clip_r;
  csym_t    [NPOL-1:0][   S-1:0]      out_data_r;
  satword_t                           clip_count;
  satword_t                           out_sat_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[LATENCY-3]) begin
      hold_data_r <= result;
      hold_clip_r <= clip;
    end
  end

  ib_cdc_satsum #(
    .NFLAG(NFLAG)
  ) u_satsum (
    .i_flag (hold_clip_r),
    .o_count(clip_count)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[LATENCY-2]) begin
      out_data_r <= hold_data_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_sat_r <= '0;
    end else if (valid_r[LATENCY-2]) begin
      out_sat_r <= clip_count;
    end
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_data  = out_data_r;
  assign o_side  = side_r[LATENCY-1];
  assign o_sat   = out_sat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [LATENCY:0] run_r;

  always_ff @(posedge i_clk) begin
    run_r <= {run_r[LATENCY-1:0], rst_n};
  end

  // Valid pipeline and side travel
  a_valid :
  assert property (@(posedge i_clk) disable iff (!rst_n) (&run_r) |-> (o_valid == $past(
      i_valid, LATENCY
  )));

  a_side :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid |-> (o_side == $past(
      i_side, LATENCY
  )));

  // The NCO moves only with a valid word, by S times the word frequency
  a_freq_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      i_valid
  ) |-> $stable(
      freq_r
  ));

  a_phase_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      valid_r[0]
  ) |-> $stable(
      phase_r
  ));

  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      valid_r[0]
  ) |-> (phase_r == $past(
      phase_r
  ) + phase_t'(S) * $past(
      freq_r
  )));

  // A sum of the adder stays inside the limit
  a_freq_limit :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      i_valid && !nco_load && (apply || fine_taken)
  ) |-> ($signed(
      freq_r
  ) <= FREQ_LIMIT) && ($signed(
      freq_r
  ) >= -FREQ_LIMIT));

  // The preset reaches the NCO only at a restart word, never with a commit
  a_freq_source :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      acq_word || apply || fine_taken
  ) |-> $stable(
      freq_r
  ));

  a_phase_reset :
  assert property (@(posedge i_clk) !rst_n |=> (phase_r == '0));

  // No unknown value leaves with a valid word
  a_known :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid |-> !$isunknown(
      {o_data, o_side, o_sat}
  ));

  a_known_sts :
  assert property (@(posedge i_clk) disable iff (!rst_n) !$isunknown(o_sts));
`endif

endmodule
