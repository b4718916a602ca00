# =============================================================================
# test.mk : host banks on channel data, N 64, WD 13, WT 9, WF 6
# =============================================================================

cdc_wd13_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_wd13/tb_cdc_wd13.sv
cdc_wd13_DEFINES := IB_N=64 IB_WD=13 IB_WT=9 IB_WF=6
cdc_wd13_GEN      = $(PYTHON) dv/tests/cdc_wd13/gen.py
cdc_wd13_SIMS    := sim
cdc_wd13_DUT     := ib_cdc
