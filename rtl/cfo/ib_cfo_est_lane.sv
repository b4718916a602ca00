// =============================================================================
// ib_cfo_est_lane.sv : fourth power of one differential symbol pair
// =============================================================================

module ib_cfo_est_lane
  import ib_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic i_clk,

  // Stage loads, one per pipeline register
  input logic i_load_product,
  input logic i_load_clip_product,
  input logic i_load_square,
  input logic i_load_clip_square,
  input logic i_load_fourth,
  input logic i_load_result,

  // Later symbol u and earlier symbol v of the pair
  input csym_t [NPOL-1:0] i_late,
  input csym_t [NPOL-1:0] i_early,

  output fourth_t [NPOL-1:0] o_fourth
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam int W_ZRAW = 2 * W_SYM + 2;
  localparam int W_WRAW = 2 * W_Z + 2;
  localparam int W_QRAW = 2 * W_W + 2;

  localparam logic signed [W_ZRAW-1:0] Z_HALF = W_ZRAW'(1) <<< (SHIFT_PRODUCT - 1);
  localparam logic signed [W_WRAW-1:0] W_HALF = W_WRAW'(1) <<< (SHIFT_POWER - 1);
  localparam logic signed [W_QRAW-1:0] Q_HALF = W_QRAW'(1) <<< (SHIFT_POWER - 1);

  typedef logic signed [W_ZRAW-1:0] zraw_t;
  typedef logic signed [W_WRAW-1:0] wraw_t;
  typedef logic signed [W_QRAW-1:0] qraw_t;
  typedef logic signed [W_Z-1:0] z_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [W_Q-1:0] q_t;

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  function automatic z_t clip_z(zraw_t value);
    zraw_t shifted;
    shifted = value >>> SHIFT_PRODUCT;
    if (shifted > zraw_t'(z_t'({1'b0, {(W_Z - 1) {1'b1}}}))) return {1'b0, {(W_Z - 1) {1'b1}}};
    if (shifted < zraw_t'(z_t'({1'b1, {(W_Z - 1) {1'b0}}}))) return {1'b1, {(W_Z - 1) {1'b0}}};
    return shifted[W_Z-1:0];
  endfunction

  function automatic w_t clip_w(wraw_t value);
    wraw_t shifted;
    shifted = value >>> SHIFT_POWER;
    if (shifted > wraw_t'(w_t'({1'b0, {(W_W - 1) {1'b1}}}))) return {1'b0, {(W_W - 1) {1'b1}}};
    if (shifted < wraw_t'(w_t'({1'b1, {(W_W - 1) {1'b0}}}))) return {1'b1, {(W_W - 1) {1'b0}}};
    return shifted[W_W-1:0];
  endfunction

  function automatic q_t clip_q(qraw_t value);
    qraw_t shifted;
    shifted = value >>> SHIFT_POWER;
    if (shifted > qraw_t'(q_t'({1'b0, {(W_Q - 1) {1'b1}}}))) return {1'b0, {(W_Q - 1) {1'b1}}};
    if (shifted < qraw_t'(q_t'({1'b1, {(W_Q - 1) {1'b0}}}))) return {1'b1, {(W_Q - 1) {1'b0}}};
    return shifted[W_Q-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Differential product u v*
  // ---------------------------------------------------------------------------
  zraw_t [NPOL-1:0] z_re_r;
  zraw_t [NPOL-1:0] z_im_r;

  always_ff @(posedge i_clk) begin
    if (i_load_product) begin
      for (int p = 0; p < NPOL; p++) begin
        z_re_r[p] <= zraw_t'(i_late[p].re) * zraw_t'(i_early[p].re)
                   + zraw_t'(i_late[p].im) * zraw_t'(i_early[p].im) + Z_HALF;
        z_im_r[p] <= zraw_t'(i_late[p].im) * zraw_t'(i_early[p].re)
                   - zraw_t'(i_late[p].re) * zraw_t'(i_early[p].im) + Z_HALF;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Square
  // ---------------------------------------------------------------------------
  // Each clip has a stage of its own, so that the multiplier after it sees
  // registered operands.
  z_t    [NPOL-1:0] z_re_clip_r;
  z_t    [NPOL-1:0] z_im_clip_r;
  wraw_t [NPOL-1:0] w_re_r;
  wraw_t [NPOL-1:0] w_im_r;

  always_ff @(posedge i_clk) begin
    if (i_load_clip_product) begin
      for (int p = 0; p < NPOL; p++) begin
        z_re_clip_r[p] <= clip_z(z_re_r[p]);
        z_im_clip_r[p] <= clip_z(z_im_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_square) begin
      for (int p = 0; p < NPOL; p++) begin
        w_re_r[p] <= wraw_t'(z_re_clip_r[p]) * wraw_t'(z_re_clip_r[p])
                   - wraw_t'(z_im_clip_r[p]) * wraw_t'(z_im_clip_r[p]) + W_HALF;
        w_im_r[p] <= (wraw_t'(z_re_clip_r[p]) * wraw_t'(z_im_clip_r[p]) <<< 1) + W_HALF;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fourth power
  // ---------------------------------------------------------------------------
  w_t    [NPOL-1:0] w_re_clip_r;
  w_t    [NPOL-1:0] w_im_clip_r;
  qraw_t [NPOL-1:0] q_re_r;
  qraw_t [NPOL-1:0] q_im_r;

  always_ff @(posedge i_clk) begin
    if (i_load_clip_square) begin
      for (int p = 0; p < NPOL; p++) begin
        w_re_clip_r[p] <= clip_w(w_re_r[p]);
        w_im_clip_r[p] <= clip_w(w_im_r[p]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_fourth) begin
      for (int p = 0; p < NPOL; p++) begin
        q_re_r[p] <= qraw_t'(w_re_clip_r[p]) * qraw_t'(w_re_clip_r[p])
                   - qraw_t'(w_im_clip_r[p]) * qraw_t'(w_im_clip_r[p]) + Q_HALF;
        q_im_r[p] <= (qraw_t'(w_re_clip_r[p]) * qraw_t'(w_im_clip_r[p]) <<< 1) + Q_HALF;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_load_result) begin
      for (int p = 0; p < NPOL; p++) begin
        o_fourth[p].re <= clip_q(q_re_r[p]);
        o_fourth[p].im <= clip_q(q_im_r[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (W_ZRAW < 2 * W_SYM + 1 || W_QRAW > 64 || SHIFT_PRODUCT < 1) begin : g_width_check
    $error("estimator lane word lengths out of range");
  end

  a_known :
  assert property (@(posedge i_clk) i_load_result && !$isunknown(
      {q_re_r, q_im_r}
  ) |=> !$isunknown(
      o_fourth
  ));
`endif

endmodule
