# =============================================================================
# test.mk : host banks on channel data, N 64, WD 11, WT 12, WF 8
# =============================================================================

cdc_host_n64_wt12_wf8_FILES   := dv/tb/ib_watchdog.sv dv/tb/ib_adc_src.sv dv/tests/cdc_host_n64_wt12_wf8/tb_cdc_host_n64_wt12_wf8.sv
cdc_host_n64_wt12_wf8_DEFINES := IB_N=64 IB_WD=11 IB_WT=12 IB_WF=8
cdc_host_n64_wt12_wf8_GEN      = $(PYTHON) dv/tests/cdc_host_n64_wt12_wf8/gen.py
cdc_host_n64_wt12_wf8_SIMS    := sim
cdc_host_n64_wt12_wf8_DUT     := ib_cdc
