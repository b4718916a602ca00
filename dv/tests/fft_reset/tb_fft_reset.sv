// =============================================================================
// tb_fft_reset.sv : FFT unit reset alone in mid-traffic
// =============================================================================

module tb_fft_reset;

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  localparam int CASES = 2;
  localparam int CASE_N[CASES] = '{64, 64};
  localparam int CASE_WD[CASES] = '{11, 9};
  localparam int CASE_WT[CASES] = '{9, 12};
  localparam bit CASE_INVERSE[CASES] = '{1'b0, 1'b1};
  localparam int CASE_RESET[CASES] = '{9, 2};
  localparam bit ROUNDTRIP = 1'b0;

  `include "tb_fft_body.svh"

endmodule
