// =============================================================================
// ib_cfo_est_acc_formal.sv : proof wrapper of the estimator accumulator start
// =============================================================================

module ib_cfo_est_acc_formal
  import ib_pkg::*;
  import ib_regs_pkg::*;
  import ib_cfo_pkg::*;
(
  input logic                                     i_clk,
  input logic                                     i_rst_n,
  input logic                                     i_valid,
  input csym_t                  [NPOL-1:0][S-1:0] i_data,
  input side_t                                    i_side,
  input cfo_cfg_t                                 i_cfg,
  input logic                                     i_epoch,
  input logic                                     i_cma_met,
  input logic                                     i_singular,
  input acq_ctl_t                                 i_acq,
  input ib_cpr_pkg::cpr_phase_t                   i_phase
);

  ib_cfo u_dut (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_valid   (i_valid),
    .i_data    (i_data),
    .i_side    (i_side),
    .i_cfg     (i_cfg),
    .i_epoch   (i_epoch),
    .i_cma_met (i_cma_met),
    .i_singular(i_singular),
    .i_acq     (i_acq),
    .i_phase   (i_phase),
    .o_valid   (),
    .o_data    (),
    .o_side    (),
    .o_sat     (),
    .o_sts     ()
  );

  // ---------------------------------------------------------------------------
  // Reset in the first clock
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // ---------------------------------------------------------------------------
  // Reads of the accumulator
  // ---------------------------------------------------------------------------
  // The accumulator is read by the sum of a word that is not the first of its
  // interval and by the vector of the interval. Its reset value is never read
  // when the first word that reaches it after reset is a first word.
  localparam int ACC = 9;

  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) loaded_r <= 1'b0;
    else if (u_dut.u_est.load[ACC]) loaded_r <= 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      p_first_sum : assert (!u_dut.u_est.load[ACC] || u_dut.u_est.first[ACC] || loaded_r);
      p_first_vector : assert (!(u_dut.u_est.load[ACC+1] && u_dut.u_est.last[ACC+1]) || loaded_r);
    end
  end

endmodule
