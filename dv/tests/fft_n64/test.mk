# =============================================================================
# test.mk : FFT unit at N = 64 against numpy.fft
# =============================================================================

fft_n64_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_fft_case.sv dv/tests/fft_n64/tb_fft_n64.sv
fft_n64_INCDIRS := dv/tests/fft_common
fft_n64_GEN      = $(PYTHON) dv/tests/fft_common/fft_vectors.py fft_n64
fft_n64_SEEDS   := 1
fft_n64_SIMS    := sim
