// =============================================================================
// ib_cdest_bfly.sv : radix-4 and radix-7 butterflies with output factor
// =============================================================================

module ib_cdest_bfly
  import ib_pkg::*;
  import ib_cdest_pkg::*;
  import ib_cdest_table_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_radix7,
  input  logic                          i_inverse,
  input  logic                          i_last,
  input  logic      [    1:0]           i_drop,
  input  logic                          i_valid,
  input  gen_word_t [ROW-1:0][RMAX-1:0] i_words,
  input  factor_t   [ROW-1:0][RMAX-1:0] i_factor,
  output logic                          o_valid,
  output gen_word_t [ROW-1:0][RMAX-1:0] o_words
);

  typedef logic signed [W_SUM-1:0] sum_t;
  typedef logic signed [W_PROD:0] wide_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } sum_word_t;

  function automatic sum_word_t times_j(sum_word_t x, logic negate);
    sum_word_t y;
    y.re = negate ? x.im : -x.im;
    y.im = negate ? -x.re : x.re;
    return y;
  endfunction

  function automatic sum_word_t widen(gen_word_t x);
    sum_word_t y;
    y.re = W_SUM'(x.re);
    y.im = W_SUM'(x.im);
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic      [    4:0]           valid_r;
  gen_word_t [ROW-1:0][RMAX-1:0] in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    in_r <= i_words;
  end

  // ---------------------------------------------------------------------------
  // Radix-4, exact
  // ---------------------------------------------------------------------------
  sum_word_t [ROW-1:0][3:0] r4_r;
  sum_word_t [ROW-1:0][3:0] r4_d1_r;
  sum_word_t [ROW-1:0][3:0] r4_d2_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < ROW; g++) begin
      sum_word_t u0;
      sum_word_t u1;
      sum_word_t u2;
      sum_word_t u3;
      sum_word_t even_sum;
      sum_word_t even_diff;
      sum_word_t odd_sum;
      sum_word_t odd_diff_j;
      u0           = widen(in_r[g][0]);
      u1           = widen(in_r[g][1]);
      u2           = widen(in_r[g][2]);
      u3           = widen(in_r[g][3]);
      even_sum.re  = u0.re + u2.re;
      even_sum.im  = u0.im + u2.im;
      even_diff.re = u0.re - u2.re;
      even_diff.im = u0.im - u2.im;
      odd_sum.re   = u1.re + u3.re;
      odd_sum.im   = u1.im + u3.im;
      odd_diff_j   = times_j('{im: u1.im - u3.im, re: u1.re - u3.re}, !i_inverse);
      r4_r[g][0].re <= even_sum.re + odd_sum.re;
      r4_r[g][0].im <= even_sum.im + odd_sum.im;
      r4_r[g][1].re <= even_diff.re + odd_diff_j.re;
      r4_r[g][1].im <= even_diff.im + odd_diff_j.im;
      r4_r[g][2].re <= even_sum.re - odd_sum.re;
      r4_r[g][2].im <= even_sum.im - odd_sum.im;
      r4_r[g][3].re <= even_diff.re - odd_diff_j.re;
      r4_r[g][3].im <= even_diff.im - odd_diff_j.im;
    end
    r4_d1_r <= r4_r;
    r4_d2_r <= r4_d1_r;
  end

  // ---------------------------------------------------------------------------
  // Radix-7, pair form with Q1.14 constants
  // ---------------------------------------------------------------------------
  sum_word_t [ROW-1:0][RMAX-1:0] r7_result;

  if (N7 == 7) begin : g_radix7
    localparam int W_PAIR = W_GEN + 1;
    localparam int W_R7 = W_PAIR + W_FACTOR + 4;

    typedef logic signed [W_R7-1:0] r7_t;

    // pair sums and differences
    r7_t [ROW-1:0][3:0] pair_sum_re_r;
    r7_t [ROW-1:0][3:0] pair_sum_im_r;
    r7_t [ROW-1:0][3:1] pair_diff_re_r;
    r7_t [ROW-1:0][3:1] pair_diff_im_r;

    always_ff @(posedge i_clk) begin
      for (int g = 0; g < ROW; g++) begin
        pair_sum_re_r[g][0] <= r7_t'(in_r[g][0].re);
        pair_sum_im_r[g][0] <= r7_t'(in_r[g][0].im);
        for (int q = 1; q <= 3; q++) begin
          pair_sum_re_r[g][q]  <= r7_t'(in_r[g][q].re) + r7_t'(in_r[g][7-q].re);
          pair_sum_im_r[g][q]  <= r7_t'(in_r[g][q].im) + r7_t'(in_r[g][7-q].im);
          pair_diff_re_r[g][q] <= r7_t'(in_r[g][q].re) - r7_t'(in_r[g][7-q].re);
          pair_diff_im_r[g][q] <= r7_t'(in_r[g][q].im) - r7_t'(in_r[g][7-q].im);
        end
      end
    end

    // constant products
    r7_t [ROW-1:0]           base_re_r;
    r7_t [ROW-1:0]           base_im_r;
    r7_t [ROW-1:0]           dc_re_r;
    r7_t [ROW-1:0]           dc_im_r;
    r7_t [ROW-1:0][3:1][3:1] cos_re_r;
    r7_t [ROW-1:0][3:1][3:1] cos_im_r;
    r7_t [ROW-1:0][3:1][3:1] sin_re_r;
    r7_t [ROW-1:0][3:1][3:1] sin_im_r;

    always_ff @(posedge i_clk) begin
      for (int g = 0; g < ROW; g++) begin
        base_re_r[g] <= pair_sum_re_r[g][0] <<< Q;
        base_im_r[g] <= pair_sum_im_r[g][0] <<< Q;
        dc_re_r[g]   <= pair_sum_re_r[g][0] + pair_sum_re_r[g][1] + pair_sum_re_r[g][2] + pair_sum_re_r[g][3];
        dc_im_r[g]   <= pair_sum_im_r[g][0] + pair_sum_im_r[g][1] + pair_sum_im_r[g][2] + pair_sum_im_r[g][3];
        for (int q = 1; q <= 3; q++) begin
          for (int k = 1; k <= 3; k++) begin
            cos_re_r[g][q][k] <= pair_sum_re_r[g][q] * r7_t'(DFT7_COS[k]);
            cos_im_r[g][q][k] <= pair_sum_im_r[g][q] * r7_t'(DFT7_COS[k]);
            sin_re_r[g][q][k] <= pair_diff_re_r[g][q] * r7_t'(DFT7_SIN[k]);
            sin_im_r[g][q][k] <= pair_diff_im_r[g][q] * r7_t'(DFT7_SIN[k]);
          end
        end
      end
    end

    // output sums, rounded back by Q bits
    sum_word_t [ROW-1:0][RMAX-1:0] r7_r;

    always_ff @(posedge i_clk) begin
      for (int g = 0; g < ROW; g++) begin
        r7_r[g][0].re <= W_SUM'(dc_re_r[g]);
        r7_r[g][0].im <= W_SUM'(dc_im_r[g]);
        for (int p = 1; p < 7; p++) begin
          r7_t acc_re;
          r7_t acc_im;
          acc_re = base_re_r[g] + (r7_t'(1) <<< (Q - 1));
          acc_im = base_im_r[g] + (r7_t'(1) <<< (Q - 1));
          for (int q = 1; q <= 3; q++) begin
            int   e;
            int   k;
            logic negative;
            e = (q * p) % 7;
            k = (e <= 3) ? e : 7 - e;
            negative = (e > 3) ^ !i_inverse;
            acc_re = acc_re + cos_re_r[g][q][k] + (negative ? sin_im_r[g][q][k] : -sin_im_r[g][q][k]);
            acc_im = acc_im + cos_im_r[g][q][k] + (negative ? -sin_re_r[g][q][k] : sin_re_r[g][q][k]);
          end
          r7_r[g][p].re <= W_SUM'(acc_re >>> Q);
          r7_r[g][p].im <= W_SUM'(acc_im >>> Q);
        end
      end
    end

    assign r7_result = r7_r;
  end else begin : g_no_radix7
    assign r7_result = '0;
  end

  // ---------------------------------------------------------------------------
  // Factor products
  // ---------------------------------------------------------------------------
  typedef logic signed [W_PROD-1:0] prod_t;

  prod_t [ROW-1:0][RMAX-1:0] prod_rr_r;
  prod_t [ROW-1:0][RMAX-1:0] prod_ii_r;
  prod_t [ROW-1:0][RMAX-1:0] prod_ri_r;
  prod_t [ROW-1:0][RMAX-1:0] prod_ir_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < ROW; g++) begin
      for (int p = 0; p < RMAX; p++) begin
        sum_word_t v;
        if (i_radix7 || p >= 4) v = r7_result[g][p];
        else v = r4_d2_r[g][p%4];
        prod_rr_r[g][p] <= prod_t'(v.re) * prod_t'(i_factor[g][p].re);
        prod_ii_r[g][p] <= prod_t'(v.im) * prod_t'(i_factor[g][p].im);
        prod_ri_r[g][p] <= prod_t'(v.re) * prod_t'(i_factor[g][p].im);
        prod_ir_r[g][p] <= prod_t'(v.im) * prod_t'(i_factor[g][p].re);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  logic                          out_valid_r;
  gen_word_t [ROW-1:0][RMAX-1:0] out_r;

  function automatic logic signed [W_GEN-1:0] requantize(wide_t x, logic last, logic [1:0] drop);
    wide_t shifted;
    if (last) begin
      shifted = (x + (wide_t'(1) <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT;
      return sat_gen(shifted, WF);
    end
    unique case (drop)
      2'd0:    shifted = (x + (wide_t'(1) <<< (Q - 1))) >>> Q;
      2'd2:    shifted = (x + (wide_t'(1) <<< (Q + 1))) >>> (Q + 2);
      default: shifted = (x + (wide_t'(1) <<< (Q + 2))) >>> (Q + 3);
    endcase
    return sat_gen(shifted, W_GEN);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= valid_r[4];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < ROW; g++) begin
      for (int p = 0; p < RMAX; p++) begin
        out_r[g][p].re <= requantize(
            wide_t'(prod_rr_r[g][p]) - wide_t'(prod_ii_r[g][p]), i_last, i_drop
        );
        out_r[g][p].im <= requantize(
            wide_t'(prod_ri_r[g][p]) + wide_t'(prod_ir_r[g][p]), i_last, i_drop
        );
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_words = out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (N7 != 7) begin : g_no_radix7_check
    a_no_radix7 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_radix7));
  end

  a_drop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_drop != 2'd1));
`endif

endmodule
