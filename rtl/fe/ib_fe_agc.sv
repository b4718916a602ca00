// =============================================================================
// ib_fe_agc.sv : per-lane gain, output rounding and gain loop
// =============================================================================

module ib_fe_agc
  import ib_pkg::*;
  import ib_fe_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_valid,
  input  logic                             i_valid_4,
  input  logic                             i_valid_5,
  input  logic [           P-1:0][W_V-1:0] i_v,
  input  logic                             i_reload,
  input  logic                             i_freeze,
  input  logic                             i_preset,
  input  logic [             3:0]          i_mu,
  input  logic                             i_preset_next,
  input  logic [             3:0]          i_mu_next,
  input  logic [            15:0]          i_target,
  input  logic [            15:0]          i_init,
  input  logic [            15:0]          i_reset_init,
  output logic [           P-1:0][ WD-1:0] o_z,
  output logic [W_LANE_COUNT-1:0]          o_clipped,
  output logic [            15:0]          o_gain
);

  localparam int GROUP = 8;
  localparam int GROUPS = P / GROUP;
  localparam int W_GROUP = $clog2(GROUP + 1);
  localparam int W_EXP = $clog2(W_SVV);
  localparam int W_TPROD = W_GAIN + W_RSQ;
  localparam int W_ESTIMATE = W_TPROD + 8;
  localparam int RSQ_LEFT = 7;

  logic [W_GAIN-1:0]                gain;

  // ---------------------------------------------------------------------------
  // Gain and rounding
  // ---------------------------------------------------------------------------
  logic [     P-1:0][W_ROUNDED-1:0] rounded_nxt;
  logic [     P-1:0][W_ROUNDED-1:0] rounded_4_r;

  // Rounding constant folds into the partial products
  always_comb begin
    for (int k = 0; k < P; k++) begin
      logic signed [W_GPROD-1:0] product;
      product        = W_GPROD'($signed(i_v[k])) * W_GPROD'($signed({1'b0, gain}));
      rounded_nxt[k] = W_ROUNDED'((product + W_GPROD'(1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rounded_4_r <= rounded_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation and clip count
  // ---------------------------------------------------------------------------
  localparam logic signed [W_ROUNDED-1:0] Z_MAX = W_ROUNDED'((1 <<< (WD - 1)) - 1);
  localparam logic signed [W_ROUNDED-1:0] Z_MIN = -W_ROUNDED'(1 <<< (WD - 1));

  logic [           P-1:0][     WD-1:0] z_nxt;
  logic [           P-1:0]              clip;
  logic [      GROUPS-1:0][W_GROUP-1:0] group_nxt;
  logic [           P-1:0][     WD-1:0] z_5_r;
  logic [      GROUPS-1:0][W_GROUP-1:0] group_5_r;
  logic [           P-1:0][     WD-1:0] z_6_r;
  logic [W_LANE_COUNT-1:0]              clipped_6_r;
  logic [W_LANE_COUNT-1:0]              clipped_nxt;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      logic signed [W_ROUNDED-1:0] value;
      value   = $signed(rounded_4_r[k]);
      clip[k] = 1'b1;
      if (value > Z_MAX) z_nxt[k] = WD'(Z_MAX);
      else if (value < Z_MIN) z_nxt[k] = WD'(Z_MIN);
      else begin
        z_nxt[k] = WD'(value);
        clip[k]  = 1'b0;
      end
    end
    for (int g = 0; g < GROUPS; g++) begin
      group_nxt[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        group_nxt[g] = group_nxt[g] + W_GROUP'(clip[g*GROUP+i]);
      end
    end
  end

  always_comb begin
    clipped_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      clipped_nxt = clipped_nxt + W_LANE_COUNT'(group_5_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid_4) begin
      z_5_r     <= z_nxt;
      group_5_r <= group_nxt;
    end
    if (i_valid_5) begin
      z_6_r       <= z_5_r;
      clipped_6_r <= clipped_nxt;
    end
  end

  assign o_z       = z_6_r;
  assign o_clipped = clipped_6_r;

  // ---------------------------------------------------------------------------
  // Block statistics
  // ---------------------------------------------------------------------------
  logic        [    P-1:0][ W_PVV-1:0] square_r;
  logic signed [W_SVV-1:0]             power_sum;
  logic        [      4:0][W_GAIN-1:0] target_pipe_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < P; k++) begin
        logic signed [W_VS-1:0] v_s;
        v_s = W_VS'(($signed(i_v[k]) + W_V'(2)) >>> 2);
        square_r[k] <= W_PVV'(W_PVV'(v_s) * W_PVV'(v_s));
      end
      target_pipe_r <= {target_pipe_r[3:0], i_target};
    end
  end

  ib_fe_sum #(
    .COUNT(P),
    .W_IN (W_PVV),
    .W_OUT(W_SVV)
  ) u_power_sum (
    .i_clk    (i_clk),
    .i_advance(i_valid),
    .i_data   (square_r),
    .o_sum    (power_sum)
  );

  // ---------------------------------------------------------------------------
  // Power smoothing
  // ---------------------------------------------------------------------------
  // The smoothed power restarts from the word sum up to the first word the
  // loop uses, so statistics from before the reset never reach the estimate.
  // After that the step shifts gear from 1/2 down to 2^-POWER_SHIFT, which
  // keeps the smoothed power close to the mean of the words since the restart.
  localparam int SMOOTH_FROM = START_AGC + 5;
  localparam int SMOOTH_FULL = SMOOTH_FROM + (1 << POWER_SHIFT) - 2;
  localparam int W_WORDS = $clog2(SMOOTH_FULL + 1);
  localparam int W_SMOOTH_SHIFT = $clog2(POWER_SHIFT + 1);

  logic [       W_WORDS-1:0] words_r;
  logic [         W_SVV-1:0] smooth_5_r;
  logic [         W_SVV-1:0] smooth_nxt;
  logic [W_SMOOTH_SHIFT-1:0] smooth_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r <= '0;
    end else if (i_valid && words_r != W_WORDS'(SMOOTH_FULL)) begin
      words_r <= words_r + 1'b1;
    end
  end

  // Leading one of the words since the restart, at most POWER_SHIFT
  always_comb begin
    logic [W_WORDS-1:0] since;
    since        = words_r - W_WORDS'(SMOOTH_FROM - 2);
    smooth_shift = W_SMOOTH_SHIFT'(POWER_SHIFT);
    for (int b = POWER_SHIFT - 1; b >= 0; b--) begin
      if (since < W_WORDS'(2 << b)) smooth_shift = W_SMOOTH_SHIFT'(b);
    end
  end

  assign smooth_nxt = (words_r < W_WORDS'(SMOOTH_FROM)) ? W_SVV'(power_sum)
                    : smooth_5_r - (smooth_5_r >> smooth_shift) + (W_SVV'(power_sum) >> smooth_shift);

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      smooth_5_r <= smooth_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Estimate
  // ---------------------------------------------------------------------------
  logic [  W_EXP-1:0] half_exponent;
  logic [        7:0] index;
  logic [  W_EXP-1:0] half_exponent_6_r;
  logic [  W_RSQ-1:0] rsqrt_6_r;
  logic [ W_GAIN-1:0] target_6_r;
  logic [  W_EXP-1:0] half_exponent_7_r;
  logic [W_TPROD-1:0] scaled_7_r;
  logic [W_STATE-1:0] estimate_8_r;
  logic [W_STATE-1:0] estimate_nxt;

  // Leading one of the power, normalized by an even power of two
  always_comb begin
    logic [W_SVV-1:0] power;
    logic [W_EXP-1:0] exponent;
    power    = (smooth_5_r == '0) ? W_SVV'(1) : smooth_5_r;
    exponent = '0;
    for (int b = 0; b < W_SVV; b++) begin
      if (power[b]) exponent = W_EXP'(b);
    end
    half_exponent = exponent >> 1;
    index         = 8'((power << (W_SVV - 2 - 2 * int'(half_exponent))) >> (W_SVV - 8));
  end

  always_comb begin
    logic [W_ESTIMATE-1:0] shifted;
    shifted = (W_ESTIMATE'(scaled_7_r) << RSQ_LEFT) >> half_exponent_7_r;
    if (shifted > W_ESTIMATE'(32'hffff_ffff)) estimate_nxt = 32'hffff_ffff;
    else estimate_nxt = W_STATE'(shifted);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      half_exponent_6_r <= half_exponent;
      rsqrt_6_r         <= RSQRT_TABLE[index];
      target_6_r        <= target_pipe_r[4];

      half_exponent_7_r <= half_exponent_6_r;
      scaled_7_r        <= W_TPROD'(target_6_r) * W_TPROD'(rsqrt_6_r);

      estimate_8_r      <= estimate_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  ib_fe_loop #(
    .WIDTH    (W_GAIN_STATE),
    .START    (START_AGC + L_AGC - 1),
    .READ_HIGH(W_STATE - 1),
    .READ_LOW (W_STATE - W_GAIN)
  ) u_loop (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_reset_value({1'b0, i_reset_init, 16'h0000}),
    .i_advance    (i_valid),
    .i_reload     (i_reload),
    .i_init       ({1'b0, i_init, 16'h0000}),
    .i_freeze     (i_freeze),
    .i_preset     (i_preset),
    .i_mu         (i_mu),
    .i_preset_next(i_preset_next),
    .i_mu_next    (i_mu_next),
    .i_estimate   ({1'b0, estimate_8_r}),
    .o_read       (gain),
    .o_status     (o_gain)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && words_r >= W_WORDS'(SMOOTH_FROM) |-> index >= 8'd64);

  a_power_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && words_r >= W_WORDS'(4) |-> power_sum >= 0);

  a_clipped_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_valid_5
  ) |-> clipped_6_r <= W_LANE_COUNT'(P));
`endif

endmodule
