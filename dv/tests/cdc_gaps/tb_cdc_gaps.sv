// =============================================================================
// tb_cdc_gaps.sv : every gap pattern, one output per sample
// =============================================================================

module tb_cdc_gaps;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
