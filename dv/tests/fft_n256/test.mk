# =============================================================================
# test.mk : FFT unit at N = 256 against numpy.fft
# =============================================================================

fft_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_fft_case.sv dv/tests/fft_n256/tb_fft_n256.sv
fft_n256_INCDIRS := dv/tests/fft_common
fft_n256_GEN      = $(PYTHON) dv/tests/fft_common/fft_vectors.py fft_n256
fft_n256_SEEDS   := 1
fft_n256_SIMS    := sim
