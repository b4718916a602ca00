// =============================================================================
// ib_tr_lane.sv : interpolants of one symbol position
// =============================================================================

module ib_tr_lane
  import ib_pkg::*;
  import ib_tr_pkg::*;
(
  input logic                   i_clk,
  input logic [LANE_STAGES-1:0] i_load,

  // Stage 1 window and positions
  input ce_t  [   NPOL-1:0][WINDOW-1:0] i_window,
  input logic [  RANGE-1:0]             i_sel,
  input logic [  RANGE-1:0]             i_sel_half,
  input logic [MU_BITS-1:0]             i_mu,
  input logic [MU_BITS-1:0]             i_mu_half,

  // Stage 8 symbol
  output cinterp_t [  NPOL-1:0][1:0] o_data,
  output logic     [W_CLIP-1:0]      o_clip
);

  // Keep one copy of the lane code in simulation models
  /* verilator no_inline_module */

  localparam int NCHAN = NPOL * 2 * 2;

  logic [NCHAN-1:0] clip;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    for (genvar h = 0; h < 2; h++) begin : g_interp
      logic        [  RANGE-1:0]         sel;
      logic        [MU_BITS-1:0]         mu;
      logic signed [   TAPS-1:0][WE-1:0] taps_re;
      logic signed [   TAPS-1:0][WE-1:0] taps_im;

      assign sel = (h == 0) ? i_sel : i_sel_half;
      assign mu  = (h == 0) ? i_mu : i_mu_half;

      // Tap selection, one window slice per basepoint
      always_comb begin
        taps_re = '0;
        taps_im = '0;
        for (int r = 0; r < RANGE; r++) begin
          for (int t = 0; t < TAPS; t++) begin
            taps_re[t] |= i_window[p][r+t].re & {WE{sel[r]}};
            taps_im[t] |= i_window[p][r+t].im & {WE{sel[r]}};
          end
        end
      end

      ib_tr_farrow u_re (
        .i_clk  (i_clk),
        .i_load (i_load),
        .i_taps (taps_re),
        .i_mu   (mu),
        .o_value(o_data[p][h].re),
        .o_clip (clip[4*p+2*h])
      );

      ib_tr_farrow u_im (
        .i_clk  (i_clk),
        .i_load (i_load),
        .i_taps (taps_im),
        .i_mu   (mu),
        .o_value(o_data[p][h].im),
        .o_clip (clip[4*p+2*h+1])
      );
    end
  end

  // Clipped components of the symbol
  always_comb begin
    o_clip = '0;
    for (int c = 0; c < NCHAN; c++) begin
      o_clip += W_CLIP'(clip[c]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Taps and fractional delays are known when a word enters the lane
  a_known :
  assert property (@(posedge i_clk) i_load[0] |-> !$isunknown(
      {i_sel, i_sel_half, i_mu, i_mu_half}
  ) && !$isunknown(
      g_pol[0].g_interp[0].taps_re
  ));

  // Each interpolant takes exactly one window slice
  a_sel_onehot :
  assert property (@(posedge i_clk) i_load[0] |-> $onehot(i_sel) && $onehot(i_sel_half));
`endif

endmodule
