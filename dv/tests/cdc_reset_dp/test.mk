# =============================================================================
# test.mk : datapath reset in mid-traffic
# =============================================================================

cdc_reset_dp_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_reset_dp/tb_cdc_reset_dp.sv
cdc_reset_dp_DEFINES := IB_N=64
cdc_reset_dp_GEN      = $(PYTHON) dv/tests/cdc_reset_dp/gen.py
cdc_reset_dp_SIMS    := verilator
cdc_reset_dp_DUT     := ib_cdc
