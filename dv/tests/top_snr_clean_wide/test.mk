# =============================================================================
# test.mk : single SNR_EST reads on a clean link near 10 dB, wide words
# =============================================================================

top_snr_clean_wide_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                              dv/tests/top_lock_common/tb_top_lock.sv
top_snr_clean_wide_TOP     := tb_top_lock
top_snr_clean_wide_DEFINES := IB_N=64 IB_WD=14 IB_WT=12 IB_WF=8 IB_EQ_TAPS=21
top_snr_clean_wide_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py cleanwide
top_snr_clean_wide_SIMS    := sim
top_snr_clean_wide_DUT     := ib_rxeq_top
top_snr_clean_wide_TIMEOUT := 2700
