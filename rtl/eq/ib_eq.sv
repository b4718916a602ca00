// =============================================================================
// ib_eq.sv : 2x2 butterfly equalizer, T/2-spaced taps
// =============================================================================

module ib_eq
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,

  input  logic                            i_valid,
  input  ce_t      [NPOL-1:0][S-1:0][1:0] i_data,
  input  side_t                           i_side,

  // Pending settings and tap window from the register side
  input  eq_cfg_t                         i_cfg,
  input  logic                            i_epoch,
  input  eq_taps_t                        i_taps,

  output logic                            o_valid,
  output csym_t    [NPOL-1:0][S-1:0]      o_data,
  output side_t                           o_side,
  output satword_t                        o_sat,
  output eq_taps_t                        o_taps,
  output eq_sts_t                         o_sts
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int LATENCY    = 6;
  localparam int NFILTER    = 2 * NPOL;
  localparam int CENTRE     = (EQ_TAPS - 1) / 2;
  localparam int DELAY      = (EQ_TAPS - 1) / 4;    // symbols
  localparam int SPAN       = CENTRE + 1;           // symbols
  localparam int HIST_WORDS = hist_words(SPAN, S);
  localparam int WORD       = 2 * S;                // samples per word
  localparam int TAIL       = 2 * DELAY + CENTRE;   // past samples read
  localparam int WINDOW     = TAIL + WORD;
  localparam int SHIFT      = W_TAP - 2 - (W_SYM - WE);
  localparam int NFLAG      = 2 * NPOL * S;

  localparam logic [W_TAP-1:0] TAP_ONE = W_TAP'(1) << (W_TAP - 2);

  typedef logic [1:0][W_TAP-1:0] tap_t;

  if (LATENCY > LAT_EQ) begin : g_latency_check
    $error("ib_eq latency exceeds its budget");
  end

  if (TAIL > (HIST_WORDS - 1) * WORD || 2 * DELAY + 1 < CENTRE) begin : g_history_check
    $error("equalizer history does not cover the tap span");
  end

  if (!build_ok()) begin : g_build_check
    $error("build parameters out of range");
  end

  // ---------------------------------------------------------------------------
  // Valid and side pipeline
  // ---------------------------------------------------------------------------
  logic  [LATENCY-1:0] valid_r;
  side_t [LATENCY-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  // Active settings and taps
  // ---------------------------------------------------------------------------
  // The taps change at the input edge of the first word of a new epoch, so
  // every symbol of that word is formed with the new taps.
  eq_cfg_t cfg_r;
  logic    epoch_r;
  logic    load;
  tap_t    spike       [NFILTER][EQ_TAPS];
  tap_t    window_taps [NFILTER][EQ_TAPS];
  tap_t    taps_r      [NFILTER][EQ_TAPS];

  assign load = i_valid && (i_side.epoch != epoch_r);

  always_comb begin
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        spike[f][t]       = '0;
        window_taps[f][t] = i_taps[f][t];
      end
    end
    spike[0][CENTRE][0]         = TAP_ONE;
    spike[NFILTER-1][CENTRE][0] = TAP_ONE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_epoch;
      taps_r  <= i_cfg.load_taps ? window_taps : spike;
    end else if (load) begin
      cfg_r   <= i_cfg;
      epoch_r <= i_side.epoch;
      if (i_cfg.load_taps) begin
        taps_r <= window_taps;
      end
    end
  end

  always_comb begin
    o_taps = '0;
    for (int f = 0; f < NFILTER; f++) begin
      for (int t = 0; t < EQ_TAPS; t++) begin
        o_taps[f][t] = taps_r[f][t];
      end
    end
  end

  // Error and signal power belong to the adaptive loop and read zero here
  always_comb begin
    o_sts      = '0;
    o_sts.mode = cfg_r.mode;
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_r.freeze, cfg_r.load_taps, cfg_r.mu_cma, cfg_r.mu_rde, cfg_r.leak,
                        cfg_r.sing_k, cfg_r.switch_words, cfg_r.switch_err, cfg_r.cma_r2,
                        cfg_r.rde_r2, cfg_r.sing_thr, i_taps};

  // ---------------------------------------------------------------------------
  // Sample window
  // ---------------------------------------------------------------------------
  // Window sample 0 is the oldest. The current word fills TAIL onwards and the
  // history keeps the last TAIL samples of earlier valid words.
  ce_t current_r [NPOL][WORD];
  ce_t history_r [NPOL][TAIL];
  ce_t window    [NPOL][WINDOW];

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      for (int j = 0; j < TAIL; j++) begin
        window[p][j] = history_r[p][j];
      end
      for (int j = 0; j < WORD; j++) begin
        window[p][TAIL+j] = current_r[p][j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int j = 0; j < WORD; j++) begin
          current_r[p][j] <= '0;
        end
        for (int j = 0; j < TAIL; j++) begin
          history_r[p][j] <= '0;
        end
      end
    end else if (i_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        for (int s = 0; s < S; s++) begin
          current_r[p][2*s]   <= i_data[p][s][0];
          current_r[p][2*s+1] <= i_data[p][s][1];
        end
        for (int j = 0; j < TAIL; j++) begin
          history_r[p][j] <= window[p][WORD+j];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Lane s forms symbol s - DELAY of the word, whose on-time sample sits at
  // window index TAIL + 2 (s - DELAY). Tap t multiplies the sample CENTRE - t
  // half-symbols after it.
  csym_t [NPOL-1:0][S-1:0]      result;
  logic  [S-1:0][NPOL-1:0][1:0] clip;

  for (genvar s = 0; s < S; s++) begin : g_lane
    ce_t              samples [NPOL][EQ_TAPS];
    csym_t [NPOL-1:0] lane_data;

    for (genvar p = 0; p < NPOL; p++) begin : g_pol
      for (genvar t = 0; t < EQ_TAPS; t++) begin : g_tap
        assign samples[p][t] = window[p][TAIL+2*(s-DELAY)+CENTRE-t];
      end
      assign result[p][s] = lane_data[p];
    end

    ib_eq_lane #(
      .TAPS  (EQ_TAPS),
      .SHIFT (SHIFT)
    ) u_lane (
      .i_clk          (i_clk),
      .i_load_product (valid_r[0]),
      .i_load_group   (valid_r[1]),
      .i_load_block   (valid_r[2]),
      .i_load_result  (valid_r[3]),
      .i_samples      (samples),
      .i_taps         (taps_r),
      .o_data         (lane_data),
      .o_clip         (clip[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Output stage and clip count
  // ---------------------------------------------------------------------------
  csym_t    [NPOL-1:0][S-1:0] out_data_r;
  satword_t                   clip_count;
  satword_t                   out_sat_r;

  ib_cdc_satsum #(
    .NFLAG (NFLAG)
  ) u_satsum (
    .i_flag  (clip),
    .o_count (clip_count)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[LATENCY-2]) begin
      out_data_r <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  logic [LATENCY:0]                  run_r;
  ce_t  [NPOL-1:0][WINDOW-1:0]       window_flat;

  always_ff @(posedge i_clk) begin
    run_r <= {run_r[LATENCY-1:0], i_rst_n};
  end

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      for (int j = 0; j < WINDOW; j++) begin
        window_flat[p][j] = window[p][j];
      end
    end
  end

  // Valid pipeline and side travel
  a_valid: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (&run_r) |-> (o_valid == $past(i_valid, LATENCY)));

  a_side: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_side == $past(i_side, LATENCY)));

  // History moves only with a valid word and starts from zero
  a_history_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(i_valid) |-> $stable(window_flat));

  a_history_reset: assert property (@(posedge i_clk)
    !i_rst_n |=> !(|window_flat));

  // Taps change only on a load
  a_taps_hold: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$past(load) |-> $stable(o_taps));

  // No unknown value leaves with a valid word
  a_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> !$isunknown({o_data, o_side, o_sat}));

  a_known_taps: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !$isunknown(o_taps));
`endif

endmodule
