// =============================================================================
// ib_cover_cfo.sv : refused gain-1 load of the frequency loop
// =============================================================================

module ib_cover_cfo (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_load_refused
);

  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The polarizations disagree on the first estimate, as a 45-degree launch
  // makes them
  cp_cfo_load_refused :
  cover property (i_load_refused);

endmodule
