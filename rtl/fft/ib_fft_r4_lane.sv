// =============================================================================
// ib_fft_r4_lane.sv : radix-4 butterfly with twiddles and requantization
// =============================================================================

module ib_fft_r4_lane
  import ib_fft_pkg::*;
#(
  parameter int         WD      = 11,
  parameter int         WT      = 9,
  parameter bit         INVERSE = 1'b0,
  parameter lane_kind_e KIND    = LANE_TABLE
) (
  input  logic                              i_clk,
  input  logic [      LAT_R4-1:0]           i_enable,
  input  logic [             3:0][2*WD-1:0] i_data,
  input  logic [             3:1][2*WT-1:0] i_twiddle,
  output logic [             3:0][2*WD-1:0] o_data,
  output logic [W_LANE_COUNT-1:0]           o_count
);

  localparam int WY = WD + 2;
  localparam int WP = WY + WT + 1;

  typedef logic signed [WD-1:0] part_t;
  typedef logic signed [WY-1:0] sum_t;

  part_t [             3:0]           in_re;
  part_t [             3:0]           in_im;
  sum_t  [             3:0]           t_re;
  sum_t  [             3:0]           t_im;
  sum_t  [             3:0]           y_re;
  sum_t  [             3:0]           y_im;
  sum_t  [             3:0]           y_re_r;
  sum_t  [             3:0]           y_im_r;

  logic  [             3:0][2*WP-1:0] product;
  logic  [             3:0][2*WD-1:0] requant;
  logic  [             3:0][     1:0] clip;
  logic  [W_LANE_COUNT-1:0]           clip_count;
  logic  [      2*3*WT-1:0]           unused_twiddle;

  for (genvar q = 0; q < 4; q++) begin : g_split
    assign in_re[q] = i_data[q][WD-1:0];
    assign in_im[q] = i_data[q][2*WD-1:WD];
  end

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  always_comb begin
    t_re[0] = WY'(in_re[0]) + WY'(in_re[2]);
    t_im[0] = WY'(in_im[0]) + WY'(in_im[2]);
    t_re[1] = WY'(in_re[0]) - WY'(in_re[2]);
    t_im[1] = WY'(in_im[0]) - WY'(in_im[2]);
    t_re[2] = WY'(in_re[1]) + WY'(in_re[3]);
    t_im[2] = WY'(in_im[1]) + WY'(in_im[3]);
    t_re[3] = WY'(in_re[1]) - WY'(in_re[3]);
    t_im[3] = WY'(in_im[1]) - WY'(in_im[3]);

    y_re[0] = t_re[0] + t_re[2];
    y_im[0] = t_im[0] + t_im[2];
    y_re[2] = t_re[0] - t_re[2];
    y_im[2] = t_im[0] - t_im[2];

    // Output 1 takes t1 - j t3 forward and t1 + j t3 inverse
    if (!INVERSE) begin
      y_re[1] = t_re[1] + t_im[3];
      y_im[1] = t_im[1] - t_re[3];
      y_re[3] = t_re[1] - t_im[3];
      y_im[3] = t_im[1] + t_re[3];
    end else begin
      y_re[1] = t_re[1] - t_im[3];
      y_im[1] = t_im[1] + t_re[3];
      y_re[3] = t_re[1] + t_im[3];
      y_im[3] = t_im[1] - t_re[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[0]) begin
      y_re_r <= y_re;
      y_im_r <= y_im;
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddles
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < 4; r++) begin : g_rotate
    localparam rot_kind_e ROT = rot_kind(KIND, r);

    if (ROT == ROT_TABLE) begin : g_table
      ib_fft_twiddle_mult #(
        .WIN(WY),
        .WT (WT),
        .WP (WP)
      ) u_mult (
        .i_clk    (i_clk),
        .i_enable (i_enable[1]),
        .i_data   ({y_im_r[r], y_re_r[r]}),
        .i_twiddle(i_twiddle[r]),
        .o_product(product[r])
      );
    end else begin : g_fixed
      ib_fft_twiddle_fixed #(
        .WIN    (WY),
        .WT     (WT),
        .WP     (WP),
        .QUARTER(ROT == ROT_QUARTER),
        .INVERSE(INVERSE)
      ) u_fixed (
        .i_clk    (i_clk),
        .i_enable (i_enable[1]),
        .i_data   ({y_im_r[r], y_re_r[r]}),
        .o_product(product[r])
      );
    end
  end

  // Twiddle ports of unity rotations are left open by design
  assign unused_twiddle = i_twiddle;

  // ---------------------------------------------------------------------------
  // Requantization
  // ---------------------------------------------------------------------------
  for (genvar r = 0; r < 4; r++) begin : g_requant
    ib_fft_requant #(
      .WIN   (WP),
      .SHIFT (WT),
      .WOUT  (WD),
      .BIASED(1'b1)
    ) u_re (
      .i_data(product[r][WP-1:0]),
      .o_data(requant[r][WD-1:0]),
      .o_clip(clip[r][0])
    );

    ib_fft_requant #(
      .WIN   (WP),
      .SHIFT (WT),
      .WOUT  (WD),
      .BIASED(1'b1)
    ) u_im (
      .i_data(product[r][2*WP-1:WP]),
      .o_data(requant[r][2*WD-1:WD]),
      .o_clip(clip[r][1])
    );
  end

  always_comb begin
    clip_count = '0;
    for (int i = 0; i < LANE_CLIPS_R4; i++) clip_count += W_LANE_COUNT'(clip[i/2][i%2]);
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[2]) begin
      o_data  <= requant;
      o_count <= clip_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) i_enable[2] && !$isunknown(
      product
  ) |=> !$isunknown(
      {o_data, o_count}
  ))
  else $error("lane output unknown after a known product");
`endif

endmodule
