// =============================================================================
// tb_cdc_reset_chip.sv : chip reset in mid-traffic, banks cleared
// =============================================================================

module tb_cdc_reset_chip;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
