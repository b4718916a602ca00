# =============================================================================
# test.mk : datapath reset in mid-traffic
# =============================================================================

cdc_reset_dp_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_reset_dp/tb_cdc_reset_dp.sv
cdc_reset_dp_DEFINES := IB_N=64
cdc_reset_dp_GEN      = $(PYTHON) dv/tests/cdc_reset_dp/gen.py
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdc_reset_dp_SIMS    := sim
cdc_reset_dp_DUT     := ib_cdc
