// =============================================================================
// ib_fft_twiddle_mult.sv : butterfly output times a table twiddle
// =============================================================================

module ib_fft_twiddle_mult #(
  parameter int WIN = 13,
  parameter int WT  = 9,
  parameter int WP  = WIN + WT + 1
) (
  input  logic             i_clk,
  input  logic             i_enable,
  input  logic [2*WIN-1:0] i_data,
  input  logic [ 2*WT-1:0] i_twiddle,
  output logic [ 2*WP-1:0] o_product
);

  localparam int WPROD = WIN + WT;

  // The product carries the half of the rounding that follows it (shift WT),
  // so that the last clock of the stage holds one add less
  localparam int HALF = 1 << (WT - 1);

  logic signed [  WIN-1:0] data_re;
  logic signed [  WIN-1:0] data_im;
  logic signed [   WT-1:0] twiddle_re;
  logic signed [   WT-1:0] twiddle_im;
  logic signed [WPROD-1:0] re_re_r;
  logic signed [WPROD-1:0] im_im_r;
  logic signed [WPROD-1:0] re_im_r;
  logic signed [WPROD-1:0] im_re_r;
  logic signed [   WP-1:0] product_re;
  logic signed [   WP-1:0] product_im;

  assign data_re    = i_data[WIN-1:0];
  assign data_im    = i_data[2*WIN-1:WIN];
  assign twiddle_re = i_twiddle[WT-1:0];
  assign twiddle_im = i_twiddle[2*WT-1:WT];

  // Partial products
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      re_re_r <= WPROD'(data_re) * WPROD'(twiddle_re) + WPROD'(HALF);
      im_im_r <= WPROD'(data_im) * WPROD'(twiddle_im);
      re_im_r <= WPROD'(data_re) * WPROD'(twiddle_im) + WPROD'(HALF);
      im_re_r <= WPROD'(data_im) * WPROD'(twiddle_re);
    end
  end

  // Complex sum
  assign product_re = WP'(re_re_r) - WP'(im_im_r);
  assign product_im = WP'(re_im_r) + WP'(im_re_r);
  assign o_product  = {product_im, product_re};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (WP < WPROD + 1) begin : g_bad_width
    $error("ib_fft_twiddle_mult: WP too narrow for the complex sum");
  end

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) i_enable && !$isunknown(
      {i_data, i_twiddle}
  ) |=> !$isunknown(
      o_product
  ))
  else $error("twiddle product unknown after a known input");
`endif

endmodule
