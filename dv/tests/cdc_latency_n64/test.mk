# =============================================================================
# test.mk : latency at full duty, 64 points
# =============================================================================

cdc_latency_n64_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_latency_n64/tb_cdc_latency_n64.sv
cdc_latency_n64_DEFINES := IB_N=64
cdc_latency_n64_GEN      = $(PYTHON) dv/tests/cdc_latency_n64/gen.py
cdc_latency_n64_SIMS    := sim
cdc_latency_n64_DUT     := ib_cdc
