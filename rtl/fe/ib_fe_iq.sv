// =============================================================================
// ib_fe_iq.sv : per-polarization IQ orthogonalization and rho loop
// =============================================================================

module ib_fe_iq
  import ib_pkg::*;
  import ib_fe_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_valid,
  input  logic                  i_valid_2,
  input  logic [P-1:0][W_Y-1:0] i_y_i,
  input  logic [P-1:0][W_Y-1:0] i_y_q,
  input  logic                  i_reload,
  input  logic                  i_freeze,
  input  logic                  i_preset,
  input  logic [  3:0]          i_mu,
  input  logic                  i_preset_next,
  input  logic [  3:0]          i_mu_next,
  input  logic [ 15:0]          i_init,
  input  logic [ 15:0]          i_reset_init,
  output logic [P-1:0][W_V-1:0] o_v_i,
  output logic [P-1:0][W_V-1:0] o_v_q,
  output logic [ 15:0]          o_rho
);

  localparam int W_IPROD = W_Y + W_RHO;
  localparam int W_W = W_IPROD - F_RHO + 1;
  localparam int SPLIT = 13;
  localparam int W_HALF_PROD = W_RHO + SPLIT + 1;
  localparam int W_RESID = W_SIQ + 3;
  localparam int W_RESID_SUM = W_SIQ + F_RHO + 3;
  localparam int W_BPROD = W_RESID + W_RC + 2;
  localparam int W_EXP = $clog2(W_SIQ);
  localparam int W_SHIFTED = 64;
  localparam int NORM_LEFT = 17;

  logic signed [W_RHO-1:0]          rho;

  // ---------------------------------------------------------------------------
  // Orthogonalization
  // ---------------------------------------------------------------------------
  logic        [    P-1:0][W_Y-1:0] y_i_2_r;
  logic        [    P-1:0][W_Y-1:0] y_q_2_r;
  logic        [    P-1:0][W_W-1:0] w_nxt;
  logic        [    P-1:0][W_W-1:0] w_2_r;
  logic        [    P-1:0][W_V-1:0] v_i_3_r;
  logic        [    P-1:0][W_V-1:0] v_q_3_r;

  // Rounding constant folds into the partial products
  always_comb begin
    for (int k = 0; k < P; k++) begin
      w_nxt[k] = W_W'(($signed(i_y_i[k]) * rho + W_IPROD'(1 <<< (F_RHO - 1))) >>> F_RHO);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y_i_2_r <= i_y_i;
      y_q_2_r <= i_y_q;
      w_2_r   <= w_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid_2) begin
      for (int k = 0; k < P; k++) begin
        v_i_3_r[k] <= W_V'($signed(y_i_2_r[k]));
        v_q_3_r[k] <= W_V'($signed(y_q_2_r[k])) - W_V'($signed(w_2_r[k]));
      end
    end
  end

  assign o_v_i = v_i_3_r;
  assign o_v_q = v_q_3_r;

  // ---------------------------------------------------------------------------
  // Block statistics
  // ---------------------------------------------------------------------------
  logic        [    P-1:0][W_PIQ-1:0] cross_r;
  logic        [    P-1:0][W_PIQ-1:0] power_r;
  logic signed [W_SIQ-1:0]            cross_sum;
  logic signed [W_SIQ-1:0]            power_sum;
  logic        [      3:0][W_RHO-1:0] rho_pipe_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < P; k++) begin
        logic signed [W_YS-1:0] i_s;
        logic signed [W_YS-1:0] q_s;
        i_s = W_YS'(($signed(i_y_i[k]) + W_Y'(2)) >>> 2);
        q_s = W_YS'(($signed(i_y_q[k]) + W_Y'(2)) >>> 2);
        cross_r[k] <= W_PIQ'(W_PIQ'(i_s) * W_PIQ'(q_s));
        power_r[k] <= W_PIQ'(W_PIQ'(i_s) * W_PIQ'(i_s));
      end
      rho_pipe_r <= {rho_pipe_r[2:0], rho};
    end
  end

  ib_fe_sum #(
    .COUNT(P),
    .W_IN (W_PIQ),
    .W_OUT(W_SIQ)
  ) u_cross_sum (
    .i_clk    (i_clk),
    .i_advance(i_valid),
    .i_data   (cross_r),
    .o_sum    (cross_sum)
  );

  ib_fe_sum #(
    .COUNT(P),
    .W_IN (W_PIQ),
    .W_OUT(W_SIQ)
  ) u_power_sum (
    .i_clk    (i_clk),
    .i_advance(i_valid),
    .i_data   (power_r),
    .o_sum    (power_sum)
  );

  // ---------------------------------------------------------------------------
  // Estimate
  // ---------------------------------------------------------------------------
  // The estimate is reordered for timing without changing its value. The
  // product r S_II is taken in two halves and merged into the residual, and
  // r << 16 enters as r 2^e beside 2 c RC, so that the last stage is a shift
  // and a clip: (2 c RC + r 2^e) 2^(16-e) = c RC 2^(17-e) + r 2^16.
  logic signed [W_HALF_PROD-1:0] power_low_5_r;
  logic signed [W_HALF_PROD-1:0] power_high_5_r;
  logic signed [      W_SIQ-1:0] cross_5_r;
  logic        [      W_EXP-1:0] exponent_5_r;
  logic        [            6:0] mantissa_5_r;
  logic signed [      W_RHO-1:0] rho_5_r;
  logic signed [    W_RESID-1:0] resid_6_r;
  logic        [      W_EXP-1:0] exponent_6_r;
  logic        [       W_RC-1:0] recip_6_r;
  logic signed [    W_BPROD-1:0] rho_scaled_6_r;
  logic signed [    W_BPROD-1:0] step_7_r;
  logic        [      W_EXP-1:0] exponent_7_r;
  logic signed [    W_STATE-1:0] estimate_8_r;

  logic        [      W_EXP-1:0] exponent;
  logic        [            6:0] mantissa;
  logic signed [    W_RESID-1:0] resid_nxt;
  logic signed [    W_STATE-1:0] estimate_nxt;

  // Leading one of the power and the 7 bits below it
  always_comb begin
    logic [W_SIQ-1:0] power;
    power    = (power_sum == '0) ? W_SIQ'(1) : W_SIQ'(power_sum);
    exponent = '0;
    for (int b = 0; b < W_SIQ; b++) begin
      if (power[b]) exponent = W_EXP'(b);
    end
    mantissa = 7'((power << (W_SIQ - 1 - int'(exponent))) >> (W_SIQ - 8));
  end

  // c = S_IQ - rs(r S_II, 14), written as one floored sum
  always_comb begin
    logic signed [W_RESID_SUM-1:0] sum;
    sum = (W_RESID_SUM'(cross_5_r) <<< F_RHO)
        - (W_RESID_SUM'(power_high_5_r) <<< SPLIT)
        - W_RESID_SUM'(power_low_5_r)
        + W_RESID_SUM'((1 <<< (F_RHO - 1)) - 1);
    resid_nxt = W_RESID'(sum >>> F_RHO);
  end

  always_comb begin
    logic signed [W_SHIFTED-1:0] shifted;
    shifted = (W_SHIFTED'(step_7_r) <<< (NORM_LEFT - 1)) >>> exponent_7_r;
    if (shifted > W_SHIFTED'(32'sh7fff_ffff)) estimate_nxt = 32'sh7fff_ffff;
    else if (shifted < W_SHIFTED'(32'sh8000_0000)) estimate_nxt = 32'sh8000_0000;
    else estimate_nxt = W_STATE'(shifted);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      power_low_5_r <= W_HALF_PROD'($signed(
          rho_pipe_r[3]
      )) * W_HALF_PROD'($signed(
          {1'b0, power_sum[SPLIT-1:0]}
      ));
      power_high_5_r <= W_HALF_PROD'($signed(
          rho_pipe_r[3]
      )) * W_HALF_PROD'($signed(
          power_sum[W_SIQ-1:SPLIT]
      ));
      cross_5_r <= cross_sum;
      exponent_5_r <= exponent;
      mantissa_5_r <= mantissa;
      rho_5_r <= rho_pipe_r[3];

      resid_6_r <= resid_nxt;
      exponent_6_r <= exponent_5_r;
      recip_6_r <= RECIP_TABLE[mantissa_5_r];
      rho_scaled_6_r <= W_BPROD'(rho_5_r) <<< exponent_5_r;

      step_7_r <= ((W_BPROD'(resid_6_r) * W_BPROD'($signed(
          {1'b0, recip_6_r}
      ))) <<< 1) + rho_scaled_6_r;
      exponent_7_r <= exponent_6_r;

      estimate_8_r <= estimate_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  ib_fe_loop #(
    .WIDTH    (W_STATE),
    .START    (START_IQ + L_IQ - 1),
    .READ_HIGH(W_STATE - 1),
    .READ_LOW (W_STATE - W_RHO)
  ) u_loop (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_reset_value({i_reset_init, 16'h0000}),
    .i_advance    (i_valid),
    .i_reload     (i_reload),
    .i_init       ({i_init, 16'h0000}),
    .i_freeze     (i_freeze),
    .i_preset     (i_preset),
    .i_mu         (i_mu),
    .i_preset_next(i_preset_next),
    .i_mu_next    (i_mu_next),
    .i_estimate   (estimate_8_r),
    .o_read       (rho),
    .o_status     (o_rho)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_v_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_valid_2
  ) |-> !$isunknown(
      {v_i_3_r, v_q_3_r}
  ));
`endif

endmodule
