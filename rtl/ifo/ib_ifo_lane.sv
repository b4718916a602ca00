// =============================================================================
// ib_ifo_lane.sv : round one kept sample to the output width
// =============================================================================

module ib_ifo_lane
  import ib_pkg::*;
(
  input  logic       i_clk,
  input  logic       i_load,
  input  logic       i_load_round,
  input  cd_t        i_data,
  output ce_t        o_data,
  output logic [1:0] o_clip
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  localparam logic signed [WE-1:0] E_MAX = {1'b0, {(WE - 1) {1'b1}}};

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // The kept sample is registered on arrival, so the path from the inverse
  // transform output across the lane border carries no logic.
  cd_t data_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      data_r <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  ce_t        result;
  logic [1:0] clip;

  if (WD > WE) begin : g_round
    localparam int SHIFT = WD - WE;
    localparam int W_ROUND = WD + 1;

    localparam logic signed [W_ROUND-1:0] HALF = W_ROUND'(1) <<< (SHIFT - 1);

    logic signed [      W_ROUND-1:0] sum_re;
    logic signed [      W_ROUND-1:0] sum_im;
    logic signed [W_ROUND-SHIFT-1:0] shift_re;
    logic signed [W_ROUND-SHIFT-1:0] shift_im;
    logic                            over_re;
    logic                            over_im;

    // Rounding can only push the value past the top, never below the bottom
    assign sum_re   = W_ROUND'(data_r.re) + HALF;
    assign sum_im   = W_ROUND'(data_r.im) + HALF;
    assign shift_re = (W_ROUND - SHIFT)'(sum_re >>> SHIFT);
    assign shift_im = (W_ROUND - SHIFT)'(sum_im >>> SHIFT);
    assign over_re  = shift_re > (W_ROUND - SHIFT)'(E_MAX);
    assign over_im  = shift_im > (W_ROUND - SHIFT)'(E_MAX);

    always_comb begin
      result.re = over_re ? E_MAX : shift_re[WE-1:0];
      result.im = over_im ? E_MAX : shift_im[WE-1:0];
      clip      = {over_im, over_re};
    end
  end else if (WD == WE) begin : g_pass
    always_comb begin
      result.re = data_r.re;
      result.im = data_r.im;
      clip      = '0;
    end
  end else begin : g_widen
    localparam int SHIFT = WE - WD;

    always_comb begin
      result.re = WE'(data_r.re) <<< SHIFT;
      result.im = WE'(data_r.im) <<< SHIFT;
      clip      = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_round) begin
      o_data <= result;
      o_clip <= clip;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int W_REF = ((WD > WE) ? WD : WE) + 2;
  localparam int REF_SHIFT = (WD > WE) ? WD - WE : 0;
  localparam int REF_WIDEN = (WE > WD) ? WE - WD : 0;

  localparam logic signed [W_REF-1:0] REF_HALF = (REF_SHIFT > 0) ? W_REF'(1) <<< (REF_SHIFT - 1) : '0;
  localparam logic signed [W_REF-1:0] REF_MAX = W_REF'(E_MAX);
  localparam logic signed [W_REF-1:0] REF_MIN = -W_REF'(E_MAX) - W_REF'(1);

  typedef logic signed [W_REF-1:0] ref_t;

  // Rounded at full width before the clamp
  function automatic ref_t exact(logic signed [WD-1:0] value);
    return ((ref_t'(value) <<< REF_WIDEN) + REF_HALF) >>> REF_SHIFT;
  endfunction

  function automatic ref_t limit(ref_t value);
    return (value > REF_MAX) ? REF_MAX : ((value < REF_MIN) ? REF_MIN : value);
  endfunction

  // Saturated one clock after the rounding load, never wrapped
  a_requant :
  assert property (@(posedge i_clk) i_load_round && !$isunknown(
      data_r
  ) |=> ref_t'(o_data.re) == limit(
      exact($past(data_r.re))
  ) && ref_t'(o_data.im) == limit(
      exact($past(data_r.im))
  ));

  a_clip :
  assert property (@(posedge i_clk) i_load_round && !$isunknown(
      data_r
  ) |=> o_clip[0] == (limit(
      exact($past(data_r.re))
  ) != exact(
      $past(data_r.re)
  )) && o_clip[1] == (limit(
      exact($past(data_r.im))
  ) != exact(
      $past(data_r.im)
  )));
`endif

endmodule
