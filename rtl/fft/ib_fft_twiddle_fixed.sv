// =============================================================================
// ib_fft_twiddle_fixed.sv : butterfly output times 1 or a quarter turn
// =============================================================================

module ib_fft_twiddle_fixed #(
  parameter int WIN     = 13,
  parameter int WT      = 9,
  parameter int WP      = WIN + WT + 1,
  parameter bit QUARTER = 1'b0,
  parameter bit INVERSE = 1'b0
) (
  input  logic             i_clk,
  input  logic             i_enable,
  input  logic [2*WIN-1:0] i_data,
  output logic [ 2*WP-1:0] o_product
);

  localparam int WROT = WIN + 1;

  logic signed [ WIN-1:0] data_re;
  logic signed [ WIN-1:0] data_im;
  logic signed [WROT-1:0] rotated_re;
  logic signed [WROT-1:0] rotated_im;
  logic signed [WROT-1:0] rotated_re_r;
  logic signed [WROT-1:0] rotated_im_r;

  assign data_re = i_data[WIN-1:0];
  assign data_im = i_data[2*WIN-1:WIN];

  // Exact rotation
  always_comb begin
    if (!QUARTER) begin
      rotated_re = WROT'(data_re);
      rotated_im = WROT'(data_im);
    end else if (!INVERSE) begin
      rotated_re = WROT'(data_im);
      rotated_im = -WROT'(data_re);
    end else begin
      rotated_re = -WROT'(data_im);
      rotated_im = WROT'(data_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      rotated_re_r <= rotated_re + WROT'(1);
      rotated_im_r <= rotated_im + WROT'(1);
    end
  end

  // Same scale as a table product, which carries the rounding half
  // 2^(WT-1), so the register holds the rotated word plus one
  assign o_product = {WP'(rotated_im_r) <<< (WT - 1), WP'(rotated_re_r) <<< (WT - 1)};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (WP < WROT + WT - 1) begin : g_bad_width
    $error("ib_fft_twiddle_fixed: WP too narrow for the scaled word");
  end

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge i_clk) i_enable && !$isunknown(i_data) |=> !$isunknown(o_product))
  else $error("rotated word unknown after a known input");
`endif

endmodule
