// =============================================================================
// tb_fft_n256.sv : FFT unit at N = 256, word-length corners
// =============================================================================

module tb_fft_n256;

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  localparam int CASES = 4;
  localparam int CASE_N[CASES] = '{256, 256, 256, 256};
  localparam int CASE_WD[CASES] = '{14, 9, 11, 11};
  localparam int CASE_WT[CASES] = '{12, 6, 9, 9};
  localparam bit CASE_INVERSE[CASES] = '{1'b0, 1'b1, 1'b0, 1'b1};
  localparam int CASE_RESET[CASES] = '{-1, -1, -1, -1};
  localparam bit ROUNDTRIP = 1'b0;

  `include "tb_fft_body.svh"

endmodule
