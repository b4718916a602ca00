# =============================================================================
# test.mk : single SNR_EST reads, 60 a point, 10 to 24 dB
# =============================================================================

top_snr_single_long_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                               dv/tests/top_lock_common/tb_top_lock.sv
top_snr_single_long_TOP     := tb_top_lock
top_snr_single_long_DEFINES := IB_N=64
top_snr_single_long_GEN      = $(PYTHON) dv/tests/top_lock_common/gen_single.py singlelong
top_snr_single_long_SIMS    := sim
top_snr_single_long_DUT     := ib_rxeq_top
top_snr_single_long_TIMEOUT := 3600
# The whole chain runs in the simulator only. The seven points play about
# 190,000 words, so the test is in LONG_TESTS.
