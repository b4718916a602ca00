# =============================================================================
# test.mk : FFT unit reset in mid-traffic, random start state
# =============================================================================

fft_reset_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_fft_case.sv dv/tests/fft_reset/tb_fft_reset.sv
fft_reset_INCDIRS := dv/tests/fft_common
fft_reset_GEN      = $(PYTHON) dv/tests/fft_common/fft_vectors.py fft_reset
fft_reset_SEEDS   := 1
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
fft_reset_SIMS    := sim
fft_reset_DUT     := ib_fft
