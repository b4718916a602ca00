// =============================================================================
// tb_cdc_latency_n64.sv : latency at full duty, 64 points
// =============================================================================

module tb_cdc_latency_n64;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
