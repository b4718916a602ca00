// =============================================================================
// tb_cdc_latency_n256.sv : latency at full duty, 256 points
// =============================================================================

module tb_cdc_latency_n256;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
