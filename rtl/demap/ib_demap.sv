// =============================================================================
// ib_demap.sv : 16-QAM decisions and max-log LLRs
// =============================================================================

module ib_demap
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_dp_rst_n,

  input logic                    i_valid,
  input csym_t [NPOL-1:0][S-1:0] i_data,
  input side_t                   i_side,

  // Pending settings from the register side
  input dm_cfg_t i_cfg,
  input logic    i_epoch,

  // Restarts of the SNR average from the acquisition sequencer
  input snr_ctl_t i_snr_ctl,

  output logic                            o_valid,
  output llr_t     [NPOL-1:0][S-1:0][3:0] o_data,
  output side_t                           o_side,
  output satword_t                        o_sat,
  output snr_sts_t                        o_snr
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
  localparam int LATENCY = 5;
  localparam int NFLAG = NPOL * S * 6;
  localparam int SCALE_DROP = LLR_SCALE_FRAC - LLR_OP_FRAC;

  localparam llr_op_t OPERAND_MAX = '1;

  if (LATENCY > LAT_DEMAP) begin : g_latency_check
    $error("ib_demap latency exceeds its budget");
  end

  if (SCALE_DROP < 1) begin : g_scale_check
    $error("LLR operand must drop fraction bits of the scale");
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
  // The settings of a new epoch apply from its first word. The scale is used
  // at the input edge, and the later fields travel with the word.
  dm_cfg_t               cfg_r;
  logic                  epoch_r;
  logic                  load;
  dm_cfg_t               word_cfg;
  logic    [LATENCY-2:0] swap_r;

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

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      swap_r[0] <= word_cfg.pol_swap;
    end
    for (int d = 1; d < LATENCY - 1; d++) begin
      if (valid_r[d-1]) begin
        swap_r[d] <= swap_r[d-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SNR estimates and scale of each word
  // ---------------------------------------------------------------------------
  logic                        snr_valid;
  logic       [NPOL-1:0][15:0] snr_db;
  logic                        avg_valid;
  logic       [NPOL-1:0][15:0] avg_db;
  llr_scale_t [NPOL-1:0]       snr_scale;
  llr_scale_t [NPOL-1:0]       word_scale;
  llr_scale_t [NPOL-1:0]       scale_used_r;

  ib_demap_snr u_snr (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_valid    (i_valid),
    .i_data     (i_data),
    .i_restart  (i_snr_ctl.restart),
    .i_stale    (i_snr_ctl.stale),
    .o_valid    (snr_valid),
    .o_snr_db   (snr_db),
    .o_avg_valid(avg_valid),
    .o_avg_db   (avg_db),
    .o_scale    (snr_scale)
  );

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      word_scale[p] = word_cfg.scale_ovr ? word_cfg.scale : snr_scale[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      scale_used_r <= {NPOL{W_LLR_SCALE'(1) << LLR_SCALE_FRAC}};
    end else if (i_valid) begin
      scale_used_r <= word_scale;
    end
  end

  assign o_snr.valid     = snr_valid;
  assign o_snr.snr_db    = snr_db;
  assign o_snr.avg_valid = avg_valid;
  assign o_snr.avg_db    = avg_db;
  assign o_snr.scale     = scale_used_r;

  // ---------------------------------------------------------------------------
  // LLR operand
  // ---------------------------------------------------------------------------
  // Each source is rounded before the select, so that only the select lies
  // between the epoch compare of i_valid and the lane multipliers.
  llr_op_t            pending_operand;
  llr_op_t            active_operand;
  llr_op_t [NPOL-1:0] snr_operand;
  llr_op_t [NPOL-1:0] word_operand;

  function automatic llr_op_t scale_operand(llr_scale_t scale);
    logic [W_LLR_OP:0] rounded;
    rounded = (W_LLR_OP + 1)'(scale[W_LLR_SCALE-1:SCALE_DROP]) +
        (W_LLR_OP + 1)'(scale[SCALE_DROP-1]);
    return rounded[W_LLR_OP] ? OPERAND_MAX : rounded[W_LLR_OP-1:0];
  endfunction

  assign pending_operand = scale_operand(i_cfg.scale);
  assign active_operand  = scale_operand(cfg_r.scale);

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      snr_operand[p] = scale_operand(snr_scale[p]);
      if (!word_cfg.scale_ovr) begin
        word_operand[p] = snr_operand[p];
      end else if (load) begin
        word_operand[p] = pending_operand;
      end else begin
        word_operand[p] = active_operand;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Lane s of a polarization takes the quadrant sums of lane s - 1, and lane 0
  // those of the last symbol of the previous word.
  llr_quad_t [NPOL-1:0][S-1:0][1:0] quad;
  llr_quad_t [NPOL-1:0][  1:0]      history_r;
  llr_t      [NPOL-1:0][S-1:0][3:0] result;
  logic      [NPOL-1:0][S-1:0][5:0] clip;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    for (genvar s = 0; s < S; s++) begin : g_lane
      llr_quad_t [1:0] prev;

      if (s == 0) begin : g_first
        assign prev = history_r[p];
      end else begin : g_next
        assign prev = quad[p][s-1];
      end

      ib_demap_lane u_lane (
        .i_clk        (i_clk),
        .i_load_metric(i_valid),
        .i_load_plain (valid_r[0]),
        .i_load_pair  (valid_r[1]),
        .i_load_result(valid_r[2]),
        .i_data       (i_data[p][s]),
        .i_scale      (word_operand[p]),
        .i_diff       (word_cfg.diff),
        .i_prev       (prev),
        .o_quad       (quad[p][s]),
        .o_llr        (result[p][s]),
        .o_clip       (clip[p][s])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      history_r <= '0;
    end else if (valid_r[0]) begin
      for (int p = 0; p < NPOL; p++) begin
        history_r[p] <= quad[p][S-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Polarization swap and clip count
  // ---------------------------------------------------------------------------
  llr_t     [NPOL-1:0][S-1:0][3:0] out_data_r;
  satword_t                        clip_count;
  satword_t                        out_sat_r;

  ib_cdc_satsum #(
    .NFLAG(NFLAG)
  ) u_satsum (
    .i_flag (clip),
    .o_count(clip_count)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r[LATENCY-2]) begin
      for (int p = 0; p < NPOL; p++) begin
        out_data_r[p] <= swap_r[LATENCY-2] ? result[NPOL-1-p] : result[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      out_sat_r <= '0;
    end else if (valid_r[LATENCY-2]) begin
      out_sat_r <= clip_count;
    end
  end

  // The stream goes quiet in the first clock of the chip reset, one clock
  // before the valid flip-flop clears
  assign o_valid = valid_r[LATENCY-1] && i_rst_n;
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

  // Differential reference moves only with a word and starts from zero
  a_history_hold :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      valid_r[0]
  ) |-> $stable(
      history_r
  ));

  a_history_reset :
  assert property (@(posedge i_clk) !rst_n |=> (history_r == '0));

  // The scale of a word is taken at its first stage, so it changes only between words
  a_scale_word :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      i_valid
  ) |-> $stable(
      scale_used_r
  ));

  // Operand within half a step of the scale, or saturated
  localparam int W_OPERAND_ERROR = W_LLR_SCALE + 2;

  typedef logic signed [W_OPERAND_ERROR-1:0] operand_error_t;

  localparam operand_error_t HALF_STEP = operand_error_t'(1) <<< (SCALE_DROP - 1);

  operand_error_t [NPOL-1:0] operand_error;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      operand_error[p] = operand_error_t'({word_operand[p], SCALE_DROP'(0)}) -
          operand_error_t'(word_scale[p]);
    end
  end

  for (genvar p = 0; p < NPOL; p++) begin : g_operand_check
    a_operand :
    assert property (@(posedge i_clk) disable iff (!rst_n) i_valid |->
      (operand_error[p] > -HALF_STEP && operand_error[p] <= HALF_STEP)
      || (word_operand[p] == OPERAND_MAX && operand_error[p] < 0));
  end

  // No unknown value leaves with a valid word
  a_known :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid |-> !$isunknown(
      {o_data, o_side, o_sat}
  ));

  // Settings change only with the first word of a new epoch, all fields at once
  a_settings_epoch :
  assert property (@(posedge i_clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      load
  ) |-> $stable(
      cfg_r
  ) && $stable(
      epoch_r
  ));

  a_settings_word :
  assert property (@(posedge i_clk) disable iff (!rst_n) load |=> (cfg_r == $past(
      i_cfg
  )) && (epoch_r == $past(
      i_side.epoch
  )));
`endif

endmodule
