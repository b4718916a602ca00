// =============================================================================
// ib_rxeq_top.sv : receive equalization subsystem top level
// =============================================================================

module ib_rxeq_top
  import ib_pkg::*;
  import ib_regs_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // ADC words
  input logic               i_adc_valid,
  input logic [P*W_ADC-1:0] i_adc_xi,
  input logic [P*W_ADC-1:0] i_adc_xq,
  input logic [P*W_ADC-1:0] i_adc_yi,
  input logic [P*W_ADC-1:0] i_adc_yq,

  // APB4
  input  logic          i_psel,
  input  logic          i_penable,
  input  logic          i_pwrite,
  input  logic [AW-1:0] i_paddr,
  input  logic [  31:0] i_pwdata,
  input  logic [   3:0] i_pstrb,
  input  logic [   2:0] i_pprot,
  output logic [  31:0] o_prdata,
  output logic          o_pready,
  output logic          o_pslverr,

  // LLR stream
  output logic                      o_llr_tvalid,
  output logic [NPOL*S*4*W_LLR-1:0] o_llr_tdata,

  output logic o_irq
);

  // ---------------------------------------------------------------------------
  // Register side
  // ---------------------------------------------------------------------------
  logic                                                  dp_rst_n;
  dp_cfg_t                                               cfg;
  cd_cfg_t                                               cd_cfg;
  logic                                                  epoch;
  logic                                                  bank;
  coef_wr_t                                              host_wr;
  logic                                                  rd_pol;
  logic                   [ LOG2N-1:0]                   rd_index;
  logic                   [  2*WF-1:0]                   rd_data;
  logic                                                  gen_start;
  logic                                                  scan_start;
  logic                                                  swap_pending;
  logic signed            [      15:0]                   scan_disp;
  eq_taps_t                                              taps_load;
  eq_taps_t                                              taps_live;
  logic                                                  bank_seen;
  satword_t               [  NSAT-1:0]                   sat;
  logic                   [  NSAT-1:0]                   sat_valid;
  fe_sts_t                                               fe_sts;
  cd_sts_t                                               cd_sts;
  tr_sts_t                                               tr_sts;
  eq_sts_t                                               eq_sts;
  cfo_sts_t                                              cfo_sts;
  cpr_sts_t                                              cpr_sts;
  ib_cpr_pkg::cpr_phase_t                                cpr_phase;
  snr_sts_t                                              snr_sts;
  acq_ctl_t                                              acq_ctl;
  snr_ctl_t                                              snr_ctl;

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  logic                   [ NLANE-1:0][P-1:0][W_ADC-1:0] adc;

  logic                                                  fe_valid;
  cd_t                    [  NPOL-1:0][P-1:0]            fe_data;

  logic                                                  cdc_valid;
  ce_t                    [  NPOL-1:0][P-1:0]            cdc_data;
  side_t                                                 cdc_side;
  logic                                                  spec_valid;
  cd_t                    [  NPOL-1:0][N-1:0]            spec;
  side_t                                                 spec_side;
  logic                                                  wspec_valid;
  cd_t                    [  NPOL-1:0][N-1:0]            wspec;
  side_t                                                 wspec_side;
  coef_wr_t               [G_COEF-1:0]                   gen_wr;

  logic                                                  tr_valid;
  cinterp_t               [  NPOL-1:0][S-1:0][      1:0] tr_data;
  side_t                                                 tr_side;

  logic                                                  eq_valid;
  csym_t                  [  NPOL-1:0][S-1:0]            eq_data;
  side_t                                                 eq_side;

  logic                                                  cfo_valid;
  csym_t                  [  NPOL-1:0][S-1:0]            cfo_data;
  side_t                                                 cfo_side;

  logic                                                  cpr_valid;
  csym_t                  [  NPOL-1:0][S-1:0]            cpr_data;
  side_t                                                 cpr_side;

  logic                                                  dm_valid;
  llr_t                   [  NPOL-1:0][S-1:0][      3:0] dm_data;
  side_t                                                 dm_side;

  assign adc[LANE_XI] = i_adc_xi;
  assign adc[LANE_XQ] = i_adc_xq;
  assign adc[LANE_YI] = i_adc_yi;
  assign adc[LANE_YQ] = i_adc_yq;

  // ---------------------------------------------------------------------------
  // Registers and statistics
  // ---------------------------------------------------------------------------
  ib_regs u_regs (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_psel            (i_psel),
    .i_penable         (i_penable),
    .i_pwrite          (i_pwrite),
    .i_paddr           (i_paddr),
    .i_pwdata          (i_pwdata),
    .i_pstrb           (i_pstrb),
    .i_pprot           (i_pprot),
    .o_prdata          (o_prdata),
    .o_pready          (o_pready),
    .o_pslverr         (o_pslverr),
    .o_dp_rst_n        (dp_rst_n),
    .o_cfg             (cfg),
    .o_epoch           (epoch),
    .o_cd_cfg          (cd_cfg),
    .o_acq_ctl         (acq_ctl),
    .o_snr_ctl         (snr_ctl),
    .o_bank            (bank),
    .o_host_wr         (host_wr),
    .o_rd_pol          (rd_pol),
    .o_rd_index        (rd_index),
    .i_rd_data         (rd_data),
    .o_swap_pending    (swap_pending),
    .o_gen_start       (gen_start),
    .o_scan_start      (scan_start),
    .i_scan_disp       (scan_disp),
    .o_taps            (taps_load),
    .i_taps            (taps_live),
    .i_epoch_seen      (dm_side.epoch),
    .i_epoch_seen_valid(dm_valid),
    .i_bank_seen       (bank_seen),
    .i_sat             (sat),
    .i_sat_valid       (sat_valid),
    .i_fe_sts          (fe_sts),
    .i_cd_sts          (cd_sts),
    .i_tr_sts          (tr_sts),
    .i_eq_sts          (eq_sts),
    .i_cfo_sts         (cfo_sts),
    .i_cpr_sts         (cpr_sts),
    .i_snr_sts         (snr_sts),
    .o_irq             (o_irq)
  );

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  ib_fe u_fe (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dp_rst_n(dp_rst_n),
    .i_valid   (i_adc_valid),
    .i_adc     (adc),
    .i_cfg     (cfg.fe),
    .i_epoch   (epoch),
    .o_valid   (fe_valid),
    .o_data    (fe_data),
    .o_sat     (sat[SAT_FE]),
    .o_sts     (fe_sts)
  );

  assign sat_valid[SAT_FE] = fe_valid;

  // ---------------------------------------------------------------------------
  // Dispersion compensation
  // ---------------------------------------------------------------------------
  // The generator writes register-side storage, so it runs on the chip reset
  // and can load a bank while the datapath is held in reset.
  ib_cdest u_cdest (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cd_cfg),
    .i_start       (gen_start),
    .i_bank        (bank),
    .o_wr          (gen_wr),
    .o_sts         (cd_sts),
    .i_dp_rst_n    (dp_rst_n),
    .i_scan_start  (scan_start),
    .i_swap_pending(swap_pending),
    .i_spec_valid  (spec_valid),
    .i_spec        (spec),
    .o_scan_disp   (scan_disp)
  );

  ib_cdc u_cdc (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_dp_rst_n      (dp_rst_n),
    .i_valid         (fe_valid),
    .i_data          (fe_data),
    .i_bank          (bank),
    .i_epoch         (epoch),
    .i_host_wr       (host_wr),
    .i_gen_wr        (gen_wr),
    .i_src_gen       (cd_cfg.src_gen),
    .i_rd_pol        (rd_pol),
    .i_rd_index      (rd_index),
    .o_rd_data       (rd_data),
    .o_bank_seen     (bank_seen),
    .o_valid         (cdc_valid),
    .o_data          (cdc_data),
    .o_side          (cdc_side),
    .o_spec_valid    (spec_valid),
    .o_spec          (spec),
    .o_spec_side     (spec_side),
    .o_wspec_valid   (wspec_valid),
    .o_wspec         (wspec),
    .o_wspec_side    (wspec_side),
    .o_sat_fft_valid (sat_valid[SAT_FFT]),
    .o_sat_fft       (sat[SAT_FFT]),
    .o_sat_cmul_valid(sat_valid[SAT_CMUL]),
    .o_sat_cmul      (sat[SAT_CMUL]),
    .o_sat_ifft_valid(sat_valid[SAT_IFFT]),
    .o_sat_ifft      (sat[SAT_IFFT]),
    .o_sat_ifo_valid (sat_valid[SAT_IFO]),
    .o_sat_ifo       (sat[SAT_IFO])
  );

  // ---------------------------------------------------------------------------
  // Timing recovery
  // ---------------------------------------------------------------------------
  ib_tr u_tr (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dp_rst_n  (dp_rst_n),
    .i_valid     (cdc_valid),
    .i_data      (cdc_data),
    .i_side      (cdc_side),
    .i_spec_valid(wspec_valid),
    .i_spec      (wspec),
    .i_cfg       (cfg.tr),
    .i_epoch     (epoch),
    .i_acq       (acq_ctl),
    .o_valid     (tr_valid),
    .o_data      (tr_data),
    .o_side      (tr_side),
    .o_sat       (sat[SAT_TR]),
    .o_sts       (tr_sts)
  );

  assign sat_valid[SAT_TR] = tr_valid;

  // ---------------------------------------------------------------------------
  // Equalizer
  // ---------------------------------------------------------------------------
  ib_eq u_eq (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dp_rst_n(dp_rst_n),
    .i_valid   (tr_valid),
    .i_data    (tr_data),
    .i_side    (tr_side),
    .i_cfg     (cfg.eq),
    .i_epoch   (epoch),
    .i_taps    (taps_load),
    .i_acq     (acq_ctl),
    .o_valid   (eq_valid),
    .o_data    (eq_data),
    .o_side    (eq_side),
    .o_sat     (sat[SAT_EQ]),
    .o_taps    (taps_live),
    .o_sts     (eq_sts)
  );

  assign sat_valid[SAT_EQ] = eq_valid;

  // ---------------------------------------------------------------------------
  // Frequency offset
  // ---------------------------------------------------------------------------
  ib_cfo u_cfo (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dp_rst_n(dp_rst_n),
    .i_valid   (eq_valid),
    .i_data    (eq_data),
    .i_side    (eq_side),
    .i_cfg     (cfg.cfo),
    .i_epoch   (epoch),
    .i_cma_met (eq_sts.cma_met),
    .i_singular(eq_sts.singular),
    .i_acq     (acq_ctl),
    .i_phase   (cpr_phase),
    .o_valid   (cfo_valid),
    .o_data    (cfo_data),
    .o_side    (cfo_side),
    .o_sat     (sat[SAT_CFO]),
    .o_sts     (cfo_sts)
  );

  assign sat_valid[SAT_CFO] = cfo_valid;

  // ---------------------------------------------------------------------------
  // Carrier phase
  // ---------------------------------------------------------------------------
  ib_cpr u_cpr (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dp_rst_n(dp_rst_n),
    .i_valid   (cfo_valid),
    .i_data    (cfo_data),
    .i_side    (cfo_side),
    .i_cfg     (cfg.cpr),
    .i_epoch   (epoch),
    .o_valid   (cpr_valid),
    .o_data    (cpr_data),
    .o_side    (cpr_side),
    .o_sat     (sat[SAT_CPR]),
    .o_sts     (cpr_sts),
    .o_phase   (cpr_phase)
  );

  assign sat_valid[SAT_CPR] = cpr_valid;

  // ---------------------------------------------------------------------------
  // Demapper
  // ---------------------------------------------------------------------------
  ib_demap u_demap (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_dp_rst_n(dp_rst_n),
    .i_valid   (cpr_valid),
    .i_data    (cpr_data),
    .i_side    (cpr_side),
    .i_cfg     (cfg.dm),
    .i_epoch   (epoch),
    .i_snr_ctl (snr_ctl),
    .o_valid   (dm_valid),
    .o_data    (dm_data),
    .o_side    (dm_side),
    .o_sat     (sat[SAT_DEMAP]),
    .o_snr     (snr_sts)
  );

  assign sat_valid[SAT_DEMAP] = dm_valid;

  assign o_llr_tvalid         = dm_valid;
  assign o_llr_tdata          = dm_data;

  // ---------------------------------------------------------------------------
  // Ports kept for later units
  // ---------------------------------------------------------------------------
  // The spectrum ahead of the multiply feeds the dispersion scan, and the
  // sidebands of both spectra are carried for it.
  logic unused_scan;

  assign unused_scan = ^{spec_valid, spec, spec_side, wspec_side, dm_side.bank};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  initial begin
    if (!build_ok()) $error("ib_rxeq_top: build parameters out of range");
  end

  a_llr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_llr_tvalid |-> !$isunknown(
      o_llr_tdata
  ));

  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_irq));

  a_no_llr_in_reset :
  assert property (@(posedge i_clk) !dp_rst_n |=> !o_llr_tvalid);

  a_no_llr_in_chip_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_llr_tvalid);

endmodule
