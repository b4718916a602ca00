// =============================================================================
// ib_rxeq.f : design file list, paths relative to this file
// =============================================================================

// Packages
common/ib_pkg.sv
common/ib_regs_pkg.sv
common/ib_const_pkg.sv

// Registers
regs/ib_regs_stats.sv
regs/ib_regs_taps.sv
regs/ib_regs_bank.sv
regs/ib_regs.sv

// Front end
fe/ib_fe_pkg.sv
fe/ib_fe_sum.sv
fe/ib_fe_loop.sv
fe/ib_fe_dc.sv
fe/ib_fe_iq.sv
fe/ib_fe_agc.sv
fe/ib_fe.sv

// FFT
fft/ib_fft_pkg.sv
fft/ib_fft_requant.sv
fft/ib_fft_twiddle_mult.sv
fft/ib_fft_twiddle_fixed.sv
fft/ib_fft_r4_lane.sv
fft/ib_fft_r4_stage.sv
fft/ib_fft_dft7.sv
fft/ib_fft_count_tree.sv
fft/ib_fft.sv

// Coefficient generator
cdest/ib_cdest_pkg.sv
cdest/ib_cdest_table_pkg.sv
cdest/ib_cdest_store.sv
cdest/ib_cdest_phasor.sv
cdest/ib_cdest_bfly.sv
cdest/ib_cdest.sv
