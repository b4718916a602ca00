// =============================================================================
// ib_fft_requant.sv : round half up, then saturate one part
// =============================================================================

module ib_fft_requant #(
  parameter int WIN    = 24,
  parameter int SHIFT  = 8,
  parameter int WOUT   = 11,
  parameter bit BIASED = 1'b0
) (
  input  logic signed [ WIN-1:0] i_data,
  output logic signed [WOUT-1:0] o_data,
  output logic                   o_clip
);

  localparam int WSUM = WIN + 1;
  localparam int WROUND = WSUM - SHIFT;

  logic signed [  WSUM-1:0] biased;
  logic signed [WROUND-1:0] rounded;
  logic                     above;
  logic                     below;

  // Round half up, unless the input already holds the half
  if (BIASED) begin : g_biased
    assign biased = WSUM'(i_data);
  end else begin : g_bias
    assign biased = WSUM'(i_data) + (WSUM'(1) <<< (SHIFT - 1));
  end
  assign rounded = WROUND'(biased >>> SHIFT);

  // Saturate
  assign above   = !rounded[WROUND-1] && (rounded[WROUND-2:WOUT-1] != '0);
  assign below   = rounded[WROUND-1] && (rounded[WROUND-2:WOUT-1] != '1);
  assign o_clip  = above || below;

  always_comb begin
    if (above) o_data = {1'b0, {(WOUT - 1) {1'b1}}};
    else if (below) o_data = {1'b1, {(WOUT - 1) {1'b0}}};
    else o_data = rounded[WOUT-1:0];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (SHIFT < 1 || WROUND <= WOUT) begin : g_bad_width
    $error("ib_fft_requant: SHIFT must be at least 1 and the rounded width above WOUT");
  end

endmodule
