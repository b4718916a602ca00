# =============================================================================
# test.mk : full-scale codes on all lanes, clipping counted
# =============================================================================

cdc_fullscale_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_fullscale/tb_cdc_fullscale.sv
cdc_fullscale_DEFINES := IB_N=64
cdc_fullscale_GEN      = $(PYTHON) dv/tests/cdc_fullscale/gen.py
# Every coverage point that it hits in Verilator is hit by other runs
# (dv/coverage/redundant.py), so it runs in the simulator only
cdc_fullscale_SIMS    := sim
cdc_fullscale_DUT     := ib_cdc
