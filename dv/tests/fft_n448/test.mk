# =============================================================================
# test.mk : FFT unit at N = 448 against numpy.fft
# =============================================================================

fft_n448_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_fft_case.sv dv/tests/fft_n448/tb_fft_n448.sv
fft_n448_INCDIRS := dv/tests/fft_common
fft_n448_GEN      = $(PYTHON) dv/tests/fft_common/fft_vectors.py fft_n448
fft_n448_SEEDS   := 1
fft_n448_SIMS    := sim
