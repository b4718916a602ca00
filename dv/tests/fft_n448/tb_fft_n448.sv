// =============================================================================
// tb_fft_n448.sv : FFT unit at N = 448 with the DFT-7 stage
// =============================================================================

module tb_fft_n448;

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  localparam int CASES = 4;
  localparam int CASE_N[CASES] = '{448, 448, 448, 448};
  localparam int CASE_WD[CASES] = '{11, 11, 9, 14};
  localparam int CASE_WT[CASES] = '{9, 9, 6, 12};
  localparam bit CASE_INVERSE[CASES] = '{1'b0, 1'b1, 1'b0, 1'b1};
  localparam int CASE_RESET[CASES] = '{-1, -1, -1, -1};
  localparam bit ROUNDTRIP = 1'b0;

  `include "tb_fft_body.svh"

endmodule
