// =============================================================================
// ib_cmul_lane.sv : one bin of the coefficient multiply
// =============================================================================

module ib_cmul_lane
  import ib_pkg::*;
(
  input logic i_clk,

  // Datapath, with the bin and its coefficient registered by the parent
  input  logic [2*WF-1:0] i_coef,
  input  logic            i_load_product,
  input  cd_t             i_data,
  output cd_t             o_data,
  output logic [     1:0] o_clip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // A full-scale product sum needs WD + WF bits plus one for the corner
  // (-2^(WD-1)) * (-2^(WF-1)) on both terms.
  localparam int W_SUM = WD + WF + 1;
  localparam int SHIFT = WF - 1;
  localparam int W_SHIFT = W_SUM - SHIFT;

  localparam logic signed [W_SUM-1:0] HALF = W_SUM'(1) <<< (SHIFT - 1);
  localparam logic signed [WD-1:0] D_MAX = {1'b0, {(WD - 1) {1'b1}}};
  localparam logic signed [WD-1:0] D_MIN = {1'b1, {(WD - 1) {1'b0}}};

  typedef struct packed {
    logic signed [WF-1:0] im;
    logic signed [WF-1:0] re;
  } coef_t;

  coef_t coef;

  assign coef = coef_t'(i_coef);

  // ---------------------------------------------------------------------------
  // Complex product with rounding offset
  // ---------------------------------------------------------------------------
  logic signed [W_SUM-1:0] sum_re_nxt;
  logic signed [W_SUM-1:0] sum_im_nxt;
  logic signed [W_SUM-1:0] sum_re_r;
  logic signed [W_SUM-1:0] sum_im_r;

  always_comb begin
    sum_re_nxt = W_SUM'(i_data.re) * W_SUM'(coef.re) - W_SUM'(i_data.im) * W_SUM'(coef.im) + HALF;
    sum_im_nxt = W_SUM'(i_data.re) * W_SUM'(coef.im) + W_SUM'(i_data.im) * W_SUM'(coef.re) + HALF;
  end

  always_ff @(posedge i_clk) begin
    if (i_load_product) begin
      sum_re_r <= sum_re_nxt;
      sum_im_r <= sum_im_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and saturate
  // ---------------------------------------------------------------------------
  logic signed [W_SHIFT-1:0] shift_re;
  logic signed [W_SHIFT-1:0] shift_im;
  logic                      over_re;
  logic                      over_im;
  logic                      under_re;
  logic                      under_im;
  cd_t                       result;

  assign shift_re = W_SHIFT'(sum_re_r >>> SHIFT);
  assign shift_im = W_SHIFT'(sum_im_r >>> SHIFT);

  assign over_re  = shift_re > W_SHIFT'(D_MAX);
  assign over_im  = shift_im > W_SHIFT'(D_MAX);
  assign under_re = shift_re < W_SHIFT'(D_MIN);
  assign under_im = shift_im < W_SHIFT'(D_MIN);

  always_comb begin
    result.re = over_re ? D_MAX : under_re ? D_MIN : shift_re[WD-1:0];
    result.im = over_im ? D_MAX : under_im ? D_MIN : shift_im[WD-1:0];
  end

  // Clip flags leave beside the result, for the count in the parent
  assign o_clip = {over_im | under_im, over_re | under_re};

  // The parent registers the result, so that the lane border lies in front
  // of a register of the parent and not behind one of the lane.
  assign o_data = result;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // verilog_format: off
`ifndef SYNTHESIS
  if (SHIFT < 1) begin : g_shift_check
    $error("coefficient width leaves no fraction bits");
  end
`endif
  // verilog_format: on

endmodule
