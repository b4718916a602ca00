# =============================================================================
# test.mk : single SNR_EST reads near 10 dB, signal on the grid
# =============================================================================

top_snr_grid_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                        dv/tests/top_lock_common/tb_top_lock.sv
top_snr_grid_TOP     := tb_top_lock
top_snr_grid_DEFINES := IB_N=64
top_snr_grid_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py grid
top_snr_grid_SIMS    := sim
top_snr_grid_DUT     := ib_rxeq_top
top_snr_grid_TIMEOUT := 2700
