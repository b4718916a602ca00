// =============================================================================
// ib_cover_regs.sv : register access in the first cycle after each reset
// =============================================================================

module ib_cover_regs (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_psel,
  input logic i_dp_rst_n
);

  // Reset inputs sampled on the clock, so that the release of the chip reset
  // is seen although every other point is disabled while it is held
  logic rst_n_r;
  logic dp_rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r    <= i_rst_n;
    dp_rst_n_r <= i_dp_rst_n;
  end

  default clocking cb @(posedge i_clk);
  endclocking

  cp_apb_after_chip_reset :
  cover property (!rst_n_r && i_rst_n && i_psel);
  cp_apb_after_dp_reset :
  cover property (rst_n_r && !dp_rst_n_r && i_dp_rst_n && i_psel);

endmodule
