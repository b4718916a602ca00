# =============================================================================
# test.mk : FFT unit round trip against its input
# =============================================================================

fft_roundtrip_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_fft_case.sv dv/tests/fft_roundtrip/tb_fft_roundtrip.sv
fft_roundtrip_INCDIRS := dv/tests/fft_common
fft_roundtrip_GEN      = $(PYTHON) dv/tests/fft_common/fft_vectors.py fft_roundtrip
fft_roundtrip_SEEDS   := 1
fft_roundtrip_SIMS    := sim
