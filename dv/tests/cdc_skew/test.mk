# =============================================================================
# test.mk : lane skew of 0 and 15 samples
# =============================================================================

cdc_skew_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_skew/tb_cdc_skew.sv
cdc_skew_DEFINES := IB_N=64
cdc_skew_GEN      = $(PYTHON) dv/tests/cdc_skew/gen.py
cdc_skew_SIMS    := sim
cdc_skew_DUT     := ib_cdc
