// =============================================================================
// ib_cover_top.sv : chain-level cover points of the receive equalizer
// =============================================================================

module ib_cover_top
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic                                                 i_clk,
  input logic                                                 i_rst_n,
  input logic                                                 i_adc_valid,
  input logic                   [NLANE-1:0][P-1:0][W_ADC-1:0] i_adc,
  input logic                                                 i_epoch,
  input tr_sts_t                                              i_tr_sts,
  input eq_sts_t                                              i_eq_sts,
  input cfo_sts_t                                             i_cfo_sts,
  input cpr_sts_t                                             i_cpr_sts,
  input ib_cpr_pkg::cpr_phase_t                               i_cpr_phase,
  input acq_ctl_t                                             i_acq_ctl
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------
  // Equalizer status modes
  localparam logic [1:0] MODE_CMA = 2'd1;
  localparam logic [1:0] MODE_RDE = 2'd2;

  // Frequency range edge: 1.9 GHz of the 2 GHz range at 60 GBd, in turns per
  // symbol, Q0.32
  localparam longint CFO_EDGE = longint'(1.9e9 / 60.0e9 * 4294967296.0);

  localparam int QUAD_MSB = ib_cpr_pkg::W_PHASE_CPR - 1;

  // ---------------------------------------------------------------------------
  // Full-scale codes on every lane of one word
  // ---------------------------------------------------------------------------
  logic [NLANE-1:0] lane_full;

  always_comb begin
    for (int lane = 0; lane < NLANE; lane++) begin
      lane_full[lane] = 1'b0;
      for (int k = 0; k < P; k++) begin
        lane_full[lane] |= i_adc[lane][k] == {1'b0, {(W_ADC - 1) {1'b1}}}
                         || i_adc[lane][k] == {1'b1, {(W_ADC - 1) {1'b0}}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Quadrant change across the word seam at the frequency range edge
  // ---------------------------------------------------------------------------
  // The unwrapped phase of the first segment of a word is compared with the
  // last segment of the word before.
  logic        [NPOL-1:0][1:0] last_quadrant_r;
  logic                        last_seen_r;
  logic        [NPOL-1:0]      seam_step;
  logic signed [    31:0]      cfo_freq;
  longint                      cfo_magnitude;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_seen_r <= 1'b0;
    end else if (i_cpr_phase.valid) begin
      last_seen_r <= 1'b1;
      for (int pol = 0; pol < NPOL; pol++) begin
        last_quadrant_r[pol] <= i_cpr_phase.phase[pol][ib_cpr_pkg::NSEG-1][QUAD_MSB-:2];
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < NPOL; pol++) begin
      seam_step[pol] = i_cpr_phase.valid && last_seen_r
                     && i_cpr_phase.phase[pol][0][QUAD_MSB-:2] != last_quadrant_r[pol];
    end
  end

  assign cfo_freq      = i_cfo_sts.freq;
  assign cfo_magnitude = (cfo_freq < 0) ? -longint'(cfo_freq) : longint'(cfo_freq);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); cp_adc_full_scale :
  cover property (i_adc_valid && &lane_full);
  cp_cfo_edge_seam :
  cover property (|seam_step && cfo_magnitude >= CFO_EDGE);
  cp_commit_on_word :
  cover property (i_adc_valid && i_epoch != $past(i_epoch));

  cp_eq_cma_to_rde :
  cover property (i_eq_sts.mode == MODE_CMA ##1 i_eq_sts.mode == MODE_RDE);
  cp_eq_singular :
  cover property (i_eq_sts.singular);
  cp_slip_x :
  cover property (i_cpr_sts.slip[0]);
  cp_slip_y :
  cover property (i_cpr_sts.slip[1]);
  cp_lock_loss :
  cover property (i_acq_ctl.lock_loss);
  cp_gearbox_overflow :
  cover property (i_tr_sts.drop);


endmodule
