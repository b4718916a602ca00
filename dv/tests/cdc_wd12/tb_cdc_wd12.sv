// =============================================================================
// tb_cdc_wd12.sv : host banks, bit-exact and convolution
// =============================================================================

module tb_cdc_wd12;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
