// =============================================================================
// ib_cover_bind.sv : cover modules bound into the design
// =============================================================================

bind ib_rxeq_top ib_cover_top u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_adc_valid(i_adc_valid),
  .i_adc      (adc),
  .i_epoch    (epoch),
  .i_tr_sts   (tr_sts),
  .i_eq_sts   (eq_sts),
  .i_cfo_sts  (cfo_sts),
  .i_cpr_sts  (cpr_sts),
  .i_cpr_phase(cpr_phase),
  .i_acq_ctl  (acq_ctl)
);

bind ib_osc ib_cover_osc u_cover (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_valid  (i_valid),
  .i_data   (i_data),
  .i_history(history_r),
  .i_bank   (i_bank)
);

bind ib_regs ib_cover_regs u_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .i_psel    (i_psel),
  .i_dp_rst_n(o_dp_rst_n)
);

bind ib_regs_acq ib_cover_acq u_cover (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_dp_active(i_dp_active),
  .i_start    (o_start),
  .i_state    (o_state)
);

bind ib_cfo_loop ib_cover_cfo u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_load_refused(load_refused)
);

bind ib_regs_stats ib_cover_stats u_cover_stats (
  .i_clk      (i_clk),
  .i_rst_n    (i_rst_n),
  .i_sat      (i_sat),
  .i_sat_valid(i_sat_valid)
);
