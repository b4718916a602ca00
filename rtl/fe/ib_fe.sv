// =============================================================================
// ib_fe.sv : ADC front end
// =============================================================================

module ib_fe
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_fe_pkg::*;
(
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_dp_rst_n,
  input  logic                                   i_valid,
  input  logic     [NLANE-1:0][P-1:0][W_ADC-1:0] i_adc,
  input  fe_cfg_t                                i_cfg,
  input  logic                                   i_epoch,
  output logic                                   o_valid,
  output cd_t      [ NPOL-1:0][P-1:0]            o_data,
  output satword_t                               o_sat,
  output fe_sts_t                                o_sts
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Chip reset or datapath reset from the register side
  logic rst_n;

  assign rst_n = i_rst_n && i_dp_rst_n;

  localparam int STAGES = LAT_FE;

  // ---------------------------------------------------------------------------
  // Input register and active settings
  // ---------------------------------------------------------------------------
  logic    [NLANE-1:0][P-1:0][W_ADC-1:0] adc_0_r;
  fe_cfg_t                               cfg_0_r;
  logic                                  epoch_r;
  logic                                  reload_0_r;
  logic                                  reload_nxt;

  assign reload_nxt = i_valid && (i_epoch != epoch_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cfg_0_r    <= i_cfg;
      epoch_r    <= i_epoch;
      reload_0_r <= 1'b0;
    end else begin
      if (reload_nxt) begin
        cfg_0_r <= i_cfg;
        epoch_r <= i_epoch;
      end
      if (i_valid) reload_0_r <= reload_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      adc_0_r <= i_adc;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid pipeline and per-stage settings
  // ---------------------------------------------------------------------------
  // Each stage keeps the settings of the word it holds, so a reload that
  // arrives while older words are in flight leaves them untouched.
  logic    [STAGES-1:0] valid_r;
  fe_cfg_t [       3:1] cfg_r;
  logic    [       3:1] reload_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cfg_r    <= {3{i_cfg}};
      reload_r <= '0;
    end else begin
      if (valid_r[0]) begin
        cfg_r[1]    <= cfg_0_r;
        reload_r[1] <= reload_0_r;
      end
      for (int s = 2; s <= 3; s++) begin
        if (valid_r[s-1]) begin
          cfg_r[s]    <= cfg_r[s-1];
          reload_r[s] <= reload_r[s-1];
        end
      end
    end
  end

  // Steps of the next word in each loop stage, for the registered shifts
  logic       dc_preset_nxt;
  logic [3:0] dc_mu_nxt;
  logic       iq_preset_nxt;
  logic [3:0] iq_mu_nxt;
  logic       agc_preset_nxt;
  logic [3:0] agc_mu_nxt;

  always_comb begin
    dc_preset_nxt  = cfg_0_r.dc_preset;
    dc_mu_nxt      = cfg_0_r.dc_mu;
    iq_preset_nxt  = valid_r[0] ? cfg_0_r.iq_preset : cfg_r[1].iq_preset;
    iq_mu_nxt      = valid_r[0] ? cfg_0_r.iq_mu : cfg_r[1].iq_mu;
    agc_preset_nxt = valid_r[2] ? cfg_r[2].agc_preset : cfg_r[3].agc_preset;
    agc_mu_nxt     = valid_r[2] ? cfg_r[2].agc_mu : cfg_r[3].agc_mu;
    if (!rst_n || reload_nxt) begin
      dc_preset_nxt = i_cfg.dc_preset;
      dc_mu_nxt     = i_cfg.dc_mu;
    end
    if (!rst_n) begin
      iq_preset_nxt  = i_cfg.iq_preset;
      iq_mu_nxt      = i_cfg.iq_mu;
      agc_preset_nxt = i_cfg.agc_preset;
      agc_mu_nxt     = i_cfg.agc_mu;
    end
  end

  // ---------------------------------------------------------------------------
  // Skew and DC removal, stages 0 to 1
  // ---------------------------------------------------------------------------
  logic [NLANE-1:0][           P-1:0][W_Y-1:0] y;
  logic [NLANE-1:0][           P-1:0][W_V-1:0] v;
  logic [NLANE-1:0][           P-1:0][ WD-1:0] z;
  logic [NLANE-1:0][W_LANE_COUNT-1:0]          clipped;

  for (genvar lane = 0; lane < NLANE; lane++) begin : g_dc
    ib_fe_dc u_dc (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid_r[0]),
      .i_adc        (adc_0_r[lane]),
      .i_skew       (cfg_0_r.skew[lane]),
      .i_reload     (reload_0_r),
      .i_freeze     (cfg_0_r.dc_freeze),
      .i_preset     (cfg_0_r.dc_preset),
      .i_mu         (cfg_0_r.dc_mu),
      .i_preset_next(dc_preset_nxt),
      .i_mu_next    (dc_mu_nxt),
      .i_init       (cfg_0_r.dc_init[lane]),
      .i_reset_init (i_cfg.dc_init[lane]),
      .o_y          (y[lane]),
      .o_dc         (o_sts.dc[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // IQ orthogonalization, stages 1 to 3
  // ---------------------------------------------------------------------------
  for (genvar pol = 0; pol < NPOL; pol++) begin : g_iq
    ib_fe_iq u_iq (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid_r[1]),
      .i_valid_2    (valid_r[2]),
      .i_y_i        (y[2*pol]),
      .i_y_q        (y[2*pol+1]),
      .i_reload     (reload_r[1]),
      .i_freeze     (cfg_r[1].iq_freeze),
      .i_preset     (cfg_r[1].iq_preset),
      .i_mu         (cfg_r[1].iq_mu),
      .i_preset_next(iq_preset_nxt),
      .i_mu_next    (iq_mu_nxt),
      .i_init       (cfg_r[1].iq_init[pol]),
      .i_reset_init (i_cfg.iq_init[pol]),
      .o_v_i        (v[2*pol]),
      .o_v_q        (v[2*pol+1]),
      .o_rho        (o_sts.rho[pol])
    );
  end

  // ---------------------------------------------------------------------------
  // Gain, rounding and saturation, stages 3 to 6
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < NLANE; lane++) begin : g_agc
    ib_fe_agc u_agc (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_valid      (valid_r[3]),
      .i_valid_4    (valid_r[4]),
      .i_valid_5    (valid_r[5]),
      .i_v          (v[lane]),
      .i_reload     (reload_r[3]),
      .i_freeze     (cfg_r[3].agc_freeze),
      .i_preset     (cfg_r[3].agc_preset),
      .i_mu         (cfg_r[3].agc_mu),
      .i_preset_next(agc_preset_nxt),
      .i_mu_next    (agc_mu_nxt),
      .i_target     (cfg_r[3].agc_target),
      .i_init       (cfg_r[3].agc_init[lane]),
      .i_reset_init (i_cfg.agc_init[lane]),
      .o_z          (z[lane]),
      .o_clipped    (clipped[lane]),
      .o_gain       (o_sts.gain[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Output, stage 7
  // ---------------------------------------------------------------------------
  cd_t  [        NPOL-1:0][P-1:0] data_7_r;
  logic [W_WORD_COUNT-1:0]        clipped_7_r;
  logic [W_WORD_COUNT-1:0]        clipped_nxt;

  always_comb begin
    clipped_nxt = '0;
    for (int lane = 0; lane < NLANE; lane++) begin
      clipped_nxt = clipped_nxt + W_WORD_COUNT'(clipped[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      for (int pol = 0; pol < NPOL; pol++) begin
        for (int k = 0; k < P; k++) begin
          data_7_r[pol][k].re <= z[2*pol][k];
          data_7_r[pol][k].im <= z[2*pol+1][k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      clipped_7_r <= '0;
    end else begin
      clipped_7_r <= valid_r[6] ? clipped_nxt : '0;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_data  = data_7_r;
  assign o_sat   = satword_t'(clipped_7_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    if (P <= SKEW_MAX || P > P_MAX)
      $fatal(1, "ib_fe: P = %0d outside %0d to %0d", P, SKEW_MAX + 1, P_MAX);
    if (WD > WD_MAX || WD < W_ADC) $fatal(1, "ib_fe: WD = %0d not supported", WD);
  end

  a_valid_pipeline :
  assert property (@(posedge i_clk) rst_n [* STAGES + 1] |-> o_valid == $past(i_valid, STAGES));

  a_valid_cleared :
  assert property (@(posedge i_clk) !rst_n |=> !o_valid);

  a_data_known :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_valid |-> !$isunknown(o_data));

  a_sat_bound :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_sat <= satword_t'(NLANE * P));

  a_sat_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n) !o_valid |-> o_sat == '0);

  a_epoch_only_valid :
  assert property (@(posedge i_clk) disable iff (!rst_n) !i_valid |=> $stable(epoch_r));

`endif

endmodule
