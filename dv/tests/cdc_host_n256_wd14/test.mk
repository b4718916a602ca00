# =============================================================================
# test.mk : host banks on channel data, N 256, WD 14, WT 9, WF 6
# =============================================================================

cdc_host_n256_wd14_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_host_n256_wd14/tb_cdc_host_n256_wd14.sv
cdc_host_n256_wd14_DEFINES := IB_N=256 IB_WD=14 IB_WT=9 IB_WF=6
cdc_host_n256_wd14_GEN      = $(PYTHON) dv/tests/cdc_host_n256_wd14/gen.py
cdc_host_n256_wd14_SIMS    := sim
cdc_host_n256_wd14_DUT     := ib_cdc
