# =============================================================================
# test.mk : SNR_EST over window 1 after a release
# =============================================================================

top_snr_release_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tb/ib_apb_bfm.sv dv/tb/ib_llr_mon.sv \
                           dv/tests/top_common/tb_top.sv
top_snr_release_TOP     := tb_top
top_snr_release_DEFINES := IB_N=64
top_snr_release_GEN      = $(PYTHON) dv/tests/top_common/gen.py snrrelease
top_snr_release_SIMS    := sim
top_snr_release_SEEDS   := 1
top_snr_release_DUT     := ib_rxeq_top
