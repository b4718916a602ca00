# =============================================================================
# test.mk : full-scale codes on all lanes, clipping counted
# =============================================================================

cdc_fullscale_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_fullscale/tb_cdc_fullscale.sv
cdc_fullscale_DEFINES := IB_N=64
cdc_fullscale_GEN      = $(PYTHON) dv/tests/cdc_fullscale/gen.py
cdc_fullscale_SIMS    := verilator sim
cdc_fullscale_DUT     := ib_cdc
