// =============================================================================
// tb_cdc_skew.sv : lane skew of 0 and 15 samples
// =============================================================================

module tb_cdc_skew;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
