// =============================================================================
// tb_cdc_gen_bank.sv : generated banks and the dispersion clamp
// =============================================================================

module tb_cdc_gen_bank;

  `include "ib_cdc_harness.svh"

  initial begin
    start();
    run_script("script.txt");
    drain();
    check_conv();
    finish();
  end

endmodule
