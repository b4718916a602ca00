// =============================================================================
// ib_cover_osc.sv : block edge cover points of the commutator
// =============================================================================

module ib_cover_osc
  import ib_pkg::*;
(
  input logic                   i_clk,
  input logic                   i_rst_n,
  input logic                   i_valid,
  input cd_t  [NPOL-1:0][P-1:0] i_data,
  input cd_t  [NPOL-1:0][P-1:0] i_history,
  input logic                   i_bank
);

  // ---------------------------------------------------------------------------
  // Impulse on one edge of the block
  // ---------------------------------------------------------------------------
  // The block is the previous valid word followed by the current one, so its
  // first sample is sample 0 of the history and its last sample P - 1 of the
  // current word. An impulse is one non-zero sample in a polarization whose
  // other N - 1 samples are zero.
  logic [NPOL-1:0] impulse_first;
  logic [NPOL-1:0] impulse_last;

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      logic rest_first;
      logic rest_last;
      rest_first = 1'b0;
      rest_last  = 1'b0;
      for (int t = 0; t < P; t++) begin
        rest_first |= (t > 0 && i_history[pol][t] != '0) || i_data[pol][t] != '0;
        rest_last |= i_history[pol][t] != '0 || (t < P - 1 && i_data[pol][t] != '0);
      end
      impulse_first[pol] = i_valid && i_history[pol][0] != '0 && !rest_first;
      impulse_last[pol]  = i_valid && i_data[pol][P-1] != '0 && !rest_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); cp_impulse_first_n64 :
  cover property (N == 64 && |impulse_first);
  cp_impulse_last_n64 :
  cover property (N == 64 && |impulse_last);
  cp_impulse_first_n256 :
  cover property (N == 256 && |impulse_first);
  cp_impulse_last_n256 :
  cover property (N == 256 && |impulse_last);
  cp_impulse_first_n448 :
  cover property (N == 448 && |impulse_first);
  cp_impulse_last_n448 :
  cover property (N == 448 && |impulse_last);

  // Bank changed with the last valid word before a gap
  cp_swap_before_gap :
  cover property (i_valid && i_bank != $past(i_bank) ##1 !i_valid);

endmodule
