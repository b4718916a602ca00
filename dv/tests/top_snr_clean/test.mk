# =============================================================================
# test.mk : single SNR_EST reads on a clean link near 10 dB
# =============================================================================

top_snr_clean_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                         dv/tests/top_lock_common/tb_top_lock.sv
top_snr_clean_TOP     := tb_top_lock
top_snr_clean_DEFINES := IB_N=64
top_snr_clean_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py clean
top_snr_clean_SIMS    := sim
top_snr_clean_DUT     := ib_rxeq_top
top_snr_clean_TIMEOUT := 2700
