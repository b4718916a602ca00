# =============================================================================
# test.mk : host banks on channel data, N 64, WD 12, WT 9, WF 6
# =============================================================================

cdc_wd12_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_wd12/tb_cdc_wd12.sv
cdc_wd12_DEFINES := IB_N=64 IB_WD=12 IB_WT=9 IB_WF=6
cdc_wd12_GEN      = $(PYTHON) dv/tests/cdc_wd12/gen.py
cdc_wd12_SIMS    := sim
cdc_wd12_DUT     := ib_cdc
