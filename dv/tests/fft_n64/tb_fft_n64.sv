// =============================================================================
// tb_fft_n64.sv : FFT unit at N = 64, word-length corners
// =============================================================================

module tb_fft_n64;

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  localparam int CASES = 6;
  localparam int CASE_N[CASES] = '{64, 64, 64, 64, 64, 64};
  localparam int CASE_WD[CASES] = '{9, 9, 14, 14, 11, 11};
  localparam int CASE_WT[CASES] = '{6, 12, 6, 12, 9, 9};
  localparam bit CASE_INVERSE[CASES] = '{1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1};
  localparam int CASE_RESET[CASES] = '{-1, -1, -1, -1, -1, -1};
  localparam bit ROUNDTRIP = 1'b0;

  `include "tb_fft_body.svh"

endmodule
