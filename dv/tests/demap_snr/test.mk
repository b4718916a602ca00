# =============================================================================
# test.mk : SNR estimate, SNR-driven LLR scale and saturation, N = 64
# =============================================================================

demap_snr_FILES   := dv/tb/ib_watchdog.sv dv/tests/demap_snr/tb_demap_snr.sv
demap_snr_DEFINES := IB_N=64
demap_snr_GEN      = $(PYTHON) dv/tests/demap_snr/gen.py --n 64
demap_snr_SEEDS   := 1 2
demap_snr_SIMS    := verilator sim
demap_snr_DUT     := ib_demap
