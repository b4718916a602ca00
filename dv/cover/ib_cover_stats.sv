// =============================================================================
// ib_cover_stats.sv : saturation counter cover points
// =============================================================================

module ib_cover_stats
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic                i_clk,
  input logic                i_rst_n,
  input satword_t [NSAT-1:0] i_sat,
  input logic     [NSAT-1:0] i_sat_valid
);

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Each counter sees a saturated word, in the stage order
  cp_sat_fe :
  cover property (i_sat_valid[SAT_FE] && i_sat[SAT_FE] != '0);
  cp_sat_fft :
  cover property (i_sat_valid[SAT_FFT] && i_sat[SAT_FFT] != '0);
  cp_sat_cmul :
  cover property (i_sat_valid[SAT_CMUL] && i_sat[SAT_CMUL] != '0);
  cp_sat_ifft :
  cover property (i_sat_valid[SAT_IFFT] && i_sat[SAT_IFFT] != '0);
  cp_sat_ifo :
  cover property (i_sat_valid[SAT_IFO] && i_sat[SAT_IFO] != '0);
  cp_sat_tr :
  cover property (i_sat_valid[SAT_TR] && i_sat[SAT_TR] != '0);
  cp_sat_eq :
  cover property (i_sat_valid[SAT_EQ] && i_sat[SAT_EQ] != '0);
  cp_sat_cfo :
  cover property (i_sat_valid[SAT_CFO] && i_sat[SAT_CFO] != '0);
  cp_sat_cpr :
  cover property (i_sat_valid[SAT_CPR] && i_sat[SAT_CPR] != '0);
  cp_sat_demap :
  cover property (i_sat_valid[SAT_DEMAP] && i_sat[SAT_DEMAP] != '0);

endmodule
