// =============================================================================
// ib_fe_dc.sv : per-lane skew gearbox and DC removal
// =============================================================================

module ib_fe_dc
  import ib_pkg::*;
  import ib_fe_pkg::*;
(
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_valid,
  input  logic [     P-1:0][W_ADC-1:0] i_adc,
  input  logic [W_SKEW-1:0]            i_skew,
  input  logic                         i_reload,
  input  logic                         i_freeze,
  input  logic                         i_preset,
  input  logic [       3:0]            i_mu,
  input  logic                         i_preset_next,
  input  logic [       3:0]            i_mu_next,
  input  logic [      15:0]            i_init,
  input  logic [      15:0]            i_reset_init,
  output logic [     P-1:0][  W_Y-1:0] o_y,
  output logic [      15:0]            o_dc
);

  localparam int W_DC_SUB = W_STATE - DC_SUB_SHIFT + 1;

  logic        [       P-1:0][W_ADC-1:0] history_r;
  logic                                  history_valid_r;
  logic        [     2*P-1:0][W_ADC-1:0] stream;
  logic        [       P-1:0][W_ADC-1:0] skewed;
  logic signed [ W_STATE-1:0]            dc_read;
  logic signed [W_DC_SUB-1:0]            dc_sub;
  logic        [       P-1:0][  W_Y-1:0] y_nxt;
  logic        [       P-1:0][  W_Y-1:0] y_r;
  logic signed [    W_SX-1:0]            sample_sum;
  logic signed [  W_MEAN-1:0]            mean_product;
  logic signed [ W_STATE-1:0]            mean_nxt;
  logic signed [ W_STATE-1:0]            mean_r;

  // ---------------------------------------------------------------------------
  // Skew gearbox
  // ---------------------------------------------------------------------------
  // The history reads as zero until the first word after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_valid_r <= 1'b0;
    end else if (i_valid) begin
      history_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      history_r <= i_adc;
    end
  end

  assign stream = {i_adc, history_valid_r ? history_r : '0};

  always_comb begin
    logic [SKEW_MAX:0][W_ADC-1:0] window;
    for (int k = 0; k < P; k++) begin
      for (int d = 0; d <= SKEW_MAX; d++) begin
        window[d] = stream[P+k-d];
      end
      skewed[k] = window[i_skew];
    end
  end

  // ---------------------------------------------------------------------------
  // DC subtraction
  // ---------------------------------------------------------------------------
  assign dc_sub = W_DC_SUB'((33'(dc_read) + 33'(1 <<< (DC_SUB_SHIFT - 1))) >>> DC_SUB_SHIFT);

  always_comb begin
    for (int k = 0; k < P; k++) begin
      y_nxt[k] = W_Y'((W_Y'($signed(skewed[k])) <<< F_Y) - dc_sub);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      y_r <= y_nxt;
    end
  end

  assign o_y = y_r;

  // ---------------------------------------------------------------------------
  // Word mean
  // ---------------------------------------------------------------------------
  ib_fe_sum #(
    .COUNT(P),
    .W_IN (W_ADC),
    .W_OUT(W_SX)
  ) u_sum (
    .i_clk    (i_clk),
    .i_advance(i_valid),
    .i_data   (skewed),
    .o_sum    (sample_sum)
  );

  assign mean_product = W_MEAN'(sample_sum) * W_MEAN'(MEAN_RECIP);

  always_comb begin
    logic signed [W_MEAN-1:0] shifted;
    shifted = mean_product >>> 4;
    if (shifted > W_MEAN'(32'sh7fff_ffff)) mean_nxt = 32'sh7fff_ffff;
    else if (shifted < -W_MEAN'(64'sh8000_0000)) mean_nxt = 32'sh8000_0000;
    else mean_nxt = W_STATE'(shifted);
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mean_r <= mean_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop
  // ---------------------------------------------------------------------------
  ib_fe_loop #(
    .WIDTH(W_STATE),
    .START(START_DC + L_DC - 1)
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
    .i_estimate   (mean_r),
    .o_read       (dc_read),
    .o_status     (o_dc)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_history_cleared :
  assert property (@(posedge i_clk) !i_rst_n |=> !history_valid_r);

  a_history_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |=> history_valid_r && history_r == $past(
      i_adc
  ));

  a_dc_sub_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> dc_sub >= -W_DC_SUB'(512) && dc_sub <= W_DC_SUB'(512));
`endif

endmodule
