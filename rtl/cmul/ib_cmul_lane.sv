// =============================================================================
// ib_cmul_lane.sv : one bin of the coefficient multiply
// =============================================================================

module ib_cmul_lane
  import ib_pkg::*;
(
  input logic i_clk,
  input logic i_cfg_rst_n,

  // Coefficient store
  input  logic [     1:0]           i_wr_en,
  input  logic [2*WF-1:0]           i_wr_coef,
  output logic [     1:0][2*WF-1:0] o_coef,

  // Datapath, with the bin registered by the parent on the select load
  input  logic       i_load_select,
  input  logic       i_load_product,
  input  logic       i_bank,
  input  cd_t        i_data,
  output cd_t        o_data,
  output logic [1:0] o_clip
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

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  coef_t [1:0] bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_cfg_rst_n) begin
        bank_r[b] <= '0;
      end else if (i_wr_en[b]) begin
        bank_r[b] <= coef_t'(i_wr_coef);
      end
    end
  end

  assign o_coef = bank_r;

  // ---------------------------------------------------------------------------
  // Bank selection
  // ---------------------------------------------------------------------------
  // The block tag fans out to every lane, so the selected coefficient is
  // registered before the multiplier rather than muxed in front of it.
  coef_t coef_r;

  always_ff @(posedge i_clk) begin
    if (i_load_select) begin
      coef_r <= bank_r[i_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Complex product with rounding offset
  // ---------------------------------------------------------------------------
  logic signed [W_SUM-1:0] sum_re_nxt;
  logic signed [W_SUM-1:0] sum_im_nxt;
  logic signed [W_SUM-1:0] sum_re_r;
  logic signed [W_SUM-1:0] sum_im_r;

  always_comb begin
    sum_re_nxt = W_SUM'(i_data.re) * W_SUM'(coef_r.re) - W_SUM'(i_data.im) * W_SUM'(coef_r.im) + HALF;
    sum_im_nxt = W_SUM'(i_data.re) * W_SUM'(coef_r.im) + W_SUM'(i_data.im) * W_SUM'(coef_r.re) + HALF;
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

  a_one_write: assert property (@(posedge i_clk) disable iff (!i_cfg_rst_n)
    !(&i_wr_en));
`endif
  // verilog_format: on

endmodule
