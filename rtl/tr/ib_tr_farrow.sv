// =============================================================================
// ib_tr_farrow.sv : cubic Farrow interpolant of one real part
// =============================================================================

module ib_tr_farrow
  import ib_pkg::*;
  import ib_tr_pkg::*;
  import ib_tr_coef_pkg::*;
(
  input  logic                                  i_clk,
  input  logic        [LANE_STAGES-1:0]         i_load,
  input  logic signed [       TAPS-1:0][WE-1:0] i_taps,
  input  logic        [    MU_BITS-1:0]         i_mu,
  output logic signed [   W_INTERP-1:0]         o_value,
  output logic                                  o_clip
);

  // Keep one copy of the lane code in simulation models
  /* verilator no_inline_module */

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------
  typedef logic signed [W_PRE-1:0] pre_t;
  typedef logic signed [W_HALFSUM-1:0] halfsum_t;
  typedef logic signed [W_V-1:0] value_t;
  typedef logic signed [MU_BITS-1:0] mu_t;

  localparam int W_MAC = W_V + MU_BITS + 2;
  localparam int V_SHIFT = COEF_FRAC - FRAC_V;
  localparam int QUARTER = HALF / 2;

  typedef logic signed [W_MAC-1:0] mac_t;

  if (value_bound() >= (longint'(1) << (W_V - 1))) begin : g_width_check
    $error("interpolator values exceed W_V");
  end

  // Multiply-add with the rounding of the Horner step, rs(a M, MU_BITS) + v
  function automatic value_t horner(value_t acc, mu_t m, value_t v);
    mac_t sum;
    sum = mac_t'(acc) * mac_t'(m) + (mac_t'(v) <<< MU_BITS) + mac_t'(1 << (MU_BITS - 1));
    return value_t'(sum >>> MU_BITS);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 2: symmetric pairs
  // ---------------------------------------------------------------------------
  pre_t [HALF-1:0] even_r;
  pre_t [HALF-1:0] odd_r;
  mu_t             mu2_r;

  always_ff @(posedge i_clk) begin
    if (i_load[0]) begin
      for (int j = 0; j < HALF; j++) begin
        even_r[j] <= pre_t'(signed'(i_taps[j])) + pre_t'(signed'(i_taps[TAPS-1-j]));
        odd_r[j]  <= pre_t'(signed'(i_taps[j])) - pre_t'(signed'(i_taps[TAPS-1-j]));
      end
      mu2_r <= mu_t'({~i_mu[MU_BITS-1], i_mu[MU_BITS-2:0]});
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: half sums of the coefficient products
  // ---------------------------------------------------------------------------
  pre_t     [ORDER:0][HALF-1:0] term;
  halfsum_t [ORDER:0]           low_sum;
  halfsum_t [ORDER:0]           high_sum;
  halfsum_t [ORDER:0]           low_sum_r;
  halfsum_t [ORDER:0]           high_sum_r;
  mu_t                          mu3_r;

  // Even powers take the sums, odd powers the differences
  always_comb begin
    for (int p = 0; p <= ORDER; p++) begin
      for (int j = 0; j < HALF; j++) begin
        term[p][j] = (p % 2 == 0) ? even_r[j] : odd_r[j];
      end
    end
    for (int p = 0; p <= ORDER; p++) begin
      low_sum[p]  = halfsum_t'(1 << (V_SHIFT - 1));
      high_sum[p] = '0;
      for (int j = 0; j < HALF; j++) begin
        if (j < QUARTER) begin
          low_sum[p] += halfsum_t'(COEF[p][j]) * halfsum_t'(term[p][j]);
        end else begin
          high_sum[p] += halfsum_t'(COEF[p][j]) * halfsum_t'(term[p][j]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load[1]) begin
      low_sum_r  <= low_sum;
      high_sum_r <= high_sum;
      mu3_r      <= mu2_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: polynomial values v(p)
  // ---------------------------------------------------------------------------
  value_t [ORDER:0] poly_r;
  mu_t              mu4_r;

  always_ff @(posedge i_clk) begin
    if (i_load[2]) begin
      for (int p = 0; p <= ORDER; p++) begin
        poly_r[p] <= value_t'((low_sum_r[p] + high_sum_r[p]) >>> V_SHIFT);
      end
      mu4_r <= mu3_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 5 to 7: Horner steps
  // ---------------------------------------------------------------------------
  value_t acc2_r;
  value_t acc1_r;
  value_t acc0_r;
  value_t poly1_r;
  value_t poly0_r;
  value_t poly0_d_r;
  mu_t    mu5_r;
  mu_t    mu6_r;

  always_ff @(posedge i_clk) begin
    if (i_load[3]) begin
      acc2_r  <= horner(poly_r[3], mu4_r, poly_r[2]);
      poly1_r <= poly_r[1];
      poly0_r <= poly_r[0];
      mu5_r   <= mu4_r;
    end
    if (i_load[4]) begin
      acc1_r    <= horner(acc2_r, mu5_r, poly1_r);
      poly0_d_r <= poly0_r;
      mu6_r     <= mu5_r;
    end
    if (i_load[5]) begin
      acc0_r <= horner(acc1_r, mu6_r, poly0_d_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: rounding and saturation
  // ---------------------------------------------------------------------------
  localparam int W_OUT_FULL = W_V - OUT_SHIFT + 1;

  logic signed [W_OUT_FULL-1:0] rounded;
  logic                         high;
  logic                         low;

  assign rounded = W_OUT_FULL'((acc0_r + value_t'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT);
  assign high    = rounded > W_OUT_FULL'((1 << (W_INTERP - 1)) - 1);
  assign low     = rounded < -W_OUT_FULL'(1 << (W_INTERP - 1));

  always_ff @(posedge i_clk) begin
    if (i_load[6]) begin
      o_clip <= high || low;
      if (high) begin
        o_value <= {1'b0, {(W_INTERP - 1) {1'b1}}};
      end else if (low) begin
        o_value <= {1'b1, {(W_INTERP - 1) {1'b0}}};
      end else begin
        o_value <= W_INTERP'(rounded);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Polynomial values and Horner steps fit their registers without wrapping
  localparam int W_WIDE = W_HALFSUM + MU_BITS + 2;

  typedef logic signed [W_WIDE-1:0] wide_t;

  function automatic bit fits(wide_t value);
    return (value >= -(wide_t'(1) <<< (W_V - 1))) && (value < (wide_t'(1) <<< (W_V - 1)));
  endfunction

  function automatic wide_t step_wide(value_t acc, mu_t m, value_t v);
    return ((wide_t'(acc) * wide_t'(m) + wide_t'(1 << (MU_BITS - 1))) >>> MU_BITS) + wide_t'(v);
  endfunction

  for (genvar p = 0; p <= ORDER; p++) begin : g_poly_check
    a_poly_fit :
    assert property (@(posedge i_clk) i_load[2] |-> fits(
        (wide_t'(low_sum_r[p]) + wide_t'(high_sum_r[p])) >>> V_SHIFT
    ));
  end

  a_step2_fit :
  assert property (@(posedge i_clk) i_load[3] |-> fits(step_wide(poly_r[3], mu4_r, poly_r[2])));

  a_step1_fit :
  assert property (@(posedge i_clk) i_load[4] |-> fits(step_wide(acc2_r, mu5_r, poly1_r)));

  a_step0_fit :
  assert property (@(posedge i_clk) i_load[5] |-> fits(step_wide(acc1_r, mu6_r, poly0_d_r)));
`endif

endmodule
