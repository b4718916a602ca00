# =============================================================================
# test.mk : host banks on channel data, N 64, WD 10, WT 9, WF 6
# =============================================================================

cdc_wd10_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_wd10/tb_cdc_wd10.sv
cdc_wd10_DEFINES := IB_N=64 IB_WD=10 IB_WT=9 IB_WF=6
cdc_wd10_GEN      = $(PYTHON) dv/tests/cdc_wd10/gen.py
cdc_wd10_SIMS    := sim
cdc_wd10_DUT     := ib_cdc
