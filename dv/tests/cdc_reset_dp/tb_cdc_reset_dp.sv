// =============================================================================
// tb_cdc_reset_dp.sv : datapath reset in mid-traffic
// =============================================================================

module tb_cdc_reset_dp;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
