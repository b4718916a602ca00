// =============================================================================
// tb_cdc_snr_n448.sv : CDC output SNR against double precision, 448 points
// =============================================================================

module tb_cdc_snr_n448;

  `include "ib_cdc_harness.svh"

  // Requirements: within 0.3 dB of double precision at default word lengths
  localparam real SNR_PENALTY_LIMIT_DB = 0.3;

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_snr(SNR_PENALTY_LIMIT_DB);
    finish();
  end

endmodule
