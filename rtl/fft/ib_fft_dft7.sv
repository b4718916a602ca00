// =============================================================================
// ib_fft_dft7.sv : 7-point DFT with constant multipliers
// =============================================================================

module ib_fft_dft7
  import ib_fft_pkg::*;
#(
  parameter int WD      = 11,
  parameter int WT      = 9,
  parameter bit INVERSE = 1'b0,
  parameter int DROP    = 1
) (
  input  logic                              i_clk,
  input  logic [    LAT_DFT7-1:0]           i_enable,
  input  logic [             6:0][2*WD-1:0] i_data,
  output logic [             6:0][2*WD-1:0] o_data,
  output logic [W_LANE_COUNT-1:0]           o_count
);

  localparam int WPAIR = WD + 1;
  localparam int WPROD = WPAIR + WT;
  localparam int WACC = WD + WT + 4;
  localparam int SHIFT = WT - 1 + DROP;

  // Half of the last rounding step, added early to keep it off the last clock
  localparam int HALF = 1 << (SHIFT - 1);

  typedef logic signed [WD-1:0] part_t;
  typedef logic signed [WPAIR-1:0] pair_t;
  typedef logic signed [WPROD-1:0] prod_t;
  typedef logic signed [WACC-1:0] acc_t;

  function automatic int magnitude(int value);
    return (value < 0) ? -value : value;
  endfunction

  // Constants by index 1 to 3, index 0 unused. The products take the
  // magnitude and the sums the sign, so that no multiplier sees a
  // sign-extended negative constant.
  typedef int const_t[4];
  localparam const_t COS = '{0, dft7_cos(WT, 1), dft7_cos(WT, 2), dft7_cos(WT, 3)};
  localparam const_t SIN = '{0, dft7_sin(WT, 1), dft7_sin(WT, 2), dft7_sin(WT, 3)};
  localparam const_t COS_MAG = '{0, magnitude(COS[1]), magnitude(COS[2]), magnitude(COS[3])};
  localparam const_t SIN_MAG = '{0, magnitude(SIN[1]), magnitude(SIN[2]), magnitude(SIN[3])};

  // Folded index and sign of the constant for m k mod 7
  function automatic int fold(int r);
    return ((r % 7) <= 3) ? (r % 7) : 7 - (r % 7);
  endfunction

  function automatic bit negative(int r);
    return (r % 7) > 3;
  endfunction

  function automatic acc_t signed_term(prod_t value, bit minus);
    return minus ? -WACC'(value) : WACC'(value);
  endfunction

  function automatic acc_t cos_term(prod_t value, int c);
    return signed_term(value, COS[c%4] < 0);
  endfunction

  function automatic acc_t sin_term(prod_t value, int r);
    return signed_term(value, negative(r) ^ (SIN[fold(r)] < 0));
  endfunction

  part_t       [             6:0]           x_re;
  part_t       [             6:0]           x_im;

  part_t                                    x0_re_r;
  part_t                                    x0_im_r;
  pair_t       [             3:1]           s_re_r;
  pair_t       [             3:1]           s_im_r;
  pair_t       [             3:1]           d_re_r;
  pair_t       [             3:1]           d_im_r;

  acc_t                                     y_re_r;
  acc_t                                     y_im_r;
  logic signed [          WD+1:0]           head_re_r;
  logic signed [          WD+1:0]           head_im_r;
  logic signed [          WD+1:0]           tail_re_r;
  logic signed [          WD+1:0]           tail_im_r;
  prod_t       [             3:1][     3:1] sc_re_r;
  prod_t       [             3:1][     3:1] sc_im_r;
  prod_t       [             3:1][     3:1] ds_re_r;
  prod_t       [             3:1][     3:1] ds_im_r;

  acc_t                                     dc_r;
  acc_t                                     dc_im_r;
  acc_t        [             3:1]           a_re;
  acc_t        [             3:1]           a_im;
  acc_t        [             3:1]           b_re;
  acc_t        [             3:1]           b_im;
  acc_t        [             3:1]           a_re_r;
  acc_t        [             3:1]           a_im_r;
  acc_t        [             3:1]           b_re_r;
  acc_t        [             3:1]           b_im_r;

  acc_t        [             6:0]           z_re;
  acc_t        [             6:0]           z_im;
  logic        [             6:0][2*WD-1:0] requant;
  logic        [             6:0][     1:0] clip;
  logic        [W_LANE_COUNT-1:0]           clip_count;

  for (genvar n = 0; n < 7; n++) begin : g_split
    assign x_re[n] = i_data[n][WD-1:0];
    assign x_im[n] = i_data[n][2*WD-1:WD];
  end

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_enable[0]) begin
      x0_re_r <= x_re[0];
      x0_im_r <= x_im[0];
      for (int m = 1; m <= 3; m++) begin
        s_re_r[m] <= WPAIR'(x_re[m]) + WPAIR'(x_re[7-m]);
        s_im_r[m] <= WPAIR'(x_im[m]) + WPAIR'(x_im[7-m]);
        d_re_r[m] <= WPAIR'(x_re[m]) - WPAIR'(x_re[7-m]);
        d_im_r[m] <= WPAIR'(x_im[m]) - WPAIR'(x_im[7-m]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Constant products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_enable[1]) begin
      y_re_r    <= (WACC'(x0_re_r) <<< (WT - 1)) + WACC'(HALF);
      y_im_r    <= (WACC'(x0_im_r) <<< (WT - 1)) + WACC'(HALF);
      head_re_r <= (WD + 2)'(x0_re_r) + (WD + 2)'(s_re_r[1]);
      head_im_r <= (WD + 2)'(x0_im_r) + (WD + 2)'(s_im_r[1]);
      tail_re_r <= (WD + 2)'(s_re_r[2]) + (WD + 2)'(s_re_r[3]);
      tail_im_r <= (WD + 2)'(s_im_r[2]) + (WD + 2)'(s_im_r[3]);
      for (int m = 1; m <= 3; m++) begin
        for (int c = 1; c <= 3; c++) begin
          sc_re_r[m][c] <= WPROD'(s_re_r[m]) * WPROD'(COS_MAG[c]);
          sc_im_r[m][c] <= WPROD'(s_im_r[m]) * WPROD'(COS_MAG[c]);
          ds_re_r[m][c] <= WPROD'(d_re_r[m]) * WPROD'(SIN_MAG[c]);
          ds_im_r[m][c] <= WPROD'(d_im_r[m]) * WPROD'(SIN_MAG[c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums
  // ---------------------------------------------------------------------------
  // Each sum is a two-level tree: (Y + P1) + (P2 + P3) and (P1 + P2) + P3
  always_comb begin
    for (int k = 1; k <= 3; k++) begin
      a_re[k] = (y_re_r + cos_term(sc_re_r[1][fold(k)], fold(k))) +
          (cos_term(sc_re_r[2][fold(2*k)], fold(2 * k)) +
           cos_term(sc_re_r[3][fold(3*k)], fold(3 * k)));
      a_im[k] = (y_im_r + cos_term(sc_im_r[1][fold(k)], fold(k))) +
          (cos_term(sc_im_r[2][fold(2*k)], fold(2 * k)) +
           cos_term(sc_im_r[3][fold(3*k)], fold(3 * k)));
      b_re[k] = (sin_term(ds_re_r[1][fold(k)], k) + sin_term(ds_re_r[2][fold(2*k)], 2 * k)) +
          sin_term(ds_re_r[3][fold(3*k)], 3 * k);
      b_im[k] = (sin_term(ds_im_r[1][fold(k)], k) + sin_term(ds_im_r[2][fold(2*k)], 2 * k)) +
          sin_term(ds_im_r[3][fold(3*k)], 3 * k);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) begin
      a_re_r  <= a_re;
      a_im_r  <= a_im;
      b_re_r  <= b_re;
      b_im_r  <= b_im;
      dc_r    <= ((WACC'(head_re_r) + WACC'(tail_re_r)) <<< (WT - 1)) + WACC'(HALF);
      dc_im_r <= ((WACC'(head_im_r) + WACC'(tail_im_r)) <<< (WT - 1)) + WACC'(HALF);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // Forward bin k takes A - jB and bin 7 - k takes A + jB, inverse the reverse
  always_comb begin
    z_re[0] = dc_r;
    z_im[0] = dc_im_r;
    for (int k = 1; k <= 3; k++) begin
      if (!INVERSE) begin
        z_re[k]   = a_re_r[k] + b_im_r[k];
        z_im[k]   = a_im_r[k] - b_re_r[k];
        z_re[7-k] = a_re_r[k] - b_im_r[k];
        z_im[7-k] = a_im_r[k] + b_re_r[k];
      end else begin
        z_re[k]   = a_re_r[k] - b_im_r[k];
        z_im[k]   = a_im_r[k] + b_re_r[k];
        z_re[7-k] = a_re_r[k] + b_im_r[k];
        z_im[7-k] = a_im_r[k] - b_re_r[k];
      end
    end
  end

  for (genvar k = 0; k < 7; k++) begin : g_requant
    ib_fft_requant #(
      .WIN   (WACC),
      .SHIFT (SHIFT),
      .WOUT  (WD),
      .BIASED(1'b1)
    ) u_re (
      .i_data(z_re[k]),
      .o_data(requant[k][WD-1:0]),
      .o_clip(clip[k][0])
    );

    ib_fft_requant #(
      .WIN   (WACC),
      .SHIFT (SHIFT),
      .WOUT  (WD),
      .BIASED(1'b1)
    ) u_im (
      .i_data(z_im[k]),
      .o_data(requant[k][2*WD-1:WD]),
      .o_clip(clip[k][1])
    );
  end

  always_comb begin
    clip_count = '0;
    for (int i = 0; i < LANE_CLIPS_DFT7; i++) clip_count += W_LANE_COUNT'(clip[i/2][i%2]);
  end

  // Output register
  logic [6:0][2*WD-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (i_enable[3]) begin
      data_r  <= requant;
      o_count <= clip_count;
    end
  end

  assign o_data = data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (DROP < 1) begin : g_bad_drop
    $error("ib_fft_dft7: DROP must be at least 1");
  end

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) i_enable[3] && !$isunknown(
      {a_re_r, a_im_r, b_re_r, b_im_r, dc_r, dc_im_r}
  ) |=> !$isunknown(
      {o_data, o_count}
  ))
  else $error("DFT-7 output unknown after known partial sums");
`endif

endmodule
