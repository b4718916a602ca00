// =============================================================================
// ib_tr.sv : timing recovery, interpolator and symbol gearbox
// =============================================================================

module ib_tr
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_tr_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_dp_rst_n,

  input logic                    i_valid,
  input ce_t   [NPOL-1:0][P-1:0] i_data,
  input side_t                   i_side,

  // Weighted spectrum for the detector
  input logic                   i_spec_valid,
  input cd_t  [NPOL-1:0][N-1:0] i_spec,

  // Pending settings from the register side
  input tr_cfg_t i_cfg,
  input logic    i_epoch,

  // Acquisition control
  input acq_ctl_t i_acq,

  output logic                            o_valid,
  output cinterp_t [NPOL-1:0][S-1:0][1:0] o_data,
  output side_t                           o_side,
  output satword_t                        o_sat,
  output tr_sts_t                         o_sts
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Chip reset or datapath reset from the register side
  logic rst_n;

  assign rst_n = i_rst_n && i_dp_rst_n;

  if (LATENCY > LAT_TR) begin : g_latency_check
    $error("ib_tr latency exceeds its budget");
  end

  if (!build_ok()) begin : g_build_check
    $error("build parameters out of range");
  end

  if (hist_words(TAPS + RANGE, P) > 2) begin : g_history_check
    $error("interpolator span exceeds the two-word history");
  end

  // ---------------------------------------------------------------------------
  // Active settings
  // ---------------------------------------------------------------------------
  tr_cfg_t cfg_r;
  logic    epoch_r;
  logic    cfg_load;

  assign cfg_load = i_valid && (i_side.epoch != epoch_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_epoch;
    end else if (cfg_load) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_side.epoch;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid, side and count pipeline, stages 1 to 8
  // ---------------------------------------------------------------------------
  localparam int NPIPE = 1 + LANE_STAGES;
  localparam int ST_GB = NPIPE - 1;

  logic  [ NPIPE-1:0]             valid_r;
  logic  [ NPIPE-1:0]             load;
  side_t [ NPIPE-1:0]             side_r;
  logic  [ NPIPE-1:1][W_LANE-1:0] count_r;
  logic  [W_LANE-1:0]             count;

  // Nothing loads while in reset, so the first clock after power-up moves no
  // stage whatever the state of the valid pipeline
  assign load = rst_n ? {valid_r[NPIPE-2:0], i_valid} : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      side_r  <= '0;
      count_r <= '0;
    end else begin
      valid_r <= load;
      for (int d = 0; d < NPIPE; d++) begin
        if (load[d]) begin
          side_r[d] <= (d == 0) ? i_side : side_r[(d>0)?d-1 : 0];
        end
      end

      // The NCO count leaves the NCO as a stage 1 register
      for (int d = 1; d < NPIPE; d++) begin
        if (load[d]) begin
          count_r[d] <= (d == 1) ? count : count_r[(d>1)?d-1 : 1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Restart and hold of the loop
  // ---------------------------------------------------------------------------
  logic restart_r;
  logic preset;
  logic hold;

  // A restart waits for the next word, which reloads the NCO
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      restart_r <= 1'b0;
    end else if (i_acq.restart) begin
      restart_r <= 1'b1;
    end else if (i_valid) begin
      restart_r <= 1'b0;
    end
  end

  assign preset = cfg_load && i_cfg.preset;
  assign hold   = (cfg_load ? i_cfg.freeze : cfg_r.freeze) || !i_acq.run;

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  logic        [   LANES-1:0][  RANGE-1:0] sel;
  logic        [   LANES-1:0][  RANGE-1:0] sel_half;
  logic        [   LANES-1:0][MU_BITS-1:0] mu;
  logic        [   LANES-1:0][MU_BITS-1:0] mu_half;
  logic        [W_PERIOD-1:0]              period;
  logic        [W_PERIOD-1:0]              period_base;
  logic        [     W_U-1:0]              position;
  logic signed [ W_DELTA-1:0]              delta;

  ib_tr_nco u_nco (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_valid       (i_valid),
    .i_take        (preset),
    .i_restart     (restart_r),
    .i_period      (i_cfg.period),
    .i_phase       (i_cfg.phase),
    .i_phase_active(cfg_r.phase),
    .i_delta       (delta),
    .o_position    (position),
    .o_period_base (period_base),
    .o_count       (count),
    .o_sel         (sel),
    .o_sel_half    (sel_half),
    .o_mu          (mu),
    .o_mu_half     (mu_half),
    .o_period      (period)
  );

  // ---------------------------------------------------------------------------
  // History of the previous and current word
  // ---------------------------------------------------------------------------
  ce_t [NPOL-1:0][2*P-1:0] history_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int i = 0; i < 2 * P; i++) begin
          history_r[p][i] <= '0;
        end
      end
    end else if (i_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        history_r[p] <= {i_data[p], history_r[p][2*P-1:P]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolator lanes
  // ---------------------------------------------------------------------------
  tr_sym_t [LANES-1:0] lane_sym;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    ce_t      [  NPOL-1:0][WINDOW-1:0] window;
    cinterp_t [  NPOL-1:0][       1:0] data;
    logic     [W_CLIP-1:0]             clip;

    // Window elements beyond the history are never selected by a symbol
    for (genvar p = 0; p < NPOL; p++) begin : g_pol
      for (genvar k = 0; k < WINDOW; k++) begin : g_tap
        if (window_index(i, k) >= 0) begin : g_in
          assign window[p][k] = history_r[p][window_index(i, k)];
        end else begin : g_out
          assign window[p][k] = '0;
        end
      end
    end

    ib_tr_lane u_lane (
      .i_clk     (i_clk),
      .i_load    (load[1+:LANE_STAGES]),
      .i_window  (window),
      .i_sel     (sel[i]),
      .i_sel_half(sel_half[i]),
      .i_mu      (mu[i]),
      .i_mu_half (mu_half[i]),
      .o_data    (data),
      .o_clip    (clip)
    );

    assign lane_sym[i].side = side_r[ST_GB];
    assign lane_sym[i].clip = clip;
    assign lane_sym[i].data = data;
  end

  // ---------------------------------------------------------------------------
  // Gearbox, stage 9
  // ---------------------------------------------------------------------------
  logic            gb_valid;
  tr_sym_t [S-1:0] gb_sym;
  logic            drop;
  logic    [  7:0] drop_count;

  ib_tr_gearbox u_gearbox (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_valid     (valid_r[ST_GB]),
    .i_count     (count_r[ST_GB]),
    .i_sym       (lane_sym),
    .o_valid     (gb_valid),
    .o_sym       (gb_sym),
    .o_drop      (drop),
    .o_drop_count(drop_count)
  );

  // ---------------------------------------------------------------------------
  // Output stages 10 and 11 with the clip count
  // ---------------------------------------------------------------------------
  localparam int W_SATSUM = $clog2(8 * S + 1) + 1;

  logic        [         1:0]                       out_valid_r;
  logic        [         1:0]                       out_load;
  side_t       [         1:0]                       out_side_r;
  cinterp_t    [         1:0][NPOL-1:0][S-1:0][1:0] out_data_r;
  logic signed [       S-1:0][W_CLIP:0]             clip_term;
  logic signed [W_SATSUM-1:0]                       clip_total;

  assign out_load = rst_n ? {out_valid_r[0], gb_valid} : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_valid_r <= '0;
      out_side_r  <= '0;
    end else begin
      out_valid_r <= out_load;
      if (out_load[0]) out_side_r[0] <= gb_sym[S-1].side;
      if (out_load[1]) out_side_r[1] <= out_side_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load[0]) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          out_data_r[0][p][s] <= gb_sym[s].data[p];
        end
      end
    end
    if (out_load[1]) begin
      out_data_r[1] <= out_data_r[0];
    end
  end

  always_comb begin
    for (int s = 0; s < S; s++) begin
      clip_term[s] = {1'b0, gb_sym[s].clip};
    end
  end

  ib_tr_sum #(
    .NTERM (S),
    .W_IN  (W_CLIP + 1),
    .W_OUT (W_SATSUM),
    .GROUP (SAT_GROUP),
    .STAGES(2)
  ) u_clip_sum (
    .i_clk (i_clk),
    .i_load(out_load),
    .i_term(clip_term),
    .o_sum (clip_total)
  );

  // ---------------------------------------------------------------------------
  // Detector and tone angle
  // ---------------------------------------------------------------------------
  logic                      tone_valid;
  logic        [       31:0] tone;
  logic                      angle_valid;
  logic signed [W_ANGLE-1:0] angle;
  logic                      angle_empty;

  ib_tr_ted u_ted (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_valid     (i_spec_valid),
    .i_spec      (i_spec),
    .i_bin_lo    (cfg_r.bin_lo),
    .i_bin_hi    (cfg_r.bin_hi),
    .o_tone_valid(tone_valid),
    .o_tone      (tone)
  );

  ib_tr_angle u_angle (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_valid(tone_valid),
    .i_re   (tone[TONE_BITS-1:0]),
    .i_im   (tone[2*TONE_BITS-1:TONE_BITS]),
    .o_valid(angle_valid),
    .o_angle(angle),
    .o_empty(angle_empty)
  );

  // ---------------------------------------------------------------------------
  // Loop filter
  // ---------------------------------------------------------------------------
  ib_tr_loop u_loop (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_angle_valid(angle_valid),
    .i_angle      (angle),
    .i_angle_empty(angle_empty),
    .i_valid      (i_valid),
    .i_load       (preset || restart_r),
    .i_hold       (hold),
    .i_position   (position),
    .i_kp         (cfg_r.kp),
    .i_ki         (cfg_r.ki),
    .i_track      (&i_acq.lock),
    .i_period_base(period_base),
    .o_delta      (delta)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_valid = out_valid_r[1];
  assign o_data  = out_data_r[1];
  assign o_side  = out_side_r[1];
  assign o_sat   = satword_t'(clip_total);

  always_comb begin
    o_sts            = '0;
    o_sts.drop       = drop;
    o_sts.drop_count = drop_count;
    o_sts.period     = period;
    o_sts.tone_valid = tone_valid;
    o_sts.tone       = tone;
  end

  // The active period and preset bit act only through the pending copy at a
  // load, and the other acquisition bits are for other units
  logic unused_cfg;
  assign unused_cfg = ^{cfg_r.preset, cfg_r.period, i_acq.lock_loss, i_acq.eq_run, i_acq.cfo_run};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [LATENCY:0] run_r;

  always_ff @(posedge i_clk) begin
    run_r <= {run_r[LATENCY-1:0], rst_n};
  end

  // Settings change only with the first word of a new epoch
  a_cfg_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cfg_load
  ) |-> $stable(
      cfg_r
  ) && $stable(
      epoch_r
  ));

  // A load holds the base period for the loop delay
  int words_since_load;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      words_since_load <= LOOP_DELAY;
    end else if (i_valid) begin
      if (preset || restart_r) begin
        words_since_load <= 1;
      end else if (words_since_load < LOOP_DELAY) begin
        words_since_load <= words_since_load + 1;
      end
    end
  end

  a_load_delay :
  assert property (@(posedge i_clk) disable iff (!rst_n)
    i_valid && !preset && !restart_r && (words_since_load < LOOP_DELAY) |-> u_nco.loop_offset_r == '0);

  // Drop pulse carries a count, and none without a pulse
  a_drop :
  assert property (@(posedge i_clk) disable iff (!rst_n) (o_sts.drop == (o_sts.drop_count != 0)));

  // Clip count of a word is bounded by its components
  a_sat :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid |-> o_sat <= satword_t'(8 * S));

  // No unknown value leaves with a valid word
  a_known :
  assert property (@(posedge i_clk) disable iff (!rst_n) (&run_r) && o_valid |-> !$isunknown(
      {o_data, o_side, o_sat}
  ));

  a_known_sts :
  assert property (@(posedge i_clk) disable iff (!rst_n) (&run_r) |-> !$isunknown(o_sts));
`endif

endmodule
