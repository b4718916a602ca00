// =============================================================================
// tb_cdc_fullscale.sv : full-scale codes on all lanes, clipping counted
// =============================================================================

module tb_cdc_fullscale;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    finish();
  end

endmodule
