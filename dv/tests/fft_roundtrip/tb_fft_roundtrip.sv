// =============================================================================
// tb_fft_roundtrip.sv : forward and inverse FFT in series
// =============================================================================

module tb_fft_roundtrip;

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  localparam int CASES = 3;
  localparam int CASE_N[CASES] = '{64, 64, 256};
  localparam int CASE_WD[CASES] = '{9, 14, 11};
  localparam int CASE_WT[CASES] = '{6, 12, 9};
  localparam bit CASE_INVERSE[CASES] = '{1'b0, 1'b0, 1'b0};
  localparam int CASE_RESET[CASES] = '{-1, -1, -1};
  localparam bit ROUNDTRIP = 1'b1;

  `include "tb_fft_body.svh"

endmodule
