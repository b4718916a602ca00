# =============================================================================
# test.mk : latency at full duty, 256 points
# =============================================================================

cdc_latency_n256_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_latency_n256/tb_cdc_latency_n256.sv
cdc_latency_n256_DEFINES := IB_N=256
cdc_latency_n256_GEN      = $(PYTHON) dv/tests/cdc_latency_n256/gen.py
cdc_latency_n256_SIMS    := sim
cdc_latency_n256_DUT     := ib_cdc
