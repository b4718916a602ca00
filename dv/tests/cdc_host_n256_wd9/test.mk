# =============================================================================
# test.mk : host banks on channel data, N 256, WD 9, WT 9, WF 6
# =============================================================================

cdc_host_n256_wd9_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_host_n256_wd9/tb_cdc_host_n256_wd9.sv
cdc_host_n256_wd9_DEFINES := IB_N=256 IB_WD=9 IB_WT=9 IB_WF=6
cdc_host_n256_wd9_GEN      = $(PYTHON) dv/tests/cdc_host_n256_wd9/gen.py
cdc_host_n256_wd9_SIMS    := sim
cdc_host_n256_wd9_DUT     := ib_cdc
