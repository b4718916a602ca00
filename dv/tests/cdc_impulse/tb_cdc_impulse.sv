// =============================================================================
// tb_cdc_impulse.sv : impulses at both block edges, linear convolution
// =============================================================================

module tb_cdc_impulse;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
