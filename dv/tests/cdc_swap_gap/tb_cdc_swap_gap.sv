// =============================================================================
// tb_cdc_swap_gap.sv : bank swap on the last valid word before a gap
// =============================================================================

module tb_cdc_swap_gap;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
