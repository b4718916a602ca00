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

`ifndef SYNTHESIS
  localparam int WREF = WIN + 2;

  localparam logic signed [WREF-1:0] REF_HALF = BIASED ? '0 : WREF'(1) <<< (SHIFT - 1);
  localparam logic signed [WREF-1:0] REF_MAX = (WREF'(1) <<< (WOUT - 1)) - WREF'(1);
  localparam logic signed [WREF-1:0] REF_MIN = -(WREF'(1) <<< (WOUT - 1));

  logic signed [WREF-1:0] exact;
  logic signed [WREF-1:0] limited;

  // Rounded at full width, then clamped, so a wrap shows as a mismatch. The
  // module has no clock, so the check is a deferred immediate assertion.
  always_comb begin
    exact   = (WREF'(i_data) + REF_HALF) >>> SHIFT;
    limited = (exact > REF_MAX) ? REF_MAX : ((exact < REF_MIN) ? REF_MIN : exact);
    if (!$isunknown(i_data)) begin
      a_saturate :
      assert final (WREF'(o_data) == limited && o_clip == (exact != limited))
      else $error("requantized %0d to %0d, expected %0d", i_data, o_data, limited);
    end
  end
`endif

endmodule
