# =============================================================================
# test.mk : SNR estimate and LLR scale, N = 448
# =============================================================================

demap_snr_n448_FILES   := dv/tb/ib_watchdog.sv dv/tests/demap_snr/tb_demap_snr.sv
demap_snr_n448_TOP     := tb_demap_snr
demap_snr_n448_DEFINES := IB_N=448
demap_snr_n448_GEN      = $(PYTHON) dv/tests/demap_snr/gen.py --n 448
demap_snr_n448_SEEDS   := 1
demap_snr_n448_SIMS    := sim
demap_snr_n448_DUT     := ib_demap
demap_snr_n448_TIMEOUT := 1800
